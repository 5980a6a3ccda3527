import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common import scenarios
from common.device import KEY, unit_config
from common.records import RxRecord, tx_timestamp
from npl_model import crypto, frame, ranging, timing
from npl_model.headers import DEFS, Defs
from ranging_bench import EPOCH, LOG, ExchangeCheck, RangingBench, derive_running, key_epochs, plain_session

TRK = Defs(("npl_defs.vh", "npl_trk_regs.vh"))


def cycles_of(session, blocks=1, extra_slots=0):
    return blocks * session.blk_len + extra_slots * session.slot_len


async def exchange(dut, ppm_a=0.0, ppm_b=0.0, report=False, blocks=1, seed=None, **options):
    """One session, initiator on a and responder on b, every record checked against the model."""
    bench = RangingBench(dut, ppm_a, ppm_b, seed=seed)
    session = plain_session(bench.frame, report=report, **options)
    bench.max_cycles = cycles_of(session, blocks) + 6000
    await bench.bring_up({session.index: session.ident})
    responder = session.peer()
    await bench.start_sessions([session], [responder])
    check = ExchangeCheck(bench, session, key_epochs(session), "a", blocks=blocks)
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    check.check_values()
    return bench, check


async def eight_sessions(dut, blocks=2, report=True):
    """Eight sessions on each instance, initiators on both sides, the host popping slowly.

    Each block holds one round of every session, one after the other."""
    bench = RangingBench(dut)
    sessions = []
    for index in range(8):
        session = plain_session(bench.frame, index=index, ident=0x40 + index, report=report and index % 3 == 0)
        sessions.append(session)
    round_ticks = max(s.slots * s.slot_ticks for s in sessions)
    block_cycles = 8 * round_ticks // ranging.TICKS_PER_CYCLE
    for index, session in enumerate(sessions):
        session.blk_len = block_cycles
        session.blk_start = index * round_ticks
    side_a, side_b = [], []
    for index, session in enumerate(sessions):
        if index % 2:
            session.role = ranging.RESPONDER
            side_a.append(session)
            side_b.append(session.peer())
        else:
            side_a.append(session)
            side_b.append(session.peer())
    bench.max_cycles = blocks * block_cycles + 12000
    identifiers = {s.index: s.ident for s in sessions}
    await bench.bring_up(identifiers)
    await bench.start_sessions(side_a, side_b, lead_cycles=1500)
    checks = []
    for a_entry, b_entry in zip(side_a, side_b):
        initiator = a_entry if a_entry.role == ranging.INITIATOR else b_entry
        init_side = "a" if initiator is a_entry else "b"
        checks.append(ExchangeCheck(bench, initiator, key_epochs(initiator), init_side, blocks=blocks))
    await bench.run(lambda b: all(c.complete(b) for c in checks), poll_cycles=2048, words_per_poll=24,
                    pop_gap_cycles=40)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    for check in checks:
        check.check_values()
    overrun = await bench.a.apb.read(DEFS.REG_OVERRUN), await bench.b.apb.read(DEFS.REG_OVERRUN)
    assert overrun == (0, 0), f"operations not armed for lack of FIFO room: {overrun}"


def hopping_identifier(rounds, blocks, wanted=2):
    """An identifier whose draws use at least `wanted` different rounds over the blocks."""
    for ident in range(0x30, 0x130):
        keys = crypto.kdf(scenarios.ROOT_KEY, ident & 0xFF, EPOCH)
        draws = {ranging.hop_round(keys.hop_key, b, rounds) for b in range(1, blocks)}
        if len(draws | {0}) >= wanted and max(draws) > 0:
            return ident & 0xFF
    raise AssertionError("no identifier gives varied draws")


async def hopping(dut, blocks=3, rounds=2):
    bench = RangingBench(dut)
    ident = hopping_identifier(rounds, blocks)
    session = plain_session(bench.frame, ident=ident, rounds=rounds, hop=True)
    bench.max_cycles = cycles_of(session, blocks) + 6000
    await bench.bring_up({0: ident})
    await bench.start_sessions([session], [session.peer()])
    keys = key_epochs(session)
    check = ExchangeCheck(bench, session, keys, "a", blocks=blocks)
    await bench.run(check.complete)
    drawn = ranging.block_rounds(session, keys, 0, blocks)
    assert any(drawn.values()), f"draws {drawn} never leave round 0"
    check.check_values()


def contention_identifiers(keys, cslots, block=0):
    """Responder identifiers that collide in round 0 and separate in round 1, the instance's first."""
    for mine in range(1, 400):
        for other in range(mine + 1, mine + 40):
            first = [ranging.contention_slot(keys.cont_key, rid, block, 0, cslots) for rid in (mine, other)]
            second = [ranging.contention_slot(keys.cont_key, rid, block, 1, cslots) for rid in (mine, other)]
            if first[0] == first[1] and second[0] < second[1]:
                return mine, other, first[0], second
    raise AssertionError("no pair of responder identifiers fits")


