import os
import random

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly

from npl_model.headers import load

DEFS = load(("npl_defs.vh", "npl_regs.vh", "npl_cir_regs.vh"))
CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
LANES = 8
MF_W = DEFS["NPL_MF_W"]
D_W = DEFS["NPL_D_W"]
CW = DEFS["NPL_CIR_W"]
PH_IDLE = DEFS["NPL_PH_IDLE"]
PH_SEARCH = DEFS["NPL_PH_SEARCH"]
PH_ACCUM = DEFS["NPL_PH_ACCUM"]
PH_STS = DEFS["NPL_PH_STS"]
TAIL_TAPS = 48
_CLOCK = None
_COLLECTOR = None


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << bits) - 1)) << (index * bits)
    return word


def unpack(word, bits, count):
    return [signed(word >> (index * bits), bits) for index in range(count)]


def frame_config(k, llog2, nsts=2):
    return k | (llog2 << DEFS["NPL_FRM_LLOG2_LSB"]) | (nsts << DEFS["NPL_FRM_NSTS_LSB"])


def cir_config(leak=3, seg_shift=2, prod_shift=6):
    return (leak << DEFS["NPL_CIR_LEAK_LSB"]) | (seg_shift << DEFS["NPL_CIR_SEG_SHIFT_LSB"]) | (
        prod_shift << DEFS["NPL_CIR_PROD_SHIFT_LSB"])


class BfpBank:
    """Block floating point accumulation as the specification gives it."""

    def __init__(self, length):
        self.m_i = np.zeros(length, dtype=np.int64)
        self.m_q = np.zeros(length, dtype=np.int64)
        self.exp = 0
        self.first = True
        self.half = False
        self.saturated = 0

    def add(self, x_i, x_q):
        shift = 0 if self.first else int(self.half)
        exp = self.exp + shift
        if self.first:
            old_i = np.zeros_like(self.m_i)
            old_q = np.zeros_like(self.m_q)
        else:
            old_i = self.m_i >> shift
            old_q = self.m_q >> shift
        sum_i = old_i + (np.asarray(x_i, dtype=np.int64) >> exp)
        sum_q = old_q + (np.asarray(x_q, dtype=np.int64) >> exp)
        self.saturated += int(np.count_nonzero((np.abs(sum_i) > 32767) | (np.abs(sum_q) > 32767)))
        self.m_i = np.clip(sum_i, -32768, 32767)
        self.m_q = np.clip(sum_q, -32768, 32767)
        self.half = bool(np.any(np.abs(self.m_i) >= 1 << 14) or np.any(np.abs(self.m_q) >= 1 << 14))
        self.exp = exp
        self.first = False


class SearchModel:
    """Leaky differential sum per tap over correlator segments."""

    def __init__(self, length, two_seg, leak, seg_shift, prod_shift):
        self.d_i = np.zeros(length, dtype=np.int64)
        self.d_q = np.zeros(length, dtype=np.int64)
        self.p_i = np.zeros(length, dtype=np.int64)
        self.p_q = np.zeros(length, dtype=np.int64)
        self.first = True
        self.two_seg = two_seg
        self.leak = leak
        self.seg_shift = seg_shift
        self.prod_shift = prod_shift

    def scale(self, value):
        return np.clip(np.asarray(value, dtype=np.int64) >> self.seg_shift, -32768, 32767)

    def symbol(self, s0_i, s0_q, s1_i, s1_q):
        y0_i, y0_q = self.scale(s0_i), self.scale(s0_q)
        y1_i, y1_q = self.scale(s1_i), self.scale(s1_q)
        if self.first:
            self.d_i[:] = 0
            self.d_q[:] = 0
            self.p_i[:] = 0
            self.p_q[:] = 0
        re = y0_i * self.p_i + y0_q * self.p_q
        im = y0_q * self.p_i - y0_i * self.p_q
        if self.two_seg:
            re = re + y1_i * y0_i + y1_q * y0_q
            im = im + y1_q * y0_i - y1_i * y0_q
        re = np.clip(re >> self.prod_shift, -(1 << 23), (1 << 23) - 1)
        im = np.clip(im >> self.prod_shift, -(1 << 23), (1 << 23) - 1)
        self.d_i = np.clip(self.d_i - (self.d_i >> self.leak) + re, -32768, 32767)
        self.d_q = np.clip(self.d_q - (self.d_q >> self.leak) + im, -32768, 32767)
        if self.two_seg:
            self.p_i, self.p_q = y1_i, y1_q
        else:
            self.p_i, self.p_q = y0_i, y0_q
        self.first = False
        return self.d_i.copy(), self.d_q.copy()


