import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer


def expected(num, den, quo_w):
    """Quotient and over flag by Python integers: over when the quotient needs more than quo_w bits."""
    if den == 0 or num >= den << quo_w:
        return None
    return num // den


class DivBench:
    def __init__(self, dut):
        self.dut = dut
        self.num_w = len(dut.div_num)
        self.den_w = len(dut.div_den)
        self.quo_w = len(dut.div_quo)
        self.latency = self.quo_w + 2

    async def start(self):
        dut = self.dut
        # reset is low before the first clock edge, so that no checker samples the
        # random start state
        dut.rst_n.value = 0
        dut.div_start.value = 0
        dut.div_abort.value = 0
        dut.div_num.value = 0
        dut.div_den.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def scramble(self):
        self.dut.div_num.value = random.getrandbits(self.num_w)
        self.dut.div_den.value = random.getrandbits(self.den_w)

    async def run_many(self, batch):
        """Start each pair in the done cycle of the one before, with other inputs between
        starts, and check busy, done and the latency. Ends just after a clock edge."""
        dut = self.dut
        results = []
        pending = list(batch)
        age = None
        while True:
            start_now = bool(pending) and (age is None or age == self.latency)
            if start_now:
                num, den = pending.pop(0)
                dut.div_num.value = num
                dut.div_den.value = den
            else:
                self.scramble()
            dut.div_start.value = int(start_now)
            await ReadOnly()
            if age is not None:
                done = int(dut.div_done.value)
                if age == self.latency:
                    assert done, "no done after the stated latency"
                    over = int(dut.div_over.value)
                    results.append(None if over else int(dut.div_quo.value))
                else:
                    assert not done, f"done after {age} cycles"
                    assert int(dut.div_busy.value) == int(age > 0), f"busy wrong {age} cycles after the start"
            if start_now:
                age = 0
            elif age == self.latency:
                age = None
            await RisingEdge(dut.clk)
            dut.div_start.value = 0
            if age is None:
                return results
            age += 1

    async def check_many(self, batch, label):
        results = await self.run_many(batch)
        for (num, den), got in zip(batch, results):
            want = expected(num, den, self.quo_w)
            assert got == want, f"{label} {num:#x} / {den:#x}: {got}, expected {want}"


@cocotb.test()
async def random_divisions(dut):
    """Quotients that fit, spread over all widths, and numerators above the range."""
    bench = DivBench(dut)
    await bench.start()
    batch = []
    for _ in range(300):
        den = random.getrandbits(random.randint(1, bench.den_w))
        quotient = random.getrandbits(random.randint(0, bench.quo_w))
        num = den * quotient + (random.randrange(den) if den else 0)
        batch.append((num, den))
    for _ in range(100):
        batch.append((random.getrandbits(bench.num_w), random.getrandbits(bench.den_w)))
    await bench.check_many(batch, "random")


@cocotb.test()
async def limits(dut):
    """Zero and full-scale operands, and numerators on either side of the largest quotient."""
    bench = DivBench(dut)
    await bench.start()
    num_max = (1 << bench.num_w) - 1
    den_max = (1 << bench.den_w) - 1
    quo_max = (1 << bench.quo_w) - 1
    cases = [(0, 1), (0, den_max), (1, 1), (num_max, den_max), (num_max, 1), (0, 0), (num_max, 0),
             (den_max * quo_max, den_max), (den_max * quo_max + den_max - 1, den_max),
             (den_max << bench.quo_w, den_max), (quo_max, 1), (quo_max + 1, 1)]
    for _ in range(40):
        den = random.randint(1, den_max)
        top = den << bench.quo_w
        cases += [(top - 1, den), (top, den), (min(top + 1, num_max), den)]
    await bench.check_many(cases, "limit")
    for num, den in cases:
        if den == 0 or num >= den << bench.quo_w:
            assert expected(num, den, bench.quo_w) is None


@cocotb.test()
async def abort_every_cycle(dut):
    """An abort in every cycle of a run stops it with no done, and the next run is whole."""
    bench = DivBench(dut)
    await bench.start()
    await bench.check_many([(1000, 7)], "first")
    for delay in range(bench.latency - 1):
        dut.div_num.value = random.getrandbits(bench.num_w)
        dut.div_den.value = random.getrandbits(bench.den_w) | 1
        dut.div_start.value = 1
        await RisingEdge(dut.clk)
        dut.div_start.value = 0
        for _ in range(delay):
            await RisingEdge(dut.clk)
        dut.div_abort.value = 1
        await RisingEdge(dut.clk)
        dut.div_abort.value = 0
        for _ in range(bench.latency):
            await ReadOnly()
            assert not int(dut.div_done.value) and not int(dut.div_busy.value), f"abort after {delay} cycles"
            await RisingEdge(dut.clk)
    await bench.check_many([(12345, 67), (0, 3)], "after aborts")
