from dataclasses import dataclass

import numpy as np
from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

KDF_LABEL = b"NPL-KDF"
KDF_LENGTH_BITS = 512


def aes_encrypt(key, block):
    encryptor = Cipher(algorithms.AES(bytes(key)), modes.ECB()).encryptor()
    return encryptor.update(bytes(block)) + encryptor.finalize()


def cmac_aes(key, message):
    mac = cmac.CMAC(algorithms.AES(bytes(key)))
    mac.update(bytes(message))
    return mac.finalize()


def cmac_subkey1(key):
    value = int.from_bytes(aes_encrypt(key, bytes(16)), "big")
    shifted = (value << 1) & ((1 << 128) - 1)
    if value >> 127:
        shifted ^= 0x87
    return shifted.to_bytes(16, "big")


def kdf_message(index, session, epoch):
    return (
        bytes([index])
        + KDF_LABEL
        + b"\x00"
        + bytes([session & 0xFF])
        + (epoch & 0xFFFFFFFF).to_bytes(4, "big")
        + KDF_LENGTH_BITS.to_bytes(2, "big")
    )


@dataclass(frozen=True)
class SessionKeys:
    sts_key: bytes
    hop_key: bytes
    cont_key: bytes
    upper96: bytes
    msg_key: bytes = None

    @property
    def upper96_int(self):
        return int.from_bytes(self.upper96, "big")


def kdf(root_key, session, epoch):
    """SP 800-108 counter mode, PRF = AES-CMAC(root_key), one 16-byte block per output (five outputs)."""
    outputs = [cmac_aes(root_key, kdf_message(i, session, epoch)) for i in range(1, 6)]
    return SessionKeys(outputs[0], outputs[1], outputs[2], outputs[3][:12], outputs[4])


def kdf_single_block(root_key, session, epoch):
    """The five-AES form the key unit implements: AES(root, M_i xor K1)."""
    k1 = int.from_bytes(cmac_subkey1(root_key), "big")
    outputs = []
    for i in range(1, 6):
        message = int.from_bytes(kdf_message(i, session, epoch), "big")
        outputs.append(aes_encrypt(root_key, (message ^ k1).to_bytes(16, "big")))
    return SessionKeys(outputs[0], outputs[1], outputs[2], outputs[3][:12], outputs[4])


def sts_block(sts_key, upper96, counter):
    if isinstance(upper96, int):
        upper96 = upper96.to_bytes(12, "big")
    return aes_encrypt(sts_key, bytes(upper96) + (counter & 0xFFFFFFFF).to_bytes(4, "big"))


def block_bits(block):
    """Block bit b is bit (7 - b % 8) of byte b // 8."""
    return np.unpackbits(np.frombuffer(bytes(block), dtype=np.uint8))


def identity_sts_map():
    return list(range(128))


def sts_bits(sts_key, upper96, counter, count, sts_map=None):
    """STS bit of pulse n, n = 0..count-1, starting at block `counter`."""
    sts_map = identity_sts_map() if sts_map is None else list(sts_map)
    blocks = (count + 127) // 128
    bits = np.empty(count, dtype=np.uint8)
    for b in range(blocks):
        raw = block_bits(sts_block(sts_key, upper96, counter + b))
        for n in range(128 * b, min(count, 128 * (b + 1))):
            bits[n] = raw[sts_map[n % 128]]
    return bits


def sts_pulses(sts_key, upper96, counter, count, sts_map=None):
    """Pulse polarities, bit 0 gives +1 and bit 1 gives -1."""
    return 1 - 2 * sts_bits(sts_key, upper96, counter, count, sts_map).astype(np.int8)


def sts_coef_words(sts_key, upper96, counter, n_sts, pulses_per_symbol, sts_map=None):
    """Per STS symbol, the sts_coef vector as an integer (bit j = 1 for coefficient -1)."""
    bits = sts_bits(sts_key, upper96, counter, n_sts * pulses_per_symbol, sts_map)
    words = []
    for s in range(n_sts):
        word = 0
        for j in range(pulses_per_symbol):
            word |= int(bits[s * pulses_per_symbol + j]) << j
        words.append(word)
    return words


def blocks_per_frame(n_sts, pulses_per_symbol):
    return (n_sts * pulses_per_symbol + 127) // 128
