"""Exchange outcomes after a failure, the words of failed RANGE records and receives whose
STS key is refused.

Expected records follow the exchange outcome table and the RANGE word rules of the
interface manual and are computed here from the session words.
"""

import cocotb

from rrc_bench import Frame, KEY_NOT_READY, NO_FRAME, OK, RrcBench, TICKS_PER_CYCLE, TS_MASK, TYPE_RX, TYPE_TX
from test_sched import (
    CMD_SESS_START, RETRY_LIMIT, TYPE_RANGE, Session, aes_first_word, cmac_tag, configure, le32,
    message_frame, run_until,
)

STS_FAIL, TX_LATE, AUTH_FAIL = 4, 6, 12
NLOS = 1 << 24


def exchange_word(block, rnd, role, attempt, flags=0):
    return (block & 0xFFFF) | rnd << 16 | flags | role << 27 | attempt << 28


def contention_slot(key, resp_id, block, rnd, cslots):
    block_in = bytes([2, 0, 0, 0]) + resp_id.to_bytes(4, "big") + block.to_bytes(4, "big")
    block_in += rnd.to_bytes(2, "big") + bytes(2)
    return (aes_first_word(key, block_in) * cslots) >> 32


def header(kind, session, block, rnd):
    return bytes([kind, session.ident, block & 0xFF, rnd])


def final_frame(bench, session, key, block, rnd, resp_id, ts, sts_fail=False):
    counter = session.counter(block, rnd, 1 + max(session.cslots, 1))
    body = le32(0x0102_0304) + le32(0x0506_0708) + le32(resp_id)
    tag = cmac_tag(key, counter.to_bytes(4, "big") + body)
    frame = message_frame(bench, header(3, session, block, rnd) + body + tag, ts)
    frame.sts_fail = int(sts_fail)
    if sts_fail:
        frame.kind = "sts_fail"
    return frame


def kinds(bench):
    return [(r.rtype, r.status) for r in bench.records]


@cocotb.test()
async def responder_retries_after_failed_final(dut):
    """With contention and no REPORT, a FINAL for another responder and a lost FINAL both retry."""
    bench = RrcBench(dut, watchdog=800000)
    await bench.start()
    session = Session(bench.now, role=1, retry=1, rounds=2, slots=5, cslots=3)
    cont_key = bytes(range(80, 96))
    msg_key = bytes(range(100, 116))
    bench.cont_keys[0] = cont_key
    bench.msg_keys[0] = msg_key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    block = session.blk_index
    slot_ticks = session.slot_len * TICKS_PER_CYCLE
    rx_poll = [(session.slot_start(block, 0, 0) + session.reply + 500) & TS_MASK]
    rx_poll.append((rx_poll[0] + session.slots * slot_ticks + 300) & TS_MASK)
    draws = [contention_slot(cont_key, session.resp_id, block, rnd, session.cslots) for rnd in (0, 1)]
    e_final0 = (rx_poll[0] + 4 * slot_ticks) & TS_MASK

    bench.frames.append(message_frame(bench, header(1, session, block, 0), rx_poll[0]))
    bench.frames.append(final_frame(bench, session, msg_key, block, 0, 0xDEAD_0001, e_final0 + 100))
    bench.frames.append(message_frame(bench, header(1, session, block, 1), rx_poll[1]))
    bench.frames.append(Frame(bench.rng, "no_frame"))

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 3 * session.blk_len)
    assert kinds(bench)[:7] == [(TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RX, OK), (TYPE_RX, OK), (TYPE_TX, OK),
                                (TYPE_RX, NO_FRAME), (TYPE_RANGE, RETRY_LIMIT)], kinds(bench)

    # each round's RESP goes in the slot of its own draw, after the anchor of that round
    resp_times = [time for _, _, time in bench.tx_arms[:2]]
    for rnd in (0, 1):
        expect = (rx_poll[rnd] + (1 + draws[rnd]) * slot_ticks) & TS_MASK
        assert resp_times[rnd] == expect, f"RESP of round {rnd} at {resp_times[rnd]:#x}, expected {expect:#x}"

    db = (resp_times[1] & ~0x7F) - rx_poll[1] & 0xFFFF_FFFF
    words = bench.records[6].words
    assert words[:5] == [0, 0, 0, 0, db], [hex(w) for w in words]
    assert words[5] == exchange_word(block, 1, 1, 1), hex(words[5])
    assert words[6] == session.resp_id


