import cocotb

import test_checkers
import test_formats
from clean import FrameSpec, clean_run, long_k31_frames, seeds_from_env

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
