import numpy as np

CRC_POLY = 0x1021
CONV_G0 = 0o133
CONV_G1 = 0o171
CONV_K = 7
TAIL = CONV_K - 1
PHR_BITS = 16
PHR_CODED = 2 * (PHR_BITS + TAIL)


def bytes_to_bits(data):
    """Bytes least significant bit first."""
    return [(byte >> k) & 1 for byte in bytes(data) for k in range(8)]


def bits_to_bytes(bits):
    out = bytearray()
    for i in range(0, len(bits) - len(bits) % 8, 8):
        out.append(sum(int(bits[i + k]) << k for k in range(8)))
    return bytes(out)


def phr_word(length):
    if not 0 <= length <= 127:
        raise ValueError("payload length out of range")
    return length & 0x7F


def phr_bits(length):
    word = phr_word(length)
    return [(word >> k) & 1 for k in range(PHR_BITS)]


def crc16(bits, crc=0):
    for bit in bits:
        feedback = int(bit) ^ (crc >> 15)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def crc_bits(crc):
    """Appended most significant bit first."""
    return [(crc >> (15 - k)) & 1 for k in range(16)]


def _parity(value):
    return bin(value).count("1") & 1


def conv_encode(bits, terminate=True):
    """Rate 1/2, K = 7. State bit 6 is the current input, so the generator MSB taps it."""
    state = 0
    coded = []
    stream = list(bits) + ([0] * TAIL if terminate else [])
    for bit in stream:
        state = ((int(bit) & 1) << 6) | (state >> 1)
        coded.append(_parity(state & CONV_G0))
        coded.append(_parity(state & CONV_G1))
    return coded


def payload_bits(payload):
    phr = phr_bits(len(payload))
    data = bytes_to_bits(payload)
    crc = crc16(phr + data)
    return data + crc_bits(crc), crc


def encode_frame(payload):
    """Coded bits of the PHR block and of the payload block, in transmission order."""
    body, crc = payload_bits(payload)
    return conv_encode(phr_bits(len(payload))), conv_encode(body), crc


def coded_bits(payload):
    phr_coded, body_coded, _ = encode_frame(payload)
    return phr_coded + body_coded


def data_symbol_count(length):
    return PHR_CODED + 2 * (8 * length + 16 + TAIL)


def _branch_table():
    outputs = np.zeros((64, 2, 2), dtype=np.int8)
    for state in range(64):
        for bit in range(2):
            register = (bit << 6) | state
            outputs[state, bit, 0] = _parity(register & CONV_G0)
            outputs[state, bit, 1] = _parity(register & CONV_G1)
    return outputs


_BRANCH = _branch_table()


def viterbi_decode(soft, n_bits, terminated=True):
    """Soft-decision Viterbi. soft[k] > 0 means coded bit 0 is likelier (antipodal +1 for bit 0).

    State is the last six inputs with the newest at bit 5, matching conv_encode's register.
    Returns n_bits decoded bits (tail bits dropped when terminated).
    """
    soft = np.asarray(soft, dtype=float).reshape(-1, 2)
    steps = soft.shape[0]
    metric = np.full(64, -np.inf)
    metric[0] = 0.0
    decisions = np.zeros((steps, 64), dtype=np.int16)
    sign = 1.0 - 2.0 * _BRANCH
    nxt = np.arange(64)
    bit = nxt >> 5
    pred0 = (nxt & 31) << 1
    pred1 = pred0 | 1
    for t in range(steps):
        m0 = metric[pred0] + sign[pred0, bit, 0] * soft[t, 0] + sign[pred0, bit, 1] * soft[t, 1]
        m1 = metric[pred1] + sign[pred1, bit, 0] * soft[t, 0] + sign[pred1, bit, 1] * soft[t, 1]
        take1 = m1 > m0
        metric = np.where(take1, m1, m0)
        decisions[t] = np.where(take1, pred1, pred0)
    state = 0 if terminated else int(np.argmax(metric))
    decoded = []
    for t in range(steps - 1, -1, -1):
        decoded.append(int(state) >> 5)
        state = int(decisions[t][state])
    decoded.reverse()
    return decoded[:n_bits]


def decode_phr(soft):
    bits = viterbi_decode(soft[:PHR_CODED], PHR_BITS)
    word = sum(b << k for k, b in enumerate(bits))
    return word, bits


def decode_frame(soft):
    """Return (phr word, payload bytes, crc_ok) from soft values of all data symbols."""
    word, phr = decode_phr(soft)
    length = word & 0x7F
    body_coded = 2 * (8 * length + 16 + TAIL)
    body = viterbi_decode(soft[PHR_CODED:PHR_CODED + body_coded], 8 * length + 16)
    data = body[:8 * length]
    received_crc = sum(b << (15 - k) for k, b in enumerate(body[8 * length:]))
    crc_ok = (word >> 7) == 0 and received_crc == crc16(phr + data)
    return word, bits_to_bytes(data), crc_ok
