import cocotb

from rrc_bench import (
    ABORTED, CMD_ABORT, CMD_RX_ARM, CMD_SRST, CMD_TX_ARM, CMD_ZEROIZE, Frame, KEY_NOT_READY,
    NO_FRAME, OK, RX_RESERVE, RrcBench, TICKS_PER_CYCLE, TS_MASK, TX_LATE, TX_RESERVE, TYPE_RX,
    TYPE_TX,
)

FRAME_KINDS = ["ok", "sts_fail", "crc_error", "phr_error", "sfd_timeout", "no_frame"]


def check_rx_record(record, frame, sess):
    status, words = frame.expected()
    assert record.rtype == TYPE_RX, record
    assert record.status == status, f"{frame.kind}: status {record.status}, expected {status}"
    assert record.session == sess, record
    assert record.length == len(words), f"{frame.kind}: length {record.length}, expected {len(words)}"
    for index, (got, want) in enumerate(zip(record.words, words)):
        assert got == want, f"{frame.kind}: word {index} is {got:#010x}, expected {want:#010x}"


def check_single_operation(bench, need):
    assert len(bench.reservations) == 1 and bench.reservations[0][1] == need, bench.reservations
    assert len(bench.records) == 1, bench.records
    unused = need - 1 - bench.records[0].length
    assert len(bench.releases) == 1 and bench.releases[0][1] == unused, bench.releases
    last_push = bench.records[0].cycle + bench.records[0].length
    assert bench.releases[0][0] == last_push + 1, "release is not in the cycle after the last word"


@cocotb.test()
async def rx_record_per_status(dut):
    """Every receive outcome gives one RX record whose words match the modelled datapath."""
    bench = RrcBench(dut)
    await bench.start()
    for number, kind in enumerate(FRAME_KINDS * 3):
        frame = Frame(bench.rng, kind)
        sess = bench.rng.randrange(bench.sessions)
        ctr = bench.rng.getrandbits(32)
        before = len(bench.records)
        bench.arm_rx(frame, sess=sess, ctr=ctr, rx_imm=True, timeout=frame.detect + 20)
        await bench.until_idle()
        assert len(bench.records) == before + 1, f"{kind}: {len(bench.records) - before} records"
        check_rx_record(bench.records[-1], frame, sess)
        assert bench.sts_arms[-1][1:] == (sess, ctr, 0), bench.sts_arms[-1]
        assert bench.bounds[-1] == (bench.reservations[-1][0], 1 << sess), "no block boundary at the arm"
        assert len(bench.sts_arms) == number + 1
    bench.check_sequence()
    assert bench.stat(2) == len(bench.records)


@cocotb.test()
async def rx_window_timing(dut):
    """The window opens in the first cycle at or after RX_TIME and stays open RX_TIMEOUT cycles."""
    bench = RrcBench(dut)
    await bench.start()
    for case in range(12):
        lead = bench.rng.randint(5, 60)
        offset = bench.rng.randrange(TICKS_PER_CYCLE)
        timeout = bench.rng.choice([0, 1, 2, bench.rng.randint(3, 80)])
        rx_time = (bench.time_at(bench.cycle + lead) + offset) & TS_MASK
        if case % 4 == 3:
            rx_time = (bench.now - bench.rng.randint(1, 1 << 30)) & TS_MASK
        command_cycle = bench.cycle + 1
        bench.arm_rx(Frame(bench.rng, "no_frame"), rx_time=rx_time, rx_imm=False, timeout=timeout)
        await bench.until_idle()

        on_cycles = [c for c, on in bench.rx_on if on and c > command_cycle]
        assert on_cycles, "window never opened"
        first = on_cycles[0]
        if case % 4 == 3:
            assert first == command_cycle + 4, f"past window opened at +{first - command_cycle}"
        else:
            assert bench.time_at(first) >= rx_time > bench.time_at(first - 1), (
                f"window opened at {bench.time_at(first):#x} for {rx_time:#x}"
            )
        assert len(on_cycles) == max(timeout, 1), f"window of {len(on_cycles)} cycles, {timeout} set"
        assert on_cycles[-1] - first == len(on_cycles) - 1, "window not contiguous"
        assert bench.rx_arms[-1] == first
        assert bench.rx_stops[-1] == on_cycles[-1] + 1
        assert bench.records[-1].status == NO_FRAME and bench.records[-1].length == 0
        bench.rx_on.clear()


