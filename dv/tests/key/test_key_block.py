"""Activation of a pending key set at the scheduler's block boundaries (ACT_BLOCK)."""

import cocotb

from keybench import CMD_KDF, KeyBench
from test_key import bench_with_root

OP_DERIVE = 0


def set_derive(tb, session, epoch, act_block):
    tb.dut.cfg.value = session | OP_DERIVE << 8 | epoch << 32 | act_block << 96


async def boundary(tb, session, index):
    tb.dut.rrc_blk_host.value = 0
    tb.dut.rrc_blk_index.value = index
    await tb.activate(session)


def ready(tb, session):
    return tb.status(1) >> session & 1


def pending(tb, session):
    return tb.status(1) >> (8 + session) & 1


def act_block(tb, session):
    return int(tb.dut.key_act_block.value) >> (32 * session) & 0xFFFF_FFFF


@cocotb.test()
async def test_activation_block(dut):
    tb, _ = await bench_with_root(dut)
    set_derive(tb, 0, 1, 20)
    await tb.command(CMD_KDF)
    await tb.cycles(200)
    assert pending(tb, 0) and not ready(tb, 0)

    await boundary(tb, 0, 19)
    assert pending(tb, 0) and not ready(tb, 0), "set activated before its block"
    await boundary(tb, 0, 20)
    assert ready(tb, 0) and not pending(tb, 0), "set not activated at its block"
    assert act_block(tb, 0) == 20

    # a host-armed operation activates at any block index
    set_derive(tb, 0, 2, 1000)
    await tb.command(CMD_KDF)
    await tb.cycles(200)
    tb.dut.rrc_blk_host.value = 1
    tb.dut.rrc_blk_index.value = 0
    await tb.activate(0)
    assert ready(tb, 0) and not pending(tb, 0)
    assert act_block(tb, 0) == 1000


@cocotb.test()
async def test_boundary_during_derivation(dut):
    tb, _ = await bench_with_root(dut)
    set_derive(tb, 0, 1, 5)
    await tb.command(CMD_KDF)
    await tb.cycles(200)
    await boundary(tb, 0, 5)
    assert ready(tb, 0)

    # the boundary of block 9 meets a derivation for block 9 that is still running
    set_derive(tb, 0, 2, 9)
    await tb.command(CMD_KDF)
    assert tb.status(0) & 1, "derivation not running"
    await boundary(tb, 0, 9)
    assert not ready(tb, 0), "old set still used in the block of the new one"
    await tb.cycles(200)
    assert pending(tb, 0) and not ready(tb, 0)
    await boundary(tb, 0, 10)
    assert ready(tb, 0) and act_block(tb, 0) == 9
