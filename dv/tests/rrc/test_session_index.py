import cocotb

from npl_model import ranging
from rrc_bench import KEY_NOT_READY, Frame, RrcBench, TYPE_RX, TYPE_TX
from test_exchange_stops import kinds, model_kinds
from test_sched import CMD_SESS_START, TYPE_RANGE, Session, configure, run_until

CMD_ABORT = 1
W_ABORT = 7
ABORT_ONE = 1 << 8


def absent_sessions(bench):
    assert bench.sessions < 8, "every session index names a session in this build"
    return range(bench.sessions, 8)


@cocotb.test()
async def host_arm_beyond_sessions(dut):
    """A host arm whose SESS is SESSIONS or more ends as KEY_NOT_READY and reaches no unit."""
    bench = RrcBench(dut)
    await bench.start()
    expected = []
    for sess in absent_sessions(bench):
        bench.arm_rx(Frame(bench.rng, "ok"), sess=sess, rx_imm=True, timeout=100)
        await bench.until_idle()
        bench.arm_tx(sess=sess, tx_imm=True)
        await bench.until_idle()
        expected += [(TYPE_RX, KEY_NOT_READY, sess, 0), (TYPE_TX, KEY_NOT_READY, sess, 0)]

    seen = [(r.rtype, r.status, r.session, r.length) for r in bench.records]
    assert seen == expected, f"records {seen}"
    assert not bench.sts_arms and not bench.rx_arms and not bench.tx_arms, "a unit was armed"
    assert not any(on for _, on in bench.rx_on), "receiver switched on"
    assert not bench.bounds, f"block boundaries {bench.bounds} for an absent session"
    assert bench.reserved == 0
    bench.check_sequence()


@cocotb.test()
async def abort_one_beyond_sessions_host_receive(dut):
    """ABORT with ABORT_ONE naming an absent session leaves the armed host receive running."""
    bench = RrcBench(dut)
    await bench.start()
    frame = Frame(bench.rng, "ok", detect=400)
    bench.arm_rx(frame, sess=0, rx_imm=True, timeout=1000)
    await run_until(bench, lambda: bench.rx_arms, 50)
    for sess in absent_sessions(bench):
        bench.cfg[W_ABORT] = sess | ABORT_ONE
        bench.command(CMD_ABORT)
        await bench.cycles(20)
    await bench.until_idle()

    status, words = frame.expected()
    assert kinds(bench.records) == [(TYPE_RX, status)], kinds(bench.records)
    assert bench.records[0].words == words
    assert not bench.aborts, f"rrc_abort in cycles {bench.aborts}"
    assert bench.stat(3) & 0xFFFF == 0, "operations counted as ABORTED"


@cocotb.test()
async def abort_one_beyond_sessions_scheduled(dut):
    """The same aborts before POLL, during POLL and in the RESP window stop no scheduled session."""
    bench = RrcBench(dut, watchdog=400000)
    await bench.start()
    session = Session(bench.now, retry=0, rounds=1)
    configure(bench, session)
    bench.command(CMD_SESS_START)
    absent = list(absent_sessions(bench))

    async def abort(sess):
        bench.cfg[W_ABORT] = sess | ABORT_ONE
        bench.command(CMD_ABORT)
        await bench.cycles(2)

    await bench.cycles(100)
    await abort(absent[0])
    await run_until(bench, lambda: bench.tx_arms, 2 * session.blk_len)
    await bench.cycles(5)
    await abort(absent[-1])
    await run_until(bench, lambda: bench.rx_arms, 2 * session.blk_len)
    await bench.cycles(10)
    await abort(absent[len(absent) // 2])
    await run_until(bench, lambda: any(r.rtype == TYPE_RANGE for r in bench.records), 2 * session.blk_len)

    want = model_kinds(session, ranging.INITIATOR, ranging.Air(poll_lost=True), every_round=True)
    assert kinds(bench.records) == want, f"records {kinds(bench.records)}, the model gives {want}"
    assert not bench.aborts, f"rrc_abort in cycles {bench.aborts}"
    assert bench.stat(3) & 0xFFFF == 0, "operations counted as ABORTED"
