import os
import sys

import cocotb
from cocotb.triggers import FallingEdge
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fp"))

from fp_bench import CIR_TAPS, FpBench, config, channel_cir  # noqa: E402
from npl_model import pulse  # noqa: E402
from npl_model import timing  # noqa: E402
from common.counts import reduced_bound  # noqa: E402

# full counts with NPL_FP_TARGET_FULL (make fp-target-full), reduced ones in the suite
FULL = bool(os.environ.get("NPL_FP_TARGET_FULL"))
FRAMES = int(os.environ.get("NPL_FP_FRAMES", "200" if FULL else "50"))
TEN_CM = timing.m_to_ticks(0.10)
THIRTY_CM = timing.m_to_ticks(0.30)
# a 64-symbol STS puts the STS bank at the preamble bank's peak-to-noise
TARGET_STS_SYMBOLS = 64
# sub-chip sampling drift of the STS bank against the preamble bank at +40 against -40 ppm
DRIFT_CHIPS = 0.5


async def measure(dut, case, seed, drift=0.0):
    """Reported first path of the STS run of each frame against the true first path, in ticks."""
    rng = np.random.default_rng(seed)
    word, _ = config()
    bench = FpBench(dut)
    await bench.start(word)
    errors = []
    pulses = CIR_TAPS // 8 * TARGET_STS_SYMBOLS
    for _ in range(FRAMES):
        delay = 64 + rng.uniform(-0.5, 0.5)
        moved = rng.uniform(-drift, drift)
        expected = polarities(rng, pulses)
        if case == "clear":
            paths = [(0.0, 1.0)]
        else:
            paths = [(0.0, 10 ** (-10 / 20)), (rng.uniform(3, 10), 1.0)]
        bench.bank[0] = channel_cir(rng, delay, paths, 8000, 20)
        bench.bank[1] = sts_bank(rng, delay + moved, [(extra, gain, expected) for extra, gain in paths], 8000, 20)
        await bench.run(0)
        result = await bench.run(1)
        errors.append(128 * result["tap"] + result["frac"] - 128 * delay)
    return np.array(errors)


async def clear_channel(dut, seed, drift):
    errors = np.abs(await measure(dut, "clear", seed, drift))
    within = float(np.mean(errors <= TEN_CM))
    dut._log.info("first path at 20 dB, drift up to %.1f chip: %.1f%% of %d frames within 10 cm (%.1f ticks), "
                  "median error %.1f ticks", drift, 100 * within, FRAMES, TEN_CM, float(np.median(errors)))
    assert within >= reduced_bound(0.95, FRAMES, 200), f"only {100 * within:.1f}% within 10 cm"


async def weak_path(dut, seed, drift):
    errors = await measure(dut, "weak", seed, drift)
    within = float(np.mean(np.abs(errors) <= THIRTY_CM))
    late = float(np.mean(errors > 128))
    dut._log.info("first path 10 dB under the strongest, drift up to %.1f chip: %.1f%% of %d frames within 30 cm "
                  "(%.1f ticks), %.1f%% more than a chip late", drift, 100 * within, FRAMES, THIRTY_CM, 100 * late)
    assert within >= reduced_bound(0.90, FRAMES, 200), f"only {100 * within:.1f}% within 30 cm"


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def first_path_clear_channel(dut):
    """Within 10 cm on 95% of frames at 20 dB CIR peak-to-noise in both banks."""
    await clear_channel(dut, 21, 0.0)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def first_path_weak(dut):
    """Within 30 cm on 90% of frames when the first path is 10 dB under the strongest."""
    await weak_path(dut, 22, 0.0)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def first_path_clear_channel_offset(dut):
    """The clear-channel target with the STS bank drifted against the preamble bank, as at +40 against -40 ppm."""
    await clear_channel(dut, 31, DRIFT_CHIPS)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def first_path_weak_offset(dut):
    """The weak-path target with the STS bank drifted against the preamble bank, as at +40 against -40 ppm."""
    await weak_path(dut, 32, DRIFT_CHIPS)


STS_SYMBOLS = 1
EARLY_CHIPS = 10e-9 / timing.CHIP_S
STS_FRAMES = int(os.environ.get("NPL_FP_STS_FRAMES", "100" if FULL else "20"))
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
    """Preamble and STS runs of one frame. Returns the reported first path of the STS run in ticks and the
    STS_FAIL flag."""
    await bench.run(0)
    reported = await bench.run(1)
    for _ in range(8):
        await FallingEdge(dut.clk)
        if int(dut.chk_done.value):
            return 128 * reported["tap"] + reported["frac"], int(dut.chk_fail.value)
    raise AssertionError("no STS check result after the STS run")


# preamble-only energy ahead of the path, 7.5 times the noise floor a tap with alternate signs
PREAMBLE_ATTACK_UNITS = 7.5
PULSE_LEVELS_DB = (10, 20)