async def two_responders(dut, cslots=2):
    """Instance b and the model's own responder draw one contention slot in round 0 and collide.

    The initiator may capture either RESP, which the check reads from its RX record and
    the arrival times, or lose both, and then the two responders retry apart in round 1."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, rounds=2, retry=1, cont=True, cslots=cslots, report=True)
    keys = key_epochs(session)
    mine, other, collided, separate = contention_identifiers(keys.keys(0), cslots)
    session.resp_id = mine
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    air = {(0, 0): ranging.Air(resp_collided=True)}
    check = ExchangeCheck(bench, session, keys, "a", air=air)

    injected = set()

    async def second_responder(bench):
        # answers each POLL that a sends, in its own drawn slot, as if it stood where b stands
        for sent in bench.sent["a"]:
            if sent.index in injected:
                continue
            injected.add(sent.index)
            poll_tx = sent.rmarker_systime
            for round_index in range(session.rounds):
                if timing.tx_timestamp(ranging.rmarker_time(session, 0, round_index, 0)) == poll_tx:
                    break
            else:
                continue
            slot = 1 + ranging.contention_slot(keys.keys(0).cont_key, other, 0, round_index, cslots)
            counter = keys.counter(0, round_index, slot)
            config = bench.frame_config(payload=ranging.resp_bytes(session.ident, 0, round_index, other),
                                        counter=counter, key=keys.keys(0))
            chips = frame.build_chips(config)
            # a collision that destroys both: the second RESP lags by half its own length
            lag_s = 0.5 * len(chips.chips) * timing.CHIP_S if round_index == 0 else 0.0
            rmarker_s = (sent.rmarker_s + bench.channel_delay_s + slot * session.slot_len * bench.radio.a.period_s
                         + lag_s)
            bench.inject("a", chips.chips, rmarker_s - chips.rmarker * timing.CHIP_S, 0.0)
            check.second_resp[(0, round_index)] = (other, rmarker_s + bench.channel_delay_s)

    await bench.run(check.complete, hook=second_responder)
    check.check_values()
    resp_slots = [r.slot for r in check.expected["b"] if r.message == ranging.RESP]
    captured = check.air[(0, 0)].resp_captured
    LOG.info("collision in slot %d: %s", 1 + collided, "both RESPs lost" if captured is None else
             f"RESP of {captured:#x} captured{' with STS_FAIL' if check.air[(0, 0)].resp_sts_fail else ''}")
    assert resp_slots[0] == 1 + collided, f"responder slots {resp_slots}"
    if captured is None:
        assert resp_slots == [1 + collided, 1 + separate[0]], f"responder slots {resp_slots}"


async def key_change(dut):
    """New keys derived in block 0 at both ends, used from block 1 with the block field restarted."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, gap_slots=2)
    blocks = 2
    bench.max_cycles = cycles_of(session, blocks) + 8000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    new_epoch = EPOCH + 1
    keys = key_epochs(session, changes=[(1, new_epoch)])
    check = ExchangeCheck(bench, session, keys, "a", blocks=blocks)
    derived = {}

    async def rekey(bench):
        if derived or not any(r.type == DEFS.RTYPE_RANGE for r in bench.session_records("b", 0)):
            return
        for side in "ab":
            derived[side] = await derive_running(bench.device(side), 0, new_epoch, act_block=1)

    await bench.run(check.complete, hook=rekey)
    assert derived, "the derivation never ran"
    boundary = ranging.block_start(session, 1)
    for side, when in derived.items():
        assert timing.ts_diff(boundary, when) > session.slot_ticks, f"{side}: derivation ended in the last slot"
    check.check_values()