async def responder_final_with_sts_fail(dut, resp_id_own):
    bench = RrcBench(dut, watchdog=600000)
    await bench.start()
    session = Session(bench.now, role=1, retry=1, rounds=2, slots=3)
    msg_key = bytes(range(100, 116))
    bench.msg_keys[0] = msg_key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    block = session.blk_index
    slot_ticks = session.slot_len * TICKS_PER_CYCLE
    rx_poll = (session.slot_start(block, 0, 0) + session.reply + 700) & TS_MASK
    resp_id = session.resp_id if resp_id_own else 0x0BAD_0002
    final = final_frame(bench, session, msg_key, block, 0, resp_id, (rx_poll + 2 * slot_ticks + 40) & TS_MASK,
                        sts_fail=True)
    final.nlos = 1
    bench.frames.append(message_frame(bench, header(1, session, block, 0), rx_poll))
    bench.frames.append(final)

    await run_until(bench, lambda: len(bench.records) >= 4, 2 * session.blk_len)
    assert kinds(bench)[:3] == [(TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RX, STS_FAIL)], kinds(bench)
    return bench, session, rx_poll


@cocotb.test()
async def responder_final_sts_fail_ends_exchange(dut):
    """A FINAL that names this responder and fails the STS check ends with STS_FAIL at once."""
    bench, session, rx_poll = await responder_final_with_sts_fail(dut, resp_id_own=True)
    record = bench.records[3]
    assert (record.rtype, record.status) == (TYPE_RANGE, STS_FAIL), record
    db = (bench.tx_arms[0][2] & ~0x7F) - rx_poll & 0xFFFF_FFFF
    assert record.words[:5] == [0, 0, 0, 0, db], [hex(w) for w in record.words]
    assert record.words[5] == exchange_word(session.blk_index, 0, 1, 0, NLOS), hex(record.words[5])
    assert record.words[6] == session.resp_id


@cocotb.test()
async def responder_final_sts_fail_other_responder(dut):
    """A FINAL for another responder is not part of the exchange, whatever its STS result."""
    bench, session, _ = await responder_final_with_sts_fail(dut, resp_id_own=False)
    record = bench.records[3]
    assert (record.rtype, record.status) == (TYPE_RX, NO_FRAME), f"retry expected, got {record}"
    assert not any(r.rtype == TYPE_RANGE for r in bench.records[:4])


@cocotb.test()
async def initiator_report_bad_tag(dut):
    """A REPORT whose tag does not check gives AUTH_FAIL with no ToF and the initiator's Ra and Da."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1, slots=4, report=True)
    key = bytes(range(32, 48))
    bench.msg_keys[0] = key
    configure(bench, session)
    bench.command(CMD_SESS_START)

    block, rnd = session.blk_index, 0
    e_poll = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    e_resp = (session.slot_start(block, rnd, 1) + session.reply) & TS_MASK
    e_final = (session.slot_start(block, rnd, 2) + session.reply) & TS_MASK
    e_report = (session.slot_start(block, rnd, 3) + session.reply) & TS_MASK
    rx_resp = (e_resp + 99) & TS_MASK
    bench.frames.append(message_frame(bench, header(2, session, block, rnd) + le32(session.resp_id), rx_resp))
    tof = 0x0000_4321
    counter = session.counter(block, rnd, 3)
    tag = bytearray(cmac_tag(key, counter.to_bytes(4, "big") + le32(tof)))
    tag[0] ^= 0x01
    report = header(4, session, block, rnd) + le32(tof) + bytes(tag)
    bench.frames.append(message_frame(bench, report, e_report + 55))

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 2 * session.blk_len)
    assert kinds(bench)[:5] == [(TYPE_TX, OK), (TYPE_RX, OK), (TYPE_TX, OK), (TYPE_RX, OK),
                                (TYPE_RANGE, AUTH_FAIL)], kinds(bench)
    ra = (rx_resp - (e_poll & ~0x7F)) & 0xFFFF_FFFF
    da = ((e_final & ~0x7F) - rx_resp) & 0xFFFF_FFFF
    words = bench.records[4].words
    assert words[:5] == [0, ra, 0, da, 0], [hex(w) for w in words]
    assert words[5] == exchange_word(block, rnd, 0, 0), hex(words[5])
    assert words[6] == session.resp_id


@cocotb.test()
async def initiator_final_late(dut):
    """A FINAL that is not sent fails the attempt, and RETRY_LIMIT keeps Ra but not Da."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1)
    bench.msg_keys[0] = bytes(range(16))
    configure(bench, session)
    block, rnd = session.blk_index, 0
    e_poll = (session.slot_start(block, rnd, 0) + session.reply) & TS_MASK
    e_resp = (session.slot_start(block, rnd, 1) + session.reply) & TS_MASK
    bench.tx_plan = [("done", 20, e_poll & ~0x7F), ("late", 5, 0)]
    rx_resp = (e_resp + 2222) & TS_MASK
    peer = 0x5151_0707
    bench.frames.append(message_frame(bench, header(2, session, block, rnd) + le32(peer), rx_resp))
    bench.command(CMD_SESS_START)

    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 2 * session.blk_len)
    assert kinds(bench)[:4] == [(TYPE_TX, OK), (TYPE_RX, OK), (TYPE_TX, TX_LATE), (TYPE_RANGE, RETRY_LIMIT)], (
        kinds(bench))
    ra = (rx_resp - (e_poll & ~0x7F)) & 0xFFFF_FFFF
    words = bench.records[3].words
    assert words[:5] == [0, ra, 0, 0, 0], [hex(w) for w in words]
    assert words[5] == exchange_word(block, rnd, 0, 0), hex(words[5])
    assert words[6] == peer


