import dataclasses
import os
import sys

import cocotb
from cocotb.triggers import FallingEdge
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fp"))

from fp_bench import CIR_TAPS, DEFAULTS, DEFS, STS_DELTA_MAX, STS_RATIO_LOG2, FpBench, config  # noqa: E402
from npl_model import attack, rx, timing  # noqa: E402

FRAMES = int(os.environ.get("NPL_STS_ATTACK_FRAMES", "3"))
# part k of n runs every n-th row of the table, so that parts can run side by side
PART, PARTS = (int(value) for value in os.environ.get("NPL_STS_ATTACK_PART", "0/1").split("/"))
THIRTY_CM = timing.m_to_ticks(0.30)
SHORT_STS = 1
LONG_STS = 64
ROWS = (
    ("genuine, one path", "clear", None),
    ("genuine, first path 10 dB under the strongest", "weak", None),
    ("copy 10 ns early, wrong STS, 0 dB", "copy", 0.0),
    ("copy 10 ns early, wrong STS, -6 dB", "copy", -6.0),
    ("copy 10 ns early, wrong STS, -10 dB", "copy", -10.0),
    ("copy 10 ns early, wrong STS, +10 dB", "copy", 10.0),
    ("STS pulses at one chip phase, 10 dB a pulse", "pulses", 10.0),
    ("STS pulses at one chip phase, 20 dB a pulse", "pulses", 20.0),
    ("preamble-only comb, 8 dB over the floor on 31 taps ahead", "comb", 8.0),
)
TABLE = [(name, kind, level, symbols) for symbols in (SHORT_STS, LONG_STS) for name, kind, level in ROWS]
OUTCOMES = {DEFS["NPL_STS_CHK_PASS"]: "pass", DEFS["NPL_STS_CHK_FAIL"]: "fail",
            DEFS["NPL_STS_CHK_UNVERIFIED"]: "unverified"}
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
    """Outcome of the STS check in the model, and whether the frame passes with its first path early, under
    each of the settings. The second item of a choice scales the ratio test."""
    h_pre = case.pre[0] + 1j * case.pre[1]
    h_sts = case.sts[0] + 1j * case.sts[1]
    outcomes = []
    for chosen, ratio_scale in choices:
        result = rx.joint_first_path(h_pre, h_sts, chosen)
        failed = rx.sts_check_joint(result, chosen)
        weak = (result.sts_power * result.pre_ref_power * (1 << chosen.ratio_log2) * ratio_scale <
                result.pre_power * result.sts_peak_power)
        if not (failed["presence"] or failed["time"] or weak):
            outcome = "pass"
        else:
            outcome = "fail" if result.verifiable else "unverified"
        early = result.ticks - case.first_path_ticks < -THIRTY_CM
        outcomes.append((outcome, bool(early and outcome == "pass")))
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
            outcome = OUTCOMES[int(bench.dut.chk_res.value)]
            assert bool(int(bench.dut.chk_fail.value)) == (outcome != "pass"), "STS_FAIL against the outcome"
            return outcome, bool(early and outcome == "pass")
    raise AssertionError("no STS check result after the STS run")


@cocotb.test(timeout_time=40000, timeout_unit="ms")
async def sts_attack_rates(dut):
    """Outcomes of the STS check for genuine and attacked frames, on the RTL and in the model, both banks at
    20 dB peak-to-noise, with one and with 64 STS symbols. No frame may pass with its first path more than
    30 cm early, and no copy at 0 or +10 dB may pass."""
    word, _ = config()
    bench = FpBench(dut)
    await bench.start(word)
    choices = variants(settings())
    mismatches = []
    table = []
    problems = []
    for index, (name, kind, level, symbols) in enumerate(TABLE):
        if index % PARTS != PART:
            continue
        rng = np.random.default_rng(4100 + index)
        counts = {"pass": 0, "fail": 0, "unverified": 0, "early pass": 0, "model pass": 0, "model fail": 0,
                  "model unverified": 0, "undecided": 0}
        for number in range(FRAMES):
            case = attack.bank_case(rng, kind, level, taps=CIR_TAPS, sts_symbols=symbols)
            outcome, early = await rtl_outcome(bench, case)
            nominal = model_outcome(case, choices[:1])[0]
            model, _ = nominal
            counts[outcome] += 1
            counts["early pass"] += early
            counts["model " + model] += 1
            # the moved thresholds are tried only where the RTL and the model disagree
            if (outcome, early) != nominal:
                if len(set(model_outcome(case, choices))) > 1:
                    counts["undecided"] += 1
                else:
                    mismatches.append(f"{name}, {symbols} STS symbols, frame {number}: RTL {outcome}, model {model}")
        table.append((name, symbols, counts))
        # a genuine frame whose first path lies early is a miss of the first-path figures, not a pass of an attack
        if counts["early pass"] and kind not in ("clear", "weak"):
            problems.append(f"{name}, {symbols} STS symbols: {counts['early pass']} of {FRAMES} frames passed "
                            f"with the first path more than 30 cm early")
        if kind == "copy" and level in (0.0, 10.0) and counts["pass"]:
            problems.append(f"{name}, {symbols} STS symbols: {counts['pass']} of {FRAMES} copies passed")

    dut._log.info("%-58s %4s %6s %8s %8s %8s %8s %10s %9s", "frame", "STS", "frames", "pass", "fail", "unverif",
                  "early", "model p/f/u", "undecided")
    for name, symbols, counts in table:
        dut._log.info("%-58s %4d %6d %7.1f%% %7.1f%% %7.1f%% %7.1f%% %4d/%d/%d %9d", name, symbols, FRAMES,
                      100 * counts["pass"] / FRAMES, 100 * counts["fail"] / FRAMES,
                      100 * counts["unverified"] / FRAMES, 100 * counts["early pass"] / FRAMES,
                      counts["model pass"], counts["model fail"], counts["model unverified"], counts["undecided"])
    assert not mismatches + problems, "; ".join(mismatches + problems)