async def skipped_round(dut):
    """b's host holds the radio over the POLL of round 0; round 1 still passes the STS check."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, rounds=2, retry=1)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident}, {0: session.ident, 1: 0x77})
    await bench.start_sessions([session], [session.peer()])
    air = {(0, 0): ranging.Air(poll_skipped=True)}
    check = ExchangeCheck(bench, session, key_epochs(session), "a", air=air)

    # b transmits a host frame of its own session 1 whose RMARKER lands on the POLL's
    poll_rmarker = ranging.rmarker_time(session, 0, 0, 0)
    arm_at = (poll_rmarker - ranging.lead_ticks(bench.frame) - (session.win_margin + 300) * 1024) & timing.TS_MASK
    while timing.ts_diff(arm_at, bench.b.systime) > 0:
        await ClockCycles(bench.b.clock, 16)
    await bench.b.load_payload(b"")
    await bench.b.arm_tx(1, 0x10, poll_rmarker)
    await bench.run(check.complete)
    host_tx = [r for r in bench.session_records("b", 1) if r.type == DEFS.RTYPE_TX]
    assert len(host_tx) == 1 and host_tx[0].status == DEFS.ST_OK, f"host transmission records {host_tx}"
    check.check_values()


async def tampered_final(dut, cslots=0):
    """The model plays the initiator; its FINAL carries a changed Ra under the old tag and a fresh CRC.

    With contention slots b must send RESP in the slot that the model draws for its RESP_ID,
    which is the last one here."""
    bench = RangingBench(dut)
    if cslots:
        ident = 0x20
        session = plain_session(bench.frame, ident=ident, cont=True, cslots=cslots,
                                resp_id=resp_id_drawing(ident, cslots, cslots - 1))
    else:
        session = plain_session(bench.frame)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    responder = session.peer()
    await bench.start_sessions([], [responder])
    session.blk_start = responder.blk_start
    keys = key_epochs(session)
    block_keys = keys.keys(0)
    period_b = bench.radio.b.period_s

    def at_b(systime):
        now_ticks = bench.b.systime
        return bench.now_s() + timing.ts_diff(systime, now_ticks) / ranging.TICKS_PER_CYCLE * period_b

    # POLL on b's own schedule, so that b's first window holds it
    poll_rmarker_s = at_b(ranging.rmarker_time(session, 0, 0, 0)) - bench.channel_delay_s
    poll = frame.build_chips(bench.frame_config(payload=ranging.poll_bytes(session.ident, 0, 0),
                                                counter=keys.counter(0, 0, 0), key=block_keys))
    bench.inject("b", poll.chips, poll_rmarker_s - poll.rmarker * timing.CHIP_S, 0.0)

    # b answers; the virtual initiator times its FINAL from that RESP
    await bench.run(lambda b: len(b.sent["b"]) >= 1 or b.session_records("b", 0))
    first = bench.session_records("b", 0)
    if first and (first[0].type, first[0].status) != (DEFS.RTYPE_RX, DEFS.ST_OK):
        await bench.log_status("b")
        raise AssertionError(f"b did not accept the POLL: {first[0]}")
    await bench.run(lambda b: len(b.sent["b"]) >= 1)
    resp = bench.sent["b"][0]
    resp_rx_s = resp.rmarker_s + bench.channel_delay_s
    final_slot = ranging.message_slot(session, ranging.FINAL)
    final_s = poll_rmarker_s + final_slot * session.slot_ticks * timing.TICK_S
    ra = round((resp_rx_s - poll_rmarker_s) / timing.TICK_S)
    da = round((final_s - resp_rx_s) / timing.TICK_S)
    counter = keys.counter(0, 0, final_slot)
    genuine = ranging.final_bytes(block_keys.msg_key, counter, session.ident, 0, 0, ra, da, session.resp_id)
    forged = bytearray(genuine)
    forged[4:8] = ((ra - 3000) & ranging.U32).to_bytes(4, "little")
    final = frame.build_chips(bench.frame_config(payload=bytes(forged), counter=counter, key=block_keys))
    bench.inject("b", final.chips, final_s - final.rmarker * timing.CHIP_S, 0.0)

    await bench.run(lambda b: any(r.type == DEFS.RTYPE_RANGE for r in b.session_records("b", 0)))
    records = bench.session_records("b", 0)
    kinds = [(r.type, r.status) for r in records]
    assert kinds[:2] == [(DEFS.RTYPE_RX, DEFS.ST_OK), (DEFS.RTYPE_TX, DEFS.ST_OK)], f"records {kinds}"
    resp_slot = ranging.message_slot(session, ranging.RESP, cslots - 1 if cslots else 0)
    programmed = RxRecord(records[0]).timestamp + resp_slot * session.slot_ticks
    assert tx_timestamp(records[1]) == timing.tx_timestamp(programmed), (
        f"RESP sent at {tx_timestamp(records[1]):#x}, slot {resp_slot} after the POLL puts it at {programmed:#x}")
    final_record = records[2]
    assert final_record.type == DEFS.RTYPE_RX, f"third record {final_record}"
    if final_record.length:
        assert RxRecord(final_record).payload == bytes(forged), "FINAL payload is not the forged one"
    ranges = [r for r in records if r.type == DEFS.RTYPE_RANGE]
    assert len(ranges) == 1 and ranges[0].status == DEFS.ST_AUTH_FAIL, f"RANGE records {[str(r) for r in ranges]}"
    poll_rx = RxRecord(records[0]).timestamp
    resp_tx = tx_timestamp(records[1])
    final_rx = RxRecord(final_record).timestamp if final_record.length else None
    if final_rx is not None:
        rb, db = ranging.interval(final_rx, resp_tx), ranging.interval(resp_tx, poll_rx)
        forged_tof = ranging.tof_sixteenths(ra - 3000, rb, da, db)
        genuine_tof = ranging.tof_sixteenths(ra, rb, da, db)
        assert ranges[0].words[0] not in (forged_tof & ranging.U32, genuine_tof & ranging.U32), (
            f"RANGE AUTH_FAIL carries a time of flight {ranges[0].words[0]:#x}")


async def responder_drift(dut, blocks=5, margin_cycles=8):
    """+40 against -40 ppm over blocks whose drift passes the window margin; re-anchoring keeps b on a.

    Widening is off (DRIFT 0), because at the usual shift of 13 it covers 122 ppm on its own
    and the test would pass without re-anchoring."""
    bench = RangingBench(dut, 40.0, -40.0)
    session = plain_session(bench.frame, margin_cycles=margin_cycles, drift=0)
    drift_cycles = 80e-6 * session.blk_len
    assert blocks * drift_cycles > margin_cycles, "drift too small to need re-anchoring"
    bench.max_cycles = cycles_of(session, blocks) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    check = ExchangeCheck(bench, session, key_epochs(session), "a", blocks=blocks)
    await bench.run(check.complete)
    check.check_values()


async def trim_hold(dut):
    """TRIM_LOAD at a while its exchange is in progress takes effect only after the exchange."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    check = ExchangeCheck(bench, session, key_epochs(session), "a")
    issued = []

    async def load_trim(bench):
        if issued or not bench.sent["a"]:
            return
        # full limits and no automatic update, so the code seen is the one loaded
        word = TRK.TRK_TRIM_VALUE_LSB // 32
        old = await bench.a.apb.read(unit_config(DEFS.UNIT_TRK, word))
        code = (old & 0xFF) ^ 0x5A
        value = (code << (TRK.TRK_TRIM_VALUE_LSB % 32) | 0x00 << (TRK.TRK_TRIM_MIN_LSB % 32)
                 | 0xFF << (TRK.TRK_TRIM_MAX_LSB % 32))
        await bench.a.write_unit(DEFS.UNIT_TRK, word, value)
        await bench.a.command(DEFS.CMD_TRIM_LOAD)
        issued.append((bench.a.systime, code))

    await bench.run(check.complete, hook=load_trim)
    await ClockCycles(bench.a.clock, 64)
    check.check_values()
    when, code = issued[0]
    changes = [(t, c) for t, c in bench.trim["a"] if timing.ts_diff(t, when) >= 0]
    assert changes and changes[-1][1] == code, f"trim code never became {code:#x}: {bench.trim['a']}"
    final_end = check.stamp("a", 0, 0, ranging.FINAL) + ranging.tail_ticks(bench.frame, ranging.MESSAGE_BYTES[ranging.FINAL])
    assert timing.ts_diff(changes[0][0], final_end) > 0, (
        f"trim changed at {changes[0][0]:#x}, before the exchange ended (FINAL over at {final_end:#x})")
    assert timing.ts_diff(changes[0][0], final_end) < 400 * ranging.TICKS_PER_CYCLE, (
        f"trim changed at {changes[0][0]:#x}, long after the exchange ended at {final_end:#x}")


