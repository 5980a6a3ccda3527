import os
import sys

import cocotb
from cocotb.triggers import FallingEdge
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fp"))

from fp_bench import CIR_TAPS, FpBench, config, channel_cir  # noqa: E402
from npl_model import pulse  # noqa: E402
from npl_model import timing  # noqa: E402

FRAMES = int(os.environ.get("NPL_FP_FRAMES", "200"))
TEN_CM = timing.m_to_ticks(0.10)
THIRTY_CM = timing.m_to_ticks(0.30)


async def measure(dut, case, seed):
    rng = np.random.default_rng(seed)
    word, _ = config()
    bench = FpBench(dut)
    await bench.start(word)
    errors = []
    for _ in range(FRAMES):
        delay = 64 + rng.uniform(-0.5, 0.5)
        if case == "clear":
            paths = [(0.0, 1.0)]
        else:
            paths = [(0.0, 10 ** (-10 / 20)), (rng.uniform(3, 10), 1.0)]
        bench.bank[0] = channel_cir(rng, delay, paths, 8000, 20)
        result = await bench.run(0)
        errors.append(128 * result["tap"] + result["frac"] - 128 * delay)
    return np.array(errors)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def first_path_clear_channel(dut):
    """Within 10 cm on 95% of frames at 20 dB CIR peak-to-noise."""
    errors = np.abs(await measure(dut, "clear", 21))
    within = float(np.mean(errors <= TEN_CM))
    dut._log.info("first path at 20 dB: %.1f%% of %d frames within 10 cm (%.1f ticks), median error %.1f ticks",
                  100 * within, FRAMES, TEN_CM, float(np.median(errors)))
    assert within >= 0.95, f"only {100 * within:.1f}% within 10 cm"


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def first_path_weak(dut):
    """Within 30 cm on 90% of frames when the first path is 10 dB under the strongest."""
    errors = await measure(dut, "weak", 22)
    within = float(np.mean(np.abs(errors) <= THIRTY_CM))
    late = float(np.mean(errors > 128))
    dut._log.info("first path 10 dB under the strongest: %.1f%% of %d frames within 30 cm (%.1f ticks), "
                  "%.1f%% more than a chip late", 100 * within, FRAMES, THIRTY_CM, 100 * late)
    assert within >= 0.90, f"only {100 * within:.1f}% within 30 cm"


STS_SYMBOLS = 1
EARLY_CHIPS = 10e-9 / timing.CHIP_S
STS_FRAMES = int(os.environ.get("NPL_FP_STS_FRAMES", "100"))
COPY_LEVELS_DB = (0, -6, -10, -14)


def sts_bank(rng, delay, paths, peak_amp, pnr_db, length=CIR_TAPS):
    """STS bank of paths (extra delay in chips, relative gain, received polarities) against the expected
    polarities, with noise. A path whose polarities are not the expected ones adds only its cross-correlation."""
    expected = paths[0][2]
    count = len(expected)
    t = np.arange(length)
    h = np.zeros(length, dtype=complex)
    for extra, gain, received in paths:
        correlation = np.correlate(received, expected, mode="full") / count
        lags = np.arange(-(count - 1), count)
        phase = np.exp(2j * np.pi * rng.uniform())
        for lag, value in zip(lags, correlation):
            start = delay + extra + 8 * lag
            if value and -8 < start < length + 8:
                h += gain * phase * value * pulse.shape(t - start)
    h *= peak_amp / np.max(np.abs(h))
    sigma = peak_amp / np.sqrt(2 * 10 ** (pnr_db / 10))
    h += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return np.round(h.real).astype(int), np.round(h.imag).astype(int)


def polarities(rng, count):
    return 1 - 2 * rng.integers(0, 2, count)


async def check_frame(bench, dut):
    """Preamble and STS runs of one frame. Returns the preamble first path in ticks and the STS_FAIL flag."""
    pre = await bench.run(0)
    await bench.run(1)
    for _ in range(8):
        await FallingEdge(dut.clk)
        if int(dut.chk_done.value):
            return 128 * pre["tap"] + pre["frac"], int(dut.chk_fail.value)
    raise AssertionError("no STS check result after the STS run")


async def sts_rates(dut):
    rng = np.random.default_rng(23)
    word, _ = config()
    bench = FpBench(dut)
    await bench.start(word)
    pulses = CIR_TAPS // 8 * STS_SYMBOLS
    cases = ["clear", "weak"] + [f"copy {level} dB" for level in COPY_LEVELS_DB]
    fails = dict.fromkeys(cases, 0)
    moved = dict.fromkeys(cases, 0)
    passed_early = dict.fromkeys(cases, 0)
    for case in cases:
        for _ in range(STS_FRAMES):
            delay = 64 + rng.uniform(-0.5, 0.5)
            expected = polarities(rng, pulses)
            if case == "clear":
                pre_paths = [(0.0, 1.0)]
                sts_paths = [(0.0, 1.0, expected)]
            elif case == "weak":
                later = rng.uniform(3, 10)
                pre_paths = [(0.0, 10 ** (-10 / 20)), (later, 1.0)]
                sts_paths = [(0.0, 10 ** (-10 / 20), expected), (later, 1.0, expected)]
            else:
                gain = 10 ** (float(case.split()[1]) / 20)
                pre_paths = [(0.0, gain), (EARLY_CHIPS, 1.0)]
                sts_paths = [(EARLY_CHIPS, 1.0, expected), (0.0, gain, polarities(rng, pulses))]
            bench.bank[0] = channel_cir(rng, delay, pre_paths, 8000, 20)
            bench.bank[1] = sts_bank(rng, delay, sts_paths, 8000, 20)
            ticks, fail = await check_frame(bench, dut)
            early = abs(ticks - 128 * delay) <= THIRTY_CM
            fails[case] += fail
            moved[case] += early
            passed_early[case] += early and not fail
    for case in cases:
        dut._log.info("%s: STS_FAIL on %.1f%% of %d frames, preamble first path within 30 cm of the earliest path "
                      "on %.1f%%, moved early without STS_FAIL on %.1f%%", case, 100 * fails[case] / STS_FRAMES,
                      STS_FRAMES, 100 * moved[case] / STS_FRAMES, 100 * passed_early[case] / STS_FRAMES)
    return fails


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def sts_check_rates(dut):
    """STS_FAIL of genuine frames at both first-path conditions, and copies 10 ns early with a wrong STS,
    at 20 dB peak-to-noise in both banks."""
    fails = await sts_rates(dut)
    assert fails["copy 0 dB"] == STS_FRAMES, "a copy 10 ns early with a wrong STS passed the check"
    assert fails["clear"] <= 0.05 * STS_FRAMES and fails["weak"] <= 0.15 * STS_FRAMES, \
        "genuine frames fail the STS check"
