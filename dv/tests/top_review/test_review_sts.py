import cocotb

from common import scenarios


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sts_copy_early_wrong_fast_tx(dut):
    await scenarios.sts_early_copy(dut, forged=True, ppm_tx=40.0, ppm_rx=-40.0)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sts_copy_early_wrong_slow_tx(dut):
    await scenarios.sts_early_copy(dut, forged=True, ppm_tx=-40.0, ppm_rx=40.0)
