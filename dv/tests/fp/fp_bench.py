import os

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from npl_model import pulse, rx
from npl_model.headers import load

DEFS = load(("npl_defs.vh", "npl_regs.vh", "npl_fp_regs.vh"))
# reset values of the STS-unit registers DELTA_MAX and R
STS_DELTA_MAX = 256
STS_RATIO_LOG2 = 2
CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
ROWS = CIR_TAPS // 8
CW = DEFS["NPL_CIR_W"]
TAP_W = DEFS["NPL_TAP_W"]
RAKE_N = DEFS["NPL_RAKE_N"]
RAKE_W = DEFS["NPL_RAKE_W"]
TABLE = rx.reference_table()
TICKS_PER_CHIP = 128

DEFAULTS = {
    "NOISE_START": 256,
    "NOISE_LOG2": 7,
    "WIN": 32,
    "PRESENT": 64,
    "NF": 128,
    "PF": 13,
    "NF_STS": 128,
    "PF_STS": 32,
    "MP_FRAC": 64,
    "MP_WIN": 31,
    "NLOS_DB": 6,
    "RAKE_N": 8,
    "RAKE_WIN": 32,
}


def config(**changes):
    values = dict(DEFAULTS)
    values.update(changes)
    word = 0
    for name, value in values.items():
        word |= value << DEFS[f"NPL_FP_{name}_LSB"]
    return word, values


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Reference:
    """The first-path rule in the integer scaling of the registers."""

    def __init__(self, h_i, h_q, cfg, bank=0, keep_tap=None):
        self.h_i = [int(v) for v in h_i]
        self.h_q = [int(v) for v in h_q]
        self.cfg = cfg
        self.p = [i * i + q * q for i, q in zip(self.h_i, self.h_q)]
        p = self.p
        self.peak_tap = max(range(CIR_TAPS), key=lambda t: (p[t], -t))
        self.peak = p[self.peak_tap]
        length = 1 << cfg["NOISE_LOG2"]
        self.noise = sum(p[(cfg["NOISE_START"] + n) % CIR_TAPS] for n in range(length)) >> cfg["NOISE_LOG2"]
        nf, pf = (cfg["NF_STS"], cfg["PF_STS"]) if bank else (cfg["NF"], cfg["PF"])
        self.thr = max((nf * self.noise) >> 4, (pf * self.peak) >> 8)
        if bank and keep_tap is not None and self.present(keep_tap):
            # an STS run after the preamble run of its frame measures its bank at the preamble first path
            self.edge = keep_tap
            near = [t for t in (keep_tap - 1, keep_tap, keep_tap + 1) if 0 <= t < CIR_TAPS]
            self.tap = max(near, key=lambda t: (p[t], -t))
        else:
            self.edge = self.leading_edge(max(self.peak_tap - cfg["WIN"], 0))
            self.tap = rx.anchor(p, self.edge)
        self.frac = self.hierarchical()
        mp_thr = (cfg["MP_FRAC"] * self.peak) >> 8
        self.mpath = any(p[t] > mp_thr for t in range(self.tap + 2, min(self.tap + cfg["MP_WIN"], CIR_TAPS - 1) + 1))
        scale = 65535 if cfg["NLOS_DB"] == 0 else round(65536 * 10 ** (-cfg["NLOS_DB"] / 10))
        self.nlos = p[self.tap] * 65536 < self.peak * scale
        shift = max(0, self.peak.bit_length() - 16)
        self.peak_pow = self.peak >> shift
        self.fp_pow = p[self.tap] >> shift
        self.noise_pow = self.noise >> shift
        self.rake()

    def present(self, tap):
        level = (self.cfg["PRESENT"] * self.noise) >> 4
        i_next, q_next = (self.h_i[tap + 1], self.h_q[tap + 1]) if tap + 1 < CIR_TAPS else (0, 0)
        pair = (self.h_i[tap] + i_next) ** 2 + (self.h_q[tap] + q_next) ** 2
        return self.p[tap] > level or pair > 2 * level

    def leading_edge(self, low):
        for t in range(low, self.peak_tap + 1):
            i_next, q_next = (self.h_i[t + 1], self.h_q[t + 1]) if t + 1 < CIR_TAPS else (0, 0)
            pair = (self.h_i[t] + i_next) ** 2 + (self.h_q[t] + q_next) ** 2
            if self.p[t] > self.thr or pair > 2 * self.thr:
                return t
        return self.peak_tap

    def energy(self, phi):
        acc_i = acc_q = 0
        for m in range(-2, 3):
            t = self.tap + m
            if 0 <= t < CIR_TAPS:
                r = int(TABLE[m + 2][phi + 64])
                acc_i += self.h_i[t] * r
                acc_q += self.h_q[t] * r
        return (acc_i >> rx.REFERENCE_BITS) ** 2 + (acc_q >> rx.REFERENCE_BITS) ** 2

    def hierarchical(self):
        phi = 0
        for step in (32, 16, 8, 4, 2, 1, 1):
            low, high = max(-64, phi - step), min(63, phi + step)
            e_low, e_mid, e_high = self.energy(low), self.energy(phi), self.energy(high)
            if e_low >= e_mid and e_low >= e_high:
                phi = low
            elif e_mid < e_high:
                phi = high
        return phi

    def exhaustive(self):
        return max(range(-64, 64), key=lambda phi: (self.energy(phi), -phi))

    def rake(self):
        cfg = self.cfg
        window = [t for t in range(self.tap, min(self.tap + cfg["RAKE_WIN"], CIR_TAPS)) if self.p[t] > 0]
        picks = sorted(window, key=lambda t: (-self.p[t], t))[:min(cfg["RAKE_N"], RAKE_N)]
        self.fingers = picks
        self.weights = []
        if picks:
            lead = max(abs(self.h_i[picks[0]]), abs(self.h_q[picks[0]]))
            shift = max(0, lead.bit_length() - 7)
            for t in picks:
                w_i = max(-127, min(127, self.h_i[t] >> shift))
                w_q = max(-127, min(127, -(self.h_q[t] >> shift)))
                self.weights.append((w_i, w_q))


