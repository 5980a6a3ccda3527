import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from stsbench import StsBench

RESET_CYCLES = 4
QUIET_CYCLES = 300
HANDSHAKES = ("sts_coef_vld", "sts_tx_rdy", "sts_key_req", "sts_chk_done", "sts_fail")


def raised(dut):
    return [name for name in HANDSHAKES if int(getattr(dut, name).value)]


@cocotb.test()
async def test_reset_with_coefficients_waiting(dut):
    """A hardware reset while a symbol waits for its take leaves every valid and request low."""
    tb = StsBench(dut)
    await tb.start()
    assert not raised(dut), f"set after the first reset: {raised(dut)}"
    tb.set_cfg(n_sts=2)
    await tb.arm(random.getrandbits(32), transmit=False)
    for _ in range(2000):
        if int(dut.sts_coef_vld.value):
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError("no coefficients after the arm")

    # the key unit is reset with the block, so answers still in flight are dropped as well
    dut.rst_n.value = 0
    tb.responses.clear()
    tb.extra.clear()
    await Timer(1, unit="ns")
    assert not raised(dut), f"not cleared by the reset: {raised(dut)}"
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        assert not raised(dut), f"set during the reset: {raised(dut)}"
    dut.rst_n.value = 1

    # nothing is armed after the reset, so nothing is offered or asked for
    for _ in range(QUIET_CYCLES):
        await FallingEdge(dut.clk)
        assert not raised(dut), f"set after the reset with nothing armed: {raised(dut)}"
