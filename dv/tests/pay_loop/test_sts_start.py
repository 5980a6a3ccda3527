import os

import numpy as np
from scipy.stats import binom

from npl_model import rx

# frames a lock phase and NPRE; the suite runs the reduced count, the manual's table 300
TRIALS = int(os.environ.get("NPL_PAY_LOOP_STS_TRIALS", "30"))


def test_sts_start_bound(capsys):
    rows = rx.sts_start_bound(trials=TRIALS)
    with capsys.disabled():
        print()
        print(f"start phase error at the first data symbol, NPRE 32 to 64, 0 and 40 ppm, {TRIALS} frames a lock phase")
        print("K    P    SNR  CIR_TAPS  STS from  | short 99% max | STS 99% max | without 99% max (degrees)")
        for code, period, snr_db, taps, first, *figures in rows:
            print(f"{code:3d} {period:4d} {snr_db:+5.0f} {taps:6d} {first:6d}      | "
                  + " | ".join(f"{figures[i]:6.1f} {figures[i + 1]:6.1f}" for i in (0, 2, 4)))
    for code, period, snr_db, taps, first, short_q, short_max, sts_q, sts_max, without_q, without_max in rows:
        if snr_db > 0:
            assert sts_max < 45.0, f"P = {period}, {taps} taps: {sts_max:.1f} degrees from the STS"
            assert short_max < 85.0, f"P = {period}, {taps} taps: {short_max:.1f} degrees without enough STS"
        elif code == 127:
            assert sts_q < 85.0, f"P = {period}, {taps} taps: {sts_q:.1f} degrees at -10 dB"
        if code == 31 and period == 124 and snr_db > 0:
            assert without_max > 90.0, "the case of a long STS at P = 124 no longer needs the STS start"


def test_wrong_sts_rarely_taken():
    """Sums of random phase pass the start test at the rate the binomial law gives for each count of
    symbols, and never under 8 symbols."""
    gen = np.random.default_rng(21)
    trials = 20000
    for symbols in (7, 8, 9, 12, 16, 24):
        taken = 0
        for _ in range(trials):
            start = rx.StsStart()
            for angle in gen.integers(0, 1 << rx.STS_ANGLE_BITS, symbols):
                start.step(int(angle))
            taken += start.taken
        window = min(symbols, rx.STS_HISTORY)
        expected = binom.cdf(window // rx.STS_MISS_RATIO, window, 0.75) if symbols >= rx.STS_MIN_SYMBOLS else 0.0
        assert taken <= 5 + 3 * expected * trials, f"{symbols} symbols: {taken} of {trials} taken"
        if symbols < rx.STS_MIN_SYMBOLS:
            assert taken == 0


def test_vector_form_matches_filter():
    """The bound's vector form of the filter gives the bit-true filter's start on the same angles."""
    gen = np.random.default_rng(22)
    slope = gen.normal(0, 0.01, 50)
    phase = gen.uniform(-1, 1, 50)
    state = gen.bit_generator.state
    with_sts, _ = rx.sts_start_errors(gen, slope, phase, 1016, 124, 12.0, max_sts=40)
    gen.bit_generator.state = state
    amplitude = np.sqrt(127 * 0.9 * 10 ** 1.2)
    starts = [rx.StsStart() for _ in range(50)]
    first = rx.sts_first_symbol(1016)
    for n_sts in range(1, 41):
        last = n_sts - 2
        if last >= first:
            noise = (gen.standard_normal(50) + 1j * gen.standard_normal(50)) / np.sqrt(2)
            z = amplitude * np.exp(1j * (phase + slope * 1016 / 124 * (last + 0.5))) + noise
            for start, value in zip(starts, z):
                start.step(int(np.floor(np.angle(value) / (2 * np.pi) * (1 << 16) + 0.5)) & 0xFFFF)
    data = phase + slope * 1016 / 124 * (40 + 1 + 64 / 1016)
    expected = np.angle(np.exp(1j * (data - np.array([s.start() for s in starts]) / (1 << 24) * 2 * np.pi)))
    assert np.allclose(with_sts[:, 39], expected)
