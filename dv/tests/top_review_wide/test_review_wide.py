import cocotb

from common import review


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def strong_frame_cir(dut):
    await review.strong_frame_cir(dut)
