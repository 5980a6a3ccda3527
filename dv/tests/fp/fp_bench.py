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
    "NOISE_LOG2": 8,
    "WIN": 32,
    "PRESENT": 240,
    "NF": 128,
    "PF": 13,
    "NF_STS": 96,
    "PF_STS": 13,
    "MP_FRAC": 64,
    "MP_WIN": 31,
    "NLOS_DB": 6,
    "RAKE_N": 8,
    "RAKE_WIN": 32,
    "NF_JOINT": 208,
    "FALLBACK": 3,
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


def fit(h_i, h_q, tap):
    """Hierarchical fraction search of the hardware on the five taps around tap, zero outside the bank."""
    def energy(phi):
        acc_i = acc_q = 0
        for m in range(-2, 3):
            t = tap + m
            if 0 <= t < len(h_i):
                r = int(TABLE[m + 2][phi + 64])
                acc_i += int(h_i[t]) * r
                acc_q += int(h_q[t]) * r
        return (acc_i >> rx.REFERENCE_BITS) ** 2 + (acc_q >> rx.REFERENCE_BITS) ** 2

    phi = 0
    for step in (32, 16, 8, 4, 2, 1, 1):
        low, high = max(-64, phi - step), min(63, phi + step)
        e_low, e_mid, e_high = energy(low), energy(phi), energy(high)
        if e_low >= e_mid and e_low >= e_high:
            phi = low
        elif e_mid < e_high:
            phi = high
    return phi


def db_scale(db):
    return 65535 if db == 0 else round(65536 * 10 ** (-db / 10))


Q_MAX = (1 << 30) - 1


def normalizer(floor):
    """Reciprocal of a floor as the hardware forms it: a 16-bit mantissa, 2^31 over it, and a shift."""
    floor = max(int(floor), 1)
    lead = floor.bit_length() - 1
    mantissa = floor >> (lead - 15) if lead >= 15 else floor << (15 - lead)
    inverse = (1 << 31) // mantissa
    return lambda power: min((int(power) * inverse) >> (lead + 8), Q_MAX)


