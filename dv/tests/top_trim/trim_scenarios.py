import math
import os
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from common.crystal import (TRIM_STEP_RESET, Crystal, allowed_codes, gain_for, ppm_src, qualifies, set_trim,
                            sts_chk)
from common.records import RxRecord
from npl_model import frame, ranging, timing
from npl_model.headers import DEFS
from ranging_bench import LOG, ExchangeCheck, RangingBench, key_epochs, plain_session

LONG_PREAMBLE = 64
SHORT_PREAMBLE = 16
# make test runs the loop from 2 ppm over 3 rounds, make test-full from 6 ppm over 10 (20 frames)
OFFSET_PPM = float(os.environ.get("NPL_TRIM_OFFSET_PPM", "2.0"))
PULL_PPM = 0.125
THIRD_PARTY_PPM = -10.0
# the clock-offset figure of the requirements, held by every full fit
ESTIMATE_BOUND_PPM = 0.1
TRIM_LOW = 64
TRIM_HIGH = 191
ROUNDS = int(os.environ.get("NPL_TRIM_ROUNDS", "3"))
SRC_NAMES = {DEFS.PPM_SRC_COARSE: "COARSE", DEFS.PPM_SRC_FINE: "FINE", DEFS.PPM_SRC_FIT: "FIT", 3: "reserved"}
CHK_NAMES = {DEFS.STS_CHK_NONE: "NONE", DEFS.STS_CHK_PASS: "PASS", DEFS.STS_CHK_FAIL: "FAIL",
             DEFS.STS_CHK_UNVERIFIED: "UNVERIFIED"}


class TrimBench(RangingBench):
    """The ranging bench with a preamble length of its own."""

    def __init__(self, dut, ppm_a, ppm_b, preamble, **options):
        self.preamble = preamble
        super().__init__(dut, ppm_a, ppm_b, **options)

    def frame_config(self, *args, **options):
        return replace(super().frame_config(*args, **options), n_pre=self.preamble)


def describe(rx):
    return (f"STS_CHK {CHK_NAMES[sts_chk(rx)]}, PPM_SRC {SRC_NAMES[ppm_src(rx)]}, FIT_FULL {int(rx.fit_full)}, "
            f"estimate {rx.ppm_raw * 2.0**-8:+.3f} ppm")


def check_long_preamble_record(side, record):
    """A frame of a 64-symbol preamble reports a full fit."""
    rx = RxRecord(record)
    assert ppm_src(rx) == DEFS.PPM_SRC_FIT and rx.fit_full, (
        f"{side}: {record} on a {LONG_PREAMBLE}-symbol preamble has {describe(rx)}, the manual gives FIT with FIT_FULL")


def check_short_preamble_record(side, record):
    """A frame of a 16-symbol preamble never reaches FIT_MIN, and a fit flag always goes with a fit."""
    rx = RxRecord(record)
    source = ppm_src(rx)
    assert source != 3, f"{side}: {record} has the reserved PPM_SRC 3"
    assert not rx.fit_full, f"{side}: {record} on a {SHORT_PREAMBLE}-symbol preamble has FIT_FULL ({describe(rx)})"
    return source


def trim_changes(crystal, first_ns, last_ns):
    return [(t, code) for t, code, _ in crystal.history if first_ns <= t <= last_ns]


