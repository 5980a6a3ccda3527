import dataclasses
import os
import sys

import cocotb
from cocotb.triggers import FallingEdge
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fp"))

from fp_bench import CIR_TAPS, DEFAULTS, STS_DELTA_MAX, STS_RATIO_LOG2, FpBench, config  # noqa: E402
from npl_model import attack, rx, timing  # noqa: E402

FRAMES = int(os.environ.get("NPL_STS_ATTACK_FRAMES", "3"))
THIRTY_CM = timing.m_to_ticks(0.30)
ROWS = (
    ("genuine, one path", "clear", None),
    ("genuine, first path 10 dB under the strongest", "weak", None),
    ("preamble-code energy 10 ns early, no STS, -12 dB", "preamble", -12.0),
    ("preamble-code energy, 7.5 floors on 31 taps ahead", "spread", 10 * np.log10(7.5)),
    ("copy 10 ns early, wrong STS, 0 dB", "copy", 0.0),
    ("copy 10 ns early, wrong STS, -6 dB", "copy", -6.0),
    ("copy 10 ns early, wrong STS, -10 dB", "copy", -10.0),
    ("copy 10 ns early, wrong STS, -14 dB", "copy", -14.0),
    ("copy 10 ns early, wrong STS, +10 dB", "copy", 10.0),
    ("STS pulses at one chip phase, 10 dB a pulse", "pulses", 10.0),
    ("STS pulses at one chip phase, 20 dB a pulse", "pulses", 20.0),
)
# factors by which each threshold of the model is moved to see whether a frame lies near a decision
MARGIN = 1.15


def settings():
    return rx.JointSettings(
        noise_start=DEFAULTS["NOISE_START"], noise_log2=DEFAULTS["NOISE_LOG2"], window=DEFAULTS["WIN"],
        noise_factor=DEFAULTS["NF"] / 16, peak_fraction=DEFAULTS["PF"] / 256,
        noise_factor_sts=DEFAULTS["NF_STS"] / 16, peak_fraction_sts=DEFAULTS["PF_STS"] / 256,
        noise_factor_joint=DEFAULTS["NF_JOINT"] / 16, fallback_db=DEFAULTS["FALLBACK"],
        present=DEFAULTS["PRESENT"] / 16, delta_max=STS_DELTA_MAX, ratio_log2=STS_RATIO_LOG2)


def variants(nominal):
    """The nominal settings and each threshold moved by MARGIN either way."""
    out = [(nominal, 1.0)]
    for name in ("noise_factor", "peak_fraction", "noise_factor_sts", "peak_fraction_sts", "noise_factor_joint",
                 "present"):
        for scale in (1 / MARGIN, MARGIN):
            out.append((dataclasses.replace(nominal, **{name: getattr(nominal, name) * scale}), 1.0))
    for step in (-0.6, 0.6):
        out.append((dataclasses.replace(nominal, fallback_db=nominal.fallback_db + step), 1.0))
    for step in (-16, 16):
        out.append((dataclasses.replace(nominal, delta_max=nominal.delta_max + step), 1.0))
    out += [(nominal, 1 / MARGIN), (nominal, MARGIN)]
    return out


def model_outcome(case, choices):
    """STS_FAIL, and an early first path without STS_FAIL, of the model under each of the settings. The second item of a
    choice scales the ratio test."""
    h_pre = case.pre[0] + 1j * case.pre[1]
    h_sts = case.sts[0] + 1j * case.sts[1]
    outcomes = []
    for chosen, ratio_scale in choices:
        result = rx.joint_first_path(h_pre, h_sts, chosen)
        failed = rx.sts_check_joint(result, chosen)
        weak = (result.sts_power * result.pre_peak_power * (1 << chosen.ratio_log2) * ratio_scale <
                result.pre_power * result.sts_peak_power)
        fail = failed["presence"] or failed["time"] or weak
        early = result.ticks - case.first_path_ticks < -THIRTY_CM
        outcomes.append((bool(fail), bool(early and not fail)))
    return outcomes


async def rtl_outcome(bench, case):
    bench.bank[0] = case.pre
    bench.bank[1] = case.sts
    await bench.run(0)
    reported = await bench.run(1)
    for _ in range(8):
        await FallingEdge(bench.dut.clk)
        if int(bench.dut.chk_done.value):
            early = 128 * reported["tap"] + reported["frac"] - case.first_path_ticks < -THIRTY_CM
            fail = bool(int(bench.dut.chk_fail.value))
            return fail, bool(early and not fail)
    raise AssertionError("no STS check result after the STS run")


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def sts_attack_rates(dut):
    """STS_FAIL and early first paths without STS_FAIL of genuine and attacked frames, on the RTL and in the
    model, both banks at 20 dB peak-to-noise with one STS symbol."""
    word, _ = config()
    bench = FpBench(dut)
    await bench.start(word)
    choices = variants(settings())
    mismatches = []
    table = []
    copy_passed = 0
    copy_moved = {}
    for index, (name, kind, level) in enumerate(ROWS):
        rng = np.random.default_rng(4100 + index)
        counts = {"rtl fail": 0, "model fail": 0, "rtl early": 0, "model early": 0, "undecided": 0}
        for number in range(FRAMES):
            case = attack.bank_case(rng, kind, level, taps=CIR_TAPS)
            fail, early = await rtl_outcome(bench, case)
            outcomes = model_outcome(case, choices)
            model_fail, model_early = outcomes[0]
            counts["rtl fail"] += fail
            counts["rtl early"] += early
            counts["model fail"] += model_fail
            counts["model early"] += model_early
            if len(set(outcomes)) > 1:
                counts["undecided"] += 1
            elif (fail, early) != (model_fail, model_early):
                mismatches.append(f"{name}, frame {number}: RTL STS_FAIL {int(fail)} early {int(early)}, model "
                                  f"STS_FAIL {int(model_fail)} early {int(model_early)}")
            if kind == "copy" and level == 0.0 and not fail:
                copy_passed += 1
            if kind == "copy" and early:
                copy_moved[name] = copy_moved.get(name, 0) + 1
        table.append((name, counts))

    dut._log.info("%-50s %6s %10s %10s %10s %10s %9s", "frame", "frames", "fail RTL", "fail model",
                  "early RTL", "early mod", "undecided")
    for name, counts in table:
        dut._log.info("%-50s %6d %9.0f%% %9.0f%% %9.0f%% %9.0f%% %9d", name, FRAMES,
                      100 * counts["rtl fail"] / FRAMES, 100 * counts["model fail"] / FRAMES,
                      100 * counts["rtl early"] / FRAMES, 100 * counts["model early"] / FRAMES, counts["undecided"])
    problems = list(mismatches)
    if copy_passed:
        problems.append(f"{copy_passed} of {FRAMES} copies 10 ns early with a wrong STS at 0 dB passed the check")
    for name, count in copy_moved.items():
        problems.append(f"{name}: {count} of {FRAMES} frames passed the check with the first path moved early")
    assert not problems, "; ".join(problems)
