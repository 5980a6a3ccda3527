import cocotb

from test_acq_mf import preamble_case, sts_data_case
from test_acq_search import SHORT_CFG, search_case
from test_acq_short import short_preamble_case


@cocotb.test()
async def small_mf_k127_l4(dut):
    """512-sample delay line: code length 127 at spacing 4 at all eight lane offsets."""
    await preamble_case(dut, 127, 2)


@cocotb.test()
async def small_mf_k31_l16(dut):
    """512-sample delay line: code length 31 at spacing 16."""
    await preamble_case(dut, 31, 4)


@cocotb.test()
async def small_mf_sts_lane4(dut):
    """64-pulse STS symbols starting on lane 4, then data mode."""
    await sts_data_case(dut, 4)


@cocotb.test()
async def small_search_k127_l4(dut):
    """Two-stage search on the small build against the integer reference."""
    await search_case(dut, 127, 2, SHORT_CFG, 20, 100, -180e3, True)


@cocotb.test()
async def small_short_preamble_strong_p124(dut):
    """5-bit converter, P = 124: a clean +12 dB length-31 preamble is declared strong at the second
    stored symbol that it fills."""
    await short_preamble_case(dut, 2, 6, 1124)


@cocotb.test()
async def small_short_preamble_strong_p248(dut):
    """5-bit converter, P = 248."""
    await short_preamble_case(dut, 3, 4, 1248)


@cocotb.test()
async def small_short_preamble_strong_p496(dut):
    """5-bit converter, P = 496."""
    await short_preamble_case(dut, 4, 3, 1496)
