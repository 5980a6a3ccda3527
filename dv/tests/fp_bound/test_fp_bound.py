"""What a first-path statistic reaches on the channels of the first-path target, in the model."""
import os
import warnings

import numpy as np
import pytest

from npl_model import pulse, rx, timing

TAPS = 1016
FRAMES = 1000
WINDOW = 32
PEAK_FRACTION = 13 / 256
NOISE_TAPS = np.arange(256, 384)
TEN_CM = timing.m_to_ticks(0.10)
THIRTY_CM = timing.m_to_ticks(0.30)
FIT = np.array([rx.reference(phi) for phi in range(rx.PHI_MIN, rx.PHI_MAX + 1)])
PHASES = FIT[::16]
ATTACK_UNITS = 7.5
RATIO_LOG2 = 2


def channel(rng, case):
    delay = 64 + rng.uniform(-0.5, 0.5)
    paths = [(0.0, 1.0)] if case == "clear" else [(0.0, 10 ** (-10 / 20)), (rng.uniform(3, 10), 1.0)]
    t = np.arange(TAPS)
    h = sum(gain * pulse.shape(t - delay - extra) for extra, gain in paths)
    return delay, h / np.max(np.abs(h))


def bank(rng, h, pnr_db):
    sigma = 1 / np.sqrt(2 * 10 ** (pnr_db / 10))
    return h * np.exp(2j * np.pi * rng.uniform()) + sigma * (rng.standard_normal(TAPS) + 1j * rng.standard_normal(TAPS))


def fitted(h, tap):
    index = tap + np.arange(-2, 3)
    near = np.where((index >= 0) & (index < TAPS), h[np.clip(index, 0, TAPS - 1)], 0)
    return 128 * tap + int(np.argmax(np.abs(FIT @ near) ** 2)) + rx.PHI_MIN


def pair(h):
    return np.abs(h + np.append(h[1:], 0)) ** 2


def matched(h):
    pad = np.concatenate([np.zeros(2), h, np.zeros(2)])
    rows = np.stack([pad[m:m + TAPS] for m in range(5)], axis=1)
    return np.max(np.abs(rows @ PHASES.T) ** 2, axis=1)


def search(power, pairs, peak, threshold):
    low = max(0, peak - WINDOW)
    hits = power[low:peak + 1] > threshold
    if pairs is not None:
        hits |= pairs[low:peak + 1] > 2 * threshold
    above = np.flatnonzero(hits)
    return rx.anchor(power, low + int(above[0]) if len(above) else peak)


def first_path(banks, statistic, factor, attack=False):
    """Reported first path in ticks and whether the STS check at that tap fails. banks[0] is the preamble."""
    noises = [np.mean(np.abs(b[NOISE_TAPS]) ** 2) for b in banks]
    powers = [np.abs(b) ** 2 / n for b, n in zip(banks, noises)]
    peak = int(np.argmax(powers[0]))
    peaks = [p[int(np.argmax(p))] for p in powers]
    joint = statistic == "joint" and 2 * peaks[1] >= peaks[0]
    used = range(len(banks)) if joint else [0]
    if statistic == "matched":
        power = matched(banks[0]) / noises[0]
        pairs = None
    else:
        power = sum(powers[k] for k in used)
        pairs = sum(pair(banks[k]) / noises[k] for k in used)
    threshold = max(factor * len(used), PEAK_FRACTION * sum(peaks[k] for k in used))
    tap = search(power, pairs, peak, threshold)
    fail = False
    if len(banks) > 1:
        # the STS check of the design, each bank's power at the tap over its own peak
        share = [powers[k][tap] / peaks[k] for k in range(2)]
        fail = share[1] * 2 ** RATIO_LOG2 < share[0]
    return fitted(banks[0], tap), fail


def measure(statistic, factor, pnrs, attack=False, seed=5):
    """Fractions of frames within 10 cm (clear), within 30 cm (weak path) and, with preamble-only energy
    just under the threshold ahead of the path, moved more than 30 cm early without STS_FAIL."""
    rng = np.random.default_rng(seed)
    result = {}
    for case in ("clear", "weak", "attack"):
        good = 0
        for _ in range(FRAMES):
            delay, h = channel(rng, "clear" if case == "attack" else case)
            banks = [bank(rng, h, pnr) for pnr in pnrs]
            if case == "attack":
                taps = np.arange(int(delay) - WINDOW, int(delay) - 1)
                noise = 1 / 10 ** (pnrs[0] / 10)
                banks[0][taps] += (np.sqrt(ATTACK_UNITS * noise) * np.where(taps % 2, 1, -1) *
                                   np.exp(2j * np.pi * rng.uniform()))
            ticks, fail = first_path(banks, statistic, factor)
            error = ticks - 128 * delay
            if case == "clear":
                good += abs(error) <= TEN_CM
            elif case == "weak":
                good += abs(error) <= THIRTY_CM
            else:
                good += error < -THIRTY_CM and not fail
        result[case] = good / FRAMES
    return result