async def host_abort(dut):
    """ABORT at a while its RESP window is open: one ABORTED record, no RANGE, the session stops."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    aborted = []

    async def abort_in_window(bench):
        if aborted:
            return
        if int(bench.dut.tx_active_b.value) and int(bench.dut.rx_en_a.value):
            await bench.a.command(DEFS.CMD_ABORT)
            aborted.append(bench.a.systime)

    def b_done(bench):
        return any(r.type == DEFS.RTYPE_RANGE for r in bench.session_records("b", 0))

    await bench.run(b_done, poll_cycles=64, hook=abort_in_window)
    await ClockCycles(bench.a.clock, 2 * session.slot_len)
    await bench.run(lambda b: True)
    assert aborted, "a's receive window was never open while b answered"
    a_kinds = [(r.type, r.status) for r in bench.session_records("a", 0)]
    assert a_kinds == [(DEFS.RTYPE_TX, DEFS.ST_OK), (DEFS.RTYPE_RX, DEFS.ST_ABORTED)], f"a records {a_kinds}"
    # b retries a failed FINAL receive, and with one round that is the last attempt
    b_kinds = [(r.type, r.status) for r in bench.session_records("b", 0)][:4]
    assert b_kinds == [(DEFS.RTYPE_RX, DEFS.ST_OK), (DEFS.RTYPE_TX, DEFS.ST_OK), (DEFS.RTYPE_RX, DEFS.ST_NO_FRAME),
                       (DEFS.RTYPE_RANGE, DEFS.ST_RETRY_LIMIT)], f"b records {b_kinds}"
    assert not int(bench.dut.tx_active_a.value)


async def retry_limit(dut, retry=1):
    """No responder: every round fails until the limit, then RANGE with RETRY_LIMIT."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, rounds=retry + 1, retry=retry)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [])
    air = {(0, r): ranging.Air(poll_lost=True) for r in range(retry + 1)}
    check = ExchangeCheck(bench, session, key_epochs(session), "a", air=air)
    expected = check.expected["a"]
    await bench.run(lambda b: len(b.session_records("a", 0)) >= len(expected))
    await ClockCycles(bench.a.clock, 256)
    await bench.run(lambda b: True)
    seen = bench.session_records("a", 0)[:len(expected)]
    assert [(r.type, r.status) for r in seen] == [(e.type, e.status) for e in expected], (
        f"records {[str(r) for r in seen]}")
    for record, want in zip(seen, expected):
        if record.type == DEFS.RTYPE_TX:
            assert tx_timestamp(record) == timing.tx_timestamp(ranging.rmarker_time(session, 0, want.round_index, 0))
    info = ranging.range_info(0, retry, ranging.INITIATOR, retry) & ranging.RANGE_INFO_FIXED
    assert seen[-1].words[5] & ranging.RANGE_INFO_FIXED == info, f"RANGE word 5 {seen[-1].words[5]:#x}, model {info:#x}"


async def random_configuration(dut, seed):
    """One session with report, retry and hopping drawn from a fixed seed."""
    rng = random.Random(seed)
    report = rng.random() < 0.5
    hop = rng.random() < 0.5
    rounds = rng.randint(1, 3) if hop else 1
    blocks = 2
    await exchange(dut, report=report, blocks=blocks, seed=seed, rounds=rounds, hop=hop, retry=rng.randint(0, 2),
                   ident=rng.randrange(256), margin_cycles=rng.choice([16, 32, 64]), blk_index=rng.randrange(1 << 15),
                   drift=rng.choice([0, 11, 13]))


