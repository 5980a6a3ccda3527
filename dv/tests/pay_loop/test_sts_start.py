import os

import numpy as np
from scipy.stats import binom

from npl_model import rx

# frames a lock phase and NPRE; the suite runs the reduced count, the manual's table 300
TRIALS = int(os.environ.get("NPL_PAY_LOOP_STS_TRIALS", "30"))


def test_sts_start_bound(capsys):
    """Start phase error of the data from the STS, with the tracker's residual from the model of the
    accumulation. At +12 dB every start lies within 45 degrees where the STS start is taken and within
    85 without it, and at -10 dB with the length-127 code the 99th percentile lies within 85."""
    rows = rx.sts_start_bound(trials=TRIALS)
    with capsys.disabled():
        print()
        print(f"start phase error at the first data symbol (degrees), NPRE 32 to 64, 0 and 80 ppm, "
              f"{TRIALS} frames a lock phase")
        print("  K     P  SNR  taps  from | short 99%   max | STS 99%   max | without 99%   max | refused   past"
              "  residual ppm")
        for row in rows:
            code, period, snr_db, taps = row["format"]
            print(f"{code:3d} {period:5d} {snr_db:+4.0f} {taps:5d} {row['first']:5d} | "
                  + " | ".join(f"{row[name][0]:9.1f} {row[name][1]:5.1f}" for name in ("short", "sts", "without"))
                  + f" | {row['refused']:7.4f} {row['past']:6.4f} {row['residual_ppm']:8.2f}")
    for row in rows:
        code, period, snr_db, taps = row["format"]
        if snr_db > 0:
            assert row["sts"][1] < 45.0, f"P = {period}, {taps} taps: {row['sts'][1]:.1f} degrees from the STS"
            assert row["short"][1] < 85.0, f"P = {period}, {taps} taps: {row['short'][1]:.1f} degrees before it"
            assert row["refused"] == 0.0
        elif code == 127:
            assert row["sts"][0] < 85.0, f"P = {period}, {taps} taps: {row['sts'][0]:.1f} degrees at -10 dB"
        if (code, period, snr_db) == (31, 124, 12.0):
            assert row["without"][1] > 90.0, "a long STS at P = 124 no longer needs the STS start"


def test_wrong_sts_rarely_taken():
    """Sums of random phase pass the start test at no more than the rate that the binomial law gives
    for each count of symbols (an angle agrees with probability 1/4), and never under 8 symbols."""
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
        share, whole = rx.STS_MISS_SHARE
        allowed = share * window // whole
        expected = (1 - binom.cdf(window - allowed - 1, window, 0.25)) if symbols >= rx.STS_MIN_SYMBOLS else 0.0
        assert taken <= 5 + 3 * expected * trials, f"{symbols} symbols: {taken} of {trials} taken"
        if symbols < rx.STS_MIN_SYMBOLS:
            assert taken == 0


def test_vector_form_matches_filter():
    """The bound's vector form of the filter gives the bit-true filter's start on the same angles."""
    gen = np.random.default_rng(22)
    slope = gen.normal(0, 0.01, 50)
    phase = gen.uniform(-1, 1, 50)
    state = gen.bit_generator.state
    with_sts, _, _ = rx.sts_start_errors(gen, slope, phase, 1016, 124, 12.0, max_sts=40)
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
