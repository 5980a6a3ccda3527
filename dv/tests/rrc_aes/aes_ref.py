"""Session keys, draws and message tags, on the cryptography package."""

from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

KDF_LABEL = b"NPL-KDF"
KDF_BITS = 512
KDF_INDEX = {"sts": 1, "hop": 2, "cont": 3, "upper": 4, "msg": 5}


def aes(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def cmac_full(key, message):
    mac = cmac.CMAC(algorithms.AES(key))
    mac.update(message)
    return mac.finalize()


def session_key(root, name, ident, epoch):
    """Output i of the counter-mode KDF: CMAC(root, [i]_8 || label || 0x00 ||
    identifier || epoch || [512]_16)."""
    message = (bytes([KDF_INDEX[name]]) + KDF_LABEL + b"\x00" + bytes([ident])
               + epoch.to_bytes(4, "big") + KDF_BITS.to_bytes(2, "big"))
    return cmac_full(root, message)


def draw(key, block, count):
    first_word = int.from_bytes(aes(key, block)[:4], "big")
    return (first_word * count) >> 32


def tag(key, message):
    return int.from_bytes(cmac_full(key, message)[:8], "big")