@cocotb.test()
async def rx_frame_past_window(dut):
    """A preamble detected before the window ends keeps the receiver on until the frame ends."""
    bench = RrcBench(dut)
    await bench.start()
    for kind in ["ok", "crc_error", "sfd_timeout"]:
        frame = Frame(bench.rng, kind, detect=6)
        bench.arm_rx(frame, rx_imm=True, timeout=8)
        await bench.until_idle()
        check_rx_record(bench.records[-1], frame, 0)
        assert not bench.rx_stops, "window end stopped a detected frame"


@cocotb.test()
async def tx_records(dut):
    """TX arms pass time and mode to the transmitter and end in a TX or TX_LATE record."""
    bench = RrcBench(dut)
    await bench.start()
    for number in range(10):
        sess = bench.rng.randrange(bench.sessions)
        ctr = bench.rng.getrandbits(32)
        tx_time = bench.rng.getrandbits(40)
        imm = bench.rng.random() < 0.5
        outcome = "late" if number % 3 == 2 else "done"
        ts = bench.arm_tx(outcome=outcome, delay=bench.rng.randint(2, 50), sess=sess, ctr=ctr,
                          tx_time=tx_time, tx_imm=imm)
        await bench.until_idle()
        arm_cycle, arm_imm, arm_time = bench.tx_arms[-1]
        assert (arm_imm, arm_time) == (int(imm), tx_time)
        assert bench.sts_arms[-1] == (arm_cycle, sess, ctr, 1), "STS not armed with the transmission"
        record = bench.records[-1]
        assert record.rtype == TYPE_TX and record.session == sess
        if outcome == "done":
            assert record.status == OK and record.words == [ts & 0xFFFFFFFF, ts >> 32], record.words
        else:
            assert record.status == TX_LATE and record.length == 0
    assert len(bench.records) == 10
    bench.check_sequence()


@cocotb.test()
async def abort_stops_radio(dut):
    """ABORT, ZEROIZE and soft reset stop the radio within two cycles and end in ABORTED."""
    bench = RrcBench(dut)
    await bench.start()
    causes = ["abort", "zeroize", "srst_cmd", "srst_level"]
    stages = ["rx_wait", "rx_window", "frame", "tx"]
    for cause in causes:
        for stage in stages:
            if stage == "tx":
                bench.arm_tx(delay=1000, tx_imm=True)
                wait = 10
            elif stage == "rx_wait":
                bench.arm_rx(Frame(bench.rng, "no_frame"), rx_imm=False,
                             rx_time=bench.time_at(bench.cycle + 500), timeout=10)
                wait = 10
            elif stage == "rx_window":
                bench.arm_rx(Frame(bench.rng, "no_frame"), rx_imm=True, timeout=1000)
                wait = 20
            else:
                frame = Frame(bench.rng, "ok", detect=5)
                frame.at = {k: v + 400 for k, v in frame.at.items()}
                bench.arm_rx(frame, rx_imm=True, timeout=10)
                wait = 100
            await bench.cycles(wait)
            assert bench.busy, f"{stage}: not busy before the abort"
            if cause == "abort":
                bench.command(CMD_ABORT)
            elif cause == "zeroize":
                bench.command(CMD_ZEROIZE)
            elif cause == "srst_cmd":
                bench.command(CMD_SRST)
            else:
                bench.srst = 1
            command_cycle = bench.cycle + 1
            await bench.step()
            await bench.step()
            await bench.step()
            assert command_cycle + 1 in bench.aborts, f"{cause}/{stage}: no rrc_abort in the next cycle"
            state = dict(bench.rx_on)
            assert state[command_cycle + 1] == 0 and state[command_cycle + 2] == 0, (
                f"{cause}/{stage}: receiver on after the abort"
            )
            bench.srst = 0
            await bench.until_idle()
            record = bench.records[-1]
            assert record.status == ABORTED and record.length == 0, record
            assert record.rtype == (TYPE_TX if stage == "tx" else TYPE_RX)
            bench.frames.clear()
            bench.tx_plan.clear()
    assert len(bench.records) == len(causes) * len(stages)
    assert bench.stat(3) & 0xFFFF == len(bench.records)


