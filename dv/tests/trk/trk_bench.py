import random

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

LANES = 8
SAMPLE_W = 10
WATCHDOG_CYCLES = 400_000

PH_IDLE, PH_SEARCH, PH_LOCK, PH_ACCUM = 0, 1, 2, 3
SRC_COARSE, SRC_FINE, SRC_FIT = 0, 1, 2
CMD_TRIM_LOAD = 6

# configuration fields: (bit position, width)
FIELDS = {
    "fit_min": (0, 8),
    "fine_d8": (16, 1),
    "fine_pairs_log2": (18, 2),
    "zk_skip": (20, 4),
    "lead": (24, 4),
    "ls_en": (28, 1),
    "slip_en": (29, 1),
    "freq_init": (32, 24),
    "trim_value": (64, 8),
    "trim_min": (72, 8),
    "trim_max": (80, 8),
    "trim_auto": (88, 1),
    "trim_gain": (96, 16),
    "trim_step": (112, 8),
}

DEFAULTS = {
    "fit_min": 40,
    "fine_pairs_log2": 2,
    "zk_skip": 2,
    "lead": 1,
    "ls_en": 1,
    "slip_en": 1,
    "trim_value": 128,
    "trim_max": 255,
    "trim_step": 8,
}

K_DEFAULT = 127
LLOG2_DEFAULT = 2
RATIO = 5041


def pack(fields, values):
    word = 0
    for name, value in values.items():
        lsb, width = fields[name]
        word |= (int(value) & ((1 << width) - 1)) << lsb
    return word


def peak_tap(period):
    """Grid tap of the code boundary: P/8 rounded up to a multiple of 8, at most 64."""
    return min(64, -(-period // 64) * 8)


def frame_word(k=K_DEFAULT, llog2=LLOG2_DEFAULT, ratio=RATIO, npre=64):
    return k | (llog2 << 8) | (npre << 16) | (8 << 24) | (ratio << 64)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_lanes(values, width=SAMPLE_W):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (lane * width)
    return word


def unpack_lanes(word, width=SAMPLE_W):
    return [signed(word >> (lane * width), width) for lane in range(LANES)]


def ppm_model(freq):
    """Bit-true ppm in 2^-8 ppm from the oscillator word: f R 15625 / 2^34, floored."""
    value = (freq * RATIO * 15625) >> 34
    return max(-32768, min(32767, value))


class TrkBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.config = dict(DEFAULTS)
        self.period = K_DEFAULT << LLOG2_DEFAULT
        self.nco_phase = [0.0]
        self.sent = []
        self.osc_changes = []
        self.phase_steps = {}
        self.nco_words = [0]

    async def start(self, **overrides):
        dut = self.dut
        self.config.update(overrides)
        dut.cfg.value = pack(FIELDS, self.config)
        dut.cfg_frm.value = frame_word()
        dut.hif_cmd.value = 0
        dut.fe_vld.value = 0
        dut.fe_i.value = random.getrandbits(80)
        dut.fe_q.value = random.getrandbits(80)
        dut.sfd_phase.value = PH_IDLE
        for name in ("acq_det", "acq_det_strong", "rrc_trim_take", "sfd_zk_vld", "sfd_zk_commit", "sfd_zk_split", "sfd_sfd_det",
                     "atan_start"):
            getattr(dut, name).value = 0
        for name, width in (
            ("acq_det_tap", 10),
            ("acq_det_bin", 5),
            ("acq_det_diff_i", 24),
            ("acq_det_diff_q", 24),
            ("acq_det_qsum_i", 72),
            ("acq_det_qsum_q", 72),
            ("sfd_zk_i", 22),
            ("sfd_zk_q", 22),
            ("sfd_zk_diff_i", 22),
            ("sfd_zk_diff_q", 22),
            ("sfd_zk_noise_i", 22),
            ("sfd_zk_noise_q", 22),
            ("atan_re", 24),
            ("atan_im", 24),
        ):
            getattr(dut, name).value = random.getrandbits(width)
        dut.srst.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 16, unit="ns", impl="gpi").start()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def configure(self, **overrides):
        self.config.update(overrides)
        self.dut.cfg.value = pack(FIELDS, self.config)

    async def tick(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog"
            # oscillator phase in turns at the start of every cycle, for z_k built from a carrier model
            estimator = self.dut.u_trk.u_est
            step = 0.0
            if estimator.phase_add.value:
                step = signed(estimator.phase_step.value.to_unsigned(), 32) / 2**32
                self.phase_steps[self.cycle] = step
            if estimator.freq_load.value or estimator.phase_add.value:
                self.osc_changes.append(self.cycle)
            word = self.nco_freq()
            self.nco_words.append(word)
            self.nco_phase.append(self.nco_phase[-1] + LANES * word / 2**32 + step)

    def status(self, word):
        return (self.dut.trk_stat.value.to_unsigned() >> (32 * word)) & 0xFFFFFFFF

    def nco_freq(self):
        return signed(self.status(1), 32)

    def fit_slope(self):
        return signed(self.status(2), 32)
