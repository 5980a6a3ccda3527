import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import pick_ref
from pick_ref import HALF, TS_MASK

LATENCY = 3
SESSIONS = int(os.environ.get("NPL_SESSIONS", "8"))


class PickBench:
    def __init__(self, dut):
        self.dut = dut
        self.history = []
        self.checked = 0
        self.in_window = 0

    async def start(self):
        dut = self.dut
        assert len(dut.sess_valid) == SESSIONS, "build and test disagree on SESSIONS"
        # reset is low before the first clock edge, so that no checker samples the
        # random start state
        dut.rst_n.value = 0
        dut.sess_valid.value = 0
        dut.sess_time.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def stream(self, sets):
        """Drive one set of inputs every cycle and check every output against the
        inputs of LATENCY cycles before."""
        dut = self.dut
        self.history = []
        queue = list(sets) + [None] * LATENCY
        for item in queue:
            valid, times = item if item else ([0] * SESSIONS, [0] * SESSIONS)
            dut.sess_valid.value = sum(v << s for s, v in enumerate(valid))
            dut.sess_time.value = sum(t << (40 * s) for s, t in enumerate(times))
            self.history.append((valid, times))
            await ReadOnly()
            if len(self.history) > LATENCY:
                self.check(*self.history[-1 - LATENCY])
            await RisingEdge(dut.clk)

    def check(self, valid, times):
        dut = self.dut
        any_valid = int(dut.pick_any.value)
        assert any_valid == int(any(valid)), f"any {any_valid} for valid {valid}"
        self.checked += 1
        if not any_valid:
            return
        index = int(dut.pick_index.value)
        picked = int(dut.pick_time.value)
        rule = pick_ref.tree(valid, times)
        assert index == rule[1] and picked == rule[2], \
            f"picked {index} at {picked:#x}, expected {rule[1]} at {rule[2]:#x}: {valid} {[hex(t) for t in times]}"
        first = pick_ref.earliest(valid, times)
        if first is not None and window(valid, times) < HALF:
            self.in_window += 1
            assert index == first, f"picked {index}, earliest is {first}"


def window(valid, times):
    """Spread of the valid times, measured forward from the earliest."""
    live = [t for v, t in zip(valid, times) if v]
    return min(max((t - base) & TS_MASK for t in live) for base in live)


def near(base, spread):
    return (base + random.randrange(spread)) & TS_MASK


def random_set(kind):
    valid = [random.random() < 0.7 for _ in range(SESSIONS)]
    if kind == "any":
        times = [random.getrandbits(40) for _ in range(SESSIONS)]
    elif kind == "wrap":
        base = (TS_MASK - random.randrange(1 << 20)) & TS_MASK
        times = [near(base, 1 << 21) for _ in range(SESSIONS)]
    elif kind == "window":
        base = random.getrandbits(40)
        times = [near(base, HALF - 1) for _ in range(SESSIONS)]
    elif kind == "ties":
        base = random.getrandbits(40)
        times = [near(base, 3) for _ in range(SESSIONS)]
    else:
        base = random.getrandbits(40)
        times = [base] * SESSIONS
    return [int(v) for v in valid], times


@cocotb.test()
async def random_streams(dut):
    """Random, wrapped, windowed and tied times, new inputs in every cycle."""
    bench = PickBench(dut)
    await bench.start()
    kinds = ["any", "wrap", "window", "ties", "equal"]
    sets = [random_set(random.choice(kinds)) for _ in range(3000)]
    await bench.stream(sets)
    dut._log.info("%d outputs checked, %d against the earliest rule", bench.checked, bench.in_window)
    assert bench.in_window > 1000


@cocotb.test()
async def directed_sets(dut):
    """No session valid, one valid at a time, the half-range boundary and all ties."""
    bench = PickBench(dut)
    await bench.start()
    sets = [([0] * SESSIONS, [random.getrandbits(40) for _ in range(SESSIONS)])]
    for s in range(SESSIONS):
        valid = [int(o == s) for o in range(SESSIONS)]
        sets.append((valid, [random.getrandbits(40) for _ in range(SESSIONS)]))
    base = random.getrandbits(40)
    sets.append(([1] * SESSIONS, [base] * SESSIONS))
    for step in (HALF - 1, HALF, HALF + 1, 1, TS_MASK):
        times = [base] * SESSIONS
        times[-1] = (base - step) & TS_MASK
        sets.append(([1] * SESSIONS, times))
        sets.append(([1] * SESSIONS, list(reversed(times))))
    times = [(TS_MASK - s) & TS_MASK for s in range(SESSIONS)]
    sets.append(([1] * SESSIONS, times))
    sets.append(([1] * SESSIONS, [(t + 2) & TS_MASK for t in times]))
    await bench.stream(sets)


@cocotb.test()
async def reset_in_stream(dut):
    """A reset between two streams leaves no pick from before it."""
    bench = PickBench(dut)
    await bench.start()
    await bench.stream([random_set("window") for _ in range(20)])
    dut.sess_valid.value = (1 << SESSIONS) - 1
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(LATENCY - 1):
        await ReadOnly()
        assert not int(dut.pick_any.value)
        await RisingEdge(dut.clk)
    await bench.stream([random_set("wrap") for _ in range(20)])