@cocotb.test()
async def abort_against_record(dut):
    """An abort after the record has started adds nothing; an abort while idle writes no record."""
    bench = RrcBench(dut)
    await bench.start()
    bench.command(CMD_ABORT)
    await bench.cycles(10)
    assert bench.aborts and not bench.records and not bench.reservations

    for delay in range(0, 6):
        frame = Frame(bench.rng, "ok", detect=4)
        arms = len(bench.rx_arms)
        bench.arm_rx(frame, rx_imm=True, timeout=50)
        while len(bench.rx_arms) == arms:
            await bench.step()
        end_cycle = bench.rx_arms[-1] + frame.events()["end"]
        while bench.cycle < end_cycle + delay - 1:
            await bench.step()
        bench.command(CMD_ABORT)
        before = len(bench.records)
        await bench.until_idle()
        assert len(bench.records) == before + 1, bench.records[before:]
        if delay == 0:
            assert bench.records[-1].status == ABORTED, f"abort with the frame end gave {bench.records[-1]}"
        else:
            check_rx_record(bench.records[-1], frame, 0)


@cocotb.test()
async def arm_refused_while_busy(dut):
    """An arm while an operation is armed, or during a soft reset, is refused and counted."""
    bench = RrcBench(dut)
    await bench.start()
    bench.arm_rx(Frame(bench.rng, "no_frame"), rx_imm=True, timeout=200)
    await bench.cycles(10)
    bench.command(CMD_RX_ARM)
    await bench.cycles(5)
    bench.command(CMD_TX_ARM)
    await bench.cycles(5)
    bench.command(CMD_TX_ARM)
    bench.command(CMD_RX_ARM)
    await bench.until_idle()
    assert len(bench.records) == 1 and len(bench.reservations) == 1
    assert bench.stat(1) & 0xFFFF == 4, f"refused count {bench.stat(1) & 0xFFFF}"

    bench.srst = 1
    await bench.step()
    bench.command(CMD_RX_ARM)
    await bench.cycles(3)
    bench.srst = 0
    await bench.cycles(3)
    assert len(bench.reservations) == 1
    assert bench.stat(1) & 0xFFFF == 5

    # both arms in one cycle: the transmission wins
    bench.tx_plan.append(("done", 5, 0x123))
    bench.command(CMD_TX_ARM)
    bench.command(CMD_RX_ARM)
    await bench.until_idle()
    assert bench.records[-1].rtype == TYPE_TX
    assert bench.stat(1) & 0xFFFF == 6


@cocotb.test()
async def reservation_and_overrun(dut):
    """An arm needs 39 (receive) or 3 (transmit) free words, else it pulses overrun and writes nothing."""
    bench = RrcBench(dut)
    await bench.start()
    for kind, need in [("rx", RX_RESERVE), ("tx", TX_RESERVE)]:
        for free in [need - 1, 0, need, need + 1]:
            bench.free_override = free
            records = len(bench.records)
            reservations = len(bench.reservations)
            overruns = len(bench.overruns)
            if kind == "rx":
                bench.arm_rx(Frame(bench.rng, "ok", detect=3), rx_imm=True, timeout=10)
            else:
                bench.arm_tx(delay=5)
            await bench.cycles(3)
            bench.free_override = None
            await bench.until_idle()
            if free < need:
                assert len(bench.overruns) == overruns + 1, f"{kind} free {free}: no overrun"
                assert len(bench.records) == records and len(bench.reservations) == reservations
                bench.frames.clear()
                bench.tx_plan.clear()
            else:
                assert len(bench.overruns) == overruns, f"{kind} free {free}: overrun"
                assert bench.reservations[-1][1] == need
                assert len(bench.records) == records + 1
                assert bench.releases[-1][1] == need - 1 - bench.records[-1].length
    assert bench.stat(1) >> 16 == 4
    assert bench.reserved == 0


@cocotb.test()
async def reservation_released_after_record(dut):
    """The reservation is released in the cycle after the record's last word."""
    bench = RrcBench(dut)
    await bench.start()
    bench.arm_rx(Frame(bench.rng, "ok", detect=4), rx_imm=True, timeout=30)
    await bench.until_idle()
    check_single_operation(bench, RX_RESERVE)


@cocotb.test()
async def key_not_ready(dut):
    """An arm for a session without keys writes one KEY_NOT_READY record and leaves the radio off."""
    bench = RrcBench(dut)
    await bench.start()
    sess = bench.sessions - 1
    bench.key_ready &= ~(1 << sess)
    await bench.step()
    bench.arm_rx(Frame(bench.rng, "ok"), sess=sess, rx_imm=True)
    await bench.until_idle()
    bench.arm_tx(sess=sess)
    await bench.until_idle()
    assert [(r.rtype, r.status, r.session) for r in bench.records] == [
        (TYPE_RX, KEY_NOT_READY, sess), (TYPE_TX, KEY_NOT_READY, sess)
    ]
    assert not bench.rx_arms and not bench.tx_arms and not bench.sts_arms


