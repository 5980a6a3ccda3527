import cocotb
from cocotb.triggers import ClockCycles

from common import scenarios
from common.device import RRC, session_word
from npl_model import ranging, timing
from npl_model.headers import DEFS
from ranging_bench import RangingBench, key_epochs, plain_session


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def one_sts_symbol_small(dut):
    await scenarios.one_sts_symbol(dut)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def first_frame_small(dut):
    await scenarios.first_frame(dut, 0.0, 0.0)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def session_index_beyond_sessions(dut):
    await session_index_beyond(dut)


async def session_index_beyond(dut):
    """Session indices at and above SESSIONS in the session table, in host arms and in ABORT_ONE."""
    bench = RangingBench(dut)
    # block 1, because the host receives of session 0 below raise its counter floor over block 0
    session = plain_session(bench.frame, retry=0, blk_index=1)
    await bench.bring_up({0: session.ident})
    a = bench.a
    sessions = int(await a.apb.read(DEFS.REG_PARAM)) & 0xF
    assert sessions < 8, f"SESSIONS is {sessions}, no session index lies beyond it"

    # table words of absent sessions answer PSLVERR, read zero and leave session 0 alone
    await bench.write_session("a", session)
    for index in range(sessions, 8):
        for word in range(8):
            await a.apb.write(session_word(index, word), 0xFFFF_FFFF, expect_error=True)
            data, error = await a.apb.transfer(session_word(index, word))
            assert error and data == 0, f"session {index} word {word}: read {data:#x}, pslverr {error}"
    table = [await a.apb.read(session_word(0, word)) for word in range(8)]
    assert table == session.table_words(), f"session 0 table {[hex(w) for w in table]}"

    # host arms that name an absent session
    for index in (sessions, 7):
        await a.arm_rx(index, 0x10, 200)
        await ClockCycles(a.clock, 16)
        await a.arm_tx(index, 0x10)
        await ClockCycles(a.clock, 16)
    await ClockCycles(a.clock, 64)
    records = await a.drain()
    seen = [(r.type, r.status, r.session, r.length) for r in records]
    want = []
    for index in (sessions, 7):
        want += [(DEFS.RTYPE_RX, DEFS.ST_KEY_NOT_READY, index, 0), (DEFS.RTYPE_TX, DEFS.ST_KEY_NOT_READY, index, 0)]
    assert seen == want, f"records {seen}"
    assert not bench.radio.transmissions("a") and not bench.windows["a"], "an absent session reached the radio"

    # ABORT_ONE for an absent session during a host receive of session 0
    timeout = 600
    await a.arm_rx(0, 0x10, timeout)
    await ClockCycles(a.clock, 100)
    await a.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_ABORT, 7 | 1 << RRC.RRC_ABORT_ONE)
    await a.command(DEFS.CMD_ABORT)
    record = await a.wait_record(DEFS.RTYPE_RX, max_cycles=2 * timeout)
    assert (record.status, record.session) == (DEFS.ST_NO_FRAME, 0), f"host receive ended as {record}"
    window = bench.windows["a"][-1]
    assert window.closed is not None
    length = timing.ts_diff(window.closed, window.opened) // ranging.TICKS_PER_CYCLE
    assert abs(length - timeout) <= 2, f"window of {length} cycles, RX_TIMEOUT {timeout}"

    # and during a scheduled exchange of session 0, which has no responder, with word 7 unchanged
    await bench.start_sessions([session], [], lead_cycles=400)
    await ClockCycles(a.clock, 200)
    await a.command(DEFS.CMD_ABORT)
    await bench.run(lambda b: bench.windows["a"][-1] is not window, poll_cycles=128)
    await a.command(DEFS.CMD_ABORT)
    await bench.run(lambda b: any(r.type == DEFS.RTYPE_RANGE for r in b.session_records("a", 0)))
    keys = key_epochs(session)
    initiator, _ = ranging.exchange_records(session, keys, 1, 1, {(1, 0): ranging.Air(poll_lost=True)})
    seen = [(r.type, r.status) for r in bench.session_records("a", 0)]
    assert seen == [(e.type, e.status) for e in initiator], f"records {seen}"
    assert await a.read_status(DEFS.UNIT_RRC, 3) & 0xFFFF == 0, "operations counted as ABORTED"