async def wait_for_sts_arm(bench, limit=200):
    count = len(bench.sts_arms)
    for _ in range(limit):
        await bench.step()
        if len(bench.sts_arms) > count:
            return
    raise AssertionError("no rrc_sts_arm")


def check_key_refusal(bench, start_cycle):
    assert kinds(bench) == [(TYPE_RX, KEY_NOT_READY)], kinds(bench)
    assert bench.records[0].length == 0
    aborts = [c for c in bench.aborts if c > start_cycle]
    assert len(aborts) == 1, f"rrc_abort pulses {aborts}"
    assert bench.stat(3) & 0xFFFF == 0, "a key refusal is not an abort"
    assert bench.reserved == 0, "reservation not released"


@cocotb.test()
async def receive_key_refused_before_window(dut):
    """A refused STS key ends a receive whose window has not opened, and the window never opens."""
    bench = RrcBench(dut)
    await bench.start()
    dut.sts_key_err.value = 0
    start = bench.cycle
    bench.arm_rx(Frame(bench.rng, "ok"), rx_time=bench.time_at(bench.cycle + 300), rx_imm=False, timeout=40)
    await wait_for_sts_arm(bench)
    await bench.cycles(3)
    dut.sts_key_err.value = 1
    await bench.until_idle()
    dut.sts_key_err.value = 0
    check_key_refusal(bench, start)
    assert not bench.rx_arms, "window opened after the key refusal"
    assert not any(on for _, on in bench.rx_on), "receiver switched on"


@cocotb.test()
async def receive_key_refused_in_window(dut):
    """A refused STS key during an open window stops the receiver within two cycles."""
    bench = RrcBench(dut)
    await bench.start()
    dut.sts_key_err.value = 0
    start = bench.cycle
    bench.arm_rx(Frame(bench.rng, "ok", detect=150), rx_imm=True, timeout=400)
    while not bench.rx_arms:
        await bench.step()
    await bench.cycles(20)
    dut.sts_key_err.value = 1
    await bench.step()
    refused = bench.cycle
    await bench.until_idle()
    dut.sts_key_err.value = 0
    check_key_refusal(bench, start)
    off = [c for c, on in bench.rx_on if c >= refused and not on]
    assert off and off[0] <= refused + 2, "receiver still on after the key refusal"


@cocotb.test()
async def receive_ignores_previous_key_error(dut):
    """The key error left by the operation before is ignored in the cycle after rrc_sts_arm."""
    bench = RrcBench(dut)
    await bench.start()
    frame = Frame(bench.rng, "ok")
    dut.sts_key_err.value = 1
    bench.arm_rx(frame, rx_imm=True, timeout=frame.detect + 20)
    await wait_for_sts_arm(bench)
    await bench.step()
    dut.sts_key_err.value = 0
    await bench.until_idle()
    status, _ = frame.expected()
    assert kinds(bench) == [(TYPE_RX, status)], kinds(bench)
    assert not bench.aborts
