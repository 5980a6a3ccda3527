import cocotb

import ranging_scenarios as scenarios

# one exchange takes about 30,000 cycles, 0.5 ms of simulated time
ROUND_MS = 1.5
BLOCK_MS = 4.0


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def full_round_0ppm(dut):
    await scenarios.exchange(dut, 0.0, 0.0)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def full_round_40ppm(dut):
    await scenarios.exchange(dut, 40.0, -40.0)


@cocotb.test(timeout_time=2 * ROUND_MS, timeout_unit="ms")
async def hopping_drawn_round(dut):
    await scenarios.hopping_drawn_round(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def final_ra_changed_rejected_contention(dut):
    await scenarios.tampered_final(dut, cslots=2)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def abort_at_scheduled_arm(dut):
    await scenarios.abort_at_scheduled_arm(dut, stay_stopped=False)


@cocotb.test(timeout_time=2 * BLOCK_MS, timeout_unit="ms")
async def two_responders_one_slot(dut):
    await scenarios.two_responders(dut, cslots=2)


@cocotb.test(timeout_time=2 * BLOCK_MS, timeout_unit="ms")
async def key_change_between_blocks(dut):
    await scenarios.key_change(dut)


# the eight rounds of one block, without REPORT
@cocotb.test(timeout_time=2 * BLOCK_MS, timeout_unit="ms")
async def eight_sessions_one_block(dut):
    await scenarios.eight_sessions(dut, blocks=1, report=False)
