"""What a first-path statistic reaches on the channels of the first-path target, in the model."""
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
