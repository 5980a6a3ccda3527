import cocotb

from npl_model import crypto, ranging
from rrc_bench import PH_SEARCH, Frame, RrcBench, TICKS_PER_CYCLE, TS_MASK, TYPE_RX
from test_sched import (
    CMD_SESS_START, LEAD_TICKS, TYPE_RANGE, Session, cmac_tag, configure, le32, message_frame, run_until,
    tof_reference,
)

CMD_ABORT = 1
W_ABORT = 7
U32 = 0xFFFF_FFFF
MSG_KEY = bytes(range(100, 116))


def header(kind, session, block, rnd):
    return bytes([kind, session.ident, block & 0xFF, rnd])


def exchange_word(block, rnd, role, attempt):
    return (block & 0xFFFF) | rnd << 16 | role << 27 | attempt << 28


def kinds(records):
    return [(r.rtype, r.status) for r in records]


def model_kinds(session, role, air=None, blocks=1, every_round=False):
    """Record types and statuses of one end from the ranging model, air in round 0 or in every round."""
    entry = ranging.Session(ident=session.ident, report=session.report, cont=session.cslots > 0,
                            cslots=session.cslots, retry=session.retry, rounds=session.rounds, slots=session.slots,
                            resp_id=session.resp_id, blk_index=session.blk_index)
    keys = ranging.KeyEpochs([(session.blk_index, crypto.kdf(bytes(16), session.ident, 1))])
    rounds = range(session.rounds) if every_round else [0]
    plan = {(session.blk_index + b, r): air for b in range(blocks) for r in rounds} if air is not None else None
    ends = ranging.exchange_records(entry, keys, session.blk_index, blocks, plan)
    return [(e.type, e.status) for e in ends[role]]


async def run_to(bench, time):
    """Step until the system time reaches time."""
    while (time - bench.now) & TS_MASK < 1 << 39:
        await bench.step()


async def wait_new(bench, attribute, limit):
    count = len(getattr(bench, attribute))
    await run_until(bench, lambda: len(getattr(bench, attribute)) > count, limit)


class Exchange:
    """One round of block blk_index with the frames that the model's other end sends."""

    def __init__(self, bench, session):
        self.bench = bench
        self.session = session
        self.block = session.blk_index
        self.slot_ticks = session.slot_len * TICKS_PER_CYCLE

    def expected(self, slot):
        return (self.session.slot_start(self.block, 0, slot) + self.session.reply) & TS_MASK

    def next_block_window(self):
        """Opening of the first window of the next block, less some cycles."""
        return (self.next_poll() - LEAD_TICKS - (self.session.margin + 400) * TICKS_PER_CYCLE) & TS_MASK

    def next_poll(self):
        return (self.session.slot_start(self.block + 1, 0, 0) + self.session.reply) & TS_MASK


def start_responder(bench, key=MSG_KEY):
    session = Session(bench.now, role=1, retry=1, rounds=2, slots=4, report=True)
    bench.msg_keys[0] = key
    configure(bench, session)
    bench.command(CMD_SESS_START)
    exchange = Exchange(bench, session)
    block = exchange.block
    exchange.rx_poll = (exchange.expected(0) + 777) & TS_MASK
    exchange.tx_resp = (exchange.rx_poll + exchange.slot_ticks) & TS_MASK & ~0x7F
    exchange.rx_final = (exchange.rx_poll + 2 * exchange.slot_ticks + 2100) & TS_MASK
    exchange.ra, exchange.da = 0x0123_4567, 0x0089_ABCD
    counter = session.counter(block, 0, 2)
    body = le32(exchange.ra) + le32(exchange.da) + le32(session.resp_id)
    final = header(3, session, block, 0) + body + cmac_tag(key, counter.to_bytes(4, "big") + body)
    bench.frames.append(message_frame(bench, header(1, session, block, 0), exchange.rx_poll))
    bench.frames.append(message_frame(bench, final, exchange.rx_final))
    exchange.rb = (exchange.rx_final - exchange.tx_resp) & U32
    exchange.db = (exchange.tx_resp - exchange.rx_poll) & U32
    exchange.tof = tof_reference(exchange.ra, exchange.rb, exchange.da, exchange.db)
    return session, exchange


def check_responder_range(exchange, record):
    words = [exchange.tof, exchange.ra, exchange.rb, exchange.da, exchange.db,
             exchange_word(exchange.block, 0, 1, 0), exchange.session.resp_id]
    assert record.words == words, f"RANGE {[hex(w) for w in record.words]}, expected {[hex(w) for w in words]}"


