import numpy as np
import pytest

from npl_model import pulse, rx, timing


def taps_with_paths(paths, length=256, noise=0.0, seed=0):
    rng = np.random.default_rng(seed)
    t = np.arange(length)
    h = np.zeros(length, dtype=complex)
    for delay, gain in paths:
        h += gain * pulse.shape(t - delay)
    h += noise * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return h


def test_first_path_rule_picks_earliest_tap_of_window():
    power = np.zeros(64)
    power[[10, 20, 30]] = [5.0, 2.0, 9.0]
    h = np.sqrt(power).astype(complex)
    result = rx.first_path(h, 40, 3, 4.0, 0.1, 15)
    assert result.peak_tap == 30 and result.tap == 20
    result = rx.first_path(h, 40, 3, 4.0, 0.1, 25)
    assert result.tap == 10
    result = rx.first_path(h, 40, 3, 4.0, 0.6, 25)
    assert result.tap == 30


def test_first_path_threshold_and_ties():
    h = np.zeros(32, dtype=complex)
    h[[5, 9]] = 3.0
    h[0:4] = 1.0
    result = rx.first_path(h, 0, 2, 2.0, 0.01, 40)
    assert result.peak_tap == 5
    assert result.noise == pytest.approx(1.0)
    assert result.threshold == pytest.approx(2.0)
    assert result.tap == 5


def test_window_clipped_at_tap_zero():
    h = np.zeros(32, dtype=complex)
    h[[0, 3]] = [2.0, 4.0]
    assert rx.first_path(h, 10, 2, 1.0, 0.1, 20).tap == 0


def test_pair_finds_path_between_taps():
    # a path halfway between taps 20 and 21 leaves 0.435 of its power on each
    h = taps_with_paths([(20.5, 1.0), (30.0, 3.0)], length=64)
    result = rx.first_path(h, 48, 3, 1.0, 0.06, 20)
    assert np.abs(h[20]) ** 2 < result.threshold and np.abs(h[21]) ** 2 < result.threshold
    assert result.edge == 20 and result.tap in (20, 21)
    assert abs(result.ticks - 128 * 20.5) <= 1


def test_pair_past_bank_end_is_the_tap_alone():
    h = np.zeros(16, dtype=complex)
    h[15] = 2.0
    assert rx.leading_edge(h, 10, 15, 3.0) == 15
    assert rx.leading_edge(h, 10, 15, 4.0) == 15
    h[14] = 1.5
    assert rx.leading_edge(h, 10, 15, 3.0) == 14


def test_edge_on_a_sidelobe_moves_to_the_pulse():
    # the sidelobe 1.5 chips ahead of the pulse carries 0.039 of its power
    h = taps_with_paths([(40.5, 1.0)], length=128)
    result = rx.first_path(h, 80, 4, 1.0, 0.03, 16)
    assert result.edge == 39 and result.tap in (40, 41)
    assert abs(result.ticks - 128 * 40.5) <= 1


def test_first_path_is_the_strongest_of_three():
    power = np.array([0, 0, 0, 2, 5, 5, 9, 1, 0, 0], dtype=float)
    assert rx.anchor(power, 3) == 4
    assert rx.anchor(power, 4) == 6
    assert rx.anchor(power, 7) == 7
    assert rx.anchor(power, 8) == 8
    assert rx.anchor(np.array([0, 3, 4.0]), 1) == 2
    assert rx.anchor(np.array([0, 3, 4.0]), 2) == 2


def test_reference_table_unit_energy():
    table = rx.reference_table()
    assert table.shape == (5, 128)
    full = (1 << (rx.REFERENCE_BITS - 1)) - 1
    assert np.max(np.abs(table)) == full and table[2][64] == full
    energy = np.sum(table.astype(float) ** 2, axis=0)
    assert np.all(np.abs(energy / energy[64] - 1) < 0.01)


@pytest.mark.parametrize("delay", [40.0, 40.25, 40.5, 39.7, 40.45])
def test_subchip_fraction_on_clean_pulse(delay):
    h = taps_with_paths([(delay, 1.0)]) * np.exp(0.4j)
    tap = int(np.floor(delay + 0.5))
    phi = rx.subchip_fraction(h, tap)
    assert abs(tap + phi / 128 - delay) <= 0.5 / 128


def test_hierarchical_search_within_two_units():
    rng = np.random.default_rng(1)
    for _ in range(40):
        delay = 60 + rng.uniform(-0.5, 0.5)
        h = taps_with_paths([(delay, 1.0), (delay + rng.uniform(2, 6), 0.5j)], noise=0.01, seed=int(rng.integers(99)))
        tap = 60
        assert abs(rx.subchip_hierarchical(h, tap) - rx.subchip_fraction(h, tap)) <= 2


