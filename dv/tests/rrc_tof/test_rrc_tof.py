import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import tof_ref

LATENCY = 53
MAX32 = (1 << 32) - 1


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


class TofBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    async def start(self):
        dut = self.dut
        # reset is low before the first clock edge, so that no checker samples the
        # random start state
        dut.rst_n.value = 0
        dut.tof_start.value = 0
        dut.tof_abort.value = 0
        for name in ("ra", "rb", "da", "db"):
            getattr(dut, "tof_" + name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def tick(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1

    def drive(self, values):
        for name, value in zip(("ra", "rb", "da", "db"), values):
            getattr(self.dut, "tof_" + name).value = value

    async def run_many(self, batch):
        """Start each set of inputs in the done cycle of the one before, with scrambled
        inputs between starts, and return the results. Ends just after a clock edge."""
        dut = self.dut
        results = []
        pending = list(batch)
        age = None
        while True:
            start_now = bool(pending) and (age is None or age == LATENCY)
            if start_now:
                self.drive(pending.pop(0))
            else:
                self.drive([random.getrandbits(32) for _ in range(4)])
            dut.tof_start.value = int(start_now)
            await ReadOnly()
            if age is not None:
                done = int(dut.tof_done.value)
                if age == LATENCY:
                    assert done, "no done after the stated latency"
                    results.append(signed32(int(dut.tof_value.value)))
                else:
                    assert not done, f"done after {age} cycles"
                    assert int(dut.tof_busy.value), f"busy low {age} cycles after the start"
            if start_now:
                age = 0
            elif age == LATENCY:
                age = None
            await self.tick()
            dut.tof_start.value = 0
            if age is None:
                return results
            age += 1

    async def run(self, values):
        return (await self.run_many([values]))[0]

    async def check(self, values, label=""):
        got = await self.run(values)
        want = tof_ref.tof(*values)
        assert got == want, f"{label} Ra Rb Da Db {[hex(v) for v in values]}: {got}, expected {want}"
        return got

    async def check_many(self, batch, label=""):
        results = await self.run_many(batch)
        for values, got in zip(batch, results):
            want = tof_ref.tof(*values)
            assert got == want, f"{label} Ra Rb Da Db {[hex(v) for v in values]}: {got}, expected {want}"


@cocotb.test()
async def random_inputs(dut):
    """Uniform 32-bit intervals and intervals of random widths."""
    bench = TofBench(dut)
    await bench.start()
    for _ in range(150):
        await bench.check([random.getrandbits(32) for _ in range(4)], "uniform")
    for _ in range(150):
        values = [random.getrandbits(random.randint(0, 32)) for _ in range(4)]
        await bench.check(values, "widths")


@cocotb.test()
async def ds_twr_exchanges(dut):
    """Reply delays of 0.2 to 5 ms, ranges to 100 m, both ends within 40 ppm."""
    bench = TofBench(dut)
    await bench.start()
    worst = 0.0
    for _ in range(120):
        distance = random.uniform(0.0, 100.0)
        values = tof_ref.exchange(distance, random.uniform(2e-4, 5e-3), random.uniform(2e-4, 5e-3),
                                  random.uniform(-40, 40), random.uniform(-40, 40))
        got = await bench.check(values, f"{distance:.2f} m")
        error = abs(got / 16 * tof_ref.TICK_S * tof_ref.LIGHT_M_S - distance)
        worst = max(worst, error)
    dut._log.info("largest range error over the exchanges: %.4f m", worst)
    assert worst < 0.05


@cocotb.test()
async def corner_cases(dut):
    """Zero denominator, maximum inputs, signs and the saturation limits."""
    bench = TofBench(dut)
    await bench.start()
    cases = [
        [0, 0, 0, 0],
        [MAX32] * 4,
        [MAX32, MAX32, 0, 0],
        [0, 0, MAX32, MAX32],
        [MAX32, 0, 0, 0],
        [0, MAX32, 0, MAX32],
        [1, 1, 0, 0],
        [0, 0, 1, 1],
        [1, 0, 0, 0],
        [MAX32, MAX32, MAX32, MAX32 - 1],
        [MAX32, MAX32 - 1, MAX32, MAX32],
        [1 << 28, 1 << 28, 0, 0],
        [0, 0, 1 << 28, 1 << 28],
        [(1 << 28) - 1, (1 << 28) - 1, 0, 0],
        [0, 0, (1 << 28) + 1, (1 << 28) + 1],
        [1 << 31, 1 << 31, 0, 0],
        [3, 5, 7, 2],
        [2, 7, 5, 3],
    ]
    # quotients on and beside either limit, from Da = Db = 0 or Ra = Rb = 0
    limits = {(1 << 31) - 1: None, 1 << 31: None}
    base = 1 << 28
    for x in range(base - 64, base + 64):
        for y in range(x, x + 96):
            quotient = 16 * x * y // (x + y)
            if quotient in limits and limits[quotient] is None:
                limits[quotient] = (x, y)
    for quotient, pair in limits.items():
        if pair is not None:
            cases.append([pair[0], pair[1], 0, 0])
            cases.append([0, 0, pair[0], pair[1]])
    dut._log.info("limit quotients reached: %s", [q for q, pair in limits.items() if pair])
    assert all(pair is not None for pair in limits.values())
    for values in cases:
        await bench.check(values, "corner")
    negative = [random.getrandbits(30) for _ in range(2)] + [random.getrandbits(32) | 1 << 31 for _ in range(2)]
    assert await bench.check(negative, "negative") < 0
    assert await bench.check([MAX32, MAX32, 0, 0]) == tof_ref.TOF_MAX
    assert await bench.check([0, 0, MAX32, MAX32]) == tof_ref.TOF_MIN
    assert await bench.check([0, 0, 0, 0]) == 0


@cocotb.test()
async def back_to_back_and_abort(dut):
    """A start in the done cycle, aborts at every phase and a result held until the next done."""
    bench = TofBench(dut)
    await bench.start()
    values = [random.getrandbits(32) for _ in range(4)]
    await bench.check(values, "first")
    await bench.check_many([[random.getrandbits(32) for _ in range(4)] for _ in range(6)], "back to back")
    held = signed32(int(dut.tof_value.value))
    for _ in range(10):
        await bench.tick()
        await ReadOnly()
        assert signed32(int(dut.tof_value.value)) == held and not int(dut.tof_busy.value)
    # an abort in the cycle before done is the last that stops a run
    for delay in list(range(0, LATENCY - 1)) + [LATENCY - 2] * 3:
        await bench.tick()
        dut.tof_ra.value = random.getrandbits(32)
        dut.tof_start.value = 1
        await bench.tick()
        dut.tof_start.value = 0
        for _ in range(delay):
            await bench.tick()
        dut.tof_abort.value = 1
        await bench.tick()
        dut.tof_abort.value = 0
        await ReadOnly()
        assert not int(dut.tof_busy.value) and not int(dut.tof_done.value), f"abort after {delay} cycles"
        assert signed32(int(dut.tof_value.value)) == held, "result changed by an aborted run"
        await bench.tick()
        values = [random.getrandbits(32) for _ in range(4)]
        held = await bench.check(values, f"after abort at {delay}")