def start_initiator(bench):
    session = Session(bench.now, retry=0, rounds=1, slots=4, report=True)
    bench.msg_keys[0] = MSG_KEY
    configure(bench, session)
    bench.command(CMD_SESS_START)
    exchange = Exchange(bench, session)
    block = exchange.block
    exchange.tx_poll = exchange.expected(0) & ~0x7F
    exchange.rx_resp = (exchange.expected(1) + 99) & TS_MASK
    exchange.tx_final = exchange.expected(2) & ~0x7F
    exchange.ra = (exchange.rx_resp - exchange.tx_poll) & U32
    exchange.da = (exchange.tx_final - exchange.rx_resp) & U32
    bench.frames.append(message_frame(bench, header(2, session, block, 0) + le32(session.resp_id), exchange.rx_resp))
    return session, exchange


def report_frame(bench, session, exchange, detect=None):
    counter = session.counter(exchange.block, 0, 3)
    body = le32(0x0000_4321)
    tag = cmac_tag(MSG_KEY, counter.to_bytes(4, "big") + body)
    frame = message_frame(bench, header(4, session, exchange.block, 0) + body + tag,
                          (exchange.expected(3) + 55) & TS_MASK)
    if detect is not None:
        frame = rebuilt(bench, frame, detect)
    return frame


def rebuilt(bench, frame, detect):
    """The same frame with its detection moved to detect cycles after the arm."""
    later = Frame(bench.rng, "ok", detect=detect)
    for name in ("payload", "length", "phr", "ts", "sts_fail", "mpath", "nlos", "clip"):
        setattr(later, name, getattr(frame, name))
    return later


async def settle(bench, exchange, past_next_poll=False):
    """Run to just before the next block, or past its POLL, so that a session shows no further record."""
    if past_next_poll:
        await run_to(bench, (exchange.next_poll() + exchange.slot_ticks // 2) & TS_MASK)
    else:
        await run_to(bench, exchange.next_block_window())
    assert bench.reserved == 0, f"{bench.reserved} FIFO words still reserved"
    assert bench.open_record is None


# REPORT transmission that fails at the responder

@cocotb.test()
async def responder_report_transmission_late(dut):
    """REPORT ends as TX_LATE after the RANGE record, which stays the exchange's result."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session, exchange = start_responder(bench)
    bench.tx_plan = [("done", 20, exchange.tx_resp), ("late", 5, 0)]
    await settle(bench, exchange)

    want = model_kinds(session, ranging.RESPONDER, ranging.Air(report_tx_status=ranging.TX_LATE))
    assert kinds(bench.records) == want, f"records {kinds(bench.records)}, the model gives {want}"
    assert bench.records[-1].length == 0
    check_responder_range(exchange, bench.records[3])
    assert len(bench.tx_arms) == 2, f"transmit arms {bench.tx_arms}"
    assert bench.tx_arms[1][2] == (exchange.rx_poll + 3 * exchange.slot_ticks) & TS_MASK, bench.tx_arms


@cocotb.test()
async def responder_report_skipped_by_host_receive(dut):
    """A host receive that holds the sequencer over the REPORT arm leaves REPORT a SKIP record."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session, exchange = start_responder(bench)
    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 2 * session.blk_len)
    await bench.until_idle()

    # the host window closes after the last cycle in which REPORT could still be armed
    report_rmarker = (exchange.rx_poll + 3 * exchange.slot_ticks) & TS_MASK
    report_start = (report_rmarker - LEAD_TICKS) & TS_MASK
    remaining = ((report_start - bench.now) & TS_MASK) // TICKS_PER_CYCLE
    bench.arm_rx(Frame(bench.rng, "no_frame"), sess=0, rx_imm=True, timeout=remaining + 200)
    await settle(bench, exchange)

    host = [r for r in bench.records[4:] if r.rtype == TYPE_RX]
    scheduled = [r for r in bench.records if r not in host]
    want = model_kinds(session, ranging.RESPONDER, ranging.Air(report_tx_status=ranging.SKIPPED))
    assert kinds(scheduled) == want, f"records {kinds(bench.records)}, the model gives {want}"
    assert kinds(host) == [(TYPE_RX, ranging.NO_FRAME)], kinds(host)
    assert scheduled[-1].words == [ranging.skip_info(exchange.block, 0, 3)], scheduled[-1].words
    check_responder_range(exchange, scheduled[3])
    assert len(bench.tx_arms) == 1, f"transmit arms {bench.tx_arms}"


# ABORT while the tag of FINAL or REPORT is checked

async def abort_after_record(bench, records, delay_from_request, answer_owed=True):
    """ABORT a number of cycles after the first key request that follows the given record count."""
    await run_until(bench, lambda: len(bench.records) >= records, 400000)
    await run_until(bench, lambda: bench.key_job is not None, 200)
    await bench.cycles(delay_from_request)
    assert (bench.key_job is not None) == answer_owed, f"key answer owed: {bench.key_job is not None}"
    assert len(bench.records) == records and bench.open_record is None, "a record followed before the abort"
    bench.cfg[W_ABORT] = 0
    bench.command(CMD_ABORT)
    await bench.cycles(2)
    return bench.cycle


async def responder_abort_in_check(dut, delay_from_request, answer_owed):
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session, exchange = start_responder(bench)
    aborted = await abort_after_record(bench, 3, delay_from_request, answer_owed)
    await settle(bench, exchange, past_next_poll=True)

    want = model_kinds(session, ranging.RESPONDER, ranging.Air(final_check_aborted=True), blocks=2)
    assert kinds(bench.records) == want, f"records {kinds(bench.records)}, the model gives {want}"
    assert [c for c in bench.aborts if c >= aborted - 2], "no rrc_abort after ABORT"
    assert len(bench.tx_arms) == 1, f"REPORT armed after the abort: {bench.tx_arms}"

    # a later start takes a fresh tag, not the key answer owed to the dropped check
    bench.records.clear()
    bench.frames.clear()
    session, exchange = start_responder(bench, key=bytes(range(200, 216)))
    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 2 * session.blk_len)
    assert kinds(bench.records)[:4] == model_kinds(session, ranging.RESPONDER)[:4], kinds(bench.records)
    check_responder_range(exchange, bench.records[3])


