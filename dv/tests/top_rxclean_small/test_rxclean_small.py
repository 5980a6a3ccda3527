import cocotb

import test_checkers
import test_formats
from clean import FrameSpec, clean_run, lead_run, long_k31_frames, seeds_from_env
from test_long_sts import long_sts_frame
from test_short_k31 import SHORT_PREAMBLE, cell_frame

# preamble, STS and payload lengths and pulse fractions of two frames that the small build has lost


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def clean_frames_small(dut):
    specs = [
        FrameSpec(seed=8000, k=127, l_log2=2, n_pre=98, n_sts=3, length=5, offset_ppm=0.0, fraction=0.816),
        FrameSpec(seed=8001, k=127, l_log2=2, n_pre=93, n_sts=2, length=3, offset_ppm=0.0, fraction=0.75),
    ]
    await clean_run(dut, specs)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def clean_k31_long_preamble_small(dut):
    await clean_run(dut, long_k31_frames(seeds_from_env(range(2000, 2005))))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def nsts0_frame_small(dut):
    await test_formats.nsts0_check(dut)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def zeroize_at_sts_edge_small(dut):
    await test_checkers.zeroize_sweep(dut)


# frames drawn as in the long-STS and short-preamble tests of the default build, among those that
# fit the sample memory

@cocotb.test(timeout_time=100, timeout_unit="ms")
async def long_sts_p124_small(dut):
    await lead_run(dut, [long_sts_frame(seed, (48, 64), (96, 127)) for seed in seeds_from_env((10003, 10026))], [])


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def long_sts_p124_short_preamble_small(dut):
    specs = [long_sts_frame(seed, (32, 47), (64, 127)) for seed in seeds_from_env((11003, 11016))]
    await lead_run(dut, specs, SHORT_PREAMBLE)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def short_k31_small(dut):
    await lead_run(dut, [cell_frame(seed) for seed in seeds_from_env((20011, 20021, 21001, 23006))], SHORT_PREAMBLE)
