"""Outcomes of the STS check on genuine and attacked frames, and the false-alarm bound of the presence test, in
the model."""
import os
import warnings
from multiprocessing import Pool

import numpy as np
import pytest

from npl_model import attack, rx, timing

FULL = bool(os.environ.get("NPL_FP_BOUND_FULL"))
FRAMES = 1000 if FULL else 40
NOISE_FRAMES = 40000 if FULL else 4000
TAPS = 1016
THIRTY_CM = timing.m_to_ticks(0.30)
SHORT_STS = 1
LONG_STS = 64
COMB_DB = 8.0
ROWS = (
    ("genuine, one path", "clear", None),
    ("genuine, first path 10 dB under the strongest", "weak", None),
    ("copy 10 ns early, wrong STS, 0 dB", "copy", 0.0),
    ("copy 10 ns early, wrong STS, -6 dB", "copy", -6.0),
    ("copy 10 ns early, wrong STS, -10 dB", "copy", -10.0),
    ("copy 10 ns early, wrong STS, +10 dB", "copy", 10.0),
    ("copy 10 ns early, wrong STS, +20 dB", "copy", 20.0),
    ("STS pulses at one chip phase, 10 dB a pulse", "pulses", 10.0),
    ("STS pulses at one chip phase, 20 dB a pulse", "pulses", 20.0),
    (f"preamble-only comb, {COMB_DB:.0f} dB over the floor on 31 taps ahead", "comb", COMB_DB),
)
PRESENCE_FACTORS = (8.0, 10.0, 11.0, 12.0, 13.0, 15.0)
JOBS = 3
WINDOWS = (32, 64)


def outcomes(row):
    """Counts of each outcome, of frames whose timestamp lies more than 30 cm early, and of those that pass."""
    kind, level, symbols, seed = row
    rng = np.random.default_rng(seed)
    counts = {"pass": 0, "fail": 0, "unverified": 0, "early": 0, "early pass": 0, "fallback": 0}
    for _ in range(FRAMES):
        case = attack.bank_case(rng, kind, level, taps=TAPS, sts_symbols=symbols)
        found = rx.joint_first_path(case.pre[0] + 1j * case.pre[1], case.sts[0] + 1j * case.sts[1])
        outcome = rx.sts_outcome(found)
        early = found.ticks - case.first_path_ticks < -THIRTY_CM
        counts[outcome] += 1
        counts["early"] += early
        counts["early pass"] += early and outcome == "pass"
        counts["fallback"] += not found.joint
    return counts


@pytest.fixture(scope="module")
def rates():
    table = {}
    rows = [(name, kind, level, symbols, 5200 + 100 * symbols + index) for symbols in (SHORT_STS, LONG_STS)
            for index, (name, kind, level) in enumerate(ROWS)]
    with Pool(JOBS) as pool:
        results = pool.map(outcomes, [row[1:] for row in rows])
    lines = [f"{'frame':62s} {'STS':>4s} {'pass':>7s} {'fail':>7s} {'unver':>7s} {'early':>7s} {'early pass':>10s} "
             f"{'fallback':>8s}"]
    for (name, kind, level, symbols, _), counts in zip(rows, results):
        table[(name, symbols)] = counts
        lines.append(f"{name:62s} {symbols:4d} " + " ".join(
            f"{100 * counts[key] / FRAMES:6.1f}%" for key in ("pass", "fail", "unverified", "early")) +
            f" {100 * counts['early pass'] / FRAMES:9.1f}% {100 * counts['fallback'] / FRAMES:7.1f}%")
    warnings.warn(f"STS check outcomes in the model, {FRAMES} frames a row\n" + "\n".join(lines))
    return table


def test_no_early_pass(rates):
    """No attacked frame passes the check with its timestamp more than 30 cm early. A genuine frame whose first
    path noise moves early is an accuracy miss of the first-path figures, not an attack."""
    seen = [f"{name}, {symbols} STS symbols: {counts['early pass']} of {FRAMES}"
            for (name, symbols), counts in rates.items() if counts["early pass"] and not name.startswith("genuine")]
    assert not seen, "; ".join(seen)


def test_copies_flagged(rates):
    """A copy 10 ns early with a wrong STS at 0 and +10 dB never passes."""
    for symbols in (SHORT_STS, LONG_STS):
        for level in ("0", "+10"):
            counts = rates[(f"copy 10 ns early, wrong STS, {level} dB", symbols)]
            assert counts["pass"] == 0, f"{level} dB copy, {symbols} STS symbols: {counts['pass']} passed"


def test_long_sts_clear_frames_pass(rates):
    """With a 64-symbol STS, genuine clear frames pass on at least 95 % of frames at the full count and 90 % at the
    suite's 40 frames."""
    counts = rates[("genuine, one path", LONG_STS)]
    assert counts["pass"] >= (0.95 if FULL else 0.90) * FRAMES, f"{counts['pass']} of {FRAMES} passed"


def presence_maximum(rng, frames, window):
    """Largest presence statistic, max(q_s, pair / 2), over the taps that the presence test can reach when
    the backward search may report any tap of a window of W taps, on an STS bank of noise alone."""
    low, high = 600 - window - 2, 600 + 4
    result = []
    for _ in range(frames // 1000):
        h = rng.standard_normal((1000, TAPS)) + 1j * rng.standard_normal((1000, TAPS))
        power = np.abs(h) ** 2
        pair = np.abs(h + np.concatenate([h[:, 1:], np.zeros((1000, 1))], axis=1)) ** 2
        noise = (256 + np.arange(256)) % TAPS
        floors = np.stack([power[:, noise[noise % 8 == r]].mean(axis=1) for r in range(8)], axis=1)
        floors = np.maximum(np.maximum(np.roll(floors, 1, axis=1), floors), np.roll(floors, -1, axis=1))
        floor = floors[:, np.arange(TAPS) % 8]
        statistic = np.maximum(power / floor, pair / floor / 2)[:, low:high + 1]
        result.append(statistic.max(axis=1))
    return np.concatenate(result)


def test_presence_false_alarm():
    """At the reset PRESENT and WIN (32) a noise-only STS bank passes presence at some reachable tap on under one
    frame in 1,000."""
    rng = np.random.default_rng(61)
    lines = []
    rate = {}
    for window in WINDOWS:
        maximum = presence_maximum(rng, NOISE_FRAMES, window)
        for factor in PRESENCE_FACTORS:
            rate[(window, factor)] = float(np.mean(maximum >= factor))
            lines.append(f"W {window}, C {factor:.0f}: {100 * rate[(window, factor)]:.3f} %")
    warnings.warn(f"presence false alarm over every reachable tap, {NOISE_FRAMES} frames\n" + "\n".join(lines))
    settings = rx.JointSettings()
    assert settings.window == 32 and settings.present in PRESENCE_FACTORS
    limit = 1e-3 if FULL else 3e-3
    assert rate[(32, settings.present)] < limit, f"{100 * rate[(32, settings.present)]:.3f} % at the reset C"
