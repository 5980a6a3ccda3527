import cocotb

from npl_model import ranging
from rrc_bench import Frame, RrcBench, TS_MASK, TYPE_RX
from test_exchange_stops import Exchange, MSG_KEY, run_to
from test_rrc import FRAME_KINDS, check_rx_record
from test_sched import CMD_SESS_START, Session, configure, message_frame


class StrobedBench(RrcBench):
    """Bench whose PHR inputs hold the inverse of their value in every cycle without pay_rx_phr_vld."""

    def drive(self):
        super().drive()
        if not self.driven["pay_rx_phr_vld"]:
            self.put("pay_rx_phr", ~self.driven.get("pay_rx_phr", 0) & 0xFFFF)
            self.put("pay_rx_phr_ok", 1 - self.driven.get("pay_rx_phr_ok", 0))


@cocotb.test()
async def rx_phr_taken_with_its_strobe(dut):
    """The PHR and its check result are taken in the cycle of pay_rx_phr_vld only."""
    bench = StrobedBench(dut)
    await bench.start()
    for kind in FRAME_KINDS * 2:
        frame = Frame(bench.rng, kind)
        before = len(bench.records)
        bench.arm_rx(frame, sess=1, rx_imm=True, timeout=frame.detect + 20)
        await bench.until_idle()
        assert len(bench.records) == before + 1, f"{kind}: {len(bench.records) - before} records"
        check_rx_record(bench.records[-1], frame, 1)


@cocotb.test()
async def responder_refuses_poll_of_other_round(dut):
    """A POLL of the right length whose header names another round moves no schedule and gets no RESP."""
    bench = RrcBench(dut)
    await bench.start()
    session = Session(bench.now, role=1, retry=1, rounds=2, slots=4, report=True)
    bench.msg_keys[0] = MSG_KEY
    configure(bench, session)
    bench.command(CMD_SESS_START)
    exchange = Exchange(bench, session)
    payload = ranging.poll_bytes(session.ident, exchange.block, 1)
    assert not ranging.accepts(ranging.parse_message(payload), ranging.POLL, session.ident, exchange.block, 0)
    rx_poll = (exchange.expected(0) + 777) & TS_MASK
    bench.frames.append(message_frame(bench, payload, rx_poll))

    # a RESP for this POLL would be armed before its slot opens
    await run_to(bench, (rx_poll + exchange.slot_ticks) & TS_MASK)
    polls = [r for r in bench.records if r.rtype == TYPE_RX]
    assert polls and polls[0].status == ranging.OK, f"records {bench.records}"
    assert bench.tx_arms == [], f"RESP armed for a refused POLL {bench.tx_arms}"