async def host_armed_exchange(dut, ppm_a=0.0, ppm_b=0.0, reply_cycles=7000):
    """DS-TWR run by the two hosts with host-armed operations and the model's message bytes.

    This needs no scheduler, so it checks the testbench, the receive timestamps and the
    ToF tolerance on the radio path alone."""
    bench = RangingBench(dut, ppm_a, ppm_b)
    session = plain_session(bench.frame)
    bench.max_cycles = 4 * reply_cycles + 8000
    await bench.bring_up({0: session.ident})
    keys = key_epochs(session).keys(0)
    lead = ranging.lead_ticks(bench.frame)
    margin = 64 * ranging.TICKS_PER_CYCLE
    reply = reply_cycles * ranging.TICKS_PER_CYCLE
    counters = {ranging.POLL: 0x100, ranging.RESP: 0x180, ranging.FINAL: 0x200}

    async def send(side, payload, counter, rmarker):
        device = bench.device(side)
        await device.load_payload(payload)
        await device.arm_tx(0, counter, rmarker)

    async def listen(side, counter, rmarker):
        await bench.device(side).arm_rx(0, counter, (lead + 2 * margin) // ranging.TICKS_PER_CYCLE + 64,
                                        (rmarker - lead - margin) & timing.TS_MASK)

    async def stamps(side, record_type, count):
        await bench.run(lambda b: len([r for r in b.session_records(side, 0) if r.type == record_type]) >= count,
                        poll_cycles=64)
        record = [r for r in bench.session_records(side, 0) if r.type == record_type][count - 1]
        assert record.status == DEFS.ST_OK, f"{side}: {record}"
        return tx_timestamp(record) if record_type == DEFS.RTYPE_TX else RxRecord(record).timestamp, record

    now = await bench.system_time("a")
    poll_at = (now + 3000 * ranging.TICKS_PER_CYCLE) & timing.TS_MASK
    poll = ranging.poll_bytes(session.ident, 0, 0)
    await listen("b", counters[ranging.POLL], poll_at)
    await send("a", poll, counters[ranging.POLL], poll_at)
    poll_tx, _ = await stamps("a", DEFS.RTYPE_TX, 1)
    poll_rx, record = await stamps("b", DEFS.RTYPE_RX, 1)
    assert RxRecord(record).payload == poll

    resp_at = (poll_rx + reply) & timing.TS_MASK
    resp = ranging.resp_bytes(session.ident, 0, 0, session.resp_id)
    await listen("a", counters[ranging.RESP], (poll_tx + reply) & timing.TS_MASK)
    await send("b", resp, counters[ranging.RESP], resp_at)
    resp_tx, _ = await stamps("b", DEFS.RTYPE_TX, 1)
    resp_rx, record = await stamps("a", DEFS.RTYPE_RX, 1)
    assert RxRecord(record).payload == resp
    assert resp_tx == timing.tx_timestamp(resp_at)

    final_at = (resp_rx + reply) & timing.TS_MASK
    final_tx = timing.tx_timestamp(final_at)
    ra, da = ranging.interval(resp_rx, poll_tx), ranging.interval(final_tx, resp_rx)
    final = ranging.final_bytes(keys.msg_key, counters[ranging.FINAL], session.ident, 0, 0, ra, da, session.resp_id)
    await listen("b", counters[ranging.FINAL], (resp_tx + reply) & timing.TS_MASK)
    await send("a", final, counters[ranging.FINAL], final_at)
    sent, _ = await stamps("a", DEFS.RTYPE_TX, 2)
    assert sent == final_tx
    await ClockCycles(bench.a.clock, 16)
    bench.scan_frames()
    for side, index, payload, message in (("a", 0, poll, ranging.POLL), ("b", 0, resp, ranging.RESP),
                                          ("a", 1, final, ranging.FINAL)):
        assert len(bench.sent[side]) > index, f"{side}: frame {index} not seen on the air"
        config = bench.frame_config(payload=payload, counter=counters[message], key=keys)
        bench.check_tx_chips(bench.sent[side][index].frame, config)
    final_rx, record = await stamps("b", DEFS.RTYPE_RX, 2)
    parsed = ranging.parse_message(RxRecord(record).payload, keys.msg_key, counters[ranging.FINAL])
    assert ranging.accepts(parsed, ranging.FINAL, session.ident, 0, 0, session.resp_id), "FINAL not accepted"

    rb, db = ranging.interval(final_rx, resp_tx), ranging.interval(resp_tx, poll_rx)
    tof = ranging.tof_sixteenths(parsed.ra, rb, parsed.da, db)
    check = ExchangeCheck(bench, session, key_epochs(session), "a")
    check.check_tof("b", tof, parsed.ra, rb, parsed.da, db)
    return tof


async def abort_at_scheduled_arm(dut, offsets=(-3, -2, -1, 0, 1, 2), stay_stopped=True):
    """ABORT at both ends around the cycle in which each hands its POLL operation to the sequencer.

    The session is started again for every offset, each time at the next block index so that
    no counter comes back. The hand-over is 64 cycles before the frame or window, and a command
    whose access phase is that cycle or later finds the operation armed."""
    bench = RangingBench(dut)
    first = plain_session(bench.frame, drift=0)
    bench.max_cycles = 2 * first.slot_len + 2000 * len(offsets)
    await bench.bring_up({first.index: first.ident})
    lead = ranging.lead_ticks(bench.frame)
    arm_lead = ranging.ARM_LEAD_CYCLES * ranging.TICKS_PER_CYCLE
    outcomes = []
    for block, offset in enumerate(offsets):
        initiator = plain_session(bench.frame, drift=0, blk_index=block)
        responder = initiator.peer()
        before = {side: len(bench.session_records(side, 0)) for side in "ab"}
        frames = {side: len(bench.radio.transmissions(side)) for side in "ab"}
        windows = len(bench.windows["b"])
        await bench.start_sessions([initiator], [responder], lead_cycles=400)

        # the POLL frame of a starts lead ticks before its RMARKER, b's window M cycles earlier
        poll = ranging.rmarker_time(initiator, block, 0, 0)
        arm = {"a": poll - lead - arm_lead,
               "b": poll - lead - initiator.win_margin * ranging.TICKS_PER_CYCLE - arm_lead}
        tasks = [cocotb.start_soon(bench.command_at(side, arm[side] + offset * ranging.TICKS_PER_CYCLE,
                                                    DEFS.CMD_ABORT)) for side in "ab"]
        for task in tasks:
            await task
        await ClockCycles(bench.a.clock, 600)
        await bench.run(lambda b: True)

        for side, kind in (("a", DEFS.RTYPE_TX), ("b", DEFS.RTYPE_RX)):
            records = bench.session_records(side, 0)[before[side]:]
            outcomes.append((side, offset, [str(r) for r in records]))
            assert len(bench.radio.transmissions(side)) == frames[side], f"{side}: a frame went out after the abort"
            if offset < 0:
                assert not records, f"{side}: abort {offset} cycles before the arm, records {outcomes[-1][2]}"
            else:
                assert len(records) == 1, f"{side}: abort {offset} cycles after the arm, records {outcomes[-1][2]}"
            for record in records:
                assert (record.type, record.status, record.length) == (kind, DEFS.ST_ABORTED, 0), (
                    f"{side}: abort {offset} cycles after the arm gave {record}")
        assert len(bench.windows["b"]) == windows, "b opened its POLL window after the abort"

    # the stopped sessions stay silent through their RESP slot, and every reservation is back
    if stay_stopped:
        await ClockCycles(bench.a.clock, first.slot_len + 256)
        await bench.run(lambda b: True)
    for side in "ab":
        late = [str(r) for r in bench.session_records(side, 0)[sum(len(o[2]) for o in outcomes if o[0] == side):]]
        assert not late, f"{side}: records after the session was stopped: {late}"
        level = await bench.device(side).apb.read(DEFS.REG_FIFO_LEVEL)
        free = (level >> DEFS.FIFO_FREE_LSB) & ((1 << DEFS.FIFO_LEVEL_W) - 1)
        assert free == 512, f"{side}: {free} words free after the aborts, FIFO_LEVEL {level:#x}"
    for side, offset, records in outcomes:
        bench.dut._log.info("%s abort %+d cycles from the arm: %s", side, offset, records or "no record")