class CirBench:
    def __init__(self, dut):
        self.dut = dut
        self.phase = PH_IDLE
        self.d_beats = []

    async def start(self, frm, cfg=None):
        dut = self.dut
        import cocotb

        global _CLOCK, _COLLECTOR
        if _CLOCK is None:
            _CLOCK = cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        if _COLLECTOR is not None:
            _COLLECTOR.cancel()
        dut.rst_n.value = 0
        dut.srst.value = 0
        dut.cfg.value = cir_config() if cfg is None else cfg
        dut.cfg_frm.value = frm
        dut.sfd_phase.value = PH_IDLE
        dut.acq_mf_vld.value = 0
        dut.acq_mf_i.value = 0
        dut.acq_mf_q.value = 0
        dut.acq_mf_tap.value = 0
        dut.acq_seg_i.value = 0
        dut.acq_seg_q.value = 0
        dut.sfd_commit_vld.value = 0
        dut.sfd_commit.value = 0
        dut.fp_cir_rd.value = 0
        dut.fp_cir_bank.value = 0
        dut.fp_cir_row.value = 0
        dut.fp_busy.value = 0
        dut.hif_cir_rd.value = 0
        dut.hif_cir_bank.value = 0
        dut.hif_cir_tap.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)
        _COLLECTOR = cocotb.start_soon(self.collect_d())
        await FallingEdge(dut.clk)

    async def collect_d(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.cir_d_vld.value):
                tap = int(dut.cir_d_tap.value)
                d_i = unpack(int(dut.cir_d_i.value), D_W, LANES)
                d_q = unpack(int(dut.cir_d_q.value), D_W, LANES)
                self.d_beats.append((tap, d_i, d_q))

    def set_phase(self, phase):
        self.phase = phase
        self.dut.sfd_phase.value = phase

    async def stream(self, symbols, length, start_tap=0, gap_prob=0.0, commits=None, commit_at=20,
                     segs=None, lead_beats=0):
        """Play symbols of correlator outputs, eight taps a beat, with random idle cycles."""
        dut = self.dut
        taps = []
        for k in range(len(symbols)):
            taps += [(k, t) for t in range(length)]
        # a stream that starts inside the first symbol, as after detection at any grid position
        position = start_tap
        beat_index = 0
        for _ in range(lead_beats):
            await FallingEdge(dut.clk)
        commit_sent = set()
        while position < len(taps):
            if gap_prob and random.random() < gap_prob:
                dut.acq_mf_vld.value = 0
                await FallingEdge(dut.clk)
                continue
            lanes = taps[position:position + LANES]
            while len(lanes) < LANES:
                lanes.append((None, None))
            values_i, values_q = [], []
            seg = [[0] * LANES for _ in range(4)]
            for j, (k, t) in enumerate(lanes):
                if k is None:
                    values_i.append(0)
                    values_q.append(0)
                    continue
                values_i.append(symbols[k][0][t])
                values_q.append(symbols[k][1][t])
                if segs is not None:
                    seg[0][j] = segs[k][0][t]
                    seg[1][j] = segs[k][1][t]
                    seg[2][j] = segs[k][2][t]
                    seg[3][j] = segs[k][3][t]
            dut.acq_mf_vld.value = 1
            dut.acq_mf_tap.value = lanes[0][1] if lanes[0][1] is not None else 0
            dut.acq_mf_i.value = pack(values_i, MF_W)
            dut.acq_mf_q.value = pack(values_q, MF_W)
            # segment s of lane j sits at position 2j + s
            dut.acq_seg_i.value = pack([v for pair in zip(seg[0], seg[2]) for v in pair], MF_W)
            dut.acq_seg_q.value = pack([v for pair in zip(seg[1], seg[3]) for v in pair], MF_W)
            k_now = lanes[0][0]
            in_symbol = lanes[0][1]
            dut.sfd_commit_vld.value = 0
            # the commit of a symbol comes early in it, before its tail taps
            if commits is not None and k_now not in commit_sent and commit_at <= in_symbol < commit_at + 64:
                commit_sent.add(k_now)
                dut.sfd_commit_vld.value = 1
                dut.sfd_commit.value = int(commits[k_now])
            position += LANES
            beat_index += 1
            await FallingEdge(dut.clk)
        dut.acq_mf_vld.value = 0
        dut.sfd_commit_vld.value = 0
        await FallingEdge(dut.clk)

    async def read_hif(self, bank, tap):
        dut = self.dut
        dut.hif_cir_rd.value = 1
        dut.hif_cir_bank.value = bank
        dut.hif_cir_tap.value = tap
        await FallingEdge(dut.clk)
        dut.hif_cir_rd.value = 0
        for _ in range(8):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.cir_hif_rvld.value):
                word = int(dut.cir_hif_rdata.value)
                await FallingEdge(dut.clk)
                return signed(word, CW), signed(word >> CW, CW)
        raise AssertionError("no CIR readback data")

    async def read_rows(self, bank, rows):
        """Stream row reads as the first-path unit does, one a cycle."""
        dut = self.dut
        got = []
        import cocotb

        async def sample():
            while len(got) < len(rows):
                await RisingEdge(dut.clk)
                await ReadOnly()
                if int(dut.cir_fp_rvld.value):
                    got.append(int(dut.cir_fp_rdata.value))

        task = cocotb.start_soon(sample())
        dut.fp_busy.value = 1
        dut.fp_cir_bank.value = bank
        for row in rows:
            dut.fp_cir_rd.value = 1
            dut.fp_cir_row.value = row
            await FallingEdge(dut.clk)
        dut.fp_cir_rd.value = 0
        await ClockCycles(dut.clk, 8)
        await FallingEdge(dut.clk)
        dut.fp_busy.value = 0
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)
        assert len(got) == len(rows), f"{len(got)} rows returned for {len(rows)} reads"
        taps_i, taps_q = [], []
        for word in got:
            for lane in range(LANES):
                taps_i.append(signed(word >> (lane * 2 * CW), CW))
                taps_q.append(signed(word >> (lane * 2 * CW + CW), CW))
        task.cancel()
        return taps_i, taps_q
