import numpy as np
import pytest

from npl_model import codec


def test_crc_matches_msb_first_reference():
    bits = [(byte >> (7 - k)) & 1 for byte in b"123456789" for k in range(8)]
    assert codec.crc16(bits) == 0x31C3


def test_bytes_are_sent_lsb_first():
    assert codec.bytes_to_bits(b"\x01\x80") == [1] + [0] * 14 + [1]
    assert codec.bits_to_bytes(codec.bytes_to_bits(b"nopal")) == b"nopal"


def test_phr_word():
    assert codec.phr_bits(5) == [1, 0, 1] + [0] * 13
    with pytest.raises(ValueError):
        codec.phr_word(128)


def test_encoder_impulse_response_is_the_generators():
    coded = codec.conv_encode([1], terminate=True)
    g0 = coded[0::2]
    g1 = coded[1::2]
    assert g0 == [(codec.CONV_G0 >> (6 - k)) & 1 for k in range(7)]
    assert g1 == [(codec.CONV_G1 >> (6 - k)) & 1 for k in range(7)]


def test_block_sizes():
    phr, body, _ = codec.encode_frame(bytes(10))
    assert len(phr) == codec.PHR_CODED == 44
    assert len(body) == 2 * (80 + 16 + 6)
    assert codec.data_symbol_count(10) == len(phr) + len(body)


@pytest.mark.parametrize("length", [0, 1, 17, 127])
def test_roundtrip_clean(length):
    payload = bytes(np.random.default_rng(length).integers(0, 256, length, dtype=np.uint8))
    soft = 1.0 - 2.0 * np.array(codec.coded_bits(payload))
    word, decoded, ok = codec.decode_frame(soft)
    assert (word, decoded, ok) == (length, payload, True)


def test_viterbi_corrects_scattered_errors():
    rng = np.random.default_rng(5)
    payload = bytes(rng.integers(0, 256, 40, dtype=np.uint8))
    soft = 1.0 - 2.0 * np.array(codec.coded_bits(payload))
    flips = rng.choice(np.arange(50, len(soft)), 12, replace=False)
    flips = flips[np.argsort(flips)]
    flips = flips[np.concatenate([[True], np.diff(flips) > 20])]
    soft[flips] *= -1
    assert codec.decode_frame(soft)[1:] == (payload, True)


def test_soft_decoding_at_low_snr():
    rng = np.random.default_rng(9)
    payload = bytes(rng.integers(0, 256, 60, dtype=np.uint8))
    clean = 1.0 - 2.0 * np.array(codec.coded_bits(payload))
    soft = clean + rng.normal(0, 0.6, len(clean))
    assert codec.decode_frame(soft)[1:] == (payload, True)


def test_crc_error_reported():
    payload = b"abc"
    bits = codec.coded_bits(payload)
    body_start = codec.PHR_CODED
    _, body, _ = codec.encode_frame(payload)
    wrong = codec.conv_encode(codec.bytes_to_bits(b"abd") + codec.payload_bits(payload)[0][24:])
    soft = 1.0 - 2.0 * np.array(bits[:body_start] + wrong)
    assert codec.decode_frame(soft)[2] is False or not codec.decode_frame(soft)[2]
