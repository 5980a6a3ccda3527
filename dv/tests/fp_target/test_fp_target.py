import os
import sys

import cocotb
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fp"))

from fp_bench import FpBench, config, channel_cir  # noqa: E402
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
