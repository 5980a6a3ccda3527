import random

import cocotb
from cocotb.triggers import FallingEdge

from txbench import TxBench

ST_OK, ST_TX_LATE, ST_KEY_NOT_READY, ST_TX_UNDERRUN, ST_CFG_ERR = 0, 6, 7, 10, 11
MARGIN_MIN = 10
# two blocks from the modelled key unit, with a grant every cycle, before the generator starts
PREFETCH_CYCLES = 40
# pulses beyond two blocks, so that an STS needs a third
THREE_BLOCKS = 256

SPACINGS = ((127, 2), (127, 3), (31, 4), (31, 5))


def random_bits(count):
    return [random.getrandbits(1) for _ in range(count)]


async def delayed_frame(tb, offset=None, lead_cycles=None, coded=None, counter=None, release=None):
    """One delayed transmit, checked chip by chip; returns the programmed RMARKER chip."""
    coded = coded if coded is not None else random_bits(random.randint(2, 6))
    counter = counter if counter is not None else random.getrandbits(31)
    chips, rmarker_index = tb.expected_frame(counter, coded)
    tb.pay_bits.extend(coded)
    lead = lead_cycles if lead_cycles is not None else len(chips) // 8 + random.randint(40, 200)
    offset = offset if offset is not None else random.randrange(8)
    rmarker_chip = (tb.now_cycle() + lead) * 8 + offset
    ticks = rmarker_chip * 128 + random.randrange(128)
    await tb.arm(ticks, counter, release=release)
    await tb.wait_idle()
    await tb.cycles(4)
    tb.check_frame(rmarker_chip - rmarker_index, chips)
    assert int(tb.dut.tx_ts.value) == (ticks & ~127) + tb.ant_delay
    assert not tb.pay_bits, "coded bits left over"
    return rmarker_chip, chips, rmarker_index


@cocotb.test()
async def test_frame_formats(dut):
    """Every spacing, SFD of 8 and 16, STS of one to three symbols, bit-true."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_tx_cfg(ant_delay=random.getrandbits(16))
    tb.set_map(random.sample(range(128), 128))
    n_sts_choices = [1, 2, 3, 1, 2, 3, 1, 2]
    for index, (k, log2_spacing) in enumerate(SPACINGS):
        for n_sfd in (8, 16):
            n_sts = n_sts_choices[2 * index + n_sfd // 16]
            n_pre = random.randint(1, 3)
            tb.set_frame(k, log2_spacing, n_pre, n_sfd, n_sts)
            await delayed_frame(tb)
            dut._log.info("k %d, L %d, pre %d, sfd %d, sts %d: bit-true", k, 1 << log2_spacing,
                          n_pre, n_sfd, n_sts)


@cocotb.test()
async def test_rmarker_timing(dut):
    """Delayed transmits at every chip offset: RMARKER on the programmed chip."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_tx_cfg(ant_delay=random.getrandbits(16))
    tb.set_map(random.sample(range(128), 128))
    offsets = [offset for offset in range(8) for _ in range(6)]
    random.shuffle(offsets)
    on_chip = 0
    for count, offset in enumerate(offsets):
        k, log2_spacing = random.choice(SPACINGS)
        tb.set_frame(k, log2_spacing, 1, random.choice((8, 16)), random.randint(1, 2))
        programmed, chips, rmarker_index = await delayed_frame(tb, offset=offset)
        measured = tb.measured_rmarker(chips, rmarker_index, programmed)
        on_chip += measured == programmed
    fraction = on_chip / len(offsets)
    line = f"RMARKER on the programmed chip: {on_chip} of {len(offsets)} delayed transmits ({fraction:.3f})"
    dut._log.info(line)
    with open("tx_timing.txt", "w") as handle:
        handle.write(line + "\n")
    assert on_chip == len(offsets)