async def lost_frame(dut, message):
    """FINAL or REPORT never arrives: the model's outcome row for that receive at both ends."""
    report = message == ranging.REPORT
    bench = RangingBench(dut)
    session = plain_session(bench.frame, report=report)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({session.index: session.ident})
    await bench.start_sessions([session], [session.peer()])
    sender = "a" if message == ranging.FINAL else "b"
    slot = ranging.slot_start(session, 0, 0, ranging.message_slot(session, message))
    bench.mute(sender, slot, slot + session.slot_ticks)
    air = {(0, 0): ranging.Air(final_lost=message == ranging.FINAL, report_lost=report)}
    check = ExchangeCheck(bench, session, key_epochs(session), "a", air=air)
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    check.check_values()
    assert len(bench.sent[sender]) == 2, f"{sender}: {len(bench.sent[sender])} frames sent"


async def stop_sessions(bench):
    for side in "ab":
        await bench.device(side).command(DEFS.CMD_ABORT)


def restarted(session, blk_index=0):
    """The same table entry with block blk_index placed afresh by start_sessions."""
    session.blk_start = 0
    session.blk_index = blk_index
    return session


async def restarted_session(dut):
    """A session started again over block indices already used gets no STS counter until new keys."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, gap_slots=1)
    bench.max_cycles = 3 * cycles_of(session) + 12000
    await bench.bring_up({session.index: session.ident})
    await bench.start_sessions([session], [session.peer()])
    first = ExchangeCheck(bench, session, key_epochs(session), "a")
    await bench.run(first.complete)
    first.check_values()
    await stop_sessions(bench)

    # block 0 again under the same key set: both ends refused, nothing on the air
    frames = {side: len(bench.radio.transmissions(side)) for side in "ab"}
    counts = {side: len(bench.session_records(side, session.index)) for side in "ab"}
    await bench.start_sessions([restarted(session)], [session.peer()])
    again = ExchangeCheck(bench, session, key_epochs(session), "a", air={(0, 0): ranging.Air(no_keys=True)},
                          after=counts)
    await bench.run(again.complete, poll_cycles=64)
    again.check_values()
    await stop_sessions(bench)
    assert {side: len(bench.radio.transmissions(side)) for side in "ab"} == frames, "a refused operation sent chips"

    # a new key set makes block 0 usable again, with its counters from zero
    new_epoch = EPOCH + 1
    for side in "ab":
        await derive_running(bench.device(side), session.index, new_epoch, act_block=0)
    counts = {side: len(bench.session_records(side, session.index)) for side in "ab"}
    await bench.start_sessions([restarted(session)], [session.peer()])
    fresh = ExchangeCheck(bench, session, key_epochs(session, changes=[(0, new_epoch)]), "a", after=counts)
    await bench.run(fresh.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    fresh.check_values()


async def trim_update_held(dut):
    """The tracker's own trim update from a received frame waits for the end of the exchange."""
    bench = RangingBench(dut, 40.0, -40.0)
    session = plain_session(bench.frame)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({session.index: session.ident})
    word = TRK.TRK_TRIM_VALUE_LSB // 32
    for side in "ab":
        device = bench.device(side)
        old = await device.apb.read(unit_config(DEFS.UNIT_TRK, word))
        await device.write_unit(DEFS.UNIT_TRK, word, old | 1 << (TRK.TRK_TRIM_AUTO % 32))
        gain_word = TRK.TRK_TRIM_GAIN_LSB // 32
        old = await device.apb.read(unit_config(DEFS.UNIT_TRK, gain_word))
        shift = TRK.TRK_TRIM_GAIN_LSB % 32
        await device.write_unit(DEFS.UNIT_TRK, gain_word, old & ~(0xFFFF << shift) | 0x0100 << shift)
        # a 16-symbol preamble never fits the reset FIT_MIN, and the automatic trim takes only
        # a full fit, so the threshold is lowered to the fewest z_k that make a fit
        fit_word = TRK.TRK_FIT_MIN_LSB // 32
        fit_shift = TRK.TRK_FIT_MIN_LSB % 32
        fit_mask = (1 << TRK.TRK_FIT_MIN_W) - 1
        old = await device.apb.read(unit_config(DEFS.UNIT_TRK, fit_word))
        await device.write_unit(DEFS.UNIT_TRK, fit_word, old & ~(fit_mask << fit_shift) | 3 << fit_shift)
    await bench.start_sessions([session], [session.peer()])
    check = ExchangeCheck(bench, session, key_epochs(session), "a")
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    check.check_values()

    # a is in its exchange from the POLL arm to the end of FINAL, b from the POLL to its RANGE
    final_end = (check.stamp("a", 0, 0, ranging.FINAL)
                 + ranging.tail_ticks(bench.frame, ranging.MESSAGE_BYTES[ranging.FINAL]))
    poll_arm = (ranging.rmarker_time(session, 0, 0, 0) - ranging.lead_ticks(bench.frame)
                - ranging.ARM_LEAD_CYCLES * ranging.TICKS_PER_CYCLE)
    resp_start = check.stamp("b", 0, 0, ranging.RESP) - ranging.lead_ticks(bench.frame)
    final_rx_end = (check.stamp("b", 0, 0, ranging.FINAL)
                    + ranging.tail_ticks(bench.frame, ranging.MESSAGE_BYTES[ranging.FINAL]))
    for side, first, last in (("a", poll_arm, final_end), ("b", resp_start, final_rx_end)):
        changes = [(t, code) for t, code in bench.trim[side] if timing.ts_diff(t, bench.start_time[side]) > 0]
        inside = [(hex(t), code) for t, code in changes if timing.ts_diff(t, first) >= 0
                  and timing.ts_diff(last, t) >= 0]
        assert not inside, f"{side}: trim changed during the exchange: {inside}"
    after = [(t, code) for t, code in bench.trim["a"] if timing.ts_diff(t, final_end) > 0]
    assert after, f"a: the RESP at -80 ppm never moved the trim code: {bench.trim['a']}"
    assert timing.ts_diff(after[0][0], final_end) < 400 * ranging.TICKS_PER_CYCLE, (
        f"a: trim changed at {after[0][0]:#x}, long after the exchange ended at {final_end:#x}")


