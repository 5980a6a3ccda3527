import random

import cocotb
import numpy as np

from trk_bench import TrkBench, signed

ANGLE_LSB = 1.0 / 65536
VECTORS = 600


def rng():
    return np.random.default_rng(random.getrandbits(32))


@cocotb.test()
async def atan_resolution_large_vectors(dut):
    """Vectors of 2^14 and more: the arctangent is within one and a half steps of 2^-16 turn."""
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()

    # the last of the 13 halving steps is 2^-16 turn, and a vector this long adds no visible rounding
    limit = 1.5 * ANGLE_LSB
    worst = 0.0
    for _ in range(VECTORS):
        magnitude = 2 ** gen.uniform(14, 22.9)
        angle = gen.uniform(-np.pi, np.pi)
        re, im = int(magnitude * np.cos(angle)), int(magnitude * np.sin(angle))
        dut.atan_re.value = re & 0xFFFFFF
        dut.atan_im.value = im & 0xFFFFFF
        dut.atan_start.value = 1
        await bench.tick()
        dut.atan_start.value = 0
        for _ in range(60):
            if dut.atan_done.value:
                break
            await bench.tick()
        else:
            raise AssertionError("arctangent did not finish")
        got = signed(dut.atan_angle.value.to_unsigned(), 16) * ANGLE_LSB
        error = (got - np.arctan2(im, re) / (2 * np.pi) + 0.5) % 1.0 - 0.5
        assert abs(error) <= limit, f"atan({im}, {re}) off by {error / ANGLE_LSB:.2f} steps"
        worst = max(worst, abs(error))
    dut._log.info("worst error %.2f steps of 2^-16 turn", worst / ANGLE_LSB)
