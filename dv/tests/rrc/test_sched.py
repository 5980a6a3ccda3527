"""Scheduled operations of one session against the bench's radio and FIFO models.

Expected times, counters and records follow the slot plan of the design manual and are
computed here from the session words, independently of the RTL.
"""

import os

import cocotb
from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from rrc_bench import Frame, NO_FRAME, OK, RrcBench, SRC_FIT, TICKS_PER_CYCLE, TS_MASK, TYPE_RX, TYPE_TX

CMD_SESS_START = 7
TYPE_RANGE, TYPE_ERR = 3, 5
CFG_ERR, RETRY_LIMIT = 11, 14
RX_RESERVE, TX_RESERVE, RANGE_RESERVE = 39, 3, 8
ARM_LEAD = 64
RX_END = 640

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
STS_PULSES = CIR_TAPS // 8

# frame format: K = 127, L = 4, 16 preamble and 8 SFD symbols, 4 STS symbols
K, LLOG2, NPRE, NSFD, NSTS = 127, 2, 16, 8, 4
LEAD_TICKS = (NPRE + NSFD) * (K << LLOG2) * 128


def tail_cycles(length):
    return (NSTS + 1) * STS_PULSES + 16 * (44 + 2 * (8 * length + 22))


class Session:
    def __init__(self, now, role=0, retry=1, rounds=2, slots=3, ident=0x5A, blk_index=7,
                 margin=64, report=False, hop=False, cslots=0):
        self.role = role
        self.hop = hop
        self.cslots = cslots
        self.retry = retry
        self.rounds = rounds
        self.slots = slots
        self.ident = ident
        self.blk_index = blk_index
        self.margin = margin
        self.report = report
        self.reply = LEAD_TICKS + (ARM_LEAD + max(margin, RX_END) + 100) * TICKS_PER_CYCLE
        self.slot_len = (self.reply // TICKS_PER_CYCLE) + margin + tail_cycles(24) + 200
        self.blk_len = rounds * slots * self.slot_len + 1000
        self.blk_start = (now + 5000 * TICKS_PER_CYCLE) & TS_MASK
        self.resp_id = 0x1234_5678

    def words(self):
        ctrl = 1 | self.role << 1 | int(self.hop) << 2 | int(self.cslots > 0) << 3
        ctrl |= int(self.report) << 4 | self.retry << 8 | self.ident << 24
        return [
            ctrl,
            self.blk_start & 0xFFFF_FFFF,
            self.blk_start >> 32 | self.rounds << 8 | self.slots << 16 | self.cslots << 24,
            self.blk_len,
            self.slot_len,
            self.reply,
            self.resp_id,
            self.margin | self.blk_index << 16,
        ]

    def slot_start(self, block, rnd, slot):
        offset = (block - self.blk_index) * self.blk_len + (rnd * self.slots + slot) * self.slot_len
        return (self.blk_start + offset * TICKS_PER_CYCLE) & TS_MASK

    def counter(self, block, rnd, slot):
        return block << 16 | rnd << 11 | slot << 7


def configure(bench, session, sess=0):
    dut = bench.dut
    table = [0] * (8 * bench.sessions)
    table[8 * sess : 8 * sess + 8] = session.words()
    dut.hif_sess_cfg.value = sum(w << (32 * i) for i, w in enumerate(table))
    dut.hif_cfg_frm.value = K | LLOG2 << 8 | NPRE << 16 | NSFD << 24 | NSTS << 32
    dut.hif_cfg_tx.value = 8 << 32


async def run_until(bench, done, limit):
    for _ in range(limit):
        await bench.step()
        if done():
            return
    raise AssertionError(f"condition not reached in {limit} cycles: {bench.records}")


def wrap_time(bench, cycles):
    """Start the bench's system time so that it wraps through 2^40 the given cycles after start."""
    bench.time0 = ((1 << 40) - (cycles + bench.cycle + 1) * TICKS_PER_CYCLE) & TS_MASK


@cocotb.test()
async def initiator_slot_timing_and_retry(dut):
    """POLL times and counters per round, RESP windows, retry and RETRY_LIMIT."""
    await initiator_slot_timing(dut)


@cocotb.test()
async def initiator_rounds_across_time_wrap(dut):
    """As above, with the system time wrapping between the two rounds of the first block."""
    await initiator_slot_timing(dut, wrap=lambda session: 5000 + 3 * session.slot_len - 200)


async def initiator_slot_timing(dut, wrap=None):
    bench = RrcBench(dut, watchdog=400000)
    if wrap is not None:
        wrap_time(bench, wrap(Session(0)))
    await bench.start()
    session = Session(bench.now)
    configure(bench, session)
    bench.command(CMD_SESS_START)

    # two rounds of block 7 and the POLL of block 8
    await run_until(bench, lambda: len(bench.tx_arms) == 3, 3 * session.blk_len)
    await bench.cycles(200)

    polls = [(7, 0), (7, 1), (8, 0)]
    if wrap is not None:
        times = [time for _, _, time in bench.tx_arms[:3]]
        assert times[0] > times[1], f"no wrap between the rounds: {[hex(t) for t in times]}"
    for (cycle, immediate, time), (block, rnd) in zip(bench.tx_arms, polls):
        expect = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
        assert not immediate
        assert time == expect, f"POLL of block {block} round {rnd} at {time:#x}, expected {expect:#x}"
        frame_start = (expect - LEAD_TICKS) & TS_MASK
        lead = ((frame_start - bench.time_at(cycle)) & TS_MASK) // TICKS_PER_CYCLE
        assert ARM_LEAD - 8 <= lead <= ARM_LEAD, f"POLL armed {lead} cycles ahead"

    counters = [ctr for _, sess, ctr, tx in bench.sts_arms]
    want = []
    for block, rnd in [(7, 0), (7, 0), (7, 1), (7, 1), (8, 0)]:
        want.append(session.counter(block, rnd, len(want) % 2))
    assert counters[:5] == want, [hex(c) for c in counters]

    # RESP windows open at E - lead - M and close at E + M
    assert len(bench.rx_arms) >= 2
    for cycle, rnd in zip(bench.rx_arms, [0, 1]):
        expect = session.slot_start(7, rnd, 1) + session.reply - LEAD_TICKS
        expect -= session.margin * TICKS_PER_CYCLE
        late = ((bench.time_at(cycle) - expect + (1 << 39)) & TS_MASK) - (1 << 39)
        assert -TICKS_PER_CYCLE <= late <= 4 * TICKS_PER_CYCLE, f"RESP window opened {late} ticks late"

    types = [(r.rtype, r.status, r.length) for r in bench.records]
    assert types[:6] == [
        (TYPE_TX, OK, 2),
        (TYPE_RX, NO_FRAME, 0),
        (TYPE_TX, OK, 2),
        (TYPE_RX, NO_FRAME, 0),
        (TYPE_RANGE, RETRY_LIMIT, 7),
        (TYPE_TX, OK, 2),
    ], types
    exchange = bench.records[4].words[5]
    assert exchange == 7 | 1 << 16 | 1 << 28, f"exchange word {exchange:#010x}"
    assert bench.records[4].words[:5] == [0, 0, 0, 0, 0]

    sizes = [words for _, words in bench.reservations[:5]]
    assert sizes == [TX_RESERVE + RANGE_RESERVE, RX_RESERVE + RANGE_RESERVE] * 2 + [
        TX_RESERVE + RANGE_RESERVE
    ], sizes


@cocotb.test()
async def responder_windows_and_retry(dut):
    """POLL windows of a responder that hears nothing, one per round."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, role=1, retry=3, rounds=2)
    configure(bench, session)
    bench.command(CMD_SESS_START)

    await run_until(bench, lambda: len(bench.records) >= 4, 3 * session.blk_len)
    types = [(r.rtype, r.status) for r in bench.records[:4]]
    # the round limit ends the block before the retry limit does
    assert types == [(TYPE_RX, NO_FRAME), (TYPE_RX, NO_FRAME), (TYPE_RANGE, RETRY_LIMIT),
                     (TYPE_RX, NO_FRAME)], types
    assert not bench.tx_arms


@cocotb.test()
async def session_refused(dut):
    """A session whose slots cannot hold the exchange gets one ERR record and no more."""
    bench = RrcBench(dut)
    await bench.start()
    session = Session(bench.now, slots=2)
    configure(bench, session)
    bench.command(CMD_SESS_START)
    await bench.cycles(400)
    assert [(r.rtype, r.status, r.length) for r in bench.records] == [(TYPE_ERR, CFG_ERR, 1)]
    assert not bench.tx_arms and not bench.rx_arms


def message_frame(bench, payload, ts):
    frame = Frame(bench.rng, "ok")
    frame.payload = bytes(payload)
    frame.length = len(payload)
    frame.phr = frame.length
    frame.ts = ts & TS_MASK
    frame.sts_fail = 0
    frame.mpath = frame.nlos = 0
    frame.clip = False
    return frame


def cmac_tag(key, message):
    mac = cmac.CMAC(algorithms.AES(key))
    mac.update(message)
    return mac.finalize()[:8]


def tof_reference(ra, rb, da, db):
    num = (ra * rb - da * db) * 16
    den = ra + rb + da + db
    if den == 0:
        return 0
    quotient = abs(num) // den
    value = -quotient if num < 0 else quotient
    value = max(-(1 << 31), min((1 << 31) - 1, value))
    return value & 0xFFFF_FFFF


def le32(value):
    return (value & 0xFFFF_FFFF).to_bytes(4, "little")


@cocotb.test()
async def initiator_exchange_without_report(dut):
    """POLL, an accepted RESP, FINAL with Ra, Da, RESP_ID and its tag, then RANGE OK. RESP has a full fit and
    moves the crystal trim."""
    await initiator_exchange(dut, trim=True)


@cocotb.test()
async def initiator_exchange_across_time_wrap(dut):
    """As above, with the system time wrapping between POLL and RESP, so that Ra spans it."""
    await initiator_exchange(dut, wrap=lambda session: 5000 + session.slot_len + 100)


async def initiator_exchange(dut, wrap=None, trim=False):
    bench = RrcBench(dut, watchdog=400000)
    if wrap is not None:
        wrap_time(bench, wrap(Session(0)))
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1)
    key = bytes(range(16))
    bench.msg_keys[0] = key
    configure(bench, session)
    ant_delay = 0x1F3
    dut.hif_cfg_tx.value = 8 << 32 | ant_delay
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_poll = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    e_resp = (session.slot_start(block, rnd, 1) + session.reply) & TS_MASK
    e_final = (session.slot_start(block, rnd, 2) + session.reply) & TS_MASK
    tx_poll = e_poll & ~0x7F
    rx_resp = (e_resp + 3456) & TS_MASK
    if wrap is not None:
        assert rx_resp < tx_poll, f"no wrap between POLL {tx_poll:#x} and RESP {rx_resp:#x}"
    resp = bytes([2, session.ident, block & 0xFF, rnd]) + le32(session.resp_id)
    frame = message_frame(bench, resp, rx_resp)
    frame.ppm_src = SRC_FIT
    frame.ppm_full = int(trim)
    bench.frames.append(frame)

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records),
                    2 * session.blk_len)
    await bench.cycles(20)

    ra = (rx_resp - tx_poll) & 0xFFFF_FFFF
    da = (((e_final & ~0x7F) + ant_delay) - rx_resp) & 0xFFFF_FFFF
    counter = session.counter(block, rnd, 2)
    body = le32(ra) + le32(da) + le32(session.resp_id)
    tag = cmac_tag(key, counter.to_bytes(4, "big") + body)
    final = bytes([3, session.ident, block & 0xFF, rnd]) + body + tag
    messages = [data for _, data in bench.tx_messages]
    assert messages[0] == bytes([1, session.ident, block & 0xFF, rnd]), messages[0].hex()
    assert messages[1] == final, f"FINAL {messages[1].hex()}, expected {final.hex()}"

    types = [(r.rtype, r.status) for r in bench.records]
    assert types[:4] == [(TYPE_TX, OK), (TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RANGE, OK)], types
    # RESP is a scheduled frame of the exchange with STS_CHK PASS, so a full fit moves the crystal trim
    assert bench.trim_takes == ([(bench.records[1].cycle + bench.records[1].length, 1)] if trim else []), \
        f"trim strobes {bench.trim_takes}"
    words = bench.records[3].words
    assert words[:5] == [0, ra, 0, da, 0], [hex(w) for w in words]
    assert words[5] == block, hex(words[5])
    assert words[6] == session.resp_id


async def responder_exchange(dut, corrupt_tag, report=False):
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, role=1, retry=0, rounds=1, slots=4 if report else 3,
                      report=report)
    key = bytes(range(100, 116))
    bench.msg_keys[0] = key
    configure(bench, session)
    ant_delay = 0x2A0
    dut.hif_cfg_tx.value = 8 << 32 | ant_delay
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_poll = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    e_final = (session.slot_start(block, rnd, 2) + session.reply) & TS_MASK
    rx_poll = (e_poll + 777) & TS_MASK
    rx_final = (e_final + 777 + 2100) & TS_MASK
    poll = bytes([1, session.ident, block & 0xFF, rnd])
    bench.frames.append(message_frame(bench, poll, rx_poll))

    # the responder re-anchors on the POLL, so its RESP follows RX(POLL) by one slot
    e_resp = (rx_poll + session.slot_len * TICKS_PER_CYCLE) & TS_MASK
    tx_resp = e_resp & ~0x7F
    ra, da = 0x0123_4567, 0x0089_ABCD
    counter = session.counter(block, rnd, 2)
    body = le32(ra) + le32(da) + le32(session.resp_id)
    tag = bytearray(cmac_tag(key, counter.to_bytes(4, "big") + body))
    if corrupt_tag:
        tag[5] ^= 0x10
    final = bytes([3, session.ident, block & 0xFF, rnd]) + body + bytes(tag)
    bench.frames.append(message_frame(bench, final, rx_final))

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records),
                    2 * session.blk_len)
    if report:
        await run_until(bench, lambda: len(bench.tx_messages) == 2, session.blk_len)
    await bench.cycles(20)

    cycle, immediate, time = bench.tx_arms[0]
    assert time == e_resp, f"RESP at {time:#x}, expected {e_resp:#x}"
    resp = bytes([2, session.ident, block & 0xFF, rnd]) + le32(session.resp_id)
    assert bench.tx_messages[0][1] == resp, bench.tx_messages[0][1].hex()

    types = [(r.rtype, r.status) for r in bench.records]
    rb = (rx_final - tx_resp) & 0xFFFF_FFFF
    db = (tx_resp - rx_poll) & 0xFFFF_FFFF
    words = bench.records[3].words
    if corrupt_tag:
        assert types[:4] == [(TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RX, OK), (TYPE_RANGE, 12)], types
        assert words[0] == 0
    else:
        assert types[:4] == [(TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RX, OK), (TYPE_RANGE, OK)], types
        assert words[1:5] == [ra, rb, da, db], [hex(w) for w in words]
        assert words[0] == tof_reference(ra, rb, da, db), f"ToF {words[0]:#x}"
    assert words[5] == block | 1 << 27, hex(words[5])
    assert words[6] == session.resp_id
    if report:
        tof = le32(words[0])
        counter = session.counter(block, rnd, 3)
        want = bytes([4, session.ident, block & 0xFF, rnd]) + tof
        want += cmac_tag(key, counter.to_bytes(4, "big") + tof)
        assert bench.tx_messages[1][1] == want, bench.tx_messages[1][1].hex()


@cocotb.test()
async def responder_exchange_tof(dut):
    """POLL, RESP after re-anchoring, FINAL whose tag checks, RANGE with the time of flight."""
    await responder_exchange(dut, corrupt_tag=False)


@cocotb.test()
async def responder_exchange_bad_tag(dut):
    """A FINAL whose tag does not check ends the exchange with AUTH_FAIL and no ToF."""
    await responder_exchange(dut, corrupt_tag=True)


@cocotb.test()
async def responder_exchange_report(dut):
    """With REPORT set the responder sends the time of flight and its tag in the next slot."""
    await responder_exchange(dut, corrupt_tag=False, report=True)


@cocotb.test()
async def initiator_exchange_report(dut):
    """The initiator takes the time of flight from a REPORT whose tag checks."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1, slots=4, report=True)
    key = bytes(range(32, 48))
    bench.msg_keys[0] = key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_resp = (session.slot_start(block, rnd, 1) + session.reply) & TS_MASK
    e_report = (session.slot_start(block, rnd, 3) + session.reply) & TS_MASK
    resp = bytes([2, session.ident, block & 0xFF, rnd]) + le32(session.resp_id)
    bench.frames.append(message_frame(bench, resp, e_resp + 99))
    tof = -1234 & 0xFFFF_FFFF
    counter = session.counter(block, rnd, 3)
    report = bytes([4, session.ident, block & 0xFF, rnd]) + le32(tof)
    report += cmac_tag(key, counter.to_bytes(4, "big") + le32(tof))
    bench.frames.append(message_frame(bench, report, e_report + 55))

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records),
                    2 * session.blk_len)
    await bench.cycles(20)
    types = [(r.rtype, r.status) for r in bench.records]
    assert types[:5] == [(TYPE_TX, OK), (TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RX, OK),
                         (TYPE_RANGE, OK)], types
    assert bench.records[4].words[0] == tof


