import logging
import os
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from common import scenarios
from common.device import KEY, session_word
from common.radio import LINE_DELAY_S
from common.records import RxRecord, parse_stream, tx_timestamp
from npl_model import crypto, ranging, timing
from npl_model.headers import DEFS

ROOT_KEY = scenarios.ROOT_KEY
EPOCH = 0x00000201
TS_TOLERANCE_TICKS = scenarios.TS_TOLERANCE_TICKS
RX_FLAG_BITS = (DEFS.RX_FLAG_NLOS, DEFS.RX_FLAG_MPATH, DEFS.RX_FLAG_CLIP)
LOG = logging.getLogger("cocotb.ranging")
FAILED_RX = (DEFS.ST_NO_FRAME, DEFS.ST_SFD_TIMEOUT, DEFS.ST_CRC_ERROR, DEFS.ST_STS_FAIL, DEFS.ST_PHR_ERROR)

# a longer preamble than the usual 16 symbols tells a scheduling fault from a frame that the
# receiver loses
PREAMBLE_SYMBOLS = int(os.environ.get("NPL_RANGING_NPRE", "16"))


class Sent:
    """One frame that an instance put on the air, and where its RMARKER landed."""

    def __init__(self, side, index, tx_frame, rmarker_chip, period_s):
        self.side = side
        self.index = index
        self.frame = tx_frame
        self.rmarker_chip = rmarker_chip
        self.rmarker_systime = (tx_frame["systime"] + rmarker_chip * timing.TICKS_PER_CHIP) & timing.TS_MASK
        self.rmarker_s = tx_frame["start"] + rmarker_chip * period_s / 8
        self.arrival = None


class Window:
    def __init__(self, opened):
        self.opened = opened
        self.closed = None