@cocotb.test()
async def test_immediate(dut):
    """Immediate transmits: first chip 10 cycles after the arm, or once the STS blocks are in; MARGIN plays no part."""
    tb = TxBench(dut)
    await tb.start()
    for margin, n_sts in ((random.randint(MARGIN_MIN, 80), 0), (random.randint(0, 80), random.randint(1, 2)),
                          (random.randint(0, 80), 0), (MARGIN_MIN, 1)):
        tb.set_tx_cfg(ant_delay=random.getrandbits(16), margin=margin)
        k, log2_spacing = random.choice(SPACINGS)
        tb.set_frame(k, log2_spacing, random.randint(1, 2), 8, n_sts)
        coded = random_bits(3)
        counter = random.getrandbits(31)
        chips, rmarker_index = tb.expected_frame(counter, coded)
        tb.pay_bits.extend(coded)
        first_active = len(tb.active_cycles)
        ends = len(tb.end_status)
        requests = len(tb.requests)
        arm_cycle = await tb.arm(counter=counter, immediate=True)
        await tb.wait_idle()
        await tb.cycles(4)
        label = f"margin {margin}, {n_sts} STS symbols"
        assert tb.end_status[ends:] == [("done", ST_OK)], f"{label}: ends {tb.end_status[ends:]}"
        first = tb.active_cycles[first_active]
        if n_sts == 0:
            assert first == arm_cycle + MARGIN_MIN, f"{label}: first chip {first - arm_cycle} cycles after the arm"
        else:
            # the last prefetch answer comes key_latency cycles after its grant, three cycles of generator follow
            assert first > arm_cycle + MARGIN_MIN, f"{label}: started before the STS blocks were in"
            assert first <= arm_cycle + 2 * tb.key_latency + 10, f"{label}: first chip {first - arm_cycle} cycles after the arm"
        assert len(tb.requests) > requests or n_sts == 0
        ts = int(dut.tx_ts.value) - tb.ant_delay
        assert ts % 1024 == 0, "immediate RMARKER not on chip 0 of a cycle"
        tb.check_frame(ts // 128 - rmarker_index, chips)


@cocotb.test()
async def test_tx_late(dut):
    """TX_LATE exactly when the first chip is due less than MARGIN cycles after the arm cycle."""
    tb = TxBench(dut)
    await tb.start()
    margin = random.randint(PREFETCH_CYCLES, 80)
    tb.set_tx_cfg(margin=margin)
    # an odd number of 4-chip slots before the RMARKER (K 31 or 127, L 4, nine symbols) starts
    # the frame on lane 4 of the generator, so offsets 4 to 7 carry its first chip into the next cycle
    cases = [(k, log2_spacing, n_pre, slack, lane) for k, log2_spacing, n_pre in ((31, 4, 2), (31, 2, 1), (127, 2, 1))
             for slack in (0, -1) for lane in (0, 3, 4, 7)]
    cases += [(127, 3, 2, slack, random.randrange(8)) for slack in (1, -5)]
    for k, log2_spacing, n_pre, slack, lane in cases:
        tb.set_frame(k, log2_spacing, n_pre, 8, 1)
        chips, rmarker_index = tb.expected_frame(0, [1])
        tb.pay_bits.clear()
        tb.pay_bits.extend([1])
        arm_cycle = tb.now_cycle()
        first_cycle = arm_cycle + margin + slack
        rmarker_chip = first_cycle * 8 + lane + rmarker_index
        late = slack < 0
        seen = len(tb.chips)
        ends = len(tb.end_status)
        active_before = len(tb.active_cycles)
        await tb.arm(rmarker_chip * 128 + random.randrange(128))
        await tb.wait_idle()
        await tb.cycles(4)
        label = f"k {k}, L {1 << log2_spacing}, offset {rmarker_chip % 8}, first chip {slack} after the margin"
        if late:
            assert tb.end_status[ends:] == [("late", ST_TX_LATE)], f"{label}: ends {tb.end_status[ends:]}"
            assert len(tb.chips) == seen, f"{label}: chips sent for a late transmit"
            assert int(dut.tx_stat.value) >> 2 & 1
        else:
            assert tb.end_status[ends:] == [("done", ST_OK)], f"{label}: ends {tb.end_status[ends:]}"
            assert tb.active_cycles[active_before] == first_cycle, f"{label}: first active cycle"
            tb.check_frame(rmarker_chip - rmarker_index, chips)


@cocotb.test()
async def test_margin_floor(dut):
    """MARGIN below the floor acts as the floor."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_tx_cfg(margin=random.randint(0, MARGIN_MIN - 1))
    # no STS, so that the prefetch does not bound the start
    tb.set_frame(31, 4, 1, 8, 0)
    chips, rmarker_index = tb.expected_frame(0, [1])
    for slack in (0, -1):
        tb.pay_bits.clear()
        tb.pay_bits.extend([1])
        arm_cycle = tb.now_cycle()
        rmarker_chip = (arm_cycle + MARGIN_MIN + slack) * 8 + rmarker_index
        ends = len(tb.end_status)
        await tb.arm(rmarker_chip * 128)
        await tb.wait_idle()
        await tb.cycles(4)
        expected = ("late", ST_TX_LATE) if slack < 0 else ("done", ST_OK)
        assert tb.end_status[ends:] == [expected], f"slack {slack}: ends {tb.end_status[ends:]}"


@cocotb.test()
async def test_cfg_error(dut):
    """A frame-format block out of range or a time 2^29 or more cycles ahead ends as CFG_ERR."""
    tb = TxBench(dut)
    await tb.start()
    margin = random.randint(MARGIN_MIN, 40)
    tb.set_tx_cfg(margin=margin)
    good = (31, 4, 1, 8, 1)
    cases = [("LLOG2 0", (31, 0, 1, 8, 1)), ("LLOG2 1", (31, 1, 1, 8, 1)),
             ("LLOG2 6", (31, 6, 1, 8, 1)), ("LLOG2 7", (31, 7, 1, 8, 1)),
             ("K L/4 256", (64, 4, 1, 8, 1)), ("K L/4 508", (127, 4, 1, 8, 1)),
             ("K L/4 1016", (127, 5, 1, 8, 1)), ("K 0", (0, 2, 1, 8, 1)),
             ("NSFD 17", (31, 4, 1, 17, 1)), ("NSFD 31", (31, 4, 1, 31, 1)),
             ("no preamble or SFD", (31, 4, 0, 0, 1))]
    for immediate in (False, True):
        for name, fields in cases:
            k, log2_spacing, n_pre, n_sfd, n_sts = fields
            tb.set_frame(k, log2_spacing, n_pre, n_sfd, n_sts, code=[1] * 127, sfd=[1] * 16)
            tb.pay_bits.clear()
            tb.pay_bits.extend([1])
            seen = len(tb.chips)
            ends = len(tb.end_status)
            ahead = random.randint(margin + 2000, 1 << 20)
            await tb.arm((tb.now_cycle() + ahead) * 1024, immediate=immediate)
            await tb.wait_idle(limit=20)
            await tb.cycles(4)
            label = f"{name}, {'immediate' if immediate else 'delayed'}"
            assert tb.end_status[ends:] == [("late", ST_CFG_ERR)], f"{label}: ends {tb.end_status[ends:]}"
            assert len(tb.chips) == seen, f"{label}: chips sent"
            assert int(dut.tx_stat.value) >> 7 & 1, f"{label}: status bit"

    # the largest legal formats still go out
    for fields in ((127, 3, 1, 16, 1), (31, 5, 1, 16, 1)):
        tb.set_frame(*fields)
        tb.pay_bits.clear()
        await delayed_frame(tb)

    # programmed time against the 2^29-cycle horizon, counted from the arm cycle
    tb.set_frame(*good)
    chips, rmarker_index = tb.expected_frame(0, [1])
    # from 2^29 to 2^30 - 2^20 cycles ahead is refused, beyond that the time is past
    cases = ((1 << 29, ST_CFG_ERR), ((1 << 30) - (1 << 20) - 1, ST_CFG_ERR), ((1 << 30) - (1 << 20), ST_TX_LATE),
             ((1 << 30) - 1, ST_TX_LATE), ((1 << 30) - 100000, ST_TX_LATE), ((1 << 29) - 1, None))
    for ahead, expected in cases:
        tb.pay_bits.clear()
        tb.pay_bits.extend([1])
        ends = len(tb.end_status)
        arm_cycle = tb.now_cycle()
        rmarker_cycle = (arm_cycle + ahead) % (1 << 30)
        await tb.arm(rmarker_cycle * 1024 + random.randrange(1024))
        if expected is None:
            # accepted: waiting for its start, then stopped by an abort
            await tb.cycles(20)
            assert int(dut.tx_busy.value) and not tb.end_status[ends:], f"{ahead} ahead: {tb.end_status[ends:]}"
            await tb.pulse("rrc_abort")
            await tb.cycles(2)
            assert not int(dut.tx_busy.value)
        else:
            await tb.wait_idle(limit=20)
            await tb.cycles(4)
            assert tb.end_status[ends:] == [("late", expected)], f"{ahead} ahead: ends {tb.end_status[ends:]}"


@cocotb.test()
async def test_underrun_status(dut):
    """A payload or STS underrun ends the frame with tx_done and TX_UNDERRUN, a full frame with OK."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_tx_cfg(margin=PREFETCH_CYCLES)
    # enough STS symbols for three blocks, so the third is missing once grants stop
    tb.set_frame(31, 4, 1, 8, THREE_BLOCKS // tb.sts_pulses + 1)
    for case in ("full", "payload", "sts"):
        coded = random_bits(4)
        chips, rmarker_index = tb.expected_frame(0, coded)
        tb.pay_bits.clear()
        tb.pay_bits.extend(coded)
        tb.pay_ready = case != "payload"
        tb.gnt_probability = 1.0
        rmarker_chip = (tb.now_cycle() + len(chips) // 8 + 60) * 8
        ends = len(tb.end_status)
        requests = len(tb.requests)
        await tb.arm(rmarker_chip * 128, 0)
        if case == "sts":
            while len(tb.requests) < requests + 2:
                await FallingEdge(dut.clk)
            tb.gnt_probability = 0.0
        await tb.wait_idle()
        await tb.cycles(4)
        expected = ST_OK if case == "full" else ST_TX_UNDERRUN
        assert tb.end_status[ends:] == [("done", expected)], f"{case}: ends {tb.end_status[ends:]}"
        bit = {"full": None, "payload": 4, "sts": 3}[case]
        if bit is not None:
            assert int(dut.tx_stat.value) >> bit & 1, f"{case}: underrun flag"
        last_cycle = tb.done_cycles[-1] - 1
        if case == "payload":
            assert last_cycle < (rmarker_chip - rmarker_index + len(chips)) // 8, "frame not cut short"
        if case == "sts":
            assert rmarker_chip // 8 + 250 < last_cycle < rmarker_chip // 8 + 270, "frame not ended at block 3"
    tb.pay_ready = True
    tb.gnt_probability = 1.0


@cocotb.test()
async def test_sts_not_ready(dut):
    """STS blocks missing when the generator starts: TX_LATE, or KEY_NOT_READY after a key error."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_tx_cfg(margin=MARGIN_MIN)
    tb.set_frame(31, 4, 1, 8, 2)
    cases = (("slow", ST_TX_LATE, "late"), ("key error", ST_KEY_NOT_READY, "late"),
             ("key error on air", ST_KEY_NOT_READY, "done"))
    counter = 100
    for case, status, end in cases:
        tb.gnt_probability = 0.0 if case == "slow" else 1.0
        # the first block fails before the start, the third on air
        tb.error_counters = {"slow": set(), "key error": {counter}, "key error on air": {counter + 2}}[case]
        tb.set_frame(31, 4, 1, 8, THREE_BLOCKS // tb.sts_pulses + 1 if end == "done" else 2)
        tb.pay_bits.clear()
        tb.pay_bits.extend([1, 0])
        chips, rmarker_index = tb.expected_frame(counter, [1, 0])
        lead = 60 if end == "late" else len(chips) // 8 + 60
        first_cycle = tb.now_cycle() + lead
        rmarker_chip = first_cycle * 8 + rmarker_index
        seen = len(tb.chips)
        ends = len(tb.end_status)
        await tb.arm(rmarker_chip * 128, counter)
        await tb.wait_idle()
        await tb.cycles(4)
        assert tb.end_status[ends:] == [(end, status)], f"{case}: ends {tb.end_status[ends:]}"
        if end == "late":
            assert len(tb.chips) == seen, f"{case}: chips sent"
            assert tb.late_cycles[-1] <= first_cycle, f"{case}: late after the first chip was due"
        counter += 10
    tb.gnt_probability = 1.0
    tb.error_counters = set()


@cocotb.test()
async def test_abort_in_arm_cycle(dut):
    """Abort or soft reset in the arm cycle wins: nothing sent, neither tx_done nor tx_late."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_frame(31, 4, 1, 8, 1)
    for flush in ("rrc_abort", "srst", "rrc_abort"):
        for immediate in (True, False):
            chips, rmarker_index = tb.expected_frame(0, [1])
            tb.pay_bits.clear()
            tb.pay_bits.extend([1])
            seen = len(tb.chips)
            ends = len(tb.end_status)
            getattr(dut, flush).value = 1
            await tb.arm((tb.now_cycle() + 200) * 1024 + rmarker_index * 128, 0, immediate=immediate)
            getattr(dut, flush).value = 0
            assert not int(dut.tx_busy.value), f"{flush}: arm taken"
            await tb.cycles(400)
            assert len(tb.chips) == seen and not tb.end_status[ends:], f"{flush}: {tb.end_status[ends:]}"
            assert not int(dut.sts_stat.value) & 1, f"{flush}: STS unit armed"
    tb.pay_bits.clear()
    await delayed_frame(tb)


@cocotb.test()
async def test_abort_mid_frame(dut):
    """rrc_abort in mid-frame: silent within two cycles, no tx_done, next frame intact."""
    tb = TxBench(dut)
    await tb.start()
    for section in ("preamble", "sts", "data", "wait"):
        tb.set_frame(31, 4, 2, 8, 2)
        coded = random_bits(6)
        counter = random.getrandbits(31)
        chips, rmarker_index = tb.expected_frame(counter, coded)
        tb.pay_bits.clear()
        tb.pay_bits.extend(coded)
        lead = len(chips) // 8 + 50
        rmarker_chip = (tb.now_cycle() + lead) * 8 + random.randrange(8)
        await tb.arm(rmarker_chip * 128, counter)
        first_cycle = (rmarker_chip - rmarker_index) // 8
        target = {"preamble": first_cycle + 20, "sts": rmarker_chip // 8 + 30,
                  "data": (rmarker_chip - rmarker_index + len(chips)) // 8 - 20,
                  "wait": first_cycle - 10}[section]
        while tb.now_cycle() < target:
            await FallingEdge(dut.clk)
        done_before = len(tb.done_cycles)
        dut.rrc_abort.value = 1
        await FallingEdge(dut.clk)
        dut.rrc_abort.value = 0
        await FallingEdge(dut.clk)
        assert not int(dut.tx_active.value) and not int(dut.tx_chip.value), section
        assert not int(dut.tx_busy.value)
        await tb.cycles(50)
        assert len(tb.done_cycles) == done_before, "tx_done after an abort"
        assert int(dut.tx_stat.value) >> 6 & 1, "aborted status bit"

    tb.pay_bits.clear()
    tb.set_frame(127, 2, 1, 8, 1)
    await delayed_frame(tb)


@cocotb.test()
async def test_soft_reset_and_busy_arm(dut):
    """Soft reset stops a frame in its wait and on air, and the next frame is intact."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_frame(31, 5, 1, 8, 1)
    coded = random_bits(4)
    chips, rmarker_index = tb.expected_frame(0, coded)
    tb.pay_bits.extend(coded)
    rmarker_chip = (tb.now_cycle() + len(chips) // 8 + 100) * 8
    await tb.arm(rmarker_chip * 128, 0)
    await tb.cycles(150)
    assert int(dut.tx_busy.value) and not int(dut.tx_active.value)
    dut.srst.value = 1
    await tb.cycles(4)
    dut.srst.value = 0
    await FallingEdge(dut.clk)
    assert not int(dut.tx_active.value) and not int(dut.tx_busy.value)
    tb.pay_bits.clear()
    tb.pay_bits.extend(coded)
    rmarker_chip = (tb.now_cycle() + len(chips) // 8 + 100) * 8
    await tb.arm(rmarker_chip * 128, 0)
    while tb.now_cycle() < rmarker_chip // 8 + 20:
        await FallingEdge(dut.clk)
    assert int(dut.tx_active.value)
    dut.srst.value = 1
    await tb.cycles(4)
    dut.srst.value = 0
    await FallingEdge(dut.clk)
    assert not int(dut.tx_active.value) and not int(dut.tx_busy.value)
    tb.pay_bits.clear()
    await delayed_frame(tb)


@cocotb.test()
async def test_arm_after_reset(dut):
    """Soft and hardware reset in mid-frame, then an arm in the first cycle after each."""
    tb = TxBench(dut)
    await tb.start()
    for reset, active in (("srst", 1), ("rst_n", 0)):
        tb.set_frame(127, 2, 1, 8, 2)
        coded = random_bits(4)
        chips, rmarker_index = tb.expected_frame(7, coded)
        tb.pay_bits.extend(coded)
        rmarker_chip = (tb.now_cycle() + len(chips) // 8 + 60) * 8 + random.randrange(8)
        await tb.arm(rmarker_chip * 128, 7)
        while tb.now_cycle() < rmarker_chip // 8 + 10:
            await FallingEdge(dut.clk)
        assert int(dut.tx_active.value)
        getattr(dut, reset).value = active
        await tb.cycles(3)
        assert not int(dut.tx_active.value) and not int(dut.tx_chip.value), reset
        if reset == "rst_n":
            tb.forget_history()
        tb.pay_bits.clear()
        tb.set_frame(31, 4, 1, 16, 1)
        await delayed_frame(tb, release=(reset, 1 - active))


@cocotb.test()
async def test_model_frame(dut):
    """Whole frames with a payload, against the reference model's frame builder."""
    from npl_model import frame as model_frame

    tb = TxBench(dut)
    await tb.start()
    for k, log2_spacing in ((127, 2), (31, 5)):
        config = model_frame.FrameConfig(
            k=k, l_log2=log2_spacing, n_pre=2, n_sfd=8, n_sts=2, cir_taps=8 * tb.sts_pulses,
            sts_map=random.sample(range(128), 128), sts_key=tb.key, upper96=tb.upper96,
            sts_counter=random.getrandbits(31), payload=bytes(random.getrandbits(8) for _ in range(2)))
        model = model_frame.build_chips(config)
        tb.set_map(config.sts_map)
        tb.set_frame(k, log2_spacing, config.n_pre, config.n_sfd, config.n_sts,
                     code=list(config.code), sfd=list(config.sfd[:16]))
        tb.pay_bits.extend(model.coded)
        rmarker_chip = (tb.now_cycle() + len(model.chips) // 8 + 80) * 8 + random.randrange(8)
        await tb.arm(rmarker_chip * 128 + random.randrange(128), config.sts_counter)
        await tb.wait_idle(limit=200_000)
        await tb.cycles(4)
        tb.check_frame(rmarker_chip - model.rmarker, model.chips)
        dut._log.info("k %d: %d chips equal to the model's frame", k, len(model.chips))
