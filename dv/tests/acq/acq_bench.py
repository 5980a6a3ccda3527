import os
import random

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
S = CIR_TAPS // 8
LANES = 8
TRK_W = 10
MF_W = 18
D_W = 24
QSUM_W = 16
TAP_W = 10
WATCHDOG_CYCLES = 400_000

MF_OFF, MF_PRE, MF_STS, MF_DATA = 0, 1, 2, 3
PH_IDLE, PH_SEARCH, PH_LOCK = 0, 1, 2
DATA_PATTERN = 0b0010_1100_1110_1010

# acquisition register fields: (bit position, width)
FIELDS = {
    "win": (0, 3),
    "qshift": (4, 4),
    "nmin": (8, 5),
    "dthr": (16, 10),
    "cthr": (32, 28),
}
DEFAULTS = {"win": 2, "qshift": 5, "nmin": 8, "dthr": 240, "cthr": 0}


def rng():
    return np.random.default_rng(random.getrandbits(32))


def pack_config(values):
    word = 0
    for name, value in values.items():
        lsb, width = FIELDS[name]
        word |= (int(value) & ((1 << width) - 1)) << lsb
    return word


def pack_frame(k, log2l, n_sts=4):
    return k | (log2l << 8) | (16 << 16) | (8 << 24) | (n_sts << 32)


def pack(values, width):
    word = 0
    mask = (1 << width) - 1
    for index, value in enumerate(values):
        word |= (int(value) & mask) << (index * width)
    return word


def unpack(word, width, count, signed=True):
    mask = (1 << width) - 1
    out = []
    for index in range(count):
        value = (word >> (index * width)) & mask
        if signed and value >> (width - 1):
            value -= 1 << width
        out.append(value)
    return out


def ternary_word(chips):
    return pack([{0: 0, 1: 1, -1: 3}[int(c)] for c in chips], 2)


def data_pattern():
    return np.array([1 - 2 * ((DATA_PATTERN >> j) & 1) for j in range(16)])


class AcqBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    async def start(self, k=127, log2l=2, n_sts=4, code=None, **cfg):
        dut = self.dut
        values = dict(DEFAULTS)
        values.update(cfg)
        self.k = k
        self.log2l = log2l
        self.period = k << log2l
        self.code = code if code is not None else np.ones(k, dtype=int)
        dut.cfg.value = pack_config(values)
        dut.cfg_frm.value = pack_frame(k, log2l, n_sts)
        dut.hif_code_tbl.value = ternary_word(list(self.code) + [0] * (127 - k))
        dut.rst_n.value = 1
        dut.clk.value = 0
        await Timer(4, unit="ns")
        dut.rst_n.value = 0
        dut.srst.value = 0
        self.idle_inputs()
        dut.sfd_phase.value = PH_IDLE
        dut.sfd_mf_mode.value = MF_OFF
        dut.sts_coef_vld.value = 0
        dut.sts_coef.value = 0
        dut.cir_d_vld.value = 0
        dut.cir_d_i.value = 0
        dut.cir_d_q.value = 0
        dut.cir_d_tap.value = 0
        await Timer(20, unit="ns")
        clock = Clock(dut.clk, 16, unit="ns", impl="gpi")
        clock.start(start_high=False)
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    def idle_inputs(self):
        self.dut.trk_vld.value = 0
        self.dut.trk_i.value = 0
        self.dut.trk_q.value = 0
        self.dut.trk_tap.value = 0

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > WATCHDOG_CYCLES:
            raise RuntimeError("watchdog: bench ran past its cycle limit")

    def read_mf(self):
        dut = self.dut
        if not int(dut.acq_mf_vld.value):
            return None
        return (
            int(dut.acq_mf_tap.value),
            np.array(unpack(int(dut.acq_mf_i.value), MF_W, LANES)),
            np.array(unpack(int(dut.acq_mf_q.value), MF_W, LANES)),
            np.array(unpack(int(dut.acq_seg_i.value), MF_W, 2 * LANES)).reshape(LANES, 2),
            np.array(unpack(int(dut.acq_seg_q.value), MF_W, 2 * LANES)).reshape(LANES, 2),
        )


def correlate(x, coef, spacing, starts):
    """sum over n of coef[n] x[s + n*spacing] for every start s; x is complex."""
    out = np.zeros(len(starts), dtype=complex)
    starts = np.asarray(starts)
    for n, c in enumerate(coef):
        if c:
            idx = starts + n * spacing
            ok = (idx >= 0) & (idx < len(x))
            out[ok] += c * x[idx[ok]]
    return out
