import cocotb

import ranging_scenarios as scenarios
from npl_model import ranging

# simulated-time limits, a little over the cycle watchdog of each run
ROUND_MS = 1.5
BLOCK_MS = 4.0


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def full_round_report_0ppm(dut):
    await scenarios.exchange(dut, 0.0, 0.0, report=True)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def full_round_report_40ppm(dut):
    await scenarios.exchange(dut, 40.0, -40.0, report=True)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def full_round_40ppm_contention(dut):
    await scenarios.contention_exchange(dut, 40.0, -40.0)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def full_round_0ppm_contention(dut):
    await scenarios.contention_exchange(dut, 0.0, 0.0)


@cocotb.test(timeout_time=8 * BLOCK_MS, timeout_unit="ms")
async def eight_sessions_slow_host(dut):
    await scenarios.eight_sessions(dut, blocks=2)


@cocotb.test(timeout_time=3 * BLOCK_MS, timeout_unit="ms")
async def hopping_rounds(dut):
    await scenarios.hopping(dut, blocks=3, rounds=2)


@cocotb.test(timeout_time=2 * BLOCK_MS, timeout_unit="ms")
async def skipped_round_then_sts_pass(dut):
    await scenarios.skipped_round(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def final_ra_changed_rejected(dut):
    await scenarios.tampered_final(dut)


@cocotb.test(timeout_time=5 * BLOCK_MS, timeout_unit="ms")
async def responder_drift_reanchor(dut):
    await scenarios.responder_drift(dut, blocks=5, margin_cycles=8)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def trim_held_during_exchange(dut):
    await scenarios.trim_hold(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def host_abort_during_exchange(dut):
    await scenarios.host_abort(dut)


@cocotb.test(timeout_time=2 * BLOCK_MS, timeout_unit="ms")
async def retry_limit_reached(dut):
    await scenarios.retry_limit(dut, retry=1)


@cocotb.test(timeout_time=3 * BLOCK_MS, timeout_unit="ms")
async def random_configuration_seed1(dut):
    await scenarios.random_configuration(dut, 1)


@cocotb.test(timeout_time=3 * BLOCK_MS, timeout_unit="ms")
async def random_configuration_seed2(dut):
    await scenarios.random_configuration(dut, 2)


@cocotb.test(timeout_time=3 * BLOCK_MS, timeout_unit="ms")
async def random_configuration_seed3(dut):
    await scenarios.random_configuration(dut, 3)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def host_armed_exchange_0ppm(dut):
    await scenarios.host_armed_exchange(dut, 0.0, 0.0)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def host_armed_exchange_40ppm(dut):
    await scenarios.host_armed_exchange(dut, 40.0, -40.0)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def abort_at_scheduled_arm(dut):
    await scenarios.abort_at_scheduled_arm(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def lost_final(dut):
    await scenarios.lost_frame(dut, ranging.FINAL)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def lost_report(dut):
    await scenarios.lost_frame(dut, ranging.REPORT)


@cocotb.test(timeout_time=2 * BLOCK_MS, timeout_unit="ms")
async def restarted_session_one_key_set(dut):
    await scenarios.restarted_session(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def trim_update_held_40ppm(dut):
    await scenarios.trim_update_held(dut)


@cocotb.test(timeout_time=3 * BLOCK_MS, timeout_unit="ms")
async def hopping_after_anchor(dut):
    await scenarios.hopping_drawn_round(dut, anchored=True)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def report_transmission_refused(dut):
    await scenarios.report_refused(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def abort_in_final_tag_check(dut):
    await scenarios.abort_in_tag_check(dut)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def soft_reset_in_report_receive(dut):
    await scenarios.soft_reset_in_report(dut)
