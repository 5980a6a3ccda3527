"""Configuration lock, the SFD table check at arm, and round-controller cases at their edges.

Expected cycles and values come from the interface manual's stated outcomes and from the
model's slot plan and receive window.
"""

import cocotb

from npl_model import frame, ranging
from rrc_bench import (
    ABORTED, CMD_ABORT, KEY_NOT_READY, NO_FRAME, OK, RX_RESERVE, TX_RESERVE, Frame, RrcBench,
    TICKS_PER_CYCLE, TS_MASK, TYPE_RX, TYPE_TX,
)
from test_sched import (
    CFG_ERR, CIR_TAPS, CMD_SESS_START, K, LEAD_TICKS, LLOG2, NPRE, NSFD, NSTS, TYPE_ERR, TYPE_RANGE, Session, cmac_tag, configure, le32,
    message_frame, run_until,
)

W_ABORT = 7
ABORT_ONE = 1 << 8
PLAN_CYCLES_PER_SESSION = 9


def sfd_table(entries):
    return sum((value & 3) << (2 * index) for index, value in enumerate(entries))


DEFAULT_ENTRIES = [0, 1, 0, -1, 1, 0, 0, -1]
LAST_PLUS_ONE = sfd_table(DEFAULT_ENTRIES[:7] + [1])
LAST_ZERO = sfd_table(DEFAULT_ENTRIES[:7] + [0])
# entry 15 is -1 and entry 7 is +1, which passes only with N_sfd of 16
LONG_ONLY = sfd_table(DEFAULT_ENTRIES[:7] + [1] + [0] * 7 + [-1])


def frame_words(nsfd):
    return 127 | 2 << 8 | 16 << 16 | nsfd << 24 | 4 << 32


def summary(bench, first=0):
    return [(r.rtype, r.status, r.session, r.length) for r in bench.records[first:]]


def lock_gaps(bench, first, last):
    """Cycles from first to last in which neither rrc_busy nor rrc_sess_run was high."""
    return [c for c, locked in bench.locked if first <= c <= last and not locked]


async def stop_all(bench, wait=60):
    bench.cfg[W_ABORT] = 0
    bench.command(CMD_ABORT)
    await bench.cycles(wait)


@cocotb.test()
async def sfd_table_refused_at_arm(dut):
    """An arm whose SFD entry N_sfd - 1 is not -1 ends in CFG_ERR at the KEY_NOT_READY cycle."""
    bench = RrcBench(dut)
    await bench.start()
    dut.hif_cfg_frm.value = frame_words(NSFD)
    sess = bench.sessions - 1

    # the timing reference: a key refusal of the same session
    bench.key_ready &= ~(1 << sess)
    await bench.step()
    command = bench.cycle + 1
    bench.arm_rx(Frame(bench.rng, "ok"), sess=sess, rx_imm=True)
    await bench.until_idle()
    key_delay = bench.records[-1].cycle - command
    assert summary(bench) == [(TYPE_RX, KEY_NOT_READY, sess, 0)]

    # a bad table wins over the missing key, then refuses both kinds with keys present
    cases = [(LAST_PLUS_ONE, "rx"), (LAST_ZERO, "rx"), (LAST_PLUS_ONE, "tx"), (LONG_ONLY, "tx")]
    expected = [(TYPE_RX, KEY_NOT_READY, sess, 0)]
    for number, (table, kind) in enumerate(cases):
        bench.sfd_table = table
        if number == 1:
            bench.key_ready |= 1 << sess
        await bench.cycles(3)
        before = (len(bench.reservations), len(bench.releases))
        command = bench.cycle + 1
        if kind == "rx":
            bench.arm_rx(Frame(bench.rng, "ok"), sess=sess, rx_imm=True)
        else:
            bench.arm_tx(sess=sess, tx_imm=True)
        await bench.until_idle()
        record = bench.records[-1]
        assert record.cycle - command == key_delay, (
            f"{table:#x} {kind}: CFG_ERR header {record.cycle - command} cycles after the command, "
            f"KEY_NOT_READY {key_delay}")
        expected.append((TYPE_RX if kind == "rx" else TYPE_TX, CFG_ERR, sess, 0))
        need = RX_RESERVE if kind == "rx" else TX_RESERVE
        assert bench.reservations[before[0]:] and bench.reservations[before[0]][1] == need
        assert bench.releases[before[1]][1] == need - 1, "reservation of a CFG_ERR record not released"
    assert summary(bench) == expected, summary(bench)
    assert not bench.sts_arms and not bench.rx_arms and not bench.tx_arms, "a unit was armed"
    assert not any(on for _, on in bench.rx_on), "receiver switched on"

    # too few free words: an overrun with no record, before the table is looked at
    bench.free_override = RX_RESERVE - 1
    overruns = len(bench.overruns)
    records = len(bench.records)
    bench.arm_rx(Frame(bench.rng, "ok"), sess=sess, rx_imm=True)
    await bench.cycles(40)
    assert len(bench.overruns) == overruns + 1 and len(bench.records) == records, "room not checked first"
    bench.free_override = None

    # the same tables pass where entry N_sfd - 1 is -1
    dut.hif_cfg_frm.value = frame_words(16)
    bench.sfd_table = LONG_ONLY
    await bench.cycles(3)
    received = Frame(bench.rng, "ok")
    bench.arm_rx(received, sess=sess, rx_imm=True, timeout=received.detect + 20)
    await bench.until_idle()
    assert bench.records[-1].rtype == TYPE_RX and bench.records[-1].status == received.expected()[0]
    assert len(bench.sts_arms) == 1
    bench.check_sequence()


