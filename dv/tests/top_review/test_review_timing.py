import cocotb

from common import review


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def tx_timestamp_subchip(dut):
    await review.tx_timestamps(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def tx_late_at_margin(dut):
    await review.tx_margin(dut)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def rx_timestamp_slips_fast_tx(dut):
    await review.rx_timestamp_slips(dut, 40.0, -40.0)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def rx_timestamp_slips_slow_tx(dut):
    await review.rx_timestamp_slips(dut, -40.0, 40.0)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def rx_long_symbols_fast_tx(dut):
    await review.rx_long_symbols(dut, 40.0, -40.0)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def rx_long_symbols_slow_tx(dut):
    await review.rx_long_symbols(dut, -40.0, 40.0)
