import cocotb

from common import review


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_release_offsets(dut):
    await review.reset_release(dut)