@cocotb.test()
async def responder_abort_in_final_tag_check(dut):
    """ABORT while the key unit computes the FINAL tag: no RANGE, no REPORT, the session stops."""
    await responder_abort_in_check(dut, 4, answer_owed=True)


@cocotb.test()
async def responder_abort_in_time_of_flight(dut):
    """ABORT after the tag has checked, while the time of flight is computed."""
    await responder_abort_in_check(dut, 40, answer_owed=False)


@cocotb.test()
async def initiator_abort_in_report_tag_check(dut):
    """ABORT while the REPORT tag is checked leaves the REPORT RX record as the last one."""
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session, exchange = start_initiator(bench)
    bench.frames.append(report_frame(bench, session, exchange))
    aborted = await abort_after_record(bench, 4, 4)
    await settle(bench, exchange, past_next_poll=True)

    want = model_kinds(session, ranging.INITIATOR, ranging.Air(report_check_aborted=True), blocks=2)
    assert kinds(bench.records) == want, f"records {kinds(bench.records)}, the model gives {want}"
    assert [c for c in bench.aborts if c >= aborted - 2], "no rrc_abort after ABORT"


# soft reset during the REPORT receive

async def initiator_soft_reset_in_report(dut, after_detect):
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session, exchange = start_initiator(bench)
    detect = 300
    bench.frames.append(report_frame(bench, session, exchange, detect=detect))
    await run_until(bench, lambda: len(bench.rx_arms) == 2, 2 * session.blk_len)
    await bench.cycles(detect + 3 if after_detect else detect // 2)
    assert (bench.phase != PH_SEARCH) == after_detect, f"receive phase {bench.phase} at the soft reset"
    bench.srst = 1
    await bench.cycles(16)
    bench.srst = 0
    await settle(bench, exchange)

    want = model_kinds(session, ranging.INITIATOR, ranging.Air(report_rx_reset=True))
    assert kinds(bench.records) == want, f"records {kinds(bench.records)}, the model gives {want}"
    assert bench.records[3].length == 0
    words = [0, exchange.ra, 0, exchange.da, 0, exchange_word(exchange.block, 0, 0, 0), session.resp_id]
    assert bench.records[4].words == words, [hex(w) for w in bench.records[4].words]


@cocotb.test()
async def initiator_soft_reset_in_report_window(dut):
    """A soft reset in the REPORT window before any frame gives RX and RANGE records with ABORTED."""
    await initiator_soft_reset_in_report(dut, after_detect=False)


@cocotb.test()
async def initiator_soft_reset_in_report_frame(dut):
    """The same with the REPORT frame detected and still coming in."""
    await initiator_soft_reset_in_report(dut, after_detect=True)