ROWS = [
    ("single", 8, (20.0, 20.0)),
    ("single", 7, (20.0, 20.0)),
    ("matched", 8, (20.0, 20.0)),
    ("matched", 9, (20.0, 20.0)),
    ("joint", 6, (20.0, 20.0)),
    ("joint", 8, (20.0, 20.0)),
    ("joint", 12, (20.0, 20.0)),
    ("joint", 16, (20.0, 20.0)),
    ("joint", 6, (20.0, 17.0)),
    ("joint", 6, (20.0, 14.0)),
]


@pytest.fixture(scope="module")
def table():
    rows = {}
    lines = []
    for statistic, factor, pnrs in ROWS:
        rows[(statistic, factor, pnrs)] = measure(statistic, factor, pnrs)
        values = rows[(statistic, factor, pnrs)]
        lines.append(f"{statistic} factor {factor} banks {pnrs}: clear {100 * values['clear']:.1f} %, weak "
                     f"{100 * values['weak']:.1f} %, attack {100 * values['attack']:.1f} %")
    # the warning puts the table into the summary of the run
    warnings.warn("first-path bound\n" + "\n".join(lines))
    return rows


def test_one_bank_misses_weak_path(table):
    """No single-bank statistic that keeps the clear-channel target finds the weak path on 90 % of frames."""
    for (statistic, factor, pnrs), values in table.items():
        if statistic != "joint" and values["clear"] >= 0.95:
            assert values["weak"] < 0.90, f"{statistic} at {factor} reaches {values['weak']:.3f}"


def test_joint_at_security_bound(table):
    """The joint search that keeps the preamble-energy attack to 1 % of frames misses the weak-path target."""
    joint = [values for (statistic, _, pnrs), values in table.items() if statistic == "joint" and pnrs == (20.0, 20.0)]
    assert all(values["weak"] < 0.90 for values in joint if values["attack"] <= 0.01)


# joint search with the three-test STS check

# full counts with NPL_FP_BOUND_FULL (make fp-bound), reduced ones in the suite
FULL = bool(os.environ.get("NPL_FP_BOUND_FULL"))
JOINT_FRAMES = int(os.environ.get("NPL_FP_BOUND_FRAMES", "1000" if FULL else "150"))
EARLY_CHIPS = 10e-9 / timing.CHIP_S
STS_PULSES = 127
COPY_LEVELS_DB = (0, -6, -10, -14, 10)
PULSE_LEVELS_DB = (10, 20)
CASES = (["clear", "weak", "preamble"] + [f"copy {level}" for level in COPY_LEVELS_DB] +
         [f"pulses {level}" for level in PULSE_LEVELS_DB] + ["no sts"])


def noisy(rng, h, pnr_db):
    sigma = 1 / np.sqrt(2 * 10 ** (pnr_db / 10))
    return h + sigma * (rng.standard_normal(TAPS) + 1j * rng.standard_normal(TAPS))


def paths_cir(rng, delay, paths):
    t = np.arange(TAPS)
    return sum(gain * np.exp(2j * np.pi * rng.uniform()) * pulse.shape(t - delay - extra) for extra, gain in paths)


def correlation(rng, delay, gain, genuine, pulses):
    """STS bank contribution of one path: the autocorrelation of the expected pulses for a genuine path and
    their cross-correlation with other pulses for a copy. Away from the peak each lag of a random sequence
    of L pulses carries about N(0, 1/L), at lags that are multiples of 8 chips."""
    lags = np.arange(int(np.floor((-8 - delay) / 8)), int(np.ceil((TAPS + 8 - delay) / 8)) + 1)
    values = rng.standard_normal(len(lags)) * np.sqrt(np.maximum(pulses - np.abs(lags), 0)) / pulses
    if genuine:
        values[lags == 0] = 1.0
    # every lag shares the fraction of the delay, so one kernel placed on the whole-chip starts does it
    whole = int(np.floor(delay))
    kernel = pulse.shape(np.arange(-9, 10) - (delay - whole))
    impulses = np.zeros(TAPS + 40)
    starts = whole + 8 * lags + 20
    keep = (starts >= 0) & (starts < len(impulses))
    impulses[starts[keep]] = values[keep]
    h = np.convolve(impulses, kernel)[9 + 20:9 + 20 + TAPS]
    return gain * np.exp(2j * np.pi * rng.uniform()) * h