@cocotb.test()
async def hopping_round_drawn(dut):
    """With HOP set, block b + 1 uses the round drawn under the hopping key in block b."""
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=4, hop=True)
    hop_key = bytes(range(64, 80))
    bench.hop_keys[0] = hop_key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    await run_until(bench, lambda: len(bench.tx_arms) == 2, 3 * session.blk_len)
    block = session.blk_index + 1
    draw_in = bytes([1]) + bytes(11) + block.to_bytes(4, "big")
    encryptor = Cipher(algorithms.AES(hop_key), modes.ECB()).encryptor()
    first = int.from_bytes((encryptor.update(draw_in) + encryptor.finalize())[:4], "big")
    rnd = (first * session.rounds) >> 32
    first_poll = (session.slot_start(session.blk_index, 0, 0) + session.reply) & TS_MASK
    assert bench.tx_arms[0][2] == first_poll
    expect = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    assert bench.tx_arms[1][2] == expect, f"POLL of block {block} not in drawn round {rnd}"
    assert bench.sts_arms[2][2] == session.counter(block, rnd, 0)


def aes_first_word(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return int.from_bytes((encryptor.update(block) + encryptor.finalize())[:4], "big")


@cocotb.test()
async def initiator_contention_slots(dut):
    """One receive per contention slot until a RESP is accepted, FINAL after the last one."""
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1, slots=5, cslots=3)
    key = bytes(range(48, 64))
    bench.msg_keys[0] = key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_resp = (session.slot_start(block, rnd, 2) + session.reply) & TS_MASK
    resp = bytes([2, session.ident, block & 0xFF, rnd]) + le32(0xCAFE0001)
    bench.frames.append(Frame(bench.rng, "no_frame"))
    bench.frames.append(message_frame(bench, resp, e_resp + 321))

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records),
                    2 * session.blk_len)
    types = [(r.rtype, r.status) for r in bench.records]
    assert types[:5] == [(TYPE_TX, OK), (TYPE_RX, NO_FRAME), (TYPE_RX, OK), (TYPE_TX, OK),
                         (TYPE_RANGE, OK)], types
    e_final = (session.slot_start(block, rnd, 4) + session.reply) & TS_MASK
    assert bench.tx_arms[1][2] == e_final, "FINAL not in slot C' + 1"
    final = bench.tx_messages[1][1]
    assert final[12:16] == le32(0xCAFE0001)
    counter = session.counter(block, rnd, 4)
    assert final[16:] == cmac_tag(key, counter.to_bytes(4, "big") + final[4:16])
    assert bench.records[4].words[6] == 0xCAFE0001