class RangingBench(scenarios.Bench):
    """Two instances running scheduled sessions, with every record kept for the model to check."""

    def __init__(self, dut, ppm_a=0.0, ppm_b=0.0, seed=None, snr_db=20.0, max_cycles=100000):
        super().__init__(dut, ppm_a, ppm_b, snr_db=snr_db, seed=seed)
        self.ppm = {"a": ppm_a, "b": ppm_b}
        self.frame = self.frame_config(payload=b"")
        self.max_cycles = max_cycles
        self.sent = {"a": [], "b": []}
        self.records = {"a": [], "b": []}
        self.windows = {"a": [], "b": []}
        self.pending = {"a": [], "b": []}
        self.trim = {"a": [], "b": []}
        self.start_time = {}
        self.keys = {}
        self.cycles = 0
        self.muted = []
        self.checks = []
        for receiver in "ab":
            self.filter_link(receiver)

    def device(self, side):
        return self.a if side == "a" else self.b

    def frame_config(self, payload=b"nopal frame", counter=0x10, n_sts=1, key=None):
        return replace(super().frame_config(payload, counter, n_sts, key), n_pre=PREAMBLE_SYMBOLS)

    def link_to(self, side):
        return self.link_ba if side == "a" else self.link_ab

    @property
    def channel_delay_s(self):
        return LINE_DELAY_S + self.link_ab.first_path_delay_s

    # lost frames

    def filter_link(self, receiver):
        link = self.radio.link[receiver]
        sender = "b" if receiver == "a" else "a"
        push = link.push

        def filtered(times, chips):
            if not self.is_muted(sender):
                push(times, chips)

        link.push = filtered

    def mute(self, sender, first, last):
        """Chips that sender puts out while its system time lies in [first, last] never arrive."""
        self.muted.append((sender, first & timing.TS_MASK, last & timing.TS_MASK))

    def is_muted(self, sender):
        if not self.muted:
            return False
        try:
            now = self.device(sender).systime
        except ValueError:
            return False
        return any(side == sender and timing.ts_diff(now, first) >= 0 and timing.ts_diff(last, now) >= 0
                   for side, first, last in self.muted)

    # bring-up

    async def bring_up(self, identifiers_a, identifiers_b=None, act_block=0):
        """Resets, frame format, short-preamble settings, root key and one derivation per session.

        identifiers map a session index to its identifier."""
        identifiers_b = identifiers_a if identifiers_b is None else identifiers_b
        await self.start_radio()
        for device, identifiers in ((self.a, identifiers_a), (self.b, identifiers_b)):
            for index, ident in identifiers.items():
                await derive(device, index, ident, EPOCH, act_block)

    async def start_radio(self):
        await Timer(1, unit="ns")
        resets = [cocotb.start_soon(self.a.hardware_reset()), cocotb.start_soon(self.b.hardware_reset())]
        for task in resets:
            await task
        cocotb.start_soon(self.radio.run("a"))
        cocotb.start_soon(self.radio.run("b"))
        cocotb.start_soon(self.watch("a"))
        cocotb.start_soon(self.watch("b"))
        for device in (self.a, self.b):
            assert await device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
            await device.program_frame(self.frame)
            await scenarios.set_fields(device, scenarios.SHORT_PREAMBLE)
            await device.load_root_key(ROOT_KEY)

    async def watch(self, side):
        """Receive windows and trim code of one instance, by system time."""
        clock = self.device(side).clock
        rx_en = getattr(self.dut, f"rx_en_{side}")
        trim = getattr(self.dut, f"xtal_trim_{side}")
        was_on = False
        last_trim = None
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            try:
                now = self.device(side).systime
            except ValueError:
                continue
            on = bool(rx_en.value.is_resolvable and int(rx_en.value))
            if on and not was_on:
                self.windows[side].append(Window(now))
            if was_on and not on:
                self.windows[side][-1].closed = now
            was_on = on
            code = int(trim.value) if trim.value.is_resolvable else None
            if code != last_trim:
                self.trim[side].append((now, code))
                last_trim = code

    async def system_time(self, side):
        device = self.device(side)
        low = await device.apb.read(DEFS.REG_TIME_LO)
        high = await device.apb.read(DEFS.REG_TIME_HI)
        return (high & 0xFF) << 32 | low

    async def write_session(self, side, session):
        device = self.device(side)
        for word, value in enumerate(session.table_words()):
            await device.apb.write(session_word(session.index, word), value)

    async def start_sessions(self, sessions_a, sessions_b, lead_cycles=1000):
        """Place block 0 lead_cycles after now on instance a's clock and start both ends.

        The two system times differ by less than a cycle after the joint reset, plus the
        drift since, which the window margin covers."""
        now = await self.system_time("a")
        blk_start = (now + lead_cycles * ranging.TICKS_PER_CYCLE) & ~(ranging.TICKS_PER_CYCLE - 1)
        for sessions in (sessions_a, sessions_b):
            for session in sessions:
                session.blk_start = (blk_start + session.blk_start) & timing.TS_MASK
        writes = [cocotb.start_soon(self.write_all("a", sessions_a)), cocotb.start_soon(self.write_all("b", sessions_b))]
        for task in writes:
            await task
        starts = []
        for side, sessions in (("a", sessions_a), ("b", sessions_b)):
            if sessions:
                starts.append(cocotb.start_soon(self.sess_start(side)))
        for task in starts:
            await task
        return blk_start

    async def write_all(self, side, sessions):
        for session in sessions:
            await self.write_session(side, session)

    async def sess_start(self, side):
        device = self.device(side)
        await device.command(DEFS.CMD_SESS_START)
        self.start_time[side] = device.systime

    # running

    def scan_frames(self):
        """Every frame that has ended on either side, with its arrival time at the other end."""
        for side in "ab":
            frames = self.radio.transmissions(side)
            period = self.radio.side(side).period_s
            now = self.now_s()
            for index in range(len(self.sent[side]), len(frames)):
                tx_frame = frames[index]
                if now - tx_frame["last"] < 3 * period:
                    break
                chips = np.asarray(tx_frame["chips"])
                first = int(np.flatnonzero(chips)[0])
                sent = Sent(side, index, tx_frame, first + ranging.lead_chips(self.frame), period)
                other = "b" if side == "a" else "a"
                sent.arrival = self.radio.systime_at(other, sent.rmarker_s + self.channel_delay_s)
                self.sent[side].append(sent)

    async def pump(self, side, words_per_poll=None, pop_gap_cycles=0):
        """Pop what the FIFO holds, or at most words_per_poll words with pauses between them."""
        device = self.device(side)
        level = await device.apb.read(DEFS.REG_FIFO_LEVEL)
        used = (level >> DEFS.FIFO_USED_LSB) & ((1 << DEFS.FIFO_LEVEL_W) - 1)
        if words_per_poll is not None:
            used = min(used, words_per_poll)
        for _ in range(used):
            self.pending[side].append(await device.apb.read(DEFS.REG_FIFO_DATA))
            if pop_gap_cycles:
                await ClockCycles(device.clock, pop_gap_cycles)
        records, self.pending[side] = parse_stream(self.pending[side])
        for record in records:
            self.records[side].append((self.cycles, record))
        return records

    async def run(self, done, poll_cycles=256, words_per_poll=None, pop_gap_cycles=0, hook=None):
        """Poll both FIFOs until done(bench) holds; the cycle watchdog ends a run that hangs."""
        while True:
            await ClockCycles(self.a.clock, poll_cycles)
            self.cycles += poll_cycles
            self.scan_frames()
            for side in "ab":
                await self.pump(side, words_per_poll, pop_gap_cycles)
            if hook is not None:
                await hook(self)
            for check in self.checks:
                fault = check.prefix_fault()
                if fault is not None:
                    check.log_records()
                    for side in "ab":
                        await self.log_status(side)
                    raise AssertionError(fault)
            if done(self):
                return
            if self.cycles > self.max_cycles:
                for side in "ab":
                    LOG.info("%s windows: %s", side, " ".join(
                        f"{w.opened:#x}-{w.closed:#x}" if w.closed is not None else f"{w.opened:#x}-"
                        for w in self.windows[side]))
                    LOG.info("%s frames sent at: %s", side, " ".join(f"{s.rmarker_systime:#x}" for s in self.sent[side]))
                    LOG.info("%s records: %s", side, " | ".join(str(r) for _, r in self.records[side]))
                    await self.log_status(side)
                summary = "; ".join(f"{side}: " + " ".join(str(r) for _, r in self.records[side][-8:]) for side in "ab")
                state = []
                for side in "ab":
                    device = self.device(side)
                    words = [await device.read_status(DEFS.UNIT_RRC, w) for w in range(2)]
                    phase = await device.read_status(DEFS.UNIT_SFD, 0)
                    state.append(f"{side}: systime {device.systime:#x} rrc status {words[0]:#010x} refused "
                                 f"{words[1]:#010x} sfd status {phase:#010x}")
                raise AssertionError(f"watchdog: {self.cycles} cycles without the expected records ({summary}); "
                                     + "; ".join(state))

    async def log_status(self, side):
        """Unit status words that tell why a receive ended as it did."""
        device = self.device(side)
        words = {}
        for name, unit, count in (("acq", DEFS.UNIT_ACQ, 4), ("trk", DEFS.UNIT_TRK, 4), ("sfd", DEFS.UNIT_SFD, 4),
                                  ("sts", DEFS.UNIT_STS, 3), ("pay", DEFS.UNIT_PAY, 3), ("key", DEFS.UNIT_KEY, 4),
                                  ("rrc", DEFS.UNIT_RRC, 4)):
            values = []
            for word in range(count):
                values.append(f"{await device.read_status(unit, word):08x}")
            words[name] = " ".join(values)
        LOG.info("%s status at %#x: %s", side, device.systime, "; ".join(f"{k} {v}" for k, v in words.items()))

    def session_records(self, side, index):
        return [r for _, r in self.records[side] if r.session == index]

    def frame_sent_at(self, side, stamp):
        """The frame on the air whose RMARKER gives the TX timestamp stamp."""
        for sent in self.sent[side]:
            if timing.tx_timestamp(sent.rmarker_systime) == stamp:
                return sent
        return None

    async def command_at(self, side, systime, *bits):
        """CTRL write whose access phase is the cycle in which sfd_systime equals systime."""
        device = self.device(side)
        while True:
            await RisingEdge(device.clock)
            await ReadOnly()
            now = device.systime
            if timing.ts_diff(now, (systime - 2 * ranging.TICKS_PER_CYCLE) & timing.TS_MASK) >= 0:
                break
        assert now == (systime - 2 * ranging.TICKS_PER_CYCLE) & timing.TS_MASK, (
            f"{side}: command at {systime:#x} asked for too late (now {now:#x})")
        value = 0
        for bit in bits:
            value |= 1 << bit
        task = cocotb.start_soon(device.apb.write(DEFS.REG_CTRL, value))
        await RisingEdge(device.clock)
        await RisingEdge(device.clock)
        await ReadOnly()
        access = device.systime
        assert int(getattr(self.dut, f"penable_{side}").value) == 1 and access == systime, (
            f"{side}: command access phase at {access:#x}, wanted {systime:#x}")
        await task

    def tx_records(self, side):
        return [r for _, r in self.records[side] if r.type == DEFS.RTYPE_TX and r.status == DEFS.ST_OK]


