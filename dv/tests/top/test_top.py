import cocotb

from common import scenarios

TIMEOUT_MS = 4


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_frame_0ppm(dut):
    await scenarios.first_frame(dut, 0.0, 0.0)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def first_frame_40ppm(dut):
    await scenarios.first_frame(dut, 40.0, -40.0)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def hardware_reset_receiver(dut):
    await scenarios.hardware_reset_mid_frame(dut, "b")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def hardware_reset_transmitter(dut):
    await scenarios.hardware_reset_mid_frame(dut, "a")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def soft_reset_receiver(dut):
    await scenarios.soft_reset_mid_frame(dut)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def abort_during_sts(dut):
    await scenarios.abort_in_sts(dut)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sts_copy_early_wrong(dut):
    await scenarios.sts_early_copy(dut, forged=True)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sts_clean_frame(dut):
    await scenarios.sts_early_copy(dut, forged=False)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def sfd_timeout(dut):
    await scenarios.sfd_never_comes(dut)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def one_sts_symbol(dut):
    await scenarios.one_sts_symbol(dut)
