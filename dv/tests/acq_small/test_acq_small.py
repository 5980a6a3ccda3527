import cocotb

from test_acq_mf import preamble_case, sts_data_case
from test_acq_search import SHORT_CFG, search_case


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
