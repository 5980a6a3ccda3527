import numpy as np
import pytest

from npl_model import channel, crypto, frame, pulse, rx, timing
from npl_model.channel import ChannelConfig, Path, Tone


def test_pulse_table():
    assert pulse.shape(0.0) == pytest.approx(np.max(pulse.TABLE))
    energy = [np.sum(pulse.shape(np.arange(-8, 9) + f) ** 2) for f in (0.0, 0.25, 0.5)]
    assert max(energy) - min(energy) < 0.03
    table = pulse.fixed_table()
    assert len(table) == 641 and table[320] == 511 and np.array_equal(table, table[::-1])


def test_pulse_file_is_current():
    import pathlib
    path = pathlib.Path(__file__).resolve().parents[1] / "cases" / "ref_pulse.hex"
    lines = [l for l in path.read_text().splitlines() if not l.startswith("//")]
    values = [int(l, 16) - (1 << 10) if int(l, 16) >> 9 else int(l, 16) for l in lines]
    assert values == pulse.fixed_table().tolist()


def test_noise_matches_snr():
    config = ChannelConfig(amplitude=10.0, snr_db=0.0, seed=2)
    link = channel.Link(config)
    noise = link.analog(np.arange(20000) * timing.CHIP_S)
    assert np.mean(np.abs(noise) ** 2) == pytest.approx(100.0, rel=0.05)


def test_carrier_offset_rotation():
    config = ChannelConfig(amplitude=10.0, tx_ppm=10.0, rx_ppm=-5.0)
    times = np.array([0.0, 1e-6])
    link = channel.Link(config)
    link.push([0.0, 1e-6], [1, 1])
    out = link.analog(times)
    turn = np.angle(out[1] / out[0])
    expected = 2 * np.pi * timing.CARRIER_HZ * 15e-6 * 1e-6
    assert np.angle(np.exp(1j * (turn - expected))) == pytest.approx(0.0, abs=1e-6)


def test_fractional_delay():
    config = ChannelConfig(paths=[Path(0.3 * timing.CHIP_S, 1.0)], amplitude=1.0)
    link = channel.Link(config)
    link.push([0.0], [1])
    times = np.arange(-3, 4) * timing.CHIP_S
    out = link.analog(times).real
    assert np.allclose(out, pulse.shape(np.arange(-3, 4) - 0.3), atol=1e-9)


def test_quantization_clipping_and_gain():
    i, q, clipped = channel.quantize(np.array([40 + 2.4j, -100 - 0.6j]), 6)
    assert i.tolist() == [31, -32] and q.tolist() == [2, -1] and clipped.tolist() == [True, True]
    i, _, clipped = channel.quantize(np.array([20.0 + 0j]), 6, gain_code=channel.GAIN_REFERENCE_CODE - 6)
    assert i[0] == 10 and not clipped[0]


def test_tone():
    config = ChannelConfig(amplitude=1.0, tone=Tone(10e6, 3.0))
    out = channel.Link(config).analog(np.arange(1000) * timing.CHIP_S)
    spectrum = np.abs(np.fft.fft(out))
    assert np.argmax(spectrum) == round(10e6 * 1000 * timing.CHIP_S)


def test_lane_words():
    assert channel.lane_words([-1, 1, 0, 0, 0, 0, 0, 2], 6) == (0x3F | (1 << 6) | (2 << 42))


@pytest.mark.parametrize("tx_ppm,rx_ppm", [(0.0, 0.0), (40.0, -40.0), (-40.0, 40.0)])
def test_end_to_end(tx_ppm, rx_ppm):
    keys = crypto.kdf(bytes(range(16)), 1, 7)
    config = frame.FrameConfig(n_pre=16, n_sts=1, sts_key=keys.sts_key, upper96=keys.upper96, sts_counter=5,
                               payload=b"nopal uwb")
    f = frame.build_chips(config)
    link = ChannelConfig(paths=[Path(3.0e-9, 1.0), Path(9e-9, 0.5j)], amplitude=4.0, snr_db=0.0,
                         tx_ppm=tx_ppm, rx_ppm=rx_ppm, seed=11)
    i, q, sample_times, chip_times = channel.transmit(f.chips, link)
    result = rx.receive(i + 1j * q, config)
    rx_chip = timing.CHIP_S / (1 + rx_ppm * 1e-6)
    true = (chip_times[f.rmarker] + link.first_path_delay_s - sample_times[0]) / rx_chip
    assert abs(result["arrival_rx_chips"] - true) < 0.55
    assert result["ppm"] == pytest.approx(tx_ppm - rx_ppm, abs=0.5)
    assert result["payload"] == b"nopal uwb" and result["crc_ok"]
    assert not result["sts_fail"]


def test_wrong_sts_fails_check():
    keys = crypto.kdf(bytes(range(16)), 1, 7)
    config = frame.FrameConfig(n_pre=16, n_sts=1, sts_key=keys.sts_key, upper96=keys.upper96, payload=b"x")
    forged = frame.FrameConfig(n_pre=16, n_sts=1, sts_key=bytes(16), upper96=keys.upper96, payload=b"x")
    link = ChannelConfig(amplitude=4.0, snr_db=0.0, seed=4)
    i, q, _, _ = channel.transmit(frame.build_chips(forged).chips, link)
    assert rx.receive(i + 1j * q, config)["sts_fail"]
