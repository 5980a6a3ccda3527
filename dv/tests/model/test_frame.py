import numpy as np
import pytest

from npl_model import codec, crypto, frame
from npl_model.headers import DEFS


@pytest.fixture
def config():
    keys = crypto.kdf(bytes(range(16)), 2, 9)
    return frame.FrameConfig(n_pre=16, n_sfd=8, n_sts=2, cir_taps=512, sts_key=keys.sts_key,
                             upper96=keys.upper96, sts_counter=3, payload=b"\x5a\x01\x02")


def test_default_code_is_an_msequence():
    for k in (31, 127):
        code = np.array(frame.default_code(k))
        assert len(code) == k and np.all(np.abs(code) == 1)
        periodic = [np.dot(code, np.roll(code, s)) for s in range(1, k)]
        assert set(periodic) == {-1}


def test_sections(config):
    f = frame.build_chips(config)
    p = config.symbol_chips
    s = config.sts_symbol_chips
    assert f.sections["preamble"] == (0, 16 * p)
    assert f.sections["sfd"] == (16 * p, 8 * p)
    assert f.rmarker == 24 * p
    assert f.sections["sts"] == (24 * p, 2 * s)
    assert f.sections["gap"] == (24 * p + 2 * s, s)
    assert f.sections["phr"][1] == 44 * 128
    assert f.sections["payload"][1] == 2 * (24 + 16 + 6) * 128
    assert len(f) == sum(length for _, length in f.sections.values())


def test_preamble_and_sfd(config):
    f = frame.build_chips(config)
    p = config.symbol_chips
    symbol = f.chips[:p]
    assert np.array_equal(symbol[::4], config.code)
    assert not symbol[np.arange(p) % 4 != 0].any()
    for k in range(16):
        assert np.array_equal(f.chips[k * p:(k + 1) * p], symbol)
    for i in range(8):
        start = 16 * p + i * p
        assert np.array_equal(f.chips[start:start + p], symbol * config.sfd[i])


def test_sts_and_gap(config):
    f = frame.build_chips(config)
    start, length = f.sections["sts"]
    sts = f.chips[start:start + length]
    expected = crypto.sts_pulses(config.sts_key, config.upper96, 3, 2 * 64)
    assert np.array_equal(sts[::8], expected)
    assert not sts[np.arange(length) % 8 != 0].any()
    gap_start, gap_length = f.sections["gap"]
    assert not f.chips[gap_start:gap_start + gap_length].any()


def test_data_symbols(config):
    f = frame.build_chips(config)
    start = f.sections["phr"][0]
    coded = codec.coded_bits(config.payload)
    pattern = [1 - 2 * ((DEFS.DATA_PATTERN >> j) & 1) for j in range(16)]
    for d in (0, 1, 43, 44, len(coded) - 1):
        symbol = f.chips[start + 128 * d: start + 128 * (d + 1)]
        sign = 1 - 2 * coded[d]
        assert list(symbol[::8]) == [sign * v for v in pattern]
        assert not symbol[np.arange(128) % 8 != 0].any()


def test_lane_packing():
    chips = np.array([1, -1, 0, 1, 0, 0, -1, 1, 1])
    words = frame.pack_lanes(chips)
    assert words[0] == 0b01_11_00_00_01_00_11_01
    assert frame.from_codes(frame.unpack_lanes(words[0])).tolist() == chips[:8].tolist()
    assert words[1] == 1


def test_frame_format_words(config):
    words = frame.FrameConfig().frm_words()
    assert words[0] & 0x7F == 127
    assert (words[0] >> 8) & 7 == 2
    assert (words[1] >> (DEFS.FRM_NSTS_LSB - 32)) & 0x7F == 1


def test_table_words():
    words = frame.table_words([1, -1, 0, 1], 2, 1)
    assert words == [0b01_00_11_01]
    identity = frame.table_words(list(range(128)), 7, 28)
    assert identity[0] & 0x7F == 0 and (identity[0] >> 7) & 0x7F == 1
