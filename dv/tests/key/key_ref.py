"""AES-128, CMAC and the session key derivation, on the cryptography package."""

from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

LABEL = b"NPL-KDF"
OUT_BITS = 512
OUTPUTS = ("sts", "hop", "cont", "upper", "msg")


def aes(key, block):
    encryptor = Cipher(algorithms.AES(bytes(key)), modes.ECB()).encryptor()
    return encryptor.update(bytes(block)) + encryptor.finalize()


def cmac_tag(key, message):
    mac = cmac.CMAC(algorithms.AES(bytes(key)))
    mac.update(bytes(message))
    return mac.finalize()


def subkey1(key):
    value = int.from_bytes(aes(key, bytes(16)), "big") << 1
    if value >> 128:
        value ^= 0x87
    return (value & ((1 << 128) - 1)).to_bytes(16, "big")


def kdf_message(index, session, epoch):
    return (bytes([index]) + LABEL + b"\x00" + bytes([session])
            + epoch.to_bytes(4, "big") + OUT_BITS.to_bytes(2, "big"))


def derive(root, session, epoch):
    keys = {}
    for index, name in enumerate(OUTPUTS, start=1):
        keys[name] = cmac_tag(root, kdf_message(index, session, epoch))
    keys["upper"] = keys["upper"][:12]
    return keys


def sts_block(keys, counter):
    return aes(keys["sts"], keys["upper"] + counter.to_bytes(4, "big"))


def to_int(block):
    return int.from_bytes(bytes(block), "big")


def root_words(root):
    return [int.from_bytes(root[4 * w:4 * w + 4], "big") for w in range(4)]