class FpBench:
    def __init__(self, dut):
        self.dut = dut
        self.bank = [(np.zeros(CIR_TAPS, dtype=int), np.zeros(CIR_TAPS, dtype=int)) for _ in range(2)]

    async def start(self, cfg_word):
        dut = self.dut
        # reset is driven before the first clock edge, so no checker samples a random start state
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        dut.srst.value = 0
        dut.rrc_abort.value = 0
        if hasattr(dut, "delta_max"):
            dut.delta_max.value = STS_DELTA_MAX
            dut.ratio_log2.value = STS_RATIO_LOG2
        dut.cfg.value = cfg_word
        dut.sfd_fp_start.value = 0
        dut.sfd_fp_bank.value = 0
        dut.cir_fp_rvld.value = 0
        dut.cir_fp_rdata.value = 0
        dut.cir_exp_pre.value = 0
        dut.cir_exp_sts.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.responder())
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)

    def row_word(self, bank, row):
        word = 0
        h_i, h_q = self.bank[bank]
        for lane in range(8):
            t = row * 8 + lane
            word |= ((int(h_q[t]) & 0xFFFF) << 16 | (int(h_i[t]) & 0xFFFF)) << (32 * lane)
        return word

    async def responder(self):
        """Read port of the CIR unit: data three cycles after the request."""
        dut = self.dut
        pipe = [None, None, None]
        while True:
            await FallingEdge(dut.clk)
            request = None
            if int(dut.fp_cir_rd.value):
                request = (int(dut.fp_cir_bank.value), int(dut.fp_cir_row.value))
            out = pipe.pop(0)
            pipe.append(request)
            if out is None:
                dut.cir_fp_rvld.value = 0
            else:
                dut.cir_fp_rvld.value = 1
                dut.cir_fp_rdata.value = self.row_word(*out)

    async def abort(self):
        """One-cycle abort, which also drops the preamble first path kept for the STS run."""
        self.dut.rrc_abort.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.rrc_abort.value = 0

    async def run(self, bank=0):
        dut = self.dut
        dut.sfd_fp_bank.value = bank
        dut.sfd_fp_start.value = 1
        await FallingEdge(dut.clk)
        dut.sfd_fp_start.value = 0
        cycles = 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles += 1
            if int(dut.fp_done.value):
                break
            assert cycles < 2000, "first-path run did not finish"
        result = {
            "tap": int(dut.fp_tap.value),
            "frac": signed(int(dut.fp_frac.value), 7),
            "peak_tap": int(dut.fp_peak_tap.value),
            "fp_pow": int(dut.fp_fp_pow.value),
            "peak_pow": int(dut.fp_peak_pow.value),
            "noise": int(dut.fp_noise.value),
            "mpath": int(dut.fp_mpath.value),
            "nlos": int(dut.fp_nlos.value),
            "bank": int(dut.fp_bank.value),
            "cycles": cycles,
            "stat": int(dut.fp_stat.value),
        }
        await FallingEdge(dut.clk)
        result["rake_vld"] = int(dut.fp_rake_vld.value)
        result["rake_n"] = int(dut.fp_rake_n.value)
        taps = int(dut.fp_rake_tap.value)
        w_i = int(dut.fp_rake_wi.value)
        w_q = int(dut.fp_rake_wq.value)
        result["fingers"] = [(taps >> (TAP_W * k)) & ((1 << TAP_W) - 1) for k in range(result["rake_n"])]
        result["weights"] = [(signed(w_i >> (RAKE_W * k), RAKE_W), signed(w_q >> (RAKE_W * k), RAKE_W))
                             for k in range(result["rake_n"])]
        return result


def channel_cir(rng, delay, paths, peak_amp, pnr_db, length=CIR_TAPS):
    """Bank of taps from paths (extra delay in chips, relative gain) through the reference pulse, with noise."""
    t = np.arange(length)
    h = np.zeros(length, dtype=complex)
    for extra, gain in paths:
        h += gain * np.exp(2j * np.pi * rng.uniform()) * pulse.shape(t - (delay + extra))
    h *= peak_amp / np.max(np.abs(h))
    sigma = peak_amp / np.sqrt(2 * 10 ** (pnr_db / 10))
    h += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return np.round(h.real).astype(int), np.round(h.imag).astype(int)
