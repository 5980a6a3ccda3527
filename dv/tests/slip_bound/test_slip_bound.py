"""Timestamp error that a slip in the preamble accumulation leaves, for each accumulator rule, in the model."""
import os
import warnings

import numpy as np
import pytest

from npl_model import drift

FULL = os.environ.get("NPL_SLIP_BOUND_FULL", "") == "1"

# samples that the pulse moves over the accumulation, up to the 20.7 samples of 255 symbols of P = 1016
# at 80 ppm, and turns of the preamble CIR from the frequency error of the lock
if FULL:
    SWEEPS = np.concatenate([np.arange(0.0, 2.0, 0.025), np.arange(2.0, 6.0, 0.25), [10.4, 15.5, 20.7]])
    STARTS = 64
    RULES = drift.RULES
else:
    SWEEPS = np.concatenate([np.arange(0.0, 1.5, 0.1), [2.5, 5.2, 20.7]])
    STARTS = 24
    RULES = (drift.PRESENT, drift.PLACED)
TURNS = (0.0, np.pi / 2, np.pi)
COUNT = 200

# the placed interval at each turn, and the present interval's miss at a quarter turn
BOUND_TICKS = {0.0: 3.0, np.pi / 2: 6.0, np.pi: 21.0}
PRESENT_TICKS = 15.0
JOINT_TICKS = 4.0
LOSS_DB = 4.8


@pytest.fixture(scope="module")
def results():
    found = {}
    lines = []
    for rule in RULES:
        for turn in TURNS:
            worst = drift.worst(rule, SWEEPS, starts=STARTS, count=COUNT, turns=(turn,))
            found[rule.name, turn] = worst
            lines.append(f"{rule.name}, turn {turn:.2f} rad: {worst.error:+.1f} ticks at a sweep of {worst.sweep:.3f} "
                         f"samples from d = {worst.start:+.3f}, window loss up to {worst.loss_db:.1f} dB")
    long_sweeps = SWEEPS[SWEEPS >= drift.SWEEP_LONG]
    for rule in RULES:
        worst = drift.worst(rule, long_sweeps, starts=STARTS, count=COUNT, turns=(np.pi,))
        found[rule.name, "long"] = worst
        lines.append(f"{rule.name}, sweeps of {drift.SWEEP_LONG} samples or more, turn 3.14 rad: {worst.error:+.1f} "
                     f"ticks at a sweep of {worst.sweep:.3f} samples")
    for rule in RULES:
        worst = drift.worst(rule, SWEEPS, starts=STARTS, count=COUNT, sts=True)
        found[rule.name, "joint"] = worst
        lines.append(f"{rule.name}, joint first path: {worst.error:+.1f} ticks at a sweep of {worst.sweep:.3f} samples")
    # the warning puts the table into the summary of the run
    warnings.warn("slip bound\n" + "\n".join(lines))
    return found


@pytest.mark.parametrize("turn", TURNS)
def test_placed_interval_bound(results, turn):
    worst = results[drift.PLACED.name, turn]
    assert abs(worst.error) <= BOUND_TICKS[turn], f"{worst.error:+.1f} ticks at a sweep of {worst.sweep:.2f} samples"
    assert worst.loss_db <= LOSS_DB


def test_placed_interval_joint_and_long_sweeps(results):
    joint = results[drift.PLACED.name, "joint"]
    assert abs(joint.error) <= JOINT_TICKS, f"joint first path {joint.error:+.1f} ticks at a sweep of {joint.sweep:.2f}"
    placed, present = results[drift.PLACED.name, "long"], results[drift.PRESENT.name, "long"]
    assert abs(placed.error) <= abs(present.error) + 0.5, f"{placed.error:+.1f} against {present.error:+.1f} ticks"


def test_present_interval_misses(results):
    worst = results[drift.PRESENT.name, np.pi / 2]
    assert abs(worst.error) >= PRESENT_TICKS, f"{worst.error:+.1f} ticks"
    assert worst.sweep < 0.5


def test_no_slip_in_half_a_sample():
    for d0 in np.linspace(-0.5, 0.49, 12):
        for rate in (0.49 / COUNT, -0.49 / COUNT, 0.0):
            _, slips = drift.track(d0, rate, COUNT, drift.PLACED)
            assert not slips.any()