class TrimWatch:
    """Checks each round's trim change as soon as the next POLL is on the air."""

    def __init__(self, bench, check, crystal, gain):
        self.bench = bench
        self.check = check
        self.crystal = crystal
        self.gain = gain
        self.code_at = []
        self.estimates = {}

    def code_before(self, time_s):
        return max(((t, c) for t, c, _ in self.crystal.history if t <= time_s * 1e9), default=(0, None))[1]

    def block_estimates(self, block):
        estimates = []
        for record, want in zip(self.check.seen("b"), self.check.expected["b"]):
            if record.type == DEFS.RTYPE_RX and want.block == block:
                rx = RxRecord(record)
                assert qualifies(record, True), f"b: {record} of block {block} does not qualify ({describe(rx)})"
                estimates.append(rx.ppm_raw)
        return estimates

    def judge(self, block, next_code):
        estimates = self.estimates[block] = self.block_estimates(block)
        allowed = allowed_codes(self.code_at[block], estimates, self.gain, TRIM_STEP_RESET, TRIM_LOW, TRIM_HIGH)
        LOG.info("b: block %d estimates %s ppm, code %d to %d, offset now %+.3f ppm", block,
                 " ".join(f"{e * 2.0**-8:+.3f}" for e in estimates), self.code_at[block], next_code,
                 self.crystal.ppm_at(next_code))
        assert next_code in allowed, (
            f"b: trim code {next_code} after block {block}, from {self.code_at[block]} and the estimates "
            f"{estimates} the reference allows {sorted(allowed)}")

    def held(self, block, poll, final):
        """No change from the POLL of a round to the end of its FINAL."""
        tail_s = ranging.tail_ticks(self.bench.frame, ranging.MESSAGE_BYTES[ranging.FINAL]) * timing.TICK_S
        inside = trim_changes(self.crystal, poll.rmarker_s * 1e9, (final.rmarker_s + tail_s) * 1e9)
        assert not inside, (
            f"b: trim changed inside the exchange of block {block}, between the POLL at "
            f"{poll.rmarker_s * 1e9:.0f} ns and the end of the FINAL, to (ns, code) {inside}")

    async def __call__(self, bench):
        polls = bench.sent["a"][0::2]
        finals = bench.sent["a"][1::2]
        while len(self.code_at) < len(polls):
            self.code_at.append(self.code_before(polls[len(self.code_at)].rmarker_s))
            if len(self.code_at) >= 2:
                block = len(self.code_at) - 2
                self.held(block, polls[block], finals[block])
                self.judge(block, self.code_at[-1])


async def trim_loop(dut, rounds=ROUNDS):
    """b trims its crystal from a's frames over DS-TWR rounds, one round a block."""
    bench = TrimBench(dut, 0.0, OFFSET_PPM, LONG_PREAMBLE)
    crystal = Crystal(bench, "b", OFFSET_PPM, PULL_PPM)
    gain = gain_for(PULL_PPM)
    session = plain_session(bench.frame)
    bench.max_cycles = rounds * session.blk_len + 6000
    await bench.bring_up({session.index: session.ident})
    cocotb.start_soon(crystal.run())
    await set_trim(bench.b, gain, TRIM_LOW, TRIM_HIGH)
    await ClockCycles(bench.b.clock, 8)
    assert crystal.code == 128, f"b: trim code {crystal.code} after TRIM_LOAD of 128"

    await bench.start_sessions([session], [session.peer()])
    check = ExchangeCheck(bench, session, key_epochs(session), "a", blocks=rounds)
    watch = TrimWatch(bench, check, crystal, gain)
    await bench.run(check.complete, hook=watch)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True, hook=watch)
    check.check_values()

    # every frame of the exchange reports a full fit and a passed check
    for side in "ab":
        for record, want in zip(check.seen(side), check.expected[side]):
            if record.type != DEFS.RTYPE_RX:
                continue
            rx = RxRecord(record)
            LOG.info("%s block %d %s: %s", side, want.block, ranging.MESSAGE_NAMES[want.message], describe(rx))
            check_long_preamble_record(side, record)
            assert sts_chk(rx) == DEFS.STS_CHK_PASS, f"{side}: {record} has {describe(rx)}"

    # a keeps its trim, b moves only between rounds and by the reference's steps
    codes_a = {code for _, code in bench.trim["a"] if code is not None}
    assert len(codes_a) <= 1, f"a: trim moved without TRIM_AUTO: {bench.trim['a']}"
    polls = bench.sent["a"][0::2]
    finals = bench.sent["a"][1::2]
    assert len(polls) >= rounds and len(finals) >= rounds, f"a sent {len(bench.sent['a'])} frames"
    for block in range(rounds):
        watch.held(block, polls[block], finals[block])
    if len(watch.code_at) == rounds:
        watch.code_at.append(crystal.code)
        watch.judge(rounds - 1, crystal.code)
    qualifying = sum(len(v) for v in watch.estimates.values())
    ppm_at = [crystal.ppm_at(code) for code in watch.code_at]
    LOG.info("b: %d qualifying frames over %d rounds, codes at each POLL %s, offsets %s ppm", qualifying, rounds,
             watch.code_at, " ".join(f"{p:+.3f}" for p in ppm_at))

    # convergence as the manual states it, one update a round at least
    bound = ESTIMATE_BOUND_PPM + PULL_PPM
    settled = math.ceil(abs(OFFSET_PPM) / PULL_PPM / TRIM_STEP_RESET)
    assert rounds > settled, f"{rounds} rounds cannot show convergence after {settled}"
    for block in range(settled, len(ppm_at)):
        assert abs(ppm_at[block]) <= bound, (
            f"b: offset {ppm_at[block]:+.3f} ppm after {block} rounds, the manual's bound is {bound:.3f} ppm "
            f"after {settled}")
    return bench, qualifying