@cocotb.test()
async def pending_keys_activated_by_arm(dut):
    """An arm is a block boundary of its session, so a pending key set is active before the operation starts."""
    bench = RrcBench(dut)
    await bench.start()
    sess = bench.rng.randrange(bench.sessions)
    bench.key_ready = 0
    bench.key_pending = 1 << sess
    await bench.step()
    frame = Frame(bench.rng, "ok", detect=5)
    bench.arm_rx(frame, sess=sess, rx_imm=True, timeout=30)
    await bench.until_idle()
    check_rx_record(bench.records[-1], frame, sess)
    assert bench.bounds == [(bench.reservations[0][0], 1 << sess)]
    assert bench.key_ready == 1 << sess


@cocotb.test()
async def random_operations(dut):
    """Random arms, outcomes, aborts, refused arms and FIFO pressure against the expected records."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    kinds = FRAME_KINDS
    expected = []
    stall_left = 0
    for _ in range(250):
        command_cycle = bench.cycle + 1
        r = bench.rng.random()
        if r < 0.55:
            frame = Frame(bench.rng, bench.rng.choice(kinds))
            sess = bench.rng.randrange(bench.sessions)
            bench.arm_rx(frame, sess=sess, rx_imm=bench.rng.random() < 0.7,
                         rx_time=bench.time_at(bench.cycle + bench.rng.randint(0, 30)),
                         timeout=frame.detect + bench.rng.randint(1, 30))
            op = ("rx", frame, sess)
        else:
            sess = bench.rng.randrange(bench.sessions)
            outcome = bench.rng.choice(["done", "done", "late"])
            ts = bench.arm_tx(outcome=outcome, delay=bench.rng.randint(1, 60), sess=sess,
                              tx_imm=bench.rng.random() < 0.5)
            op = ("tx", outcome, ts, sess)
        reservations = len(bench.reservations)
        overruns = len(bench.overruns)
        aborted = False
        if stall_left:
            stall_left -= 1
            bench.pop_rate = 0.0
        elif bench.rng.random() < 0.05:
            stall_left = bench.rng.randint(60, 100)
        else:
            bench.pop_rate = 0.3
        for _ in range(bench.rng.randint(1, 120)):
            if bench.rng.random() < 0.004:
                bench.command(bench.rng.choice([CMD_ABORT, CMD_ZEROIZE, CMD_SRST]))
                aborted = True
            if bench.rng.random() < 0.02:
                bench.command(bench.rng.choice([CMD_RX_ARM, CMD_TX_ARM]))
            await bench.step()
        await bench.until_idle()
        bench.frames.clear()
        bench.tx_plan.clear()
        if len(bench.overruns) > overruns and len(bench.reservations) == reservations:
            continue
        own = reservations < len(bench.reservations) and bench.reservations[reservations][0] == command_cycle + 1
        if own:
            expected.append((op, aborted, reservations))

    # records of the operations armed from the test, in order; stray arms add their own
    records = list(bench.records)
    assert len(records) == len(bench.reservations), "records and reservations differ in number"
    by_reservation = {}
    for index, (cycle, _) in enumerate(bench.reservations):
        by_reservation[index] = records[index]
    for op, aborted, reservation_index in expected:
        if reservation_index >= len(bench.reservations):
            continue
        record = by_reservation[reservation_index]
        if record.status == ABORTED:
            assert aborted, f"ABORTED record without an abort: {op[0]}"
            continue
        if op[0] == "rx":
            _, frame, sess = op
            if record.rtype != TYPE_RX:
                continue
            check_rx_record(record, frame, sess)
        else:
            _, outcome, ts, sess = op
            if record.rtype != TYPE_TX:
                continue
            assert record.session == sess
            if outcome == "done":
                assert record.status == OK and record.words == [ts & 0xFFFFFFFF, ts >> 32]
            else:
                assert record.status == TX_LATE
    bench.check_sequence()
    assert bench.reserved == 0
    tally = {}
    for record in records:
        tally[(record.rtype, record.status)] = tally.get((record.rtype, record.status), 0) + 1
    dut._log.info(f"records by (type, status): {sorted(tally.items())}")
    dut._log.info(f"overruns {len(bench.overruns)}, most words held {bench.used_max}, "
                  f"{len(expected)} operations checked")
    assert len(expected) > 100, "too few operations checked against the expected records"
    assert bench.overruns, "the FIFO never ran short"