class JointReference:
    """The STS run in the integer scaling of the hardware: joint first path, the STS bank's own first path
    and the inputs of the STS check. pre is the Reference of the preamble run of the frame, or None."""

    def __init__(self, pre_bank, sts_bank, cfg, pre):
        taps = CIR_TAPS
        # a preamble bank shorter than the STS bank reads as zero past its last tap
        hp_i, hp_q = [list(map(int, v)) + [0] * (taps - len(v)) for v in pre_bank]
        hs_i, hs_q = [list(map(int, v)) + [0] * (taps - len(v)) for v in sts_bank]
        p_pre = [i * i + q * q for i, q in zip(hp_i, hp_q)]
        p_sts = [i * i + q * q for i, q in zip(hs_i, hs_q)]

        def pair(h_i, h_q, t):
            i_next, q_next = (h_i[t + 1], h_q[t + 1]) if t + 1 < taps else (0, 0)
            return (h_i[t] + i_next) ** 2 + (h_q[t] + q_next) ** 2

        # peak and residue floors of the STS bank
        self.sts_peak_tap = max(range(taps), key=lambda t: (p_sts[t], -t))
        peak_sts = p_sts[self.sts_peak_tap]
        sums = [0] * 8
        for n in range(1 << cfg["NOISE_LOG2"]):
            t = (cfg["NOISE_START"] + n) % taps
            sums[t % 8] += p_sts[t]
        floors = [s >> (cfg["NOISE_LOG2"] - 3) for s in sums]
        self.floors = [max(floors[(r - 1) % 8], floors[r], floors[(r + 1) % 8]) for r in range(8)]
        norm_sts = [normalizer(f) for f in self.floors]

        self.kept = pre is not None
        peak_tap = pre.peak_tap if pre else 0
        peak_pre = pre.peak if pre else 0
        norm_pre = normalizer(pre.noise if pre else 1)

        # whole-chip shift from the preamble peak and the strongest STS tap near it
        near_peak = [t for t in range(peak_tap - 2, peak_tap + 3) if 0 <= t < taps]
        self.match_tap = max(near_peak, key=lambda t: (p_sts[t], -t))
        difference = (128 * self.match_tap + fit(hs_i, hs_q, self.match_tap)) - \
            (128 * peak_tap + fit(hp_i, hp_q, peak_tap))
        shift = min(1, (abs(difference) + 64) >> 7) * (1 if difference > 0 else -1)
        self.shift = shift if self.kept else 0
        d = self.shift

        # normalized powers, the STS bank on preamble taps
        def own(t):
            return 0 <= t + d < taps

        q_pre = [norm_pre(p) for p in p_pre]
        qp_pre = [norm_pre(pair(hp_i, hp_q, t)) for t in range(taps)]
        q_sts = [norm_sts[(t + d) % 8](p_sts[t + d]) if own(t) else 0 for t in range(taps)]
        qp_sts = [norm_sts[(t + d) % 8](pair(hs_i, hs_q, t + d)) if own(t) else 0 for t in range(taps)]
        self.q_pre_peak = norm_pre(peak_pre)
        self.q_sts_peak = norm_sts[self.sts_peak_tap % 8](peak_sts)
        self.joint = self.kept and self.q_sts_peak >= (self.q_pre_peak * db_scale(cfg["FALLBACK"])) >> 16

        def search(stat, pairs, peak, threshold):
            for t in range(max(0, peak - cfg["WIN"]), peak + 1):
                if stat[t] > threshold or pairs[t] > 2 * threshold:
                    return t
            return peak

        def strongest(stat, edge):
            return max(range(edge, min(edge + 2, taps - 1) + 1), key=lambda t: (stat[t], -t))

        # joint first path, or the preamble run's own
        if self.joint:
            j = [a + b for a, b in zip(q_pre, q_sts)]
            jp = [a + b for a, b in zip(qp_pre, qp_sts)]
            threshold = max(16 * cfg["NF_JOINT"], (cfg["PF"] * (self.q_pre_peak + self.q_sts_peak)) >> 8)
            self.tap = strongest(j, search(j, jp, peak_tap, threshold))
        else:
            self.tap = pre.tap if pre else 0
        self.frac = fit(hp_i, hp_q, self.tap)
        self.joint_tap = self.tap

        # the STS bank's own first path, on preamble taps
        sts_peak = min(max(self.sts_peak_tap - d, 0), taps - 1)
        threshold = max(16 * cfg["NF_STS"], (cfg["PF_STS"] * self.q_sts_peak) >> 8)
        self.sts_tap = strongest(q_sts, search(q_sts, qp_sts, sts_peak, threshold))
        # fitted on the STS bank itself, which reads as zero only past its own ends
        self.sts_frac = fit(hs_i, hs_q, self.sts_tap + d)
        self.sts_time = 128 * self.sts_tap + self.sts_frac
        if not self.kept:
            # without a preamble result the run reports the STS bank's own first path
            self.tap, self.frac = self.sts_tap, self.sts_frac

        # presence at the reported tap and its neighbours
        near = [t for t in (self.tap - 1, self.tap, self.tap + 1) if 0 <= t < taps]
        self.present_tap = max(near, key=lambda t: (q_sts[t], -t))
        self.present = max(max(q_sts[t], qp_sts[t] >> 1) for t in near) >= 16 * cfg["PRESENT"]
        # no tap of the STS bank can pass presence when its peak cannot
        self.verifiable = self.q_sts_peak >= 16 * cfg["PRESENT"]

        # powers on the scale of each bank's peak
        shift_pre = max(0, peak_pre.bit_length() - 16)
        shift_sts = max(0, peak_sts.bit_length() - 16)
        self.fp_pow = p_pre[self.tap] >> shift_pre
        self.peak_pow = peak_pre >> shift_pre
        self.noise_pow = (pre.noise if pre else 0) >> shift_pre
        u = self.present_tap
        self.sts_pow = (p_sts[u + d] if own(u) else 0) >> shift_sts
        self.sts_peak_pow = peak_sts >> shift_sts
        # strongest preamble power on the path of the STS peak and its two neighbours, the reference of
        # the ratio test
        self.ref_pow = max(p_pre[t] for t in (sts_peak - 1, sts_peak, sts_peak + 1) if 0 <= t < taps) >> shift_pre
        scale = 65535 if cfg["NLOS_DB"] == 0 else round(65536 * 10 ** (-cfg["NLOS_DB"] / 10))
        self.nlos = p_pre[self.tap] * 65536 < peak_pre * scale

    def check(self, pre_time, delta_max=STS_DELTA_MAX, ratio_log2=STS_RATIO_LOG2):
        """Failed tests of the STS check: presence, ratio and time."""
        ratio = self.sts_pow * self.ref_pow * (1 << ratio_log2) < self.fp_pow * self.sts_peak_pow
        return {"presence": not self.present, "ratio": ratio, "time": self.sts_time - pre_time > delta_max}

    def outcome(self, pre_time, delta_max=STS_DELTA_MAX, ratio_log2=STS_RATIO_LOG2):
        """STS check outcome: PASS when the three tests pass, otherwise UNVERIFIED when the STS bank is too weak
        for presence or the run had no preamble result, and FAIL when it is not."""
        if not self.kept:
            return DEFS["NPL_STS_CHK_UNVERIFIED"]
        if not any(self.check(pre_time, delta_max, ratio_log2).values()):
            return DEFS["NPL_STS_CHK_PASS"]
        return DEFS["NPL_STS_CHK_FAIL"] if self.verifiable else DEFS["NPL_STS_CHK_UNVERIFIED"]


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
            if cycles >= 4000:
                joint = dut.u_joint
                raise AssertionError(f"first-path run did not finish, STS run state {int(joint.state.value)} "
                                     f"returned {int(joint.returned.value)} found {int(joint.u_pass.found_joint.value)}"
                                     f"{int(joint.u_pass.found_own.value)} wait {int(joint.u_pass.wait_joint.value)}"
                                     f"{int(joint.u_pass.wait_own.value)} ret {int(joint.ret_n.value)} issue {int(joint.issue_n.value)} last {int(joint.issue_last.value)} drop {int(dut.reads_drop.value)} out {int(dut.reads_out.value)}")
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
        if bank:
            stat = result["stat"]
            result.update({
                "sts_time": signed(int(dut.fp_sts_time.value), 18),
                "sts_pow": int(dut.fp_sts_pow.value),
                "sts_peak": int(dut.fp_sts_peak.value),
                "present": int(dut.fp_present.value),
                "sts_tap": (stat >> 42) & 0x3FF,
                "shift": signed((stat >> 52) & 3, 2),
                "joint": (stat >> 54) & 1,
                "joint_port": int(dut.fp_joint.value),
                "weak": int(dut.fp_sts_weak.value),
                "weak_stat": (stat >> 56) & 1,
                "ref_pow": int(dut.fp_ref_pow.value),
            })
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