@cocotb.test()
async def responder_contention_draw(dut):
    """The responder sends RESP in slot 1 + c, c drawn under the contention key."""
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session = Session(bench.now, role=1, retry=0, rounds=1, slots=5, cslots=3)
    cont_key = bytes(range(80, 96))
    bench.cont_keys[0] = cont_key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_poll = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    poll = bytes([1, session.ident, block & 0xFF, rnd])
    bench.frames.append(message_frame(bench, poll, e_poll))

    await run_until(bench, lambda: len(bench.tx_arms) == 1, 2 * session.blk_len)
    draw_in = bytes([2, 0, 0, 0]) + session.resp_id.to_bytes(4, "big")
    draw_in += block.to_bytes(4, "big") + rnd.to_bytes(2, "big") + bytes(2)
    c = (aes_first_word(cont_key, draw_in) * 3) >> 32
    expect = (session.slot_start(block, rnd, 1 + c) + session.reply) & TS_MASK
    assert bench.tx_arms[0][2] == expect, f"RESP not in contention slot {c}"


CMD_SRST, CMD_ABORT = 0, 1
ABORTED = 5
W_ABORT = 7


@cocotb.test()
async def abort_one_session(dut):
    """ABORT of one session ends its armed receive with ABORTED, no RANGE, and stops it."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=1, rounds=2)
    configure(bench, session)
    bench.command(CMD_SESS_START)
    await run_until(bench, lambda: len(bench.rx_arms) == 1, 2 * session.blk_len)
    await bench.cycles(10)
    bench.cfg[W_ABORT] = 0 | 1 << 8
    bench.command(CMD_ABORT)
    await bench.cycles(2 * session.slot_len)
    types = [(r.rtype, r.status) for r in bench.records]
    assert types == [(TYPE_TX, OK), (TYPE_RX, ABORTED)], types
    assert bench.reserved == 0, "reservation not released"


@cocotb.test()
async def soft_reset_fails_the_attempt(dut):
    """A soft reset ends the armed receive with ABORTED, and the last attempt ends in RANGE."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1)
    configure(bench, session)
    bench.command(CMD_SESS_START)
    await run_until(bench, lambda: len(bench.rx_arms) == 1, 2 * session.blk_len)
    await bench.cycles(10)
    bench.srst = 1
    await bench.cycles(16)
    bench.srst = 0
    await run_until(bench, lambda: len(bench.records) >= 3, session.blk_len)
    types = [(r.rtype, r.status) for r in bench.records]
    assert types[:3] == [(TYPE_TX, OK), (TYPE_RX, ABORTED), (TYPE_RANGE, RETRY_LIMIT)], types


