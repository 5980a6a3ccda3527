import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import key_ref
from keybench import CMD_KDF, ERR_EPOCH, OP_DERIVE, KeyBench

RESET_CYCLES = 4
QUIET_CYCLES = 20


async def bench_with_root(dut):
    tb = KeyBench(dut)
    await tb.start()
    root = bytes(random.getrandbits(8) for _ in range(16))
    await tb.load_root(root)
    return tb, root


def outputs_clear(dut):
    return {
        "key_evt_err": int(dut.key_evt_err.value),
        "key_evt_done": int(dut.key_evt_done.value),
        "key_sts_vld": int(dut.key_sts_vld.value),
        "key_sts_err": int(dut.key_sts_err.value),
        "key_sts_blk": int(dut.key_sts_blk.value),
    }


@cocotb.test()
async def test_reset_clears_events_and_sts_block(dut):
    """A hardware reset in the cycle of a KEY_ERR event, with an STS block on the port, clears both."""
    tb, root = await bench_with_root(dut)
    await tb.setup_session(root, 0, 1)
    counter = 0x1234
    rsp = await tb.sts_request(0, counter, tag=2)
    expected = key_ref.to_int(key_ref.sts_block(key_ref.derive(root, 0, 1), counter))
    assert not rsp.error and rsp.data == expected, "sts block before the reset"
    assert int(dut.key_sts_blk.value) == expected, "block no longer on the port"

    # a derivation with a used epoch raises KEY_ERR for one cycle
    tb.set_cfg(0, OP_DERIVE, 1)
    tb.cmd = 1 << CMD_KDF
    for _ in range(10):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.key_evt_err.value):
            break
    else:
        raise AssertionError("no KEY_ERR event for a used epoch")
    assert tb.cause() == ERR_EPOCH

    # the reset is asserted between two edges, so the clear must not wait for a clock
    await Timer(2, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    seen = outputs_clear(dut)
    assert not any(seen.values()), f"outputs not cleared by the reset: {seen}"
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        seen = outputs_clear(dut)
        assert not any(seen.values()), f"outputs set during the reset: {seen}"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    # nothing is requested after the reset, so the port stays clear
    for _ in range(QUIET_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        seen = outputs_clear(dut)
        assert not any(seen.values()), f"outputs set after the reset with no request: {seen}"
