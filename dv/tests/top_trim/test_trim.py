import cocotb

import trim_scenarios as scenarios

# a round of 64-symbol frames takes 39,582 cycles, 634 us of simulated time
ROUND_US = 700
BRING_UP_US = 500


@cocotb.test(timeout_time=BRING_UP_US + (scenarios.ROUNDS + 1) * ROUND_US, timeout_unit="us")
async def trim_loop_64_symbols(dut):
    await scenarios.trim_loop(dut)


@cocotb.test(timeout_time=BRING_UP_US + 4 * ROUND_US, timeout_unit="us")
async def third_party_wrong_sts_in_window(dut):
    await scenarios.third_party_in_window(dut, blocks=3)


@cocotb.test(timeout_time=BRING_UP_US + 2 * ROUND_US, timeout_unit="us")
async def host_armed_receives_leave_trim(dut):
    await scenarios.host_armed_receives(dut)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def ppm_source_16_symbols_40ppm(dut):
    await scenarios.short_preamble_round(dut, 40.0, -40.0)