async def third_party_in_window(dut, blocks=3):
    """A third party at -10 ppm answers b's POLL windows under another session key."""
    bench = TrimBench(dut, THIRD_PARTY_PPM, 0.0, LONG_PREAMBLE)
    crystal = Crystal(bench, "b", 0.0, PULL_PPM)
    stranger = plain_session(bench.frame, ident=0x51)
    own = plain_session(bench.frame, ident=0x20)
    bench.max_cycles = blocks * own.blk_len + 6000
    await bench.bring_up({stranger.index: stranger.ident}, {own.index: own.ident})
    cocotb.start_soon(crystal.run())
    await set_trim(bench.b, gain_for(PULL_PPM), TRIM_LOW, TRIM_HIGH)
    await ClockCycles(bench.b.clock, 8)
    assert crystal.code == 128, f"b: trim code {crystal.code} after TRIM_LOAD of 128"

    await bench.start_sessions([stranger], [own.peer()])
    await bench.run(lambda b: b.cycles >= blocks * own.blk_len + 2000)
    received = [r for _, r in bench.records["b"] if r.type == DEFS.RTYPE_RX and r.length]
    for record in received:
        LOG.info("b: %s, %s", record, describe(RxRecord(record)))
    assert received, f"b: no frame received from the third party: {[str(r) for _, r in bench.records['b']]}"
    for record in received:
        rx = RxRecord(record)
        assert sts_chk(rx) in (DEFS.STS_CHK_FAIL, DEFS.STS_CHK_UNVERIFIED), (
            f"b: third-party frame {record} under another key has {describe(rx)}")
        assert not qualifies(record, True), f"b: third-party frame {record} qualifies ({describe(rx)})"
    moved = [(t, c) for t, c, _ in crystal.history[1:]]
    assert not moved, f"b: trim moved on third-party frames: {moved}"


