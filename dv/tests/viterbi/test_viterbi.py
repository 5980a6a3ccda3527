import math
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from pay.codec_ref import conv_encode, quantize, viterbi

MAX_STEPS = 1038
PHR_BASE = 1040


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    dut.clear.value = 0
    dut.blk_start.value = 0
    dut.blk_base.value = 0
    dut.blk_steps.value = 0
    dut.soft_vld.value = 0
    dut.soft_value.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def decode(dut, soft, base=0, gap=0):
    """Feed one terminated block, gap idle cycles between soft values; return the decoded bits."""
    steps = len(soft) // 2
    dut.blk_base.value = base
    dut.blk_steps.value = steps
    dut.blk_start.value = 1
    await RisingEdge(dut.clk)
    dut.blk_start.value = 0
    bits = [None] * steps
    done = False
    for index, value in enumerate(soft):
        if index:
            for _ in range(gap):
                await RisingEdge(dut.clk)
        dut.soft_vld.value = 1
        dut.soft_value.value = int(value) & 0xF
        await RisingEdge(dut.clk)
        dut.soft_vld.value = 0
    for _ in range(steps + 20):
        await ReadOnly()
        if int(dut.out_vld.value):
            bits[int(dut.out_index.value)] = int(dut.out_bit.value)
        if int(dut.done.value):
            done = True
            break
        await RisingEdge(dut.clk)
    assert done, "no end of traceback"
    await RisingEdge(dut.clk)
    assert None not in bits
    return bits


@cocotb.test()
async def test_random_soft_bit_exact(dut):
    """Random soft values: decisions match the reference decoder with the same metrics."""
    await start(dut)
    for steps, gap, base in ((22, 0, PHR_BASE), (22, 15, PHR_BASE), (137, 0, 0),
                             (MAX_STEPS, 0, 0), (40, 3, 0)):
        soft = [random.randint(-8, 7) for _ in range(2 * steps)]
        expected = viterbi(soft, steps)
        got = await decode(dut, soft, base, gap)
        assert got == expected, f"{steps} steps: {sum(a != b for a, b in zip(got, expected))} bits differ"


@cocotb.test()
async def test_ties_and_extremes(dut):
    """All-zero soft values (every compare a tie) and saturated values."""
    await start(dut)
    for soft in ([0] * 60, [-8] * 60, [7] * 60, [random.choice((-8, 7)) for _ in range(60)]):
        assert await decode(dut, soft) == viterbi(soft, 30)


@cocotb.test()
async def test_noiseless_block(dut):
    await start(dut)
    info = [random.getrandbits(1) for _ in range(MAX_STEPS - 6)]
    soft = [7 if bit == 0 else -7 for bit in conv_encode(info)]
    got = await decode(dut, soft)
    assert got[:len(info)] == info
    assert got[len(info):] == [0] * 6


@cocotb.test()
async def test_bit_error_rate(dut):
    """Measured BER over AWGN with 4-bit soft values, and bit-exact against the reference."""
    await start(dut)
    rng = np.random.default_rng(random.getrandbits(32))
    blocks = 6
    results = []
    for ebn0 in (1.0, 2.0, 3.0, 4.0):
        errors = 0
        total = 0
        sigma = math.sqrt(1.0 / (2 * 0.5 * 10 ** (ebn0 / 10)))
        for _ in range(blocks):
            info = [int(b) for b in rng.integers(0, 2, MAX_STEPS - 6)]
            coded = np.array(conv_encode(info))
            received = (1.0 - 2.0 * coded) + sigma * rng.standard_normal(coded.size)
            soft = quantize(received, 3.5)
            got = await decode(dut, soft)
            assert got == viterbi(soft, MAX_STEPS)
            errors += sum(a != b for a, b in zip(got[:len(info)], info))
            total += len(info)
        results.append((ebn0, errors, total))
        dut._log.info("Eb/N0 %.1f dB: %d errors in %d bits, BER %.2e", ebn0, errors, total, errors / total)
    assert results[-1][1] / results[-1][2] < 1e-3