@cocotb.test()
async def lock_level_of_sessions_and_operations(dut):
    """rrc_busy or rrc_sess_run is high in every cycle from the one after SESS_START, over the
    sessions' operations and a refusal, until ABORT, and low again in the cycle after ABORT."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    assert not any(locked for _, locked in bench.locked), "locked after reset"

    # a running session with its operations
    session = Session(bench.now, retry=0, rounds=1)
    configure(bench, session)
    bench.command(CMD_SESS_START)
    start = bench.cycle + 1
    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 2 * session.blk_len)
    await bench.cycles(50)
    assert bench.tx_arms and bench.rx_arms
    assert not lock_gaps(bench, start + 1, bench.cycle), f"lock low in {lock_gaps(bench, start + 1, bench.cycle)[:5]}"
    assert [locked for c, locked in bench.locked if c == start] == [0], "locked in the cycle of SESS_START"
    abort = bench.cycle + 1
    await stop_all(bench)
    assert bench.locked[-1][1] == 0 and not bench.busy
    assert all(not locked for c, locked in bench.locked if c > abort), "lock still set after ABORT with nothing armed"

    # a refused session holds the lock until its ERR record has been written
    records = len(bench.records)
    configure(bench, Session(bench.now, slots=2))
    bench.command(CMD_SESS_START)
    start = bench.cycle + 1
    await bench.cycles(400)
    assert summary(bench, records) == [(TYPE_ERR, CFG_ERR, 0, 1)]
    record = bench.records[-1]
    gaps = lock_gaps(bench, start + 1, record.cycle + record.length - 1)
    assert not gaps, f"lock low in {gaps[:3]} before the ERR record's last word at {record.cycle + record.length}"
    assert bench.locked[-1][1] == 0, "lock held after the refusal"

    # an operation armed by the host
    bench.locked.clear()
    command = bench.cycle + 1
    bench.arm_rx(Frame(bench.rng, "no_frame"), rx_imm=True, timeout=30)
    await bench.until_idle()
    high = [c for c, locked in bench.locked if locked]
    assert high[0] == command + 1 and high == list(range(high[0], high[-1] + 1)), "host arm lock not contiguous"


@cocotb.test()
async def refusal_with_all_sessions_queued(dut):
    """With every session of the build queued by one SESS_START, the last one is refused with one
    ERR record, 9 cycles later for each session planned ahead of it, and the others run."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    last = bench.sessions - 1

    def table(queued):
        words = [0] * (8 * bench.sessions)
        for sess in range(bench.sessions):
            if sess < last and not queued:
                continue
            session = Session(bench.now, slots=2 if sess == last else 3)
            session.blk_start = (session.blk_start + sess * 3 * session.blk_len * TICKS_PER_CYCLE) & TS_MASK
            session.ident = 0x40 + sess
            words[8 * sess:8 * sess + 8] = session.words()
        return sum(w << (32 * i) for i, w in enumerate(words))

    delays = []
    for queued in (False, True):
        configure(bench, Session(bench.now))
        dut.hif_sess_cfg.value = table(queued)
        records = len(bench.records)
        bench.command(CMD_SESS_START)
        command = bench.cycle + 1
        await bench.cycles(400 + PLAN_CYCLES_PER_SESSION * bench.sessions)
        new = summary(bench, records)
        assert new == [(TYPE_ERR, CFG_ERR, last, 1)], f"queued {queued}: {new}"
        delays.append(bench.records[-1].cycle - command)
        info = bench.records[-1].words[0]
        assert info == Session(0).blk_index, f"ERR record word {info:#x}"
        if queued and last:
            run = int(dut.u_sched.run_q.value)
            assert run == (1 << last) - 1, f"running sessions {run:#x}"
        await stop_all(bench)
    assert delays[1] - delays[0] == PLAN_CYCLES_PER_SESSION * last, f"ERR record delays {delays}"
    assert not bench.tx_arms and not bench.rx_arms