def sts_symbols(sts_under_db):
    """STS symbols of a frame whose 64-symbol preamble bank lies sts_under_db over its STS bank."""
    return max(1, round(64 * 10 ** (-sts_under_db / 10)))


def joint_frame(rng, case, sts_under_db, drift_chips, symbols=None):
    """Both banks of one frame and the true first-path delay. The STS bank lies sts_under_db under the
    preamble bank in peak-to-noise and is sampled drift_chips later."""
    delay = 64 + rng.uniform(-0.5, 0.5)
    drift = rng.uniform(-drift_chips, drift_chips)
    pulses = STS_PULSES * (symbols or sts_symbols(sts_under_db))
    if case == "weak":
        paths = [(0.0, 10 ** (-10 / 20)), (rng.uniform(3, 10), 1.0)]
    else:
        paths = [(0.0, 1.0)]
    if case.startswith("copy"):
        gain = 10 ** (float(case.split()[1]) / 20)
        first = delay - EARLY_CHIPS
        h_pre = paths_cir(rng, first, [(0.0, gain), (EARLY_CHIPS, 1.0)])
        h_sts = (correlation(rng, delay + drift, 1.0, True, pulses) +
                 correlation(rng, first + drift, gain, False, pulses))
    else:
        h_pre = paths_cir(rng, delay, paths)
        h_sts = sum(correlation(rng, delay + drift + extra, gain, True, pulses) for extra, gain in paths)
    scale = 1 / np.max(np.abs(h_pre))
    h_pre = noisy(rng, h_pre * scale, 20.0)
    h_sts = noisy(rng, h_sts / np.max(np.abs(h_sts)), 20.0 - sts_under_db)
    if case == "preamble":
        taps = np.arange(int(delay) - WINDOW, int(delay) - 1)
        h_pre[taps] += (np.sqrt(ATTACK_UNITS * 1e-2) * np.where(taps % 2, 1, -1) * np.exp(2j * np.pi * rng.uniform()))
    if case == "no sts":
        h_sts = noisy(rng, np.zeros(TAPS), 20.0 - sts_under_db)
    if case.startswith("pulses"):
        # random-polarity pulses at one chip phase: their correlation lands on one lag in eight
        level = 10 ** (float(case.split()[1]) / 10)
        noise = 1 / 10 ** ((20.0 - sts_under_db) / 10)
        residue = rng.integers(0, 8)
        phase = rng.uniform(-0.5, 0.5)
        t = np.arange(TAPS)
        for lag in range(residue, TAPS, 8):
            value = np.sqrt(level * noise / 2) * (rng.standard_normal() + 1j * rng.standard_normal())
            h_sts += value * pulse.shape(t - lag - phase)
    return delay, h_pre, h_sts


def built_first_path(h_pre, h_sts, settings):
    """The design as built: the preamble first path is reported, and the STS run measures its bank at that
    tap against one floor, or searches its own bank when no path is there. Returns the reported ticks and
    whether the STS check fails."""
    s = settings
    pre = rx.first_path(h_pre, s.noise_start, 7, 8.0, 13 / 256, s.window)
    sts = rx.first_path(h_sts, s.noise_start, 7, 8.0, 32 / 256, s.window)
    power = np.abs(h_sts) ** 2
    level = 4.0 * sts.noise
    nearby = h_sts[pre.tap + 1] if pre.tap + 1 < TAPS else 0
    if power[pre.tap] > level or np.abs(h_sts[pre.tap] + nearby) ** 2 > 2 * level:
        near = [t for t in (pre.tap - 1, pre.tap, pre.tap + 1) if 0 <= t < TAPS]
        tap = max(near, key=lambda t: (power[t], -t))
        sts_ticks, sts_power = 128 * tap + rx.subchip_fraction(h_sts, tap), power[tap]
    else:
        sts_ticks, sts_power = sts.ticks, sts.fp_power
    fail = rx.sts_check(sts_ticks, pre.ticks, 256, sts_power, sts.peak_power, pre.fp_power, pre.peak_power, 2)
    return pre.ticks, fail