@cocotb.test()
async def responder_window_widening(dut):
    """The POLL window opens earlier by the time since the anchor shifted right by DRIFT."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, role=1, retry=0, rounds=1)
    drift = 6
    words = session.words()
    words[0] |= drift << 16
    table = [0] * (8 * bench.sessions)
    table[0:8] = words
    configure(bench, session)
    dut.hif_sess_cfg.value = sum(w << (32 * i) for i, w in enumerate(table))
    start = bench.now
    bench.command(CMD_SESS_START)
    await run_until(bench, lambda: len(bench.rx_arms) == 1, 2 * session.blk_len)
    e_poll = (session.slot_start(session.blk_index, 0, 0) + session.reply) & TS_MASK
    widen = ((e_poll - start) & TS_MASK) >> drift
    expect = e_poll - LEAD_TICKS - session.margin * TICKS_PER_CYCLE - widen
    late = ((bench.time_at(bench.rx_arms[0]) - expect + (1 << 39)) & TS_MASK) - (1 << 39)
    assert -2 * TICKS_PER_CYCLE <= late <= 5 * TICKS_PER_CYCLE, f"POLL window opened {late} ticks late"
    assert widen > 8 * TICKS_PER_CYCLE, "widening too small to be seen"


@cocotb.test()
async def poll_armed_at_its_arm_time(dut):
    """The POLL is handed over in the first cycle whose system time is at or past its arm
    time, for an arm time on a cycle and one tick to either side of it."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    delays = []
    for offset in (0, 1, -1):
        session = Session(bench.now)
        session.blk_start = (session.blk_start + offset) & TS_MASK
        configure(bench, session)
        armed = len(bench.tx_arms)
        bench.command(CMD_SESS_START)
        await run_until(bench, lambda: len(bench.tx_arms) > armed, 2 * session.blk_len)
        cycle, _, time = bench.tx_arms[armed]
        expect = (session.slot_start(session.blk_index, 0, 0) + session.reply) & TS_MASK
        assert time == expect, f"POLL at {time:#x}, expected {expect:#x}"
        arm = (expect - LEAD_TICKS - ARM_LEAD * TICKS_PER_CYCLE) & TS_MASK
        due = [c for c in range(cycle - 100, cycle + 1) if ((bench.time_at(c) - arm) & TS_MASK) < 1 << 39]
        delays.append(cycle - due[0])
        bench.cfg[W_ABORT] = 0
        bench.command(CMD_ABORT)
        await bench.cycles(50)
    assert len(set(delays)) == 1, f"cycles from the arm time to the arm: {delays}"