@cocotb.test()
async def sess_start_with_abort(dut):
    """SESS_START and ABORT in one write: the sessions that the ABORT stops do not start, and the
    other enabled sessions start."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    count = min(bench.sessions, 2)
    sessions = []
    words = [0] * (8 * bench.sessions)
    for sess in range(count):
        session = Session(bench.now, retry=0, rounds=1)
        session.blk_start = (session.blk_start + sess * session.blk_len * TICKS_PER_CYCLE) & TS_MASK
        session.ident = 0x30 + sess
        sessions.append(session)
        words[8 * sess:8 * sess + 8] = session.words()
    configure(bench, sessions[0])
    dut.hif_sess_cfg.value = sum(w << (32 * i) for i, w in enumerate(words))
    poll_due = [(s.slot_start(s.blk_index, 0, 0) + s.reply - LEAD_TICKS) & TS_MASK for s in sessions]

    # ABORT of every session
    bench.cfg[W_ABORT] = 0
    bench.command(CMD_SESS_START)
    bench.command(CMD_ABORT)
    command = bench.cycle + 1
    await bench.cycles(20)
    assert not any(locked for c, locked in bench.locked if c > command), "a session started"
    assert int(dut.u_sched.run_q.value) == 0

    if count < 2:
        return

    # ABORT of session 1 alone: session 0 sends its POLL, session 1 never arms
    bench.cfg[W_ABORT] = 1 | ABORT_ONE
    bench.command(CMD_SESS_START)
    bench.command(CMD_ABORT)
    horizon = ((poll_due[1] - bench.now) & TS_MASK) // TICKS_PER_CYCLE + 2000
    await bench.cycles(horizon)
    senders = [sess for _, sess, _, tx in bench.sts_arms if tx]
    polls = [(time, sess) for (_, _, time), sess in zip(bench.tx_arms, senders)]
    expect = (sessions[0].slot_start(sessions[0].blk_index, 0, 0) + sessions[0].reply) & TS_MASK
    assert polls and polls[0] == (expect, 0), f"transmissions {polls}"
    assert all(sess == 0 for _, sess in polls), f"stopped session 1 transmitted: {polls}"
    assert all(r.session == 0 for r in bench.records), summary(bench)
    assert int(dut.u_sched.run_q.value) == 1


@cocotb.test()
async def ant_delay_written_after_resp(dut):
    """Da of FINAL takes TX ANT_DELAY of the cycle after the cycle of the sfd_rx_end that ends
    the RESP receive, and not of the cycle before or of any later one."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1)
    key = bytes(range(16, 32))
    bench.msg_keys[0] = key
    configure(bench, session)
    margin = 8 << 32
    delays = {-1: 0x0111, 0: 0x0222, 1: 0x0333, 2: 0x0444, 3: 0x0555}
    dut.hif_cfg_tx.value = margin | delays[-1]
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_poll = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    e_resp = (session.slot_start(block, rnd, 1) + session.reply) & TS_MASK
    e_final = (session.slot_start(block, rnd, 2) + session.reply) & TS_MASK
    rx_resp = (e_resp + 777) & TS_MASK
    resp = bytes([2, session.ident, block & 0xFF, rnd]) + le32(session.resp_id)
    bench.frames.append(message_frame(bench, resp, rx_resp))

    await run_until(bench, lambda: bench.rx_ends, 2 * session.blk_len)
    end = bench.rx_ends[0]
    # a value set after step n is the one the design samples at the end of cycle n
    for offset in range(4):
        dut.hif_cfg_tx.value = margin | delays[offset]
        await bench.step()
    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), session.blk_len)

    header = [r for r in bench.records if r.rtype == TYPE_RX][0]
    assert header.cycle == end + 2, f"RESP record header {header.cycle - end} cycles after sfd_rx_end"
    ra = (rx_resp - (e_poll & ~0x7F)) & 0xFFFF_FFFF
    da = (((e_final & ~0x7F) + delays[1]) - rx_resp) & 0xFFFF_FFFF
    counter = session.counter(block, rnd, 2)
    body = le32(ra) + le32(da) + le32(session.resp_id)
    final = bytes([3, session.ident, block & 0xFF, rnd]) + body + cmac_tag(key, counter.to_bytes(4, "big") + body)
    sent = bench.tx_messages[1][1]
    if sent != final:
        got = int.from_bytes(sent[8:12], "little")
        taken = [k for k, v in delays.items() if ((e_final & ~0x7F) + v - rx_resp) & 0xFFFF_FFFF == got]
        raise AssertionError(f"FINAL Da {got:#x} took the ANT_DELAY of offset {taken}, expected offset 1")
    assert [(r.rtype, r.status) for r in bench.records][:4] == [
        (TYPE_TX, OK), (TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RANGE, OK)]
    assert bench.records[3].words[3] == da