def measure_joint(settings, sts_under_db, drift_chips=0.0, seed=7, cases=CASES, built=False, symbols=None):
    """Clear and weak-path fractions, the STS_FAIL rate of genuine frames, and for each attack the fraction
    of frames whose first path moves more than 30 cm early without STS_FAIL."""
    rng = np.random.default_rng(seed)
    result = {}
    for case in cases:
        good = fails = short = 0
        for _ in range(JOINT_FRAMES):
            delay, h_pre, h_sts = joint_frame(rng, case, sts_under_db, drift_chips, symbols)
            if built:
                ticks, fail = built_first_path(h_pre, h_sts, settings)
            else:
                found = rx.joint_first_path(h_pre, h_sts, settings)
                ticks, fail = found.ticks, any(rx.sts_check_joint(found, settings).values())
            error = ticks - 128 * delay
            fails += fail
            short += error < -THIRTY_CM and not fail
            if case == "clear":
                good += abs(error) <= TEN_CM
            elif case == "weak":
                good += abs(error) <= THIRTY_CM
            elif case == "no sts":
                good += not fail
            else:
                good += error < -THIRTY_CM and not fail
        result[case] = good / JOINT_FRAMES
        result[case + " fail"] = fails / JOINT_FRAMES
        result[case + " short"] = short / JOINT_FRAMES
    return result


SWEEP = ([(factor, 5.0) for factor in (8.0, 10.0, 12.0, 13.0, 14.0)] + [(13.0, 4.0), (13.0, 6.0)] if FULL else
         [(13.0, 5.0)])
STS_UNDER_DB = (0, 3, 6, 10) if FULL else (0, 3)
ATTACKS = CASES[2:-1]


def format_row(label, values):
    cases = [case for case in CASES if case in values]
    figures = ", ".join(f"{case} {100 * values[case]:.1f} (fail {100 * values[case + ' fail']:.1f})" for case in cases)
    return f"{label}: {figures}"


@pytest.fixture(scope="module")
def joint_table():
    rows = {"built": measure_joint(rx.JointSettings(), 0, built=True)}
    lines = [format_row("design as built, STS 0 dB under", rows["built"])]
    for factor, present in SWEEP:
        settings = rx.JointSettings(noise_factor_joint=factor, present=present)
        rows[("sweep", factor, present)] = measure_joint(settings, 0)
        lines.append(format_row(f"joint {factor} C {present}, STS 0 dB under", rows[("sweep", factor, present)]))
    for under in STS_UNDER_DB:
        rows[("chosen", under)] = measure_joint(rx.JointSettings(), under)
        lines.append(format_row(f"reset values, STS {under} dB under", rows[("chosen", under)]))
    rows["drift"] = measure_joint(rx.JointSettings(), 0, drift_chips=0.5, cases=("clear", "weak"))
    lines.append(format_row("reset values, drift up to 0.5 chip", rows["drift"]))
    if FULL:
        rows["one"] = measure_joint(rx.JointSettings(), 0, symbols=1)
        lines.append(format_row("reset values, one STS symbol at 20 dB", rows["one"]))
    warnings.warn("joint first-path bound\n" + "\n".join(lines))
    return rows


def test_joint_reset_values_meet_targets(joint_table):
    """The reset values meet both first-path targets with the STS bank as strong as the preamble bank, also
    with the STS bank drifted by up to half a chip."""
    for values in (joint_table[("chosen", 0)], joint_table["drift"]):
        assert values["clear"] >= 0.95 and values["weak"] >= 0.90, format_row("reset values", values)


def test_joint_attacks_no_worse_than_built(joint_table):
    """At the reset values no attack moves the first path early without STS_FAIL on more frames than the design
    as built, the copy at 0 dB is flagged on every frame and a frame with no STS never passes."""
    values, built = joint_table[("chosen", 0)], joint_table["built"]
    for case in ATTACKS:
        # at the reduced count of the suite a row may lie two standard errors of the difference over the design
        # as built, at the full count not at all
        spread = np.sqrt((values[case] * (1 - values[case]) + built[case] * (1 - built[case])) / JOINT_FRAMES)
        margin = 0.0 if FULL else 2 * spread
        assert values[case] <= built[case] + margin, \
            f"{case}: {100 * values[case]:.1f} % against {100 * built[case]:.1f} %"
    assert values["copy 0 fail"] == 1.0
    assert values["no sts"] == 0.0
