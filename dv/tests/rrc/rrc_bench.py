"""Cycle-level bench of the round controller with modelled neighbours."""

import os
import random

import cocotb
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# commands
CMD_SRST, CMD_ABORT, CMD_ZEROIZE, CMD_TX_ARM, CMD_RX_ARM = 0, 1, 2, 3, 4

# receive phases
PH_IDLE, PH_SEARCH, PH_LOCK, PH_ACCUM, PH_STS, PH_GAP, PH_DATA = range(7)

# record types and status codes
TYPE_RX, TYPE_TX = 1, 2
OK, NO_FRAME, SFD_TIMEOUT, CRC_ERROR, STS_FAIL = 0, 1, 2, 3, 4
# STS check outcomes and clock-offset sources of RX record word 2
CHK_NONE, CHK_PASS, CHK_FAIL, CHK_UNVERIFIED = 0, 1, 2, 3
SRC_COARSE, SRC_FINE, SRC_FIT = 0, 1, 2
ABORTED, TX_LATE, KEY_NOT_READY, PHR_ERROR = 5, 6, 7, 9

RX_RESERVE = 39
TX_RESERVE = 3
FIFO_DEPTH = 512
TICKS_PER_CYCLE = 1024
TS_MASK = (1 << 40) - 1

FRAME_FORMAT = 127 | 2 << 8 | 16 << 16 | 8 << 24 | 4 << 32

# rrc config words
W_OP, W_TX_LO, W_TX_HI, W_RX_LO, W_RX_HI, W_TIMEOUT, W_CTR = range(7)


class Frame:
    """What the receive datapath reports for one armed receive."""

    def __init__(self, rng, kind="ok", detect=None):
        self.kind = kind
        self.detect = detect if detect is not None else rng.randint(3, 40)
        self.ts = rng.getrandbits(40)
        self.ppm = rng.getrandbits(16)
        self.fp_tap = rng.getrandbits(10)
        self.fp_frac = rng.getrandbits(7)
        self.peak_tap = rng.getrandbits(10)
        self.fp_pow = rng.getrandbits(16)
        self.peak_pow = rng.getrandbits(16)
        self.noise = rng.getrandbits(16)
        self.mpath = rng.getrandbits(1)
        self.nlos = rng.getrandbits(1)
        self.clip = kind != "no_frame" and rng.random() < 0.3
        self.sts_fail = 1 if kind == "sts_fail" else 0
        self.sts_delta = rng.getrandbits(16)
        self.length = rng.randint(0, 127)
        self.payload = bytes(rng.getrandbits(8) for _ in range(self.length))
        self.phr = self.length
        self.phr_ok = kind != "phr_error"
        self.crc_ok = kind != "crc_error"
        # the STS run's own first path, which the record takes when the search was joint
        self.joint = rng.getrandbits(1)
        self.sts_tap = rng.getrandbits(10)
        self.sts_frac = rng.getrandbits(7)
        self.sts_fp_pow = rng.getrandbits(16)
        self.unverified = rng.getrandbits(1)
        self.ppm_src = rng.choice((SRC_COARSE, SRC_FINE, SRC_FIT))
        self.ppm_full = rng.getrandbits(1)
        gap = [rng.randint(1, 6) for _ in range(8)]
        start = self.detect
        self.at = {}
        # the timestamp follows the last first-path run, and the end follows the timestamp
        for name, step in zip(["ppm", "fp_pre", "fp_sts", "sts", "ts", "phr", "done", "end"], gap):
            start += step
            self.at[name] = start

    @property
    def sts_chk(self):
        if not self.sts_fail:
            return CHK_PASS
        return CHK_UNVERIFIED if self.unverified else CHK_FAIL

    @property
    def sts_nlos(self):
        # the STS run reports the NLOS flag of the preamble bank at its first path
        return self.nlos

    def events(self):
        """Cycle offsets from the receive arm to each reported event."""
        if self.kind == "no_frame":
            return {}
        if self.kind == "sfd_timeout":
            return {"end": self.at["ppm"]}
        if self.kind == "phr_error":
            keep = ["ppm", "fp_pre", "fp_sts", "sts", "ts", "phr", "end"]
            return {k: self.at[k] for k in keep}
        return dict(self.at)

    def end_status(self):
        return {
            "ok": OK,
            "sts_fail": OK,
            "crc_error": CRC_ERROR,
            "phr_error": PHR_ERROR,
            "sfd_timeout": SFD_TIMEOUT,
        }[self.kind]

    def expected(self):
        """Status and words after the header of the record this frame must give."""
        if self.kind == "no_frame":
            return NO_FRAME, []
        if self.kind == "sfd_timeout":
            return SFD_TIMEOUT, []
        phr_error = self.kind == "phr_error"
        crc_error = self.kind == "crc_error"
        if phr_error:
            status = PHR_ERROR
        elif crc_error:
            status = CRC_ERROR
        elif self.sts_fail:
            status = STS_FAIL
        else:
            status = OK
        length = 0 if phr_error else self.length
        tap, frac, fp_pow, nlos = self.fp_tap, self.fp_frac, self.fp_pow, self.nlos
        if self.joint:
            tap, frac, fp_pow, nlos = self.sts_tap, self.sts_frac, self.sts_fp_pow, self.sts_nlos
        flags = (
            self.sts_fail
            | crc_error << 1
            | nlos << 2
            | self.mpath << 3
            | int(self.clip) << 4
            | phr_error << 5
            | self.ppm_full << 6
        )
        words = [
            self.ts & 0xFFFFFFFF,
            (self.ts >> 32) | flags << 8 | self.ppm << 16,
            tap | frac << 10 | self.peak_tap << 17 | self.joint << 27 | self.sts_chk << 28 | self.ppm_src << 30,
            fp_pow | self.peak_pow << 16,
            self.noise | self.sts_delta << 16,
            self.phr | length << 16,
        ]
        padded = self.payload[:length] + bytes(-length % 4)
        words += [int.from_bytes(padded[i : i + 4], "little") for i in range(0, len(padded), 4)]
        return status, words


