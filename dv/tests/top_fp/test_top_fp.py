import os

import cocotb
import numpy as np

from fp_bench import (CIR_PNR_DB, PPM_MAX, TARGET_PREAMBLE, TARGET_STS, TEN_CM, THIRTY_CM, FpPlayback, case_paths,
                      describe, snr_for_pnr)
from rxfront import allowed_losses

# The full count (make fp-target-full) is held to the targets themselves. The suite plays a
# reduced count and allows the largest number of misses that a receiver missing exactly the
# target's share of frames exceeds with probability under 1 % (binomial).
FULL = os.environ.get("NPL_TOP_FP_FULL", "") == "1"
FRAMES = int(os.environ.get("NPL_TOP_FP_COUNT", "200" if FULL else "4"))
RISK = 0.01

# NPL_TOP_FP_FRAMES=FIRST:END plays only those frames of the case, each with the stimulus that it
# has in a run of every frame, and writes one line a frame to frames.txt for fp_merge.py.
PART = os.environ.get("NPL_TOP_FP_FRAMES", "")
FIRST, END = (int(v) for v in PART.split(":")) if PART else (0, FRAMES)

TIMEOUT_MS = 2000 if FULL else 200

CASES = {
    "clear_0ppm": ("clear", 0.0, 0.95, TEN_CM, 41),
    "weak_0ppm": ("weak", 0.0, 0.90, THIRTY_CM, 42),
    "clear_40ppm": ("clear", PPM_MAX, 0.95, TEN_CM, 43),
    "weak_40ppm": ("weak", PPM_MAX, 0.90, THIRTY_CM, 44),
}


def frame_offsets(index, ppm):
    """+ppm against -ppm on even frames and the reverse on odd ones."""
    return (ppm, -ppm) if index % 2 == 0 else (-ppm, ppm)


async def measure(dut, name):
    kind, ppm, share, bound, seed = CASES[name]
    bench = FpPlayback(dut, seed)
    bench.counter = 0x100
    await bench.start(bench.frame_config(n_pre=TARGET_PREAMBLE, n_sts=TARGET_STS, payload=b"\x00"))
    lines = []
    misses = []
    for index in range(FIRST, END):
        bench.gen = np.random.default_rng([seed, index])
        bench.counter = 0x100 + 0x10 * index
        config = bench.frame_config(n_pre=TARGET_PREAMBLE, n_sts=TARGET_STS, payload=b"\x00")
        paths = case_paths(bench.gen, kind)
        tx_ppm, rx_ppm = frame_offsets(index, ppm)
        snr_db = snr_for_pnr(CIR_PNR_DB, config.sts_pulses * config.n_sts, paths)
        stimulus = bench.stimulus_paths(config, paths, tx_ppm, rx_ppm, snr_db)
        outcome, rx = await bench.receive_frame(stimulus)
        error = outcome.timestamp_error
        hit = error is not None and abs(error) <= bound
        if not hit:
            misses.append(index)
        dut._log.info("%s frame %d at %+.0f against %+.0f ppm, %.1f dB per pulse: %s", name, index, tx_ppm, rx_ppm,
                      snr_db, describe(outcome, rx))
        lines.append(f"{name} {index} {'-' if error is None else error} {int(hit)} {outcome.status} "
                     f"{'-' if rx is None else rx.sts_chk} {'-' if rx is None else int(rx.fp_joint)}\n")
    with open("frames.txt", "w") as handle:
        handle.writelines(lines)
    count = END - FIRST
    if PART:
        dut._log.info("%s frames %d to %d: %d of %d within %d ticks", name, FIRST, END - 1, count - len(misses),
                      count, bound)
        return
    allowed = int(round(count * (1 - share))) if FULL else allowed_losses(count, 1 - share, RISK)
    dut._log.info("%s: %d of %d frames within %d ticks (%.1f %%), %d misses allowed", name, count - len(misses),
                  count, bound, 100 * (count - len(misses)) / count, allowed)
    assert len(misses) <= allowed, f"{len(misses)} of {count} frames missed ({allowed} allowed): frames {misses}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_path_clear_0ppm(dut):
    """Timestamp within 10 cm of the true first path at 20 dB CIR peak-to-noise, both ends at 0 ppm."""
    await measure(dut, "clear_0ppm")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_path_weak_0ppm(dut):
    """Timestamp within 30 cm with the first path 10 dB under the strongest, both ends at 0 ppm."""
    await measure(dut, "weak_0ppm")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_path_clear_40ppm(dut):
    """The clear-channel target with the transmitter at +40 and the receiver at -40 ppm, and the reverse."""
    await measure(dut, "clear_40ppm")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_path_weak_40ppm(dut):
    """The weak-path target with the transmitter at +40 and the receiver at -40 ppm, and the reverse."""
    await measure(dut, "weak_40ppm")
