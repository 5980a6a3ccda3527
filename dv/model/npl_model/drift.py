"""Drift accumulator of the realigner over the preamble accumulation, the preamble CIR that its slips
leave, and the timestamp error of the first path fitted to that CIR.

The accumulator d is in samples. After the timing corrections of the lock phase the pulse lies
offset = target - d from the centre of the two-tap peak window, and d moves by the drift rate every
symbol. A slip moves d, and with it the pulse on the grid, by one sample.
"""
from dataclasses import dataclass

import numpy as np

from . import pulse, rx, timing

TAPS = 512
ORIGIN = 64
FLOOR = 1e-4
# taps either side of the origin that the pulse reaches, past its span of 8 chips and the sweep
SPAN = 12


@dataclass(frozen=True)
class Rule:
    """Interval [low, high) of d from the lock on, the correction target, and whether d is placed at
    the lock so that the first slip comes only after d has moved half a sample."""
    name: str
    low: float
    high: float
    target: float
    placed: bool = False
    term: bool = False


PRESENT = Rule("interval [-1/2, 1/2)", -0.5, 0.5, -0.25)
HYSTERESIS = Rule("hysteresis [-3/4, 3/4), target on the centre", -0.75, 0.75, 0.0)
PLACED = Rule("interval [-1, 1/2), placed at the lock", -1.0, 0.5, -0.25, placed=True)
TERM = Rule("interval [-1/2, 1/2), slip term from a table", -0.5, 0.5, -0.25, term=True)
RULES = (PRESENT, HYSTERESIS, PLACED, TERM)
TABLE_STEPS = 32
# symbols from the last accumulated one to the STS bank, and the preamble symbols before the accumulation
STS_LAG = 12
LOCK_SYMBOLS = 24
SWEEP_LONG = 1.25


def place(d, rate, rule, preamble):
    """d at the start of the accumulation. Every rule starts from d in [-1/2, 1/2), where the
    corrections leave it. A preamble of the given symbols that sweeps SWEEP_LONG samples or more keeps
    the lock phase's interval under the placed rule (track)."""
    if rule.placed and rate >= 0 and d >= 0 and abs(rate) * preamble < SWEEP_LONG:
        return d - 1.0
    return d


def track(d0, rate, count, rule, preamble=None):
    """d at each accumulated symbol, and the net slips before it (a slip that lowers d counts +1). The
    preamble is LOCK_SYMBOLS longer than the accumulation unless given."""
    values = np.empty(count)
    slips = np.zeros(count, dtype=int)
    preamble = count + LOCK_SYMBOLS if preamble is None else preamble
    if rule.placed and abs(rate) * preamble >= SWEEP_LONG:
        rule = PRESENT
    d = place(d0, rate, rule, preamble)
    total = 0
    for n in range(count):
        values[n] = d
        slips[n] = total
        d += rate
        if d >= rule.high:
            d -= 1.0
            total += 1
        elif d < rule.low:
            d += 1.0
            total -= 1
    return values, slips


def offsets(values, rule):
    """Pulse positions from the centre of the peak window, in samples (late positive)."""
    return rule.target - np.asarray(values)


_FLOOR = FLOOR * np.exp(2j * np.pi * np.random.default_rng(1).uniform(size=TAPS))


def cir(positions, turn=0.0):
    """Preamble CIR of one path, the mean of the symbols at their grid positions, with the peak window
    between taps ORIGIN and ORIGIN + 1. The symbols turn evenly by turn radians over the accumulation,
    the frequency error that the lock leaves. A floor far under the path stands for the noise that the
    thresholds are measured against."""
    positions = np.asarray(positions)
    phases = np.exp(1j * turn * (np.arange(len(positions)) / max(len(positions) - 1, 1) - 0.5))
    m = np.arange(-SPAN, SPAN + 1)[:, None]
    h = _FLOOR.copy()
    h[ORIGIN - SPAN:ORIGIN + SPAN + 1] += np.mean(pulse.shape(m - 0.5 - positions[None, :]) * phases[None, :], axis=1)
    return h