def resp_id_drawing(ident, cslots, wanted, block=0, round_index=0):
    """A responder identifier whose contention draw in the given round is slot `wanted`."""
    keys = crypto.kdf(scenarios.ROOT_KEY, ident, EPOCH)
    for resp_id in range(0x5E55_0000, 0x5E55_0100):
        if ranging.contention_slot(keys.cont_key, resp_id, block, round_index, cslots) == wanted:
            return resp_id
    raise AssertionError(f"no identifier draws contention slot {wanted}")


async def contention_exchange(dut, ppm_a, ppm_b, cslots=2):
    """One round with a contention phase whose draw puts RESP in the last slot, so that the
    initiator's first contention receive finds nothing and it moves on."""
    ident = 0x20
    resp_id = resp_id_drawing(ident, cslots, cslots - 1)
    return await exchange(dut, ppm_a, ppm_b, ident=ident, cont=True, cslots=cslots, resp_id=resp_id)


def hopping_to_round(rounds, wanted, block=1):
    """A session identifier whose hopping draw for the block is round `wanted`."""
    for ident in range(0x30, 0x130):
        keys = crypto.kdf(scenarios.ROOT_KEY, ident & 0xFF, EPOCH)
        if ranging.hop_round(keys.hop_key, block, rounds) == wanted:
            return ident & 0xFF
    raise AssertionError(f"no identifier draws round {wanted}")


async def hopping_drawn_round(dut, rounds=2, anchored=False):
    """Block 0 fails on an empty channel, and both ends meet in block 1 on the drawn round.

    Nothing reaches either end in block 0, so its receive windows stay short and the block
    simulates quickly. The test ends with the POLL of block 1, which b receives only if it
    draws the round that a draws. When anchored, only that POLL gets through in block 1, b
    anchors on it in round 1, and the test ends with the POLL of block 2 on round 0."""
    bench = RangingBench(dut)
    ident = hopping_to_round(rounds, rounds - 1)
    session = plain_session(bench.frame, ident=ident, rounds=rounds, hop=True)
    blocks = 3 if anchored else 2
    bench.max_cycles = blocks * cycles_of(session) + 6000
    await bench.bring_up({session.index: ident})
    await bench.start_sessions([session], [session.peer()])
    bench.mute("a", ranging.block_start(session, 0), ranging.block_start(session, 1))
    bench.mute("b", ranging.block_start(session, 0), ranging.block_start(session, blocks - 1))
    keys = key_epochs(session)
    drawn = ranging.block_rounds(session, keys, 0, blocks)
    wanted = {0: 0, 1: rounds - 1, 2: 0}
    assert drawn == {block: wanted[block] for block in range(blocks)}, f"model draws {drawn}"
    air = {(0, 0): ranging.Air(poll_lost=True), (1, rounds - 1): ranging.Air(resp_lost=True)}
    check = ExchangeCheck(bench, session, keys, "a", blocks=blocks, air=air)
    for side in "ab":
        polls = [i for i, e in enumerate(check.expected[side]) if e.block == blocks - 1 and e.message == ranging.POLL]
        check.expected[side] = check.expected[side][:polls[0] + 1]
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 64)
    await bench.run(lambda b: True)
    check.check_values()


