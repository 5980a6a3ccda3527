import cocotb

import ranging_scenarios as scenarios

# one exchange takes about 26,000 cycles, 0.42 ms of simulated time
TIMEOUT_MS = 1.2


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def full_round_0ppm(dut):
    await scenarios.exchange(dut, 0.0, 0.0)