def fitted(h_pre, h_sts=None):
    """First path of the preamble run, or with an STS bank that of the joint search (its tap, and the
    fraction fitted on the preamble bank there), in samples from the window centre."""
    if h_sts is None:
        found = rx.first_path(h_pre, 256, 8, 8.0, 13 / 256, 32)
    else:
        found = rx.joint_first_path(h_pre, h_sts)
        # a joint tap next to the preamble's with its fraction clipped toward it takes the preamble's path
        beside = found.tap - found.pre.tap
        if found.joint and (beside, found.fraction) in ((1, rx.PHI_MIN), (-1, rx.PHI_MAX)):
            found = found.pre
    return found.tap + found.fraction / timing.TICKS_PER_CHIP - ORIGIN - 0.5


def timestamp_error(positions, sts_position=None, turn=0.0):
    """Error of the timestamp in ticks. The mean slip count of the timestamp is exact when the fitted
    first path lies at the mean of the grid positions, so the error is the fit less that mean. The STS
    bank holds the pulse at sts_position, or is left out."""
    positions = np.asarray(positions)
    h_sts = None if sts_position is None else cir([sts_position])
    return timing.TICKS_PER_CHIP * (fitted(cir(positions, turn), h_sts) - np.mean(positions))


def window_loss_db(offset):
    """Loss of the coherent two-tap window against a pulse on its centre."""
    taps = np.array([-0.5, 0.5])
    centre = np.sum(pulse.shape(taps))
    return 20 * np.log10(centre / abs(np.sum(pulse.shape(taps - offset))))


_TABLE = {}


def term_table(rising, steps=TABLE_STEPS):
    """Error of one slip at 0 ppm on the edge that d reaches, against the share of symbols after it,
    the table that a slip term would subtract."""
    if rising not in _TABLE:
        before = PRESENT.target - (PRESENT.high if rising else PRESENT.low)
        after = before + (1.0 if rising else -1.0)
        count = 4 * steps
        rows = []
        for k in range(steps + 1):
            late = round(count * k / steps)
            rows.append(timestamp_error([before] * (count - late) + [after] * late))
        _TABLE[rising] = np.array(rows)
    return _TABLE[rising]


def rule_error(values, slips, rule, sts_value=None, turn=0.0):
    """Timestamp error of a rule, with the STS bank at sts_value of d or left out. The table term
    applies to an accumulation with one slip."""
    positions = offsets(values, rule)
    sts = None if sts_value is None else offsets([sts_value], rule)[0]
    error = timestamp_error(positions, sts, turn)
    if rule.term and np.ptp(slips) == 1:
        share = np.mean(slips != slips[0])
        error -= np.interp(share, np.linspace(0, 1, TABLE_STEPS + 1), term_table(slips[-1] > slips[0]))
    return error


@dataclass
class Worst:
    error: float
    sweep: float
    start: float
    loss_db: float
    turn: float = 0.0


def worst(rule, sweeps, starts=64, count=200, turns=(0.0,), sts=False):
    """Largest timestamp error over the sweeps (samples that d moves over the accumulation, either way),
    the accumulator values that the corrections leave and the turns of the preamble CIR, with the worst
    window loss on the way. With sts the timestamp takes the joint first path, with an STS bank as strong
    as the preamble bank that holds the pulse STS_LAG symbols after the last accumulated one."""
    found = Worst(0.0, 0.0, 0.0, 0.0)
    uniform = -0.5 + (np.arange(starts) + 0.5) / starts
    for sweep in sweeps:
        # starts within the sweep of an edge, so that a slip at any point of a short sweep is seen
        near = np.minimum(sweep, 0.5) * (np.arange(starts // 4) + 0.5) / (starts // 4)
        grid = np.concatenate([uniform, 0.5 - near, -0.5 + near, -near, near])
        for rate in {sweep / count, -sweep / count}:
            for d0 in grid:
                values, slips = track(d0, rate, count + STS_LAG, rule, count + LOCK_SYMBOLS)
                values, slips, sts_value = values[:count], slips[:count], values[-1]
                positions = offsets(values, rule)
                loss = max(window_loss_db(positions.min()), window_loss_db(positions.max()))
                found.loss_db = max(found.loss_db, loss)
                for turn in turns:
                    error = rule_error(values, slips, rule, sts_value if sts else None, turn)
                    if abs(error) > abs(found.error):
                        found.error, found.sweep, found.start, found.turn = float(error), float(sweep), float(d0), turn
    return found

