from dataclasses import replace

import pytest

from common import scenarios
from common.records import Record
from npl_model import frame, ranging, timing
from npl_model.headers import DEFS
from ranging_bench import ExchangeCheck, Window, key_epochs, plain_session

OFFSET_TICKS = 123_457
TOF_TICKS = 3_843.6


class TraceBench:
    """Records, frames and windows of two ideal ends, built from the model, for the checker to read."""

    def __init__(self, session, keys, blocks=1, air=None):
        self.frame = frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=1, cir_taps=1016)
        self.ppm = {"a": 0.0, "b": 0.0}
        self.channel_delay_s = TOF_TICKS * timing.TICK_S
        self.records = {"a": [], "b": []}
        self.sent = {"a": [], "b": []}
        self.windows = {"a": [], "b": []}
        self.start_time = {"a": 0, "b": OFFSET_TICKS}
        self.radio = IdealRadio()
        self.session = session
        self.keys = keys
        self.checks = []
        self.check = ExchangeCheck(self, session, keys, "a", blocks=blocks, air=air)
        self.stamps = {}
        self.build()

    def frame_config(self, payload=b"", counter=0, key=None):
        return frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=1, cir_taps=1016, sts_key=key.sts_key,
                                 upper96=key.upper96, sts_counter=counter, payload=payload)

    def check_tx_chips(self, tx_frame, config):
        scenarios.Bench.check_tx_chips(None, tx_frame, config)

    def session_records(self, side, index):
        return [r for _, r in self.records[side] if r.session == index]

    def frame_sent_at(self, side, stamp):
        return next((sent for sent in self.sent[side] if timing.tx_timestamp(sent.rmarker_systime) == stamp), None)

    def times(self, block, round_index):
        """Timestamps of one round, a in its own time base and b offset from it."""
        s = self.session
        key = (block, round_index)
        if key not in self.stamps:
            c = 0
            if s.cont and s.cslots:
                c = ranging.contention_slot(self.keys.keys(block).cont_key, s.resp_id, block, round_index, s.cslots)
            poll_tx = timing.tx_timestamp(ranging.rmarker_time(s, block, round_index, 0))
            poll_rx = round(poll_tx + TOF_TICKS) + OFFSET_TICKS
            resp_tx = timing.tx_timestamp(poll_rx + (1 + c) * s.slot_ticks)
            resp_rx = round(resp_tx - OFFSET_TICKS + TOF_TICKS)
            final_tx = timing.tx_timestamp(ranging.rmarker_time(s, block, round_index, ranging.message_slot(s, 3)))
            final_rx = round(final_tx + TOF_TICKS) + OFFSET_TICKS
            report_tx = timing.tx_timestamp(poll_rx + ranging.message_slot(s, 4) * s.slot_ticks)
            report_rx = round(report_tx - OFFSET_TICKS + TOF_TICKS)
            self.stamps[key] = {("a", 1): poll_tx, ("b", 1): poll_rx, ("b", 2): resp_tx, ("a", 2): resp_rx,
                                ("a", 3): final_tx, ("b", 3): final_rx, ("b", 4): report_tx, ("a", 4): report_rx}
        return self.stamps[key]

    def build(self):
        sequence = {"a": 0, "b": 0}
        # the checker reads message bytes from timestamps, so it gets all of them while the trace is made
        for side in "ab":
            for want in self.check.expected[side]:
                for (end, message), stamp in self.times(want.block, want.round_index).items():
                    self.check.stamps[(end, want.block, want.round_index, message)] = stamp
        for side in "ab":
            for want in self.check.expected[side]:
                words = self.words(side, want)
                status = DEFS.ST_CRC_ERROR if want.status is None else want.status
                header = ranging.record_header(want.type, status, want.session, sequence[side], len(words))
                sequence[side] += 1
                self.records[side].append((0, Record(header, words)))
        self.check.stamps = {}

    def words(self, side, want):
        check = self.check
        if want.type == ranging.SKIP:
            return [ranging.skip_info(want.block, want.round_index, want.slot)]
        stamps = self.times(want.block, want.round_index)
        if want.type == ranging.TX:
            stamp = stamps[(side, want.message)]
            config = self.frame_config(check.message_bytes(want), want.counter, self.keys.keys(want.block))
            built = frame.build_chips(config)
            sent = type("Sent", (), {})()
            sent.rmarker_systime = stamp
            sent.frame = {"chips": list(built.chips)}
            sent.arrival = stamp + TOF_TICKS + (OFFSET_TICKS if side == "a" else -OFFSET_TICKS)
            self.sent[side].append(sent)
            return [stamp & 0xFFFFFFFF, stamp >> 32]
        if want.type == ranging.RX:
            self.window(side, want)
            if want.status in (ranging.NO_FRAME,):
                return []
            stamp = stamps[(side, want.message)]
            payload = check.message_bytes(want)
            fixed = [stamp & 0xFFFFFFFF, stamp >> 32, 0, 0, 0, len(payload) | len(payload) << 16]
            padded = payload + bytes(-len(payload) % 4)
            return fixed + [int.from_bytes(padded[i:i + 4], "little") for i in range(0, len(padded), 4)]
        responder = side == "b"
        info = ranging.range_info(want.block, want.round_index, int(responder), want.attempt)
        if want.status != ranging.OK:
            done = {(e.type, e.message) for e in check.expected[side]
                    if (e.block, e.round_index) == (want.block, want.round_index) and e.status == ranging.OK}
            if responder:
                db = ranging.interval(stamps[("b", 2)], stamps[("b", 1)]) if (ranging.TX, ranging.RESP) in done else 0
                return [0, 0, 0, 0, db, info, self.session.resp_id]
            if (ranging.RX, ranging.RESP) not in done:
                return [0, 0, 0, 0, 0, info, 0]
            ra = ranging.interval(stamps[("a", 2)], stamps[("a", 1)])
            da = ranging.interval(stamps[("a", 3)], stamps[("a", 2)]) if (ranging.TX, ranging.FINAL) in done else 0
            return [0, ra, 0, da, 0, info, want.peer]
        ra = ranging.interval(stamps[("a", 2)], stamps[("a", 1)])
        da = ranging.interval(stamps[("a", 3)], stamps[("a", 2)])
        rb = ranging.interval(stamps[("b", 3)], stamps[("b", 2)])
        db = ranging.interval(stamps[("b", 2)], stamps[("b", 1)])
        tof = ranging.tof_sixteenths(ra, rb, da, db)
        if not responder:
            rb = db = 0
            tof = tof if self.session.report else 0
        return ranging.range_words(tof, ra, rb, da, db, info, want.peer)

    def window(self, side, want):
        s = self.session
        stamps = self.times(want.block, want.round_index)
        if side == "b":
            poll_rx = stamps[("b", 1)]
            if want.message == ranging.POLL:
                previous = [(b, r) for (b, r) in self.stamps if (b, r) < (want.block, want.round_index)]
                accepted = [k for k in previous if self.accepted_poll(k)]
                if accepted:
                    block, round_index = accepted[-1]
                    anchor = self.stamps[accepted[-1]][("b", 1)]
                    slot_begin = (anchor - s.reply + (want.block - block) * s.block_ticks
                                  + (want.round_index - round_index) * s.round_ticks)
                else:
                    anchor = self.start_time["b"]
                    slot_begin = ranging.slot_start(s, want.block, want.round_index, 0)
            else:
                anchor = poll_rx
                slot_begin = poll_rx - s.reply + want.slot * s.slot_ticks
        else:
            anchor = ranging.rmarker_time(s, want.block, want.round_index, 0)
            slot_begin = ranging.slot_start(s, want.block, want.round_index, want.slot)
        opening, closing = ranging.receive_window(s, self.frame, want.message, slot_begin + s.reply, slot_begin,
                                                  anchor)
        window = Window(-(-opening // 1024) * 1024)
        window.closed = closing
        self.windows[side].append(window)

    def accepted_poll(self, key):
        return any(r.type == ranging.RX and r.status == ranging.OK and r.message == ranging.POLL
                   and (r.block, r.round_index) == key for r in self.check.expected["b"])


class IdealRadio:
    """Arrival times of the second responder's frames are kept in ticks already."""

    @staticmethod
    def systime_at(side, when):
        return when


def nominal(**options):
    config = frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=1, cir_taps=1016)
    session = plain_session(config, **options)
    session.blk_start = 0x12_0000_0000
    return session


@pytest.mark.parametrize("options", [{}, {"report": True}, {"rounds": 3, "hop": True},
                                     {"cont": True, "cslots": 3, "report": True}, {"blk_index": 300}])
def test_ideal_trace_passes(options):
    blocks = 3 if options.get("hop") else 1
    session = nominal(**options)
    bench = TraceBench(session, key_epochs(session), blocks=blocks)
    bench.check.check_values()
    assert bench.check.tofs


def test_ideal_trace_with_retry_passes():
    session = nominal(rounds=2, retry=1)
    bench = TraceBench(session, key_epochs(session), air={(0, 0): ranging.Air(poll_skipped=True)})
    bench.check.check_values()


def corrupt(bench, side, predicate, change):
    for index, (cycle, record) in enumerate(bench.records[side]):
        if predicate(record):
            bench.records[side][index] = (cycle, change(record))
            return
    raise AssertionError("no record to corrupt")


def test_wrong_tof_is_caught():
    session = nominal()
    bench = TraceBench(session, key_epochs(session))
    corrupt(bench, "b", lambda r: r.type == ranging.RANGE,
            lambda r: Record(r.header, [r.words[0] + 1] + r.words[1:]))
    with pytest.raises(AssertionError, match="ToF"):
        bench.check.check_values()


def test_wrong_resp_payload_is_caught():
    session = nominal()
    bench = TraceBench(session, key_epochs(session))
    corrupt(bench, "a", lambda r: r.type == ranging.RX,
            lambda r: Record(r.header, r.words[:6] + [r.words[6] ^ 0x100] + r.words[7:]))
    with pytest.raises(AssertionError, match="payload"):
        bench.check.check_values()


def test_tx_off_schedule_is_caught():
    session = nominal()
    bench = TraceBench(session, key_epochs(session))
    corrupt(bench, "a", lambda r: r.type == ranging.TX,
            lambda r: Record(r.header, [r.words[0] + 128, r.words[1]]))
    with pytest.raises(AssertionError):
        bench.check.check_values()


def test_missing_record_is_caught():
    session = nominal()
    bench = TraceBench(session, key_epochs(session))
    bench.records["b"].pop()
    with pytest.raises(AssertionError, match="records"):
        bench.check.check_values()


def test_wrong_counter_is_caught():
    session = nominal()
    keys = key_epochs(session)
    bench = TraceBench(session, keys)
    other = TraceBench(replace(session, ident=session.ident ^ 1), key_epochs(replace(session, ident=session.ident ^ 1)))
    bench.sent["a"][0].frame = other.sent["a"][0].frame
    with pytest.raises(AssertionError, match="chips differ"):
        bench.check.check_values()


def test_late_window_is_caught():
    session = nominal()
    bench = TraceBench(session, key_epochs(session))
    for window in bench.windows["b"]:
        window.opened += 3 * 1024
    with pytest.raises(AssertionError, match="window"):
        bench.check.check_values()


def collided(captured, sts_fail=False):
    """A trace in which a captured one RESP of a collision, checked by a check that starts undecided."""
    session = nominal(rounds=2, retry=1, cont=True, cslots=2, report=True)
    keys = key_epochs(session)
    known = {(0, 0): ranging.Air(resp_collided=True, resp_captured=captured, resp_sts_fail=sts_fail)}
    bench = TraceBench(session, keys, air=known)
    bench.checks = []
    check = ExchangeCheck(bench, session, keys, "a", air={(0, 0): ranging.Air(resp_collided=True)})
    arrival = bench.times(0, 0)[("a", ranging.RESP)]
    check.second_resp[(0, 0)] = (captured, arrival)
    return bench, check


@pytest.mark.parametrize("captured, sts_fail", [("own", False), ("second", False), ("own", True)])
def test_collision_branch_read_from_the_initiator(captured, sts_fail):
    session = nominal(rounds=2, retry=1, cont=True, cslots=2, report=True)
    resp_id = session.resp_id if captured == "own" else 0x77
    bench, check = collided(resp_id, sts_fail)
    assert check.prefix_fault() is None
    check.check_values()
    assert check.air[(0, 0)].resp_captured == resp_id and check.air[(0, 0)].resp_sts_fail == sts_fail


def test_collision_with_both_lost_keeps_the_retry():
    session = nominal(rounds=2, retry=1, cont=True, cslots=2, report=True)
    keys = key_epochs(session)
    bench = TraceBench(session, keys, air={(0, 0): ranging.Air(resp_collided=True)})
    bench.check.check_values()
    assert bench.check.air[(0, 0)].resp_captured is None
    assert [r.round_index for r in bench.check.expected["b"] if r.message == ranging.RESP] == [0, 1]


def test_collision_capture_with_wrong_arrival_is_caught():
    bench, check = collided(0x77)
    check.second_resp[(0, 0)] = (0x77, check.second_resp[(0, 0)][1] + 200)
    with pytest.raises(AssertionError, match="true arrival"):
        check.check_values()