async def host_armed_receives(dut):
    """Host-armed receives at -10 ppm, passing, failing and preamble-only, leave the trim alone."""
    bench = TrimBench(dut, THIRD_PARTY_PPM, 0.0, LONG_PREAMBLE)
    crystal = Crystal(bench, "b", 0.0, PULL_PPM)
    session = plain_session(bench.frame)
    bench.max_cycles = 60000
    await bench.bring_up({session.index: session.ident})
    cocotb.start_soon(crystal.run())
    await set_trim(bench.b, gain_for(PULL_PPM), TRIM_LOW, TRIM_HIGH)
    await ClockCycles(bench.b.clock, 8)
    assert crystal.code == 128, f"b: trim code {crystal.code} after TRIM_LOAD of 128"
    payload = b"third party"
    window_cycles = 20000

    async def receive(tx_counter, rx_counter):
        count = len([r for _, r in bench.records["b"] if r.type == DEFS.RTYPE_RX])
        await bench.b.arm_rx(session.index, rx_counter, window_cycles)
        if tx_counter is None:
            preamble = np.tile(frame.preamble_symbol(bench.frame), LONG_PREAMBLE + 180)
            bench.inject("b", preamble, bench.now_s() + 100 * timing.CYCLE_S, THIRD_PARTY_PPM)
        else:
            await bench.a.load_payload(payload)
            await bench.a.arm_tx(session.index, tx_counter)
        await bench.run(lambda b: len([r for _, r in b.records["b"] if r.type == DEFS.RTYPE_RX]) > count,
                        poll_cycles=64)
        record = [r for _, r in bench.records["b"] if r.type == DEFS.RTYPE_RX][count]
        await ClockCycles(bench.b.clock, 400)
        moved = [(t, c) for t, c, _ in crystal.history[1:]]
        assert not moved, f"b: trim moved on the host-armed receive of {record}: {moved}"
        return record

    genuine = await receive(0x300, 0x300)
    rx = RxRecord(genuine)
    LOG.info("b: genuine host-armed frame %s, %s", genuine, describe(rx))
    assert genuine.status == DEFS.ST_OK and sts_chk(rx) == DEFS.STS_CHK_PASS, f"b: {genuine}, {describe(rx)}"
    check_long_preamble_record("b", genuine)
    error = rx.ppm_raw * 2.0**-8 - (THIRD_PARTY_PPM - crystal.ppm)
    assert abs(error) < ESTIMATE_BOUND_PPM, f"b: estimate {describe(rx)} against {THIRD_PARTY_PPM} ppm"

    wrong = await receive(0x340, 0x380)
    rx = RxRecord(wrong)
    LOG.info("b: wrong-STS host-armed frame %s, %s", wrong, describe(rx))
    assert sts_chk(rx) in (DEFS.STS_CHK_FAIL, DEFS.STS_CHK_UNVERIFIED), f"b: {wrong}, {describe(rx)}"
    if rx.fit_full:
        error = rx.ppm_raw * 2.0**-8 - (THIRD_PARTY_PPM - crystal.ppm)
        assert abs(error) < ESTIMATE_BOUND_PPM, f"b: full fit {describe(rx)} against {THIRD_PARTY_PPM} ppm"

    bare = await receive(None, 0x3C0)
    LOG.info("b: preamble alone %s", bare)
    assert bare.status == DEFS.ST_SFD_TIMEOUT, f"b: preamble alone ended {bare}"


async def short_preamble_round(dut, ppm_a=40.0, ppm_b=-40.0):
    """DS-TWR on 16-symbol preambles at +40 against -40 ppm, with every estimate's source checked."""
    bench = TrimBench(dut, ppm_a, ppm_b, SHORT_PREAMBLE)
    session = plain_session(bench.frame)
    bench.max_cycles = session.blk_len + 6000
    await bench.bring_up({session.index: session.ident})
    await bench.start_sessions([session], [session.peer()])
    check = ExchangeCheck(bench, session, key_epochs(session), "a")
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)
    sources = []
    for side in "ab":
        for record, want in zip(check.seen(side), check.expected[side]):
            if record.type == DEFS.RTYPE_RX and record.length:
                LOG.info("%s %s: %s", side, ranging.MESSAGE_NAMES[want.message], describe(RxRecord(record)))
                sources.append(check_short_preamble_record(side, record))
    assert len(sources) == 3, f"{len(sources)} RX records with an estimate, DS-TWR has 3"
    check.check_values()
    assert check.tofs, "no ToF checked at the responder"
