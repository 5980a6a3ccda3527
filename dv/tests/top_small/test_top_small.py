import cocotb

from common import scenarios


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def one_sts_symbol_small(dut):
    await scenarios.one_sts_symbol(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def first_frame_small(dut):
    await scenarios.first_frame(dut, 0.0, 0.0)
