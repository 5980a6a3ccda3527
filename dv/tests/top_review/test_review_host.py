import cocotb

from common import review


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def cir_read_while_accumulating(dut):
    await review.cir_read_conflict(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def table_write_while_armed(dut):
    await review.table_write_while_armed(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def arm_conflicts(dut):
    await review.arm_conflicts(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def soft_reset_access(dut):
    await review.soft_reset_access(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def fifo_nearly_full_overrun(dut):
    await review.fifo_overrun(dut, receive=False)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def fifo_nearly_full_receive(dut):
    await review.fifo_overrun(dut, receive=True)
