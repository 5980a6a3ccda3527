import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

DEPTH = int(os.environ.get("NPL_DEPTH", "64"))
WIDTH = int(os.environ.get("NPL_WIDTH", "16"))
MASK_W = int(os.environ.get("NPL_MASK_W", "2"))
LANE_W = WIDTH // MASK_W


def apply_mask(old, new, mask):
    value = old
    for lane in range(MASK_W):
        if mask >> lane & 1:
            field = ((1 << LANE_W) - 1) << (lane * LANE_W)
            value = (value & ~field) | (new & field)
    return value


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.req.value = 0
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    dut.wmask.value = 0
    await FallingEdge(dut.clk)


async def access(dut, we, addr, wdata=0, wmask=0):
    dut.req.value = 1
    dut.en.value = 1
    dut.we.value = we
    dut.addr.value = addr
    dut.wdata.value = wdata
    dut.wmask.value = wmask
    await FallingEdge(dut.clk)
    dut.req.value = 0
    dut.en.value = 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def random_traffic(dut):
    """Masked writes and reads against a model, including back-to-back read after write."""
    await start(dut)
    model = {}
    full = (1 << MASK_W) - 1
    for addr in range(DEPTH):
        value = random.getrandbits(WIDTH)
        await access(dut, 1, addr, value, full)
        model[addr] = value

    for _ in range(2000):
        addr = random.randrange(DEPTH)
        if random.random() < 0.5:
            value = random.getrandbits(WIDTH)
            mask = random.getrandbits(MASK_W)
            await access(dut, 1, addr, value, mask)
            model[addr] = apply_mask(model[addr], value, mask)
        else:
            await access(dut, 0, addr)
            assert dut.rdata.value.to_unsigned() == model[addr], f"read {addr:#x}"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def rdata_holds(dut):
    """Read data stays until the next read, whatever is written meanwhile."""
    await start(dut)
    await access(dut, 1, 3, 0x1234, (1 << MASK_W) - 1)
    await access(dut, 0, 3)
    await access(dut, 1, 3, 0x4321, (1 << MASK_W) - 1)
    for _ in range(3):
        assert dut.rdata.value.to_unsigned() == 0x1234 & ((1 << WIDTH) - 1)
        await FallingEdge(dut.clk)

