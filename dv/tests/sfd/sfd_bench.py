import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from npl_model.headers import load

DEFS = load(("npl_defs.vh", "npl_regs.vh", "npl_sfd_regs.vh"))
CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
LANES = 8
MF_W = DEFS["NPL_MF_W"]
ZK_W = DEFS["NPL_ZK_W"]
TS_MASK = (1 << 40) - 1
PH = {name: DEFS[f"NPL_PH_{name}"] for name in ("IDLE", "SEARCH", "LOCK", "ACCUM", "STS", "GAP", "DATA")}
MF_PRE = DEFS["NPL_MF_PRE"]
MF_STS = DEFS["NPL_MF_STS"]
MF_DATA = DEFS["NPL_MF_DATA"]
DEFAULT_SFD = [0, 1, 0, -1, 1, 0, 0, -1]
TERN = {0: 0b00, 1: 0b01, -1: 0b11}
LLOG2 = {124: 2, 508: 2, 1016: 3, 496: 4}
_CLOCK = None
_MONITOR = None


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (index * bits)
    return word


def slip_delay(sym_len, llog2, peak_tap):
    """Cycles by which a slip is delayed: floor((P - 2L) / 16) + 4 + peak tap / 8."""
    return ((sym_len - (2 << llog2)) >> 4) + 4 + (peak_tap >> 3)


def sfd_config(peak_tap=64, zk_win=2, acc_skip=2, timeout=128, zero_shift=2, max_err=0, soft_k=12, rx_lat=16384,
               ant_delay=0, sym_len=508):
    fields = {
        "ZK_WIN": zk_win, "ACC_SKIP": acc_skip, "TIMEOUT": timeout, "ZERO_SHIFT": zero_shift, "MAX_ERR": max_err,
        "SOFT_K": soft_k, "RX_LAT": rx_lat, "ANT_DELAY": ant_delay,
    }
    word = 0
    for name, value in fields.items():
        word |= value << DEFS[f"NPL_SFD_{name}_LSB"]
    # the peak tap comes from the tracker and the slip delay follows from the frame format
    fields["PEAK_TAP"] = peak_tap
    fields["SLIP_DELAY"] = slip_delay(sym_len, LLOG2[sym_len], peak_tap)
    return word, fields


def frame_config(k=127, llog2=2, nsfd=8, nsts=1):
    return (k << DEFS["NPL_FRM_K_LSB"]) | (llog2 << DEFS["NPL_FRM_LLOG2_LSB"]) | (
        nsfd << DEFS["NPL_FRM_NSFD_LSB"]) | (nsts << DEFS["NPL_FRM_NSTS_LSB"])


def recip(count):
    return 0 if count == 0 else (2 * 65536 + count) // (2 * count)


def reference_timestamp(record, fields, sym_len, fp_tap, fp_frac, ppm):
    """Receive timestamp from the symbol record, written from the timestamp rule."""
    committed = [s for s in record if s["commit"]]
    boundary = [s for s in record if s["match"]][0]
    first_cycle = committed[0]["time"] >> 10
    inv = recip(len(committed))
    sum_sigma = sum(s["sigma"] for s in committed)
    sum_cyc = sum((s["time"] >> 10) - first_cycle for s in committed)
    rel = (boundary["time"] >> 10) - first_cycle
    # the boundary on the unslipped grid: one cycle per beat from the first beat after lock, and L chips
    # after the tap 0 output of the last SFD symbol
    spacing = 1 << LLOG2[sym_len]
    ts = record[0]["grid0"] + 1024 * boundary["beat"] + 128 * (boundary["lane"] + spacing) - fields["RX_LAT"]
    ts += 128 * fp_tap + fp_frac
    ts += (sum_sigma * inv) >> 9
    delta = rel + (sym_len >> 4) - ((sum_cyc * inv) >> 16)
    # a positive clock offset from the tracker means the received chips come early
    ts += (-ppm * delta * 17180) >> 32
    ts -= fields["ANT_DELAY"]
    return ts & TS_MASK