def test_sts_check():
    assert not rx.sts_check(1000, 1000, 100, 10.0, 20.0, 10.0, 20.0, 3)
    assert rx.sts_check(1200, 1000, 100, 10.0, 20.0, 10.0, 20.0, 3)
    assert not rx.sts_check(1100, 1000, 100, 10.0, 20.0, 10.0, 20.0, 3)
    assert rx.sts_check(1000, 1000, 100, 1.0, 20.0, 10.0, 20.0, 3)
    assert not rx.sts_check(1000, 1000, 100, 1.25, 20.0, 10.0, 20.0, 3)


def test_differential_search_and_confirmation():
    rng = np.random.default_rng(3)
    period, count = 508, 16
    symbols = 0.5 * (rng.standard_normal((count, period)) + 1j * rng.standard_normal((count, period)))
    turn = 0.2
    symbols[:, 100] += 4.0 * np.exp(2j * np.pi * turn * np.arange(count))
    symbols[:, 101] += 2.0 * np.exp(2j * np.pi * turn * np.arange(count))
    _, candidates = rx.differential_search(symbols, 2, 2)
    assert candidates[-1][0] in (99, 100)
    best, _, _, statistic = rx.coherent_confirm(symbols, 100, 2)
    assert best == round(turn * 32)
    assert statistic > 10
    assert rx.bin_frequency(best, 1.0) == pytest.approx(best / 32)
    assert rx.bin_frequency(31, 1.0) == pytest.approx(-1 / 32)


def test_phase_fit_and_frequency():
    slope = 0.3
    phases = np.angle(np.exp(1j * (0.7 + slope * np.arange(48))))
    intercept, fitted = rx.phase_fit(phases)
    assert fitted == pytest.approx(slope) and intercept == pytest.approx(0.7)
    symbol_s = 1e-6
    f = 0.45 / symbol_s
    z = np.exp(2j * np.pi * f * symbol_s * np.arange(20))
    assert rx.fine_frequency(z, 4, symbol_s, coarse_hz=0.4e6) == pytest.approx(f)
    assert rx.frequency_to_ppm(timing.CARRIER_HZ * 40e-6) == pytest.approx(40.0)


def fine_errors_ppm(snr_early, snr_late, frames, rng):
    """Errors of the tracker's fine estimate at the reset settings, the mean of the angles of four pairs
    z_k conj(z_(k-4)), with the four earlier z_k at one SNR and the four later ones at another."""
    snr = np.array([snr_early] * 4 + [snr_late] * 4)
    noise = (rng.standard_normal((frames, 8)) + 1j * rng.standard_normal((frames, 8))) / np.sqrt(2)
    z = np.sqrt(snr) + noise
    slope = np.mean(np.angle(z[:, 4:] * np.conj(z[:, :4])), axis=1) / 4
    symbol_s = 508 * timing.CHIP_S
    return rx.frequency_to_ppm(slope / (2 * np.pi * symbol_s))


def test_fine_estimate_spread_at_minus_10_db():
    """At -10 dB per pulse a z_k of 127 pulses has 11 dB of SNR. With every z_k there the fine estimate
    stays within 3 ppm nearly always, but when the four earlier z_k come before the timing correction
    with the pulse a sample off (7 dB down), over 1 % of frames start the accumulation more than 4 ppm
    off, where the SFD reference lags the drift by a quarter turn or more."""
    rng = np.random.default_rng(5)
    snr = 127 * 10 ** (-10 / 10)
    centred = fine_errors_ppm(snr, snr, 100000, rng)
    early_off = fine_errors_ppm(snr * 10 ** (-7 / 10), snr, 100000, rng)
    assert np.sqrt(np.mean(centred**2)) < 0.9 and np.mean(np.abs(centred) > 3) < 1e-3
    assert np.mean(np.abs(early_off) > 4) > 0.01


def test_timestamps_and_ds_twr():
    assert timing.tx_timestamp(0x12345_67F, 10) == 0x12345_600 + 10
    assert timing.rx_timestamp(1000.4, 4) == 996
    assert timing.ts_diff(5, (1 << 40) - 5) == 10
    tof = 3123.0
    clock_b = 1 + 20e-6
    ra, da = 500000.0 + 2 * tof, 300000.0
    rb_true, db_true = 300000.0 + 2 * tof, 500000.0
    rb, db = rb_true * clock_b, db_true * clock_b
    ra, da = ra - 0, da
    assert timing.ds_twr(ra, rb, da, db) == pytest.approx(tof, abs=0.5)
    assert timing.ds_twr_int(10, 10, 3, 3) == 91 // 26
    assert timing.ticks_to_m(timing.m_to_ticks(1.5)) == pytest.approx(1.5)
    assert timing.TICK_S == pytest.approx(15.65e-12, rel=1e-3)


def test_clock_period():
    assert timing.ppm_to_period_fs(0) == pytest.approx(16025641.03, rel=1e-9)
    assert timing.ppm_to_period_fs(40) < timing.ppm_to_period_fs(0)