@cocotb.test()
async def window_closes_on_a_cycle(dut):
    """A scheduled RESP window that closes exactly on a cycle's system time T is open last in the
    cycle of T - 1024, and one tick later or earlier moves its last cycle as the model's whole
    cycles from the opening say."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    for offset in (0, 1, -1):
        records = len(bench.records)
        session = Session(bench.now, retry=0, rounds=1)
        session.reply += offset
        configure(bench, session)
        model = ranging.Session(rounds=1, slots=session.slots, slot_len=session.slot_len,
                                blk_len=session.blk_len, reply=session.reply, win_margin=session.margin,
                                drift=0)
        frame_config = frame.FrameConfig(k=K, l_log2=LLOG2, n_pre=NPRE, n_sfd=NSFD, n_sts=NSTS, cir_taps=CIR_TAPS)
        e_resp = (session.slot_start(session.blk_index, 0, 1) + session.reply) & TS_MASK
        slot_begin = session.slot_start(session.blk_index, 0, 1)
        opening, closing = ranging.receive_window(model, frame_config, ranging.RESP, e_resp, slot_begin, 0)
        if offset == 0:
            assert closing % TICKS_PER_CYCLE == 0, f"close {closing:#x} not on a cycle"
        bench.rx_on.clear()
        bench.command(CMD_SESS_START)
        await run_until(bench, lambda: len(bench.records) >= records + 2, 2 * session.blk_len)
        assert summary(bench, records)[1][:2] == (TYPE_RX, NO_FRAME), summary(bench, records)

        on = [c for c, value in bench.rx_on if value]
        assert on == list(range(on[0], on[-1] + 1)), "window not contiguous"
        first, last = bench.time_at(on[0]), bench.time_at(on[-1])
        assert ((first - opening) & TS_MASK) < TICKS_PER_CYCLE, f"opened at {first:#x} for {opening:#x}"
        whole = ((closing - opening) & TS_MASK) // TICKS_PER_CYCLE
        assert len(on) == whole, f"offset {offset}: window of {len(on)} cycles, {whole} expected"
        assert bench.rx_stops[-1] == on[-1] + 1
        if offset == 0:
            assert (last + TICKS_PER_CYCLE) & TS_MASK == closing, f"last window cycle at {last:#x}, close {closing:#x}"
        await stop_all(bench, 100)


@cocotb.test()
async def sess_start_with_bad_sfd_table(dut):
    """SESS_START with an SFD table that fails the check refuses the session with one ERR record,
    and with N_sfd outside 8 and 16 as well."""
    bench = RrcBench(dut)
    await bench.start()
    for table, nsfd in ((LAST_PLUS_ONE, NSFD), (LAST_ZERO, NSFD), (bench.sfd_table, 12)):
        records = len(bench.records)
        configure(bench, Session(bench.now))
        dut.hif_cfg_frm.value = frame_words(nsfd)
        saved, bench.sfd_table = bench.sfd_table, table
        bench.command(CMD_SESS_START)
        await bench.cycles(400)
        assert summary(bench, records) == [(TYPE_ERR, CFG_ERR, 0, 1)], f"{table:#x} N_sfd {nsfd}"
        bench.sfd_table = saved
        await stop_all(bench)
    assert not bench.tx_arms and not bench.rx_arms


@cocotb.test()
async def lock_after_abort_at_handover(dut):
    """ABORT in the cycle of a POLL's hand-over arms it first, so the lock holds until its ABORTED
    record has been written, and clears in the cycle after."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()

    async def start_session():
        configure(bench, Session(bench.now))
        bench.command(CMD_SESS_START)
        await bench.step()
        return bench.cycle

    started = await start_session()
    for _ in range(20000):
        await bench.step()
        if int(dut.u_sched.op_go.value):
            break
    else:
        raise AssertionError("POLL not handed over")
    go = bench.cycle - started
    await stop_all(bench, 200)

    records = len(bench.records)
    started = await start_session()
    while bench.cycle < started + go - 1:
        await bench.step()
    bench.cfg[W_ABORT] = 0
    bench.command(CMD_ABORT)
    abort = bench.cycle + 1
    await bench.cycles(200)
    assert summary(bench, records) == [(TYPE_TX, ABORTED, 0, 0)], summary(bench, records)
    record = bench.records[-1]
    gaps = lock_gaps(bench, abort, record.cycle - 1)
    assert not gaps, f"lock low in {gaps[:3]} before the ABORTED record at {record.cycle}, ABORT at {abort}"
    unlocked = [c for c, locked in bench.locked if c >= record.cycle and not locked]
    assert unlocked and unlocked[0] == record.cycle, f"lock held until {unlocked[:1]}, record at {record.cycle}"
