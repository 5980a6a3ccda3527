"""Straightforward frame builder for the transmitter tests."""

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

DATA_PATTERN = 0b0010_1100_1110_1010
CHIP_CODE = {0: 0, 1: 1, -1: 3}
CODE_CHIP = {0: 0, 1: 1, 3: -1, 2: 0}


def aes_block(key, upper96, counter):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(upper96 + counter.to_bytes(4, "big")) + encryptor.finalize()


def sts_polarities(key, upper96, counter, pulses, bit_map):
    """+1 or -1 for each STS pulse of a frame."""
    blocks = {}
    out = []
    for n in range(pulses):
        index = n // 128
        if index not in blocks:
            blocks[index] = aes_block(key, upper96, (counter + index) & 0xFFFFFFFF)
        bit_index = bit_map[n % 128]
        bit = (blocks[index][bit_index // 8] >> (7 - bit_index % 8)) & 1
        out.append(-1 if bit else 1)
    return out


def build_frame(k, spacing, code, sfd, n_pre, n_sfd, n_sts, sts_pulses, sts_pol, coded_bits):
    """Chips of one frame from its first preamble chip, and the RMARKER index."""
    symbol = np.zeros(k * spacing, dtype=np.int8)
    symbol[::spacing] = code[:k]
    parts = [symbol] * n_pre
    parts += [symbol * sfd[i] for i in range(n_sfd)]
    rmarker = sum(len(p) for p in parts)
    sts = np.zeros(8 * sts_pulses * n_sts, dtype=np.int8)
    sts[::8] = sts_pol
    parts.append(sts)
    parts.append(np.zeros(8 * sts_pulses, dtype=np.int8))
    pattern = np.array([-1 if (DATA_PATTERN >> j) & 1 else 1 for j in range(16)], dtype=np.int8)
    for bit in coded_bits:
        data = np.zeros(128, dtype=np.int8)
        data[::8] = pattern * (-1 if bit else 1)
        parts.append(data)
    return np.concatenate(parts), rmarker


def pack_table(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (CHIP_CODE[value] if width == 2 else value) << (width * i)
    return word


def m_sequence(length):
    """A +1/-1 m-sequence of length 31 or 127 from a Fibonacci LFSR."""
    taps = {31: (5, 3), 127: (7, 6)}[length]
    degree = taps[0]
    state = [1] * degree
    out = []
    for _ in range(length):
        out.append(1 - 2 * state[-1])
        feedback = state[taps[0] - 1] ^ state[taps[1] - 1]
        state = [feedback] + state[:-1]
    return out