async def report_refused(dut):
    """b's host raises the counter floor over REPORT's counter while FINAL comes in.

    REPORT then ends as KEY_NOT_READY after b's RANGE record, and a's REPORT receive
    finds nothing."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, report=True)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    keys = key_epochs(session)
    air = {(0, 0): ranging.Air(report_tx_status=ranging.KEY_NOT_READY)}
    check = ExchangeCheck(bench, session, keys, "a", air=air)
    report_counter = keys.counter(0, 0, ranging.message_slot(session, ranging.REPORT))
    final_rmarker = ranging.rmarker_time(session, 0, 0, ranging.message_slot(session, ranging.FINAL))
    raised = []

    # the STS of FINAL lies right after its RMARKER, so 2000 cycles on only its data is left
    async def raise_floor(bench):
        if raised or timing.ts_diff(bench.b.systime, final_rmarker + 2000 * ranging.TICKS_PER_CYCLE) < 0:
            return
        await bench.b.write_unit(DEFS.UNIT_KEY, 0, KEY.KEY_OP_FLOOR << KEY.KEY_CFG_OP_LSB)
        await bench.b.write_unit(DEFS.UNIT_KEY, KEY.KEY_CFG_FLOOR_LSB // 32, report_counter)
        await bench.b.command(DEFS.CMD_KDF)
        raised.append(bench.b.systime)
        status = await bench.b.read_status(DEFS.UNIT_KEY, 0)
        assert not status >> KEY.KEY_ST_ERR & 1, f"floor command refused, key status {status:#010x}"

    await bench.run(check.complete, hook=raise_floor)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    check.check_values()
    assert raised, "the floor was never raised"
    report_start = ranging.rmarker_time(session, 0, 0, ranging.message_slot(session, ranging.REPORT))
    report_start -= ranging.lead_ticks(bench.frame) + ranging.ARM_LEAD_CYCLES * ranging.TICKS_PER_CYCLE
    assert timing.ts_diff(report_start, raised[0]) > 0, f"floor raised at {raised[0]:#x}, after REPORT's arm"
    assert len(bench.sent["b"]) == 1, f"b sent {len(bench.sent['b'])} frames"
    refused = await bench.b.read_status(DEFS.UNIT_KEY, 3) & 0xFFFF
    assert refused >= 1, "the key unit refused no STS request"


async def abort_in_tag_check(dut):
    """ABORT at b while it checks the tag of FINAL, caught on b's record interrupt.

    FINAL's RX record stays b's last record, a's REPORT receive finds nothing, and b's
    FIFO reservation comes back."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, report=True)
    bench.max_cycles = cycles_of(session, extra_slots=1) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    air = {(0, 0): ranging.Air(final_check_aborted=True)}
    check = ExchangeCheck(bench, session, key_epochs(session), "a", air=air)

    # b's FIFO is left alone from its RESP record on, so that the interrupt is the FINAL record's
    await bench.run(lambda b: len(b.session_records("b", 0)) >= 2)
    await bench.b.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_RECORD)
    await bench.b.apb.write(DEFS.REG_IRQ_STATUS, 0xFF)
    clock = bench.b.clock
    for waited in range(3 * session.slot_len):
        await RisingEdge(clock)
        await ReadOnly()
        if int(bench.dut.irq_b.value):
            break
    else:
        raise AssertionError("b wrote no record after its RESP")
    record_end = bench.b.systime
    await bench.b.command(DEFS.CMD_ABORT)
    aborted = bench.b.systime
    await bench.b.apb.write(DEFS.REG_IRQ_MASK, 0)
    LOG.info("b: record interrupt at %#x, ABORT written by %#x (%d cycles)", record_end, aborted,
             timing.ts_diff(aborted, record_end) // ranging.TICKS_PER_CYCLE)

    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, session.slot_len + 512)
    await bench.run(lambda b: True)
    check.check_values()
    late = [str(r) for r in bench.session_records("b", 0)[3:]]
    assert not late, f"b: records after the abort in its tag check: {late}"
    assert len(bench.sent["b"]) == 1, f"b sent {len(bench.sent['b'])} frames"
    assert await bench.b.read_status(DEFS.UNIT_RRC, 3) & 0xFFFF == 0, "the abort counted an operation ABORTED"
    level = await bench.b.apb.read(DEFS.REG_FIFO_LEVEL)
    free = (level >> DEFS.FIFO_FREE_LSB) & ((1 << DEFS.FIFO_LEVEL_W) - 1)
    assert free == 512, f"b: {free} words free after the abort, FIFO_LEVEL {level:#x}"


async def soft_reset_in_report(dut):
    """Soft reset at a at the RMARKER of the REPORT that it is receiving.

    The REPORT receive ends as ABORTED and a writes its RANGE record with ABORTED, Ra, Da
    and b's RESP_ID."""
    bench = RangingBench(dut)
    session = plain_session(bench.frame, report=True)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({0: session.ident})
    await bench.start_sessions([session], [session.peer()])
    air = {(0, 0): ranging.Air(report_rx_reset=True)}
    check = ExchangeCheck(bench, session, key_epochs(session), "a", air=air)

    await bench.run(lambda b: any(r.type == DEFS.RTYPE_TX and r.status == DEFS.ST_OK
                                  for r in b.session_records("a", 0)[2:]))
    report_rmarker = ranging.rmarker_time(session, 0, 0, ranging.message_slot(session, ranging.REPORT))
    await bench.command_at("a", report_rmarker, DEFS.CMD_SRST)
    receiving = int(bench.dut.rx_en_a.value)
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    check.check_values()
    assert len(bench.sent["b"]) == 2, f"b sent {len(bench.sent['b'])} frames"
    LOG.info("a: receiver %s in the cycle of the soft reset", "on" if receiving else "off")