class Record:
    def __init__(self, cycle, header):
        self.cycle = cycle
        self.header = header
        self.rtype = header >> 28
        self.status = header >> 24 & 0xF
        self.session = header >> 16 & 0xFF
        self.seq = header >> 8 & 0xFF
        self.length = header & 0xFF
        self.words = []

    def __repr__(self):
        return f"Record(type={self.rtype} status={self.status} sess={self.session} len={self.length})"


class RrcBench:
    def __init__(self, dut, watchdog=200000):
        self.dut = dut
        self.sessions = int(os.environ.get("NPL_SESSIONS", "8"))
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.watchdog = watchdog
        self.driven = {}
        self.cycle = 0
        self.time0 = self.rng.getrandbits(40) & ~0x3FF
        self.pending_cmd = 0
        self.srst = 0
        self.cfg = [0] * 8
        self.key_ready = (1 << self.sessions) - 1
        # the default pattern with entry 15 also -1, so that the table passes for N_sfd of 8 and 16
        self.sfd_table = 0xC000C1C4
        self.key_pending = 0
        self.key_activate = 0

        # fifo model
        self.used = 0
        self.reserved = 0
        self.free_seen = FIFO_DEPTH
        self.free_override = None
        self.pop_rate = 0.0
        self.used_max = 0

        # radio models
        self.frames = []
        self.rx_frame = None
        self.rx_armed_at = None
        self.phase = PH_IDLE
        self.tx_plan = []
        self.tx_job = None
        self.payload_words = [0] * 32
        self.msg_keys = {}
        self.hop_keys = {}
        self.cont_keys = {}
        self.key_job = None
        self.tx_messages = []

        # observations
        self.records = []
        self.open_record = None
        self.reservations = []
        self.releases = []
        self.overruns = []
        self.aborts = []
        self.rx_arms = []
        self.rx_stops = []
        self.tx_arms = []
        self.sts_arms = []
        self.bounds = []
        self.rx_on = []
        self.rx_ends = []
        self.trim_takes = []
        self.locked = []

    def time_at(self, cycle):
        return (self.time0 + cycle * TICKS_PER_CYCLE) & TS_MASK

    @property
    def now(self):
        return self.time_at(self.cycle)

    async def start(self):
        dut = self.dut
        # reset is applied before the first clock edge, so that no checker samples the
        # random start state
        dut.rst_n.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.step()

    def put(self, name, value):
        """Write an input of the cycle loop only when it changes; the loop is its one driver."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def drive_idle(self):
        dut = self.dut
        self.put("srst", 0)
        self.put("cfg", 0)
        dut.hif_sess_cfg.value = 0
        self.put("hif_cmd", 0)
        self.put("hif_fifo_free", FIFO_DEPTH)
        self.put("sfd_systime", self.now)
        for name in [
            "sfd_phase", "sfd_rx_end", "sfd_rx_status", "sfd_end_wait", "sfd_ts_vld", "sfd_ts", "sfd_ts_joint",
            "fp_joint", "sts_chk_res", "trk_ppm_src",
            "trk_ppm_vld", "trk_ppm", "trk_ppm_full", "fp_done", "fp_bank", "fp_tap", "fp_frac",
            "fp_peak_tap", "fp_fp_pow", "fp_peak_pow", "fp_noise", "fp_mpath", "fp_nlos",
            "sts_chk_done", "sts_fail", "sts_fp_delta", "pay_rx_phr_vld", "pay_rx_phr",
            "pay_rx_phr_ok", "pay_rx_done", "pay_rx_crc_ok", "pay_rx_len", "pay_rx_rdata",
            "fe_clip_evt", "tx_busy", "tx_done", "tx_late", "tx_status", "tx_ts", "key_rrc_gnt",
            "key_rrc_vld", "key_rrc_dout", "key_rrc_err",
        ]:
            self.put(name, 0)
        for name in ["hif_cfg_tx", "key_act_block", "pay_txbuf_addr", "sts_key_err"]:
            getattr(dut, name).value = 0
        # K = 127, L = 4, 16 preamble, 8 SFD and 4 STS symbols, as the scheduler tests configure
        dut.hif_cfg_frm.value = FRAME_FORMAT
        self.put("key_ready", self.key_ready)
        self.put("hif_sfd_tbl", self.sfd_table)

    # stimulus from tests

    def command(self, bit):
        self.pending_cmd |= 1 << bit

    def set_op(self, sess=0, ctr=0, tx_time=0, tx_imm=False, rx_time=0, rx_imm=True, timeout=100):
        self.cfg[W_OP] = sess | int(tx_imm) << 8 | int(rx_imm) << 9
        self.cfg[W_TX_LO] = tx_time & 0xFFFFFFFF
        self.cfg[W_TX_HI] = tx_time >> 32 & 0xFF
        self.cfg[W_RX_LO] = rx_time & 0xFFFFFFFF
        self.cfg[W_RX_HI] = rx_time >> 32 & 0xFF
        self.cfg[W_TIMEOUT] = timeout
        self.cfg[W_CTR] = ctr

    def arm_rx(self, frame, **op):
        self.set_op(**op)
        self.frames.append(frame)
        self.command(CMD_RX_ARM)

    def arm_tx(self, outcome="done", delay=20, ts=None, **op):
        self.set_op(**op)
        ts = self.rng.getrandbits(40) if ts is None else ts
        self.tx_plan.append((outcome, delay, ts))
        self.command(CMD_TX_ARM)
        return ts

    async def cycles(self, count):
        for _ in range(count):
            await self.step()

    async def until_idle(self, limit=5000):
        await self.cycles(3)
        for _ in range(limit):
            await self.step()
            settled = len(self.releases) == len(self.reservations)
            if not self.busy and settled and self.reserved == 0 and self.open_record is None:
                return
        raise AssertionError(f"round controller still busy after {limit} cycles")

    # one clock cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.cycle > self.watchdog:
            raise AssertionError(f"watchdog: {self.watchdog} cycles")
        self.observe()
        self.drive()

    def observe(self):
        dut = self.dut
        c = self.cycle
        self.busy = int(dut.rrc_busy.value)
        self.sess_run = int(dut.rrc_sess_run.value)
        self.locked.append((c, self.busy | self.sess_run))
        rx_on = int(dut.rrc_rx_on.value)
        self.rx_on.append((c, rx_on))
        self.raddr = int(dut.rrc_pay_raddr.value)
        if int(dut.rrc_abort.value):
            self.aborts.append(c)
        if int(dut.rrc_rx_stop.value):
            self.rx_stops.append(c)
        if int(dut.rrc_overrun.value):
            self.overruns.append(c)
        if int(dut.rrc_sts_arm.value):
            self.sts_arms.append(
                (c, int(dut.rrc_sts_sess.value), int(dut.rrc_sts_ctr.value), int(dut.rrc_sts_tx.value))
            )
        # a pending key set becomes active in the cycle after its boundary
        self.key_ready |= self.key_activate
        self.key_activate = 0
        bound = int(dut.rrc_blk_bound.value)
        if bound:
            self.bounds.append((c, bound))
            self.key_activate = bound & self.key_pending
            self.key_pending &= ~bound
        if int(dut.rrc_fifo_rsv.value):
            words = int(dut.rrc_fifo_rsv_words.value)
            self.reservations.append((c, words))
            self.reserved += words
        if int(dut.rrc_fifo_rel.value):
            words = int(dut.rrc_fifo_rel_words.value)
            self.releases.append((c, words))
            self.reserved -= words
            assert self.reserved >= 0, "released more words than reserved"
        if int(dut.rrc_trim_take.value):
            # the strobe comes with the last word of the record that qualifies
            self.trim_takes.append((c, len(self.records)))
        if int(dut.rrc_rec_push.value):
            self.push(c, int(dut.rrc_rec_data.value))
            assert self.reserved > 0, "record word pushed without a reserved word"
            self.reserved -= 1
        if self.pop_rate and self.used and self.rng.random() < self.pop_rate:
            self.used -= 1
        self.used_max = max(self.used_max, self.used)
        assert self.used + self.reserved <= FIFO_DEPTH + RX_RESERVE, "fifo accounting overflow"

        # receive datapath
        if int(dut.rrc_abort.value) or int(dut.rrc_rx_stop.value):
            self.rx_frame = None
            self.phase = PH_IDLE
        if int(dut.rrc_rx_arm.value):
            assert rx_on, "rrc_rx_arm without rrc_rx_on"
            self.rx_arms.append(c)
            self.rx_frame = self.frames.pop(0) if self.frames else Frame(self.rng, "no_frame")
            self.rx_armed_at = c
            self.phase = PH_SEARCH

        # the key unit's round-controller port, answered from the message keys of the test
        if self.key_job is None and int(dut.rrc_key_req.value):
            sess = int(dut.rrc_key_sess.value)
            kind = int(dut.rrc_key_kind.value)
            block = int(dut.rrc_key_din.value).to_bytes(16, "big")
            keys = {1: self.hop_keys, 2: self.cont_keys, 3: self.msg_keys}.get(kind, {})
            self.key_job = (c + 12, keys.get(sess), block)
            self.key_grant = True

        # transmitter
        if int(dut.rrc_abort.value):
            self.tx_job = None
        if int(dut.rrc_tx_arm.value) and int(dut.rrc_msg_sel.value):
            length = int(dut.rrc_msg_len.value)
            words = int(dut.u_xchg.msg_words.value)
            data = words.to_bytes(24, "little")[:length]
            self.tx_messages.append((c, data))
        if int(dut.rrc_tx_arm.value):
            self.tx_arms.append((c, int(dut.rrc_tx_immediate.value), int(dut.rrc_tx_time.value)))
            # a transmission without a plan is stamped at its programmed RMARKER chip
            stamp = int(dut.rrc_tx_time.value) & ~0x7F
            outcome, delay, ts = self.tx_plan.pop(0) if self.tx_plan else ("done", 20, stamp)
            self.tx_job = (c + delay, outcome, ts)

    def push(self, cycle, word):
        if self.open_record is None:
            record = Record(cycle, word)
            self.used += 1
            if record.length == 0:
                self.records.append(record)
            else:
                self.open_record = record
            return
        self.used += 1
        self.open_record.words.append(word)
        if len(self.open_record.words) == self.open_record.length:
            self.records.append(self.open_record)
            self.open_record = None

    def drive(self):
        dut = self.dut
        c = self.cycle
        self.put("hif_cmd", self.pending_cmd)
        self.pending_cmd = 0
        self.put("srst", self.srst)
        self.put("cfg", sum(w << (32 * i) for i, w in enumerate(self.cfg)))
        self.put("key_ready", self.key_ready)
        self.put("hif_sfd_tbl", self.sfd_table)
        self.put("sfd_systime", self.now)

        # free words as a registered count, one cycle behind
        free = self.free_seen if self.free_override is None else self.free_override
        self.put("hif_fifo_free", max(0, min(free, FIFO_DEPTH)))
        self.free_seen = FIFO_DEPTH - self.used - self.reserved

        # receive buffer, read in the same cycle
        self.put("pay_rx_rdata", self.payload_words[self.raddr])

        strobes = {
            "sfd_rx_end": 0, "sfd_ts_vld": 0, "trk_ppm_vld": 0, "fp_done": 0,
            "sts_chk_done": 0, "pay_rx_phr_vld": 0, "pay_rx_done": 0, "fe_clip_evt": 0,
        }
        frame = self.rx_frame
        if frame is not None:
            offset = c - self.rx_armed_at
            events = frame.events()
            if frame.kind != "no_frame" and offset == frame.detect:
                self.phase = PH_LOCK
            if self.phase == PH_LOCK and offset > frame.detect:
                self.phase = PH_ACCUM
            if frame.clip and offset == frame.detect + 1:
                strobes["fe_clip_evt"] = 1
            if events.get("ts") == offset:
                strobes["sfd_ts_vld"] = 1
                self.put("sfd_ts", frame.ts)
                self.put("sfd_ts_joint", frame.joint)
            if events.get("ppm") == offset:
                strobes["trk_ppm_vld"] = 1
                self.put("trk_ppm", frame.ppm)
                self.put("trk_ppm_full", frame.ppm_full)
                self.put("trk_ppm_src", frame.ppm_src)
            if events.get("fp_pre") == offset:
                self.drive_fp(0, frame.fp_tap, frame.fp_frac, frame.peak_tap, frame.fp_pow,
                              frame.peak_pow, frame.noise, frame.mpath, frame.nlos)
                strobes["fp_done"] = 1
                self.phase = PH_STS
            if events.get("fp_sts") == offset:
                bits = [self.rng.getrandbits(16) for _ in range(3)]
                self.drive_fp(1, frame.sts_tap, frame.sts_frac, bits[0] & 0x3FF, frame.sts_fp_pow,
                              bits[1], bits[2], 1 - frame.mpath, frame.sts_nlos)
                self.put("fp_joint", frame.joint)
                strobes["fp_done"] = 1
                self.phase = PH_DATA
            if events.get("sts") == offset:
                strobes["sts_chk_done"] = 1
                self.put("sts_fail", frame.sts_fail)
                self.put("sts_chk_res", frame.sts_chk)
                self.put("sts_fp_delta", frame.sts_delta)
            if events.get("phr") == offset:
                strobes["pay_rx_phr_vld"] = 1
                self.put("pay_rx_phr", frame.phr)
                self.put("pay_rx_phr_ok", int(frame.phr_ok))
            if events.get("done") == offset:
                strobes["pay_rx_done"] = 1
                self.put("pay_rx_crc_ok", int(frame.crc_ok))
                self.put("pay_rx_len", frame.length)
                padded = frame.payload + bytes(-frame.length % 4)
                self.payload_words = [
                    int.from_bytes(padded[i : i + 4], "little") for i in range(0, len(padded), 4)
                ] + [self.rng.getrandbits(32) for _ in range(32)]
                self.payload_words = self.payload_words[:32]
            if events.get("end") == offset:
                strobes["sfd_rx_end"] = 1
                self.rx_ends.append(c)
                self.put("sfd_rx_status", frame.end_status())
                self.phase = PH_IDLE
                self.rx_frame = None
        self.put("sfd_phase", self.phase)
        for name, value in strobes.items():
            self.put(name, value)

        # transmitter
        done = late = 0
        if self.tx_job is not None and self.tx_job[0] == c:
            _, outcome, ts = self.tx_job
            if outcome == "done":
                done = 1
                self.put("tx_ts", ts)
                self.put("tx_status", OK)
            else:
                late = 1
                self.put("tx_status", TX_LATE)
            self.tx_job = None
        self.put("tx_done", done)
        self.put("tx_late", late)
        self.put("tx_busy", int(self.tx_job is not None))
        self.drive_key()

    def drive_key(self):
        dut = self.dut
        self.put("key_rrc_gnt", int(getattr(self, "key_grant", False)))
        self.key_grant = False
        self.put("key_rrc_vld", 0)
        self.put("key_rrc_err", 0)
        if self.key_job is not None and self.key_job[0] == self.cycle:
            _, key, block = self.key_job
            if key is None:
                self.put("key_rrc_err", 1)
            else:
                encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
                out = encryptor.update(block) + encryptor.finalize()
                self.put("key_rrc_dout", int.from_bytes(out, "big"))
                self.put("key_rrc_vld", 1)
            self.key_job = None

    def drive_fp(self, bank, tap, frac, peak, fp_pow, peak_pow, noise, mpath, nlos):
        dut = self.dut
        self.put("fp_bank", bank)
        self.put("fp_tap", tap)
        self.put("fp_frac", frac)
        self.put("fp_peak_tap", peak)
        self.put("fp_fp_pow", fp_pow)
        self.put("fp_peak_pow", peak_pow)
        self.put("fp_noise", noise)
        self.put("fp_mpath", mpath)
        self.put("fp_nlos", nlos)

    # status words

    def stat(self, word):
        return int(self.dut.rrc_stat.value) >> (32 * word) & 0xFFFFFFFF

    def check_sequence(self):
        for index, record in enumerate(self.records):
            assert record.seq == index & 0xFF, f"record {index} has sequence {record.seq}"