class SfdBench:
    def __init__(self, dut, sym_len=508, sfd=DEFAULT_SFD, nsts=1, peak_tap=64, zk_win=2, **cfg):
        self.dut = dut
        self.sym_len = sym_len
        self.sfd = sfd
        self.nsts = nsts
        self.cfg_word, self.fields = sfd_config(peak_tap=peak_tap, zk_win=zk_win, sym_len=sym_len, **cfg)
        self.peak_tap = peak_tap
        self.zk_win = zk_win
        self.slip_cycles = []
        self.events = []
        self.zk = []
        self.commits = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        global _CLOCK, _MONITOR
        if _CLOCK is None:
            _CLOCK = cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        if _MONITOR is not None:
            _MONITOR.cancel()
        dut.rst_n.value = 0
        dut.srst.value = 0
        dut.cfg.value = self.cfg_word
        dut.trk_peak_tap.value = self.peak_tap
        llog2 = LLOG2[self.sym_len]
        k = 31 if self.sym_len in (124, 496) else 127
        dut.cfg_frm.value = frame_config(k, llog2, len(self.sfd), self.nsts)
        dut.hif_sfd_tbl.value = pack([TERN[v] for v in self.sfd], 2)
        for name in ("rrc_rx_arm", "rrc_rx_stop", "rrc_abort", "acq_mf_vld", "acq_mf_i", "acq_mf_q", "acq_mf_tap",
                     "acq_det", "trk_lock", "trk_slip", "trk_slip_dir", "trk_fill", "trk_ppm_vld", "trk_ppm", "fp_done",
                     "fp_bank", "fp_tap", "fp_frac", "fp_joint", "sts_chk_done", "pay_rx_phr_vld", "pay_rx_phr_ok",
                     "pay_rx_len", "pay_rx_done"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        _MONITOR = cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            for name in ("sfd_sfd_det", "sfd_fp_start", "sfd_rx_end", "sfd_data_sym", "sfd_ts_vld"):
                if int(getattr(dut, name).value):
                    self.events.append((self.cycle, name, int(dut.sfd_fp_bank.value), int(dut.sfd_rx_status.value)))
            if int(dut.sfd_zk_vld.value):
                self.zk.append((signed(int(dut.sfd_zk_i.value), ZK_W), signed(int(dut.sfd_zk_q.value), ZK_W),
                                int(dut.sfd_zk_commit.value)))
            if int(dut.sfd_commit_vld.value):
                self.commits.append(int(dut.sfd_commit.value))

    async def pulse(self, name, value=1):
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    def window_values(self, cls, phase):
        """Per-tap value of the peak window for a symbol class."""
        base = [(900, -400), (600, 700)][phase]
        if cls == 0:
            return (random.randint(-20, 20), random.randint(-20, 20))
        return (cls * base[0], cls * base[1])

    async def play_symbols(self, classes, slip_at=None, phase=0, gap_prob=0.0, flight=0):
        """Preamble-mode correlator symbols of the given classes, with a record per symbol start. With
        flight set, that many preamble words follow the change of mode, as from the matched filter."""
        dut = self.dut
        record = []
        length = self.sym_len
        tap0 = 0
        current = -1
        beat = 0
        slip_at = slip_at or {}
        grid0 = None
        flying = False
        while True:
            if gap_prob and random.random() < gap_prob:
                dut.acq_mf_vld.value = 0
                dut.trk_slip.value = 0
                await FallingEdge(dut.clk)
                continue
            if grid0 is None:
                grid0 = int(dut.sfd_systime.value)
            taps = [(tap0 + j) % length for j in range(LANES)]
            wrap = taps.index(0) if 0 in taps else None
            if wrap is not None and not flying:
                current += 1
                if current >= len(classes):
                    break
                record.append({"time": int(dut.sfd_systime.value), "lane": wrap, "class": classes[current],
                               "beat": beat, "grid0": grid0})
            values_i, values_q = [], []
            for j, t in enumerate(taps):
                owner = current if (wrap is None or j >= wrap) else current - 1
                cls = classes[owner] if 0 <= owner < len(classes) else 0
                if self.peak_tap <= t < self.peak_tap + self.zk_win:
                    value = self.window_values(cls, phase)
                else:
                    value = (random.randint(-300, 300), random.randint(-300, 300))
                values_i.append(value[0])
                values_q.append(value[1])
            dut.acq_mf_vld.value = 1
            dut.acq_mf_tap.value = taps[0]
            dut.acq_mf_i.value = pack(values_i, MF_W)
            dut.acq_mf_q.value = pack(values_q, MF_W)
            if beat in slip_at:
                dut.trk_slip.value = 1
                dut.trk_slip_dir.value = slip_at[beat]
                self.slip_cycles.append((int(dut.sfd_systime.value), slip_at[beat]))
            else:
                dut.trk_slip.value = 0
            await FallingEdge(dut.clk)
            tap0 = (tap0 + LANES) % length
            beat += 1
            if int(dut.sfd_mf_mode.value) != MF_PRE:
                if flight == 0:
                    break
                flying = True
                flight -= 1
        dut.acq_mf_vld.value = 0
        dut.trk_slip.value = 0
        return record

    async def play_mode(self, length, symbols, mode, first=0):
        """Correlator words of whole symbols, after the last words of a symbol from tap first on."""
        dut = self.dut
        taps = list(range(first, length, LANES)) if first else []
        for _ in range(symbols):
            taps += list(range(0, length, LANES))
        for tap0 in taps:
            dut.acq_mf_vld.value = 1
            dut.acq_mf_tap.value = tap0
            dut.acq_mf_i.value = pack([random.randint(-100, 100) for _ in range(LANES)], MF_W)
            dut.acq_mf_q.value = pack([random.randint(-100, 100) for _ in range(LANES)], MF_W)
            await FallingEdge(dut.clk)
        dut.acq_mf_vld.value = 0