KEY_W_ACT_BLOCK = 3


async def derive(device, index, ident, epoch, act_block=0, timeout_cycles=3000):
    """Derivation for session index under its identifier, written first into session word 0."""
    await device.apb.write(session_word(index, 0), ident << 24)
    await device.write_unit(DEFS.UNIT_KEY, 0, (index << KEY.KEY_CFG_SESS_LSB)
                            | (KEY.KEY_OP_DERIVE << KEY.KEY_CFG_OP_LSB))
    await device.write_unit(DEFS.UNIT_KEY, 1, epoch)
    await device.write_unit(DEFS.UNIT_KEY, KEY_W_ACT_BLOCK, act_block)
    await device.command(DEFS.CMD_KDF)
    for _ in range(timeout_cycles // 8):
        status = await device.read_status(DEFS.UNIT_KEY, 0)
        if status >> KEY.KEY_ST_ERR & 1:
            raise AssertionError(f"{device.side}: derivation refused, key status 0x{status:08x}")
        if status >> KEY.KEY_ST_DONE & 1 and not status >> KEY.KEY_ST_BUSY & 1:
            return status
        await ClockCycles(device.clock, 4)
    raise AssertionError(f"{device.side}: derivation did not finish in {timeout_cycles} cycles")


async def derive_running(device, index, epoch, act_block, timeout_cycles=3000):
    """A new derivation for a running session; its identifier is already in the table."""
    await device.write_unit(DEFS.UNIT_KEY, 0, (index << KEY.KEY_CFG_SESS_LSB)
                            | (KEY.KEY_OP_DERIVE << KEY.KEY_CFG_OP_LSB))
    await device.write_unit(DEFS.UNIT_KEY, 1, epoch)
    await device.write_unit(DEFS.UNIT_KEY, KEY_W_ACT_BLOCK, act_block)
    await device.command(DEFS.CMD_KDF)
    for _ in range(timeout_cycles // 8):
        status = await device.read_status(DEFS.UNIT_KEY, 0)
        if status >> KEY.KEY_ST_ERR & 1:
            raise AssertionError(f"{device.side}: derivation refused, key status 0x{status:08x}")
        if status >> KEY.KEY_ST_DONE & 1 and not status >> KEY.KEY_ST_BUSY & 1:
            return device.systime
        await ClockCycles(device.clock, 4)
    raise AssertionError(f"{device.side}: derivation did not finish in {timeout_cycles} cycles")


# schedule of a test

def plain_session(frame_config, index=0, ident=None, margin_cycles=32, rounds=1, report=False, cont=False,
                  cslots=0, hop=False, retry=0, drift=13, resp_id=0x5E55_0000, blocks_apart=None, gap_slots=0,
                  blk_index=0):
    """An initiator entry whose slots just hold a FINAL with the given window margin."""
    reply, slot_len = ranging.minimum_slot(frame_config, margin_cycles, drift_cycles=16)
    session = ranging.Session(index=index, ident=index + 0x20 if ident is None else ident, report=report,
                              cont=cont, cslots=cslots, hop=hop, retry=retry, drift=drift, resp_id=resp_id + index,
                              rounds=rounds, slot_len=slot_len, reply=reply, win_margin=margin_cycles,
                              blk_index=blk_index)
    session.slots = ranging.slots_needed(session)
    session.blk_len = rounds * session.slots * slot_len + gap_slots * slot_len
    if blocks_apart is not None:
        session.blk_len = blocks_apart
    return session


def key_epochs(session, first_block=0, changes=()):
    sets = [(first_block, crypto.kdf(ROOT_KEY, session.ident, EPOCH))]
    for block, epoch in changes:
        sets.append((block, crypto.kdf(ROOT_KEY, session.ident, epoch)))
    return ranging.KeyEpochs(sets)


def round_end_cycles(session, blocks=1):
    """Cycles from block 0 to the end of the last slot used."""
    return blocks * session.blk_len


# checks

class ExchangeCheck:
    """Compares the records of one session at both ends with the model, value by value."""

    def __init__(self, bench, session, keys, init_side, resp_index=None, first_block=None, blocks=1, air=None,
                 attempt_base=0, after=None):
        first_block = session.blk_index if first_block is None else first_block
        self.after = after or {"a": 0, "b": 0}
        self.bench = bench
        self.session = session
        self.keys = keys
        self.init_side = init_side
        self.resp_side = "b" if init_side == "a" else "a"
        self.resp_index = session.index if resp_index is None else resp_index
        self.first_block = first_block
        self.blocks = blocks
        self.attempt_base = attempt_base
        self.air = dict(air or {})
        self.undecided = {key for key, on_air in self.air.items()
                          if on_air.resp_collided and on_air.resp_captured is None}
        # RESP frames of a second responder at the initiator: (block, round) to (RESP_ID, arrival s)
        self.second_resp = {}
        self.expected = {}
        self.model()
        self.stamps = {}
        self.tofs = []
        bench.checks.append(self)

    def model(self):
        self.expected = dict(zip((self.init_side, self.resp_side),
                                 ranging.exchange_records(self.session, self.keys, self.first_block, self.blocks,
                                                          self.air)))

    def decide_collisions(self):
        """Outcome of each collided RESP slot, from the initiator's RX record of that slot.

        Until that record is seen the model holds the branch in which both RESPs are lost,
        which agrees with the other branches up to that record."""
        for key in sorted(self.undecided):
            block, round_index = key
            position = next((n for n, e in enumerate(self.expected[self.init_side])
                             if e.type == ranging.RX and e.message == ranging.RESP and e.status is None
                             and (e.block, e.round_index) == key), None)
            if position is None:
                self.undecided.discard(key)
                continue
            seen = self.seen(self.init_side)
            if len(seen) <= position:
                continue
            record = seen[position]
            self.undecided.discard(key)
            if record.type != DEFS.RTYPE_RX or record.status not in (DEFS.ST_OK, DEFS.ST_STS_FAIL):
                continue
            message = ranging.parse_message(RxRecord(record).payload)
            if not ranging.accepts(message, ranging.RESP, self.session.ident, block, round_index):
                continue
            captured = replace(self.air[key], resp_captured=message.resp_id,
                               resp_sts_fail=record.status == DEFS.ST_STS_FAIL)
            LOG.info("%s captured the RESP of %#x in block %d round %d%s", self.init_side, message.resp_id, block,
                     round_index, " with STS_FAIL" if captured.resp_sts_fail else "")
            self.air[key] = captured
            self.model()

    def index(self, side):
        return self.session.index if side == self.init_side else self.resp_index

    def seen(self, side):
        """The session's records at one end, from the first one of this check."""
        return self.bench.session_records(side, self.index(side))[self.after[side]:]

    def complete(self, bench):
        self.decide_collisions()
        return all(len(self.seen(side)) >= len(self.expected[side]) for side in "ab")

    def kinds(self, side):
        return " ".join(f"{e.type}/{e.status}" for e in self.expected[side])

    def log_records(self):
        for side in "ab":
            LOG.info("%s session %d records: %s", side, self.index(side), " | ".join(str(r) for r in self.seen(side)))
            LOG.info("%s model: %s", side, " | ".join(e.describe() for e in self.expected[side]))
            LOG.info("%s windows: %s", side, " ".join(f"{w.opened:#x}-{w.closed:#x}" if w.closed is not None
                                                      else f"{w.opened:#x}-" for w in self.bench.windows[side]))
            LOG.info("%s frames sent at: %s", side, " ".join(f"{s.rmarker_systime:#x}" for s in self.bench.sent[side]))

    def prefix_fault(self):
        """Types and statuses of the records so far, so that a long run stops at its first fault."""
        self.decide_collisions()
        for side in "ab":
            for record, want in zip(self.seen(side), self.expected[side]):
                if record.type != want.type or (want.status is not None and record.status != want.status):
                    return f"{side}: record {record}, the model expects {want.describe()}"
        return None

    def check_sequence(self):
        """The first records of each end against the model; a session runs on into later blocks."""
        self.decide_collisions()
        self.log_records()
        for side in "ab":
            expected = self.expected[side]
            seen = self.seen(side)[:len(expected)]
            listing = " | ".join(str(r) for r in seen)
            assert len(seen) == len(expected), (
                f"{side} session {self.index(side)}: {len(seen)} records, the model expects {len(expected)} "
                f"({self.kinds(side)}); seen {listing}")
            for record, want in zip(seen, expected):
                assert record.type == want.type, f"{side}: record {record}, the model expects {want.describe()}"
                if want.status is None:
                    assert record.status != DEFS.ST_OK, f"{side}: collided receive ended OK: {record}"
                else:
                    assert record.status == want.status, (
                        f"{side}: record {record}, the model expects {want.describe()}")
                    assert record.length == want.length, (
                        f"{side}: record {record} has LEN {record.length}, the model expects {want.length}")

    def check_values(self):
        """Transmitted chips, timestamps, payloads and RANGE words, in the order they were written."""
        self.check_sequence()

        # timestamps first, because FINAL and REPORT bytes depend on them
        for side in "ab":
            seen = self.seen(side)
            for record, want in zip(seen, self.expected[side]):
                if want.message and record.status == DEFS.ST_OK and record.type in (DEFS.RTYPE_TX, DEFS.RTYPE_RX):
                    stamp = tx_timestamp(record) if record.type == DEFS.RTYPE_TX else RxRecord(record).timestamp
                    self.stamps[(side, want.block, want.round_index, want.message)] = stamp

        for side in "ab":
            seen = self.seen(side)
            flags = {}
            for record, want in zip(seen, self.expected[side]):
                if record.type == DEFS.RTYPE_TX and record.status == DEFS.ST_OK:
                    self.check_tx(side, record, want)
                elif record.type == DEFS.RTYPE_RX and record.status == DEFS.ST_OK:
                    self.check_rx(side, record, want)
                if record.type == DEFS.RTYPE_RX and record.length >= ranging.RX_FIXED_WORDS:
                    rx = RxRecord(record)
                    key = (want.block, want.round_index)
                    flags[key] = [a or rx.flag(bit) for a, bit in zip(flags.get(key, [False] * 3), RX_FLAG_BITS)]
                elif record.type == DEFS.RTYPE_RANGE:
                    self.check_range(side, record, want, flags.get((want.block, want.round_index), [False] * 3))
                elif record.type == DEFS.RTYPE_SKIP and want.type == DEFS.RTYPE_SKIP:
                    info = ranging.skip_info(want.block, want.round_index, want.slot)
                    assert record.words[0] == info, f"{side}: SKIP word {record.words[0]:#x}, the model gives {info:#x}"
        self.check_windows()

    def check_windows(self, tolerance_cycles=2):
        """Opening of every receive window, and the closing of an empty one, against the model."""
        session = self.session
        tolerance = tolerance_cycles * ranging.TICKS_PER_CYCLE
        for side in "ab":
            responder = side == self.resp_side
            anchor = self.bench.start_time.get(side)
            last_poll = None
            seen = self.seen(side)
            for record, want in zip(seen, self.expected[side]):
                # a receive refused for its keys opens no window
                if want.type != DEFS.RTYPE_RX or want.message is None or record.status == DEFS.ST_KEY_NOT_READY:
                    continue
                if responder and want.message == ranging.POLL:
                    if last_poll is None:
                        slot_begin = ranging.slot_start(session, want.block, want.round_index, 0)
                    else:
                        block, round_index, stamp = last_poll
                        slot_begin = (stamp - session.reply + (want.block - block) * session.block_ticks
                                      + (want.round_index - round_index) * session.round_ticks) & timing.TS_MASK
                elif responder:
                    poll_rx = self.stamp(side, want.block, want.round_index, ranging.POLL)
                    slot_begin = (poll_rx - session.reply + want.slot * session.slot_ticks) & timing.TS_MASK
                    anchor = poll_rx
                else:
                    slot_begin = ranging.slot_start(session, want.block, want.round_index, want.slot)
                    anchor = ranging.rmarker_time(session, want.block, want.round_index, 0)
                expected = (slot_begin + session.reply) & timing.TS_MASK
                opening, closing = ranging.receive_window(session, self.bench.frame, want.message, expected, slot_begin,
                                                          anchor)
                first_cycle = -(-opening // ranging.TICKS_PER_CYCLE) * ranging.TICKS_PER_CYCLE & timing.TS_MASK
                windows = self.bench.windows[side]
                assert windows, f"{side}: no receive window seen"
                window = min(windows, key=lambda w: abs(timing.ts_diff(w.opened, first_cycle)))
                error = timing.ts_diff(window.opened, first_cycle)
                assert abs(error) <= tolerance, (
                    f"{side}: {want.describe()} window opened at {window.opened:#x}, the model opens it at "
                    f"{opening:#x} ({error / ranging.TICKS_PER_CYCLE:+.1f} cycles)")
                if record.status == DEFS.ST_NO_FRAME and window.closed is not None:
                    error = timing.ts_diff(window.closed, closing)
                    assert abs(error) <= tolerance + ranging.TICKS_PER_CYCLE, (
                        f"{side}: {want.describe()} window closed at {window.closed:#x}, the model closes it at "
                        f"{closing:#x}")
                if responder and want.message == ranging.POLL and record.status == DEFS.ST_OK:
                    stamp = RxRecord(record).timestamp
                    last_poll = (want.block, want.round_index, stamp)
                    anchor = stamp

    def message_bytes(self, want):
        ident, block, round_index = self.session.ident, want.block, want.round_index
        key = self.keys.keys(block).msg_key
        resp_id = self.session.resp_id if want.peer is None else want.peer
        if want.message == ranging.POLL:
            return ranging.poll_bytes(ident, block, round_index)
        if want.message == ranging.RESP:
            return ranging.resp_bytes(ident, block, round_index, resp_id)
        if want.message == ranging.FINAL:
            ra, da = self.initiator_intervals(block, round_index)
            return ranging.final_bytes(key, want.counter, ident, block, round_index, ra, da, resp_id)
        tof = self.responder_tof(block, round_index)
        return ranging.report_bytes(key, want.counter, ident, block, round_index, tof)

    def stamp(self, side, block, round_index, message):
        key = (side, block, round_index, message)
        assert key in self.stamps, f"{side}: no timestamp of {ranging.MESSAGE_NAMES[message]} in block {block} round {round_index}"
        return self.stamps[key]

    def initiator_intervals(self, block, round_index):
        side = self.init_side
        poll_tx = self.stamp(side, block, round_index, ranging.POLL)
        resp_rx = self.stamp(side, block, round_index, ranging.RESP)
        final_tx = self.stamp(side, block, round_index, ranging.FINAL)
        return ranging.interval(resp_rx, poll_tx), ranging.interval(final_tx, resp_rx)

    def responder_intervals(self, block, round_index):
        side = self.resp_side
        poll_rx = self.stamp(side, block, round_index, ranging.POLL)
        resp_tx = self.stamp(side, block, round_index, ranging.RESP)
        final_rx = self.stamp(side, block, round_index, ranging.FINAL)
        return ranging.interval(final_rx, resp_tx), ranging.interval(resp_tx, poll_rx)

    def responder_tof(self, block, round_index):
        ra, da = self.initiator_intervals(block, round_index)
        rb, db = self.responder_intervals(block, round_index)
        return ranging.tof_sixteenths(ra, rb, da, db)

    def programmed_time(self, side, want):
        """RMARKER time of a transmission on the sender's own schedule."""
        session = self.session
        if side == self.init_side:
            return ranging.rmarker_time(session, want.block, want.round_index, want.slot)
        poll_rx = self.stamp(side, want.block, want.round_index, ranging.POLL)
        return (poll_rx + want.slot * session.slot_ticks) & timing.TS_MASK

    def check_tx(self, side, record, want):
        stamp = tx_timestamp(record)
        on_air = self.bench.frame_sent_at(side, stamp)
        assert on_air is not None, (
            f"{side}: TX record {record} without a frame on the air whose RMARKER gives its timestamp "
            f"(RMARKERs at {[hex(s.rmarker_systime) for s in self.bench.sent[side]]})")
        programmed = self.programmed_time(side, want)
        assert stamp == timing.tx_timestamp(programmed), (
            f"{side}: {want.describe()} sent at {stamp:#x}, the schedule puts its RMARKER at {programmed:#x}")
        config = self.bench.frame_config(payload=self.message_bytes(want), counter=want.counter,
                                         key=self.keys.keys(want.block))
        self.bench.check_tx_chips(on_air.frame, config)

    def check_rx(self, side, record, want):
        rx = RxRecord(record)
        expected = self.message_bytes(want)
        assert rx.payload == expected, (
            f"{side}: {want.describe()} payload {rx.payload.hex()}, the model sends {expected.hex()}")
        assert not rx.sts_fail, f"{side}: STS check failed on {want.describe()}"
        other = "b" if side == "a" else "a"
        partner = self.partner_frame(other, want)
        arrival = None if partner is None else partner.arrival
        if want.message == ranging.RESP and want.peer not in (None, self.session.resp_id):
            resp_id, arrival_s = self.second_resp[(want.block, want.round_index)]
            assert resp_id == want.peer, f"{side}: RESP of {want.peer:#x} accepted, the second responder is {resp_id:#x}"
            arrival = self.bench.radio.systime_at(side, arrival_s)
        if arrival is not None:
            error = timing.ts_diff(rx.timestamp, int(round(arrival)))
            assert abs(error) <= TS_TOLERANCE_TICKS, (
                f"{side}: {want.describe()} timestamp {rx.timestamp:#x} is {error} ticks "
                f"({timing.ticks_to_m(error):.3f} m) from the true arrival")

    def partner_frame(self, other, want):
        stamp = self.stamps.get((other, want.block, want.round_index, want.message))
        return None if stamp is None else self.bench.frame_sent_at(other, stamp)

    def check_range(self, side, record, want, flags):
        words = record.words
        responder = side == self.resp_side
        info = ranging.range_info(want.block, want.round_index, int(responder), want.attempt + self.attempt_base,
                                  *flags)
        if want.status != DEFS.ST_OK:
            assert (words[5] & ranging.RANGE_INFO_FIXED) == (info & ranging.RANGE_INFO_FIXED), (
                f"{side}: RANGE word 5 {words[5]:#010x}, the model expects {info:#010x}")
            expected = self.failed_range_words(side, want)
            names = ["ToF", "Ra", "Rb", "Da", "Db", None, "peer RESP_ID"]
            for name, got, value in zip(names, words, expected):
                if name is not None:
                    assert got == value, (
                        f"{side}: RANGE {name} {got:#x} of a failed attempt, the model gives {value:#x} ({record})")
            return
        ra, da = self.initiator_intervals(want.block, want.round_index)
        if responder:
            rb, db = self.responder_intervals(want.block, want.round_index)
            tof = ranging.tof_sixteenths(ra, rb, da, db)
            self.check_tof(side, tof, ra, rb, da, db)
        else:
            rb = db = 0
            tof = self.responder_tof(want.block, want.round_index) if self.session.report else 0
        peer = self.session.resp_id if want.peer is None else want.peer
        expected = ranging.range_words(tof, ra, rb, da, db, info, peer)
        names = ["ToF", "Ra", "Rb", "Da", "Db", "exchange word", "peer RESP_ID"]
        for name, got, value in zip(names, words, expected):
            assert got == value, f"{side}: RANGE {name} {got:#x}, the model gives {value:#x} (record {record})"

    def failed_range_words(self, side, want):
        """Only the intervals that this end measured itself in the attempt that ended."""
        done = {(e.type, e.message) for e in self.expected[side]
                if (e.block, e.round_index) == (want.block, want.round_index) and e.status == DEFS.ST_OK}
        block, round_index = want.block, want.round_index
        if side == self.resp_side:
            db = 0
            if (DEFS.RTYPE_TX, ranging.RESP) in done:
                db = ranging.interval(self.stamp(side, block, round_index, ranging.RESP),
                                      self.stamp(side, block, round_index, ranging.POLL))
            return [0, 0, 0, 0, db, None, self.session.resp_id]
        ra = da = peer = 0
        if (DEFS.RTYPE_RX, ranging.RESP) in done:
            resp_rx = self.stamp(side, block, round_index, ranging.RESP)
            ra = ranging.interval(resp_rx, self.stamp(side, block, round_index, ranging.POLL))
            peer = next(e.peer for e in self.expected[side]
                        if (e.type, e.message, e.status) == (DEFS.RTYPE_RX, ranging.RESP, DEFS.ST_OK)
                        and (e.block, e.round_index) == (block, round_index))
            if (DEFS.RTYPE_TX, ranging.FINAL) in done:
                da = ranging.interval(self.stamp(side, block, round_index, ranging.FINAL), resp_rx)
        return [0, ra, 0, da, 0, None, peer]

    def check_tof(self, side, tof, ra, rb, da, db):
        true_ticks = ranging.true_tof_ticks(self.bench.channel_delay_s)
        tolerance = ranging.tof_tolerance(ra, rb, da, db, TS_TOLERANCE_TICKS, self.bench.ppm["a"],
                                          self.bench.ppm["b"], true_ticks)
        error = tof / 16 - true_ticks
        self.tofs.append(tof)
        LOG.info("%s ToF %.2f ticks (%.3f m), channel %.2f ticks, error %.2f ticks, tolerance %.2f", side,
                        tof / 16, timing.ticks_to_m(tof / 16), true_ticks, error, tolerance)
        assert abs(error) <= tolerance, (
            f"{side}: ToF {tof / 16:.2f} ticks against the channel's {true_ticks:.2f} ticks, "
            f"{error:.2f} off, tolerance {tolerance:.2f}")

