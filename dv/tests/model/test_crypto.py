import os

import numpy as np
import pytest

from npl_model import crypto


def test_aes_fips197_vector():
    key = bytes.fromhex("000102030405060708090a0b0c0d0e0f")
    plain = bytes.fromhex("00112233445566778899aabbccddeeff")
    assert crypto.aes_encrypt(key, plain).hex() == "69c4e0d86a7b0430d8cdb78070b4c55a"


def test_cmac_rfc4493_subkey_and_one_block():
    key = bytes.fromhex("2b7e151628aed2a6abf7158809cf4f3c")
    assert crypto.cmac_subkey1(key).hex() == "fbeed618357133667c85e08f7236a8de"
    message = bytes.fromhex("6bc1bee22e409f96e93d7e117393172a")
    assert crypto.cmac_aes(key, message).hex() == "070a16b46b4d4144f79bdd9dd04a287c"


def test_kdf_message_layout():
    message = crypto.kdf_message(3, 5, 0x01020304)
    assert message == bytes([3]) + b"NPL-KDF" + b"\x00" + bytes([5]) + bytes([1, 2, 3, 4]) + bytes([0x02, 0x00])
    assert len(message) == 16


@pytest.mark.parametrize("seed", range(4))
def test_kdf_single_block_form_matches_cmac(seed):
    rng = np.random.default_rng(seed)
    root = bytes(rng.integers(0, 256, 16, dtype=np.uint8))
    session = int(rng.integers(0, 8))
    epoch = int(rng.integers(0, 1 << 32))
    assert crypto.kdf(root, session, epoch) == crypto.kdf_single_block(root, session, epoch)


def test_kdf_context_separates_sessions_and_epochs():
    root = os.urandom(16)
    a = crypto.kdf(root, 1, 10)
    assert a != crypto.kdf(root, 2, 10)
    assert a != crypto.kdf(root, 1, 11)
    assert len({a.sts_key, a.hop_key, a.cont_key, a.msg_key}) == 4
    assert len(a.upper96) == 12


def test_peers_deriving_different_sessions_agree_on_shared_one():
    root = os.urandom(16)
    anchor = [crypto.kdf(root, s, 42) for s in (0, 1)]
    fob = crypto.kdf(root, 1, 42)
    assert anchor[1] == fob


def test_block_bit_order():
    bits = crypto.block_bits(bytes([0x80] + [0] * 14 + [0x01]))
    assert bits[0] == 1 and bits[1:127].sum() == 0 and bits[127] == 1


def test_sts_bits_follow_counter_and_map():
    key, upper = os.urandom(16), os.urandom(12)
    bits = crypto.sts_bits(key, upper, 7, 256)
    assert np.array_equal(bits[:128], crypto.block_bits(crypto.sts_block(key, upper, 7)))
    assert np.array_equal(bits[128:], crypto.block_bits(crypto.sts_block(key, upper, 8)))
    reverse = list(range(127, -1, -1))
    mapped = crypto.sts_bits(key, upper, 7, 128, reverse)
    assert np.array_equal(mapped, bits[:128][::-1])


def test_counter_block_layout():
    key, upper = os.urandom(16), os.urandom(12)
    direct = crypto.aes_encrypt(key, upper + (0xFFFFFFFF).to_bytes(4, "big"))
    assert crypto.sts_block(key, upper, 0xFFFFFFFF) == direct
    assert crypto.sts_block(key, int.from_bytes(upper, "big"), 0xFFFFFFFF) == direct


def test_pulse_polarity_and_coef_words():
    key, upper = os.urandom(16), os.urandom(12)
    bits = crypto.sts_bits(key, upper, 0, 254)
    pulses = crypto.sts_pulses(key, upper, 0, 254)
    assert np.array_equal(pulses, 1 - 2 * bits.astype(int))
    words = crypto.sts_coef_words(key, upper, 0, 2, 127)
    assert [(words[1] >> j) & 1 for j in range(127)] == list(bits[127:254])
    assert crypto.blocks_per_frame(2, 127) == 2