@cocotb.test()
async def abort_around_the_arm(dut):
    """ABORT in the cycle of a POLL's hand-over ends it with one ABORTED record, and ABORT one
    or two cycles before it, where the scheduler is held or the session stopped, leaves the
    POLL unarmed and writes no record."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()

    async def start_session():
        configure(bench, Session(bench.now))
        bench.command(CMD_SESS_START)
        await bench.step()
        return bench.cycle

    async def stop_all(wait):
        bench.cfg[W_ABORT] = 0
        bench.command(CMD_ABORT)
        await bench.cycles(wait)

    # the hand-over shows as op_go of the scheduler in the cycle after its decision
    started = await start_session()
    for _ in range(20000):
        await bench.step()
        if int(dut.u_sched.op_go.value):
            break
    else:
        raise AssertionError("POLL not handed over")
    go = bench.cycle - started
    await stop_all(200)

    for before in (0, 1, 2):
        records = len(bench.records)
        arms = len(bench.tx_arms)
        started = await start_session()
        # a command set after step n is sampled with the hand-over of cycle n + 1
        while bench.cycle < started + go - 1 - before:
            await bench.step()
        bench.cfg[W_ABORT] = 0
        bench.command(CMD_ABORT)
        await bench.cycles(200)
        new = [(r.rtype, r.status, r.session) for r in bench.records[records:]]
        if before == 0:
            assert new == [(TYPE_TX, ABORTED, 0)], f"abort in the hand-over cycle: {new}"
        else:
            assert new == [] and len(bench.tx_arms) == arms, f"abort {before} cycles early: {new}"
        await stop_all(50)


@cocotb.test()
async def abort_before_refusal(dut):
    """ABORT in any of the cycles from SESS_START to the refusal of a session stops it with no
    record, and a refused session that is not stopped writes its one ERR record."""
    bench = RrcBench(dut)
    await bench.start()
    for delay in list(range(10)) + [None]:
        records = len(bench.records)
        configure(bench, Session(bench.now, slots=2))
        bench.command(CMD_SESS_START)
        await bench.step()
        if delay is not None:
            await bench.cycles(delay)
            bench.cfg[W_ABORT] = 0
            bench.command(CMD_ABORT)
        await bench.cycles(400)
        new = [(r.rtype, r.status, r.length) for r in bench.records[records:]]
        if delay is None:
            assert new == [(TYPE_ERR, CFG_ERR, 1)], new
        else:
            assert new == [], f"ABORT {delay} cycles after SESS_START: {new}"
    assert not bench.tx_arms and not bench.rx_arms
