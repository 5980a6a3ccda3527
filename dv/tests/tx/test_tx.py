import random

import cocotb
from cocotb.triggers import FallingEdge

from txbench import TxBench

ST_OK, ST_TX_LATE, ST_TX_UNDERRUN, ST_CFG_ERR = 0, 6, 10, 11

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
    """Immediate transmits: tx_ts is the RMARKER time that results."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_tx_cfg(ant_delay=random.getrandbits(16), margin=random.randint(4, 40))
    for _ in range(3):
        k, log2_spacing = random.choice(SPACINGS)
        tb.set_frame(k, log2_spacing, random.randint(1, 2), 8, random.randint(1, 2))
        coded = random_bits(3)
        counter = random.getrandbits(31)
        chips, rmarker_index = tb.expected_frame(counter, coded)
        tb.pay_bits.extend(coded)
        first_active = len(tb.active_cycles)
        arm_cycle = await tb.arm(counter=counter, immediate=True)
        await tb.wait_idle()
        await tb.cycles(4)
        # first output cycle: three cycles of set-up, the margin, then three of pipeline
        assert tb.active_cycles[first_active] == arm_cycle + tb.margin + 6
        ts = int(dut.tx_ts.value) - tb.ant_delay
        assert ts % 1024 == 0, "immediate RMARKER not on chip 0 of a cycle"
        tb.check_frame(ts // 128 - rmarker_index, chips)


@cocotb.test()
async def test_tx_late(dut):
    """A start cycle inside the setup margin gives TX_LATE and no chips."""
    tb = TxBench(dut)
    await tb.start()
    margin = random.randint(8, 60)
    tb.set_tx_cfg(margin=margin)
    tb.set_frame(31, 4, 1, 8, 1)
    chips, rmarker_index = tb.expected_frame(0, [1])
    prefix_cycles = (rmarker_index + 7) // 8
    for slack, late in ((margin, False), (margin - 1, True), (-5, True), (-100000, True)):
        tb.pay_bits.clear()
        tb.pay_bits.extend([1])
        arm_cycle = tb.now_cycle()
        # start cycle = RMARKER cycle - prefix cycles - 3, checked four cycles after the arm
        rmarker_cycle = arm_cycle + 4 + slack + prefix_cycles + 3
        seen = len(tb.chips)
        await tb.arm(rmarker_cycle * 1024 + random.randrange(1024))
        await tb.wait_idle()
        await tb.cycles(4)
        if late:
            assert tb.late_cycles and tb.late_cycles[-1] >= arm_cycle, f"slack {slack}: no TX_LATE"
            assert len(tb.chips) == seen, "chips sent for a late transmit"
            assert int(dut.tx_stat.value) >> 2 & 1
        else:
            assert not tb.late_cycles or tb.late_cycles[-1] < arm_cycle, f"slack {slack}: TX_LATE"
            assert len(tb.chips) > seen


@cocotb.test()
async def test_underrun_status(dut):
    """A payload or STS underrun ends the frame with tx_done and TX_UNDERRUN, a full frame with OK."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_frame(31, 4, 1, 8, 1)
    for case in ("full", "payload", "sts"):
        coded = random_bits(4)
        chips, rmarker_index = tb.expected_frame(0, coded)
        tb.pay_bits.clear()
        tb.pay_bits.extend(coded)
        tb.pay_ready = case != "payload"
        tb.gnt_probability = 0.0 if case == "sts" else 1.0
        rmarker_chip = (tb.now_cycle() + len(chips) // 8 + 60) * 8
        ends = len(tb.end_status)
        await tb.arm(rmarker_chip * 128, 0)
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
            assert last_cycle < rmarker_chip // 8 + 8, "frame not ended at the STS"
    tb.pay_ready = True
    tb.gnt_probability = 1.0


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
    """Soft reset stops a frame; an arm while busy is refused and flagged."""
    tb = TxBench(dut)
    await tb.start()
    tb.set_frame(31, 5, 1, 8, 1)
    coded = random_bits(4)
    chips, rmarker_index = tb.expected_frame(0, coded)
    tb.pay_bits.extend(coded)
    rmarker_chip = (tb.now_cycle() + len(chips) // 8 + 100) * 8
    await tb.arm(rmarker_chip * 128, 0)
    await tb.cycles(150)
    await tb.arm(rmarker_chip * 128 + 4096, 5)
    assert int(dut.tx_stat.value) >> 5 & 1, "arm while busy not flagged"
    await tb.cycles(100)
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