def preamble_attack(rng, bank, delay, peak_amp, pnr_db):
    h_i, h_q = bank
    taps = np.arange(int(delay) - 32, int(delay) - 1)
    level = peak_amp * np.sqrt(PREAMBLE_ATTACK_UNITS / 10 ** (pnr_db / 10))
    value = level * np.exp(2j * np.pi * rng.uniform()) * np.where(taps % 2, 1, -1)
    h_i, h_q = h_i.copy(), h_q.copy()
    h_i[taps] += np.round(value.real).astype(int)
    h_q[taps] += np.round(value.imag).astype(int)
    return h_i, h_q


def pulse_train(rng, bank, peak_amp, pnr_db, level_db):
    """Random-polarity pulses at one chip phase during the STS: each lag of one residue in eight collects
    their sum, level_db over the noise of a tap."""
    h_i, h_q = bank
    noise = peak_amp ** 2 / 10 ** (pnr_db / 10)
    residue = int(rng.integers(0, 8))
    phase = rng.uniform(-0.5, 0.5)
    t = np.arange(CIR_TAPS)
    h = np.zeros(CIR_TAPS, dtype=complex)
    for lag in range(residue, CIR_TAPS, 8):
        value = np.sqrt(10 ** (level_db / 10) * noise / 2) * (rng.standard_normal() + 1j * rng.standard_normal())
        h += value * pulse.shape(t - lag - phase)
    return h_i + np.round(h.real).astype(int), h_q + np.round(h.imag).astype(int)


STS_CASES = (["clear", "weak", "preamble energy"] + [f"copy {level} dB" for level in COPY_LEVELS_DB + (10,)] +
             [f"pulses {level} dB" for level in PULSE_LEVELS_DB])


async def sts_rates(dut):
    rng = np.random.default_rng(23)
    word, _ = config()
    bench = FpBench(dut)
    await bench.start(word)
    pulses = CIR_TAPS // 8 * STS_SYMBOLS
    cases = list(STS_CASES)
    fails = dict.fromkeys(cases, 0)
    moved = dict.fromkeys(cases, 0)
    passed_early = dict.fromkeys(cases, 0)
    for case in cases:
        for _ in range(STS_FRAMES):
            delay = 64 + rng.uniform(-0.5, 0.5)
            expected = polarities(rng, pulses)
            first = delay
            if case == "weak":
                later = rng.uniform(3, 10)
                pre_paths = [(0.0, 10 ** (-10 / 20)), (later, 1.0)]
                sts_paths = [(0.0, 10 ** (-10 / 20), expected), (later, 1.0, expected)]
            elif case.startswith("copy"):
                gain = 10 ** (float(case.split()[1]) / 20)
                pre_paths = [(0.0, gain), (EARLY_CHIPS, 1.0)]
                sts_paths = [(EARLY_CHIPS, 1.0, expected), (0.0, gain, polarities(rng, pulses))]
                first = delay + EARLY_CHIPS
            else:
                pre_paths = [(0.0, 1.0)]
                sts_paths = [(0.0, 1.0, expected)]
            bench.bank[0] = channel_cir(rng, delay, pre_paths, 8000, 20)
            bench.bank[1] = sts_bank(rng, delay, sts_paths, 8000, 20)
            if case == "preamble energy":
                bench.bank[0] = preamble_attack(rng, bench.bank[0], delay, 8000, 20)
            elif case.startswith("pulses"):
                bench.bank[1] = pulse_train(rng, bench.bank[1], 8000, 20, float(case.split()[1]))
            ticks, fail = await check_frame(bench, dut)
            early = ticks - 128 * first < -THIRTY_CM
            fails[case] += fail
            moved[case] += early
            passed_early[case] += early and not fail
    for case in cases:
        dut._log.info("%s: STS_FAIL on %.1f%% of %d frames, first path more than 30 cm early on %.1f%%, moved "
                      "early without STS_FAIL on %.1f%%", case, 100 * fails[case] / STS_FRAMES, STS_FRAMES,
                      100 * moved[case] / STS_FRAMES, 100 * passed_early[case] / STS_FRAMES)
    return fails, passed_early


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def sts_check_rates(dut):
    """STS_FAIL of genuine frames at both first-path conditions, and copies 10 ns early with a wrong STS,
    at 20 dB peak-to-noise in both banks."""
    fails, _ = await sts_rates(dut)
    assert fails["copy 0 dB"] == STS_FRAMES, "a copy 10 ns early with a wrong STS passed the check"
    # A first path 10 dB under the strongest lies under the presence factor on most frames, and the check flags
    # them by design. The bounds hold the rates of the full count with room for the suite's 20 frames.
    assert fails["clear"] <= 0.10 * STS_FRAMES and fails["weak"] <= 0.90 * STS_FRAMES, \
        "genuine frames fail the STS check"
