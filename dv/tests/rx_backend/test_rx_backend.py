import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

HERE = os.path.dirname(os.path.abspath(__file__))
for folder in ("cir", "sfd", "fp"):
    sys.path.insert(0, os.path.join(HERE, "..", folder))

from cir_bench import BfpBank, cir_config  # noqa: E402
from fp_bench import JointReference, Reference, config as fp_config  # noqa: E402
from sfd_bench import (DEFAULT_SFD, DEFS, MF_DATA, MF_PRE, MF_STS, PH, TERN, frame_config, pack, recip,  # noqa: E402
                       sfd_config, signed)
from npl_model import pulse  # noqa: E402

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
LANES = 8
MF_W = DEFS["NPL_MF_W"]
SYM_LEN = 508
ST_OK = DEFS["NPL_ST_OK"]


def profile(length, delay, amp):
    taps = np.arange(length)
    h = amp * np.exp(0.6j) * pulse.shape(taps - delay)
    h += 0.4 * amp * np.exp(2.1j) * pulse.shape(taps - delay - 6.3)
    return h


class Backend:
    def __init__(self, dut, nsts, ppm):
        self.dut = dut
        self.nsts = nsts
        self.ppm = ppm
        self.events = []
        self.cycle = 0
        self.sfd_word, self.sfd_fields = sfd_config(rx_lat=9000, ant_delay=120)
        self.fp_word, self.fp_fields = fp_config()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        for name in ("srst", "rrc_rx_arm", "rrc_rx_stop", "rrc_abort", "acq_mf_vld", "acq_mf_i", "acq_mf_q",
                     "acq_mf_tap", "acq_seg_i", "acq_seg_q", "acq_det", "trk_lock", "trk_slip", "trk_slip_dir",
                     "trk_ppm_vld", "trk_ppm", "pay_rx_phr_vld", "pay_rx_phr_ok", "pay_rx_done", "hif_cir_rd",
                     "hif_cir_bank", "hif_cir_tap"):
            getattr(dut, name).value = 0
        dut.cfg_cir.value = cir_config()
        dut.cfg_sfd.value = self.sfd_word
        dut.cfg_fp.value = self.fp_word
        dut.cfg_frm.value = frame_config(127, 2, len(DEFAULT_SFD), self.nsts)
        dut.hif_sfd_tbl.value = pack([TERN[v] for v in DEFAULT_SFD], 2)
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.fp_done.value):
                self.events.append(("fp_done", self.cycle, int(dut.fp_bank.value), int(dut.fp_tap.value),
                                    signed(int(dut.fp_frac.value), 7), int(dut.fp_peak_tap.value)))
            if int(dut.sfd_fp_start.value):
                self.events.append(("fp_start", self.cycle, int(dut.sfd_fp_bank.value)))
            if int(dut.sfd_ts_vld.value):
                self.events.append(("ts", self.cycle, int(dut.sfd_ts.value)))
            if int(dut.sfd_rx_end.value):
                self.events.append(("end", self.cycle, int(dut.sfd_rx_status.value)))

    async def pulse(self, name):
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def play(self, symbols, length, mode, stop_on_mode=True):
        """Stream whole symbols of complex taps, with a record of every symbol start."""
        dut = self.dut
        record = []
        flat = [(k, t) for k in range(len(symbols)) for t in range(length)]
        position = 0
        beat = 0
        grid0 = None
        while position < len(flat):
            if grid0 is None:
                grid0 = int(dut.sfd_systime.value)
            lanes = flat[position:position + LANES]
            while len(lanes) < LANES:
                lanes.append((None, 0))
            for j, (k, t) in enumerate(lanes):
                if k is not None and t == 0:
                    record.append({"time": int(dut.sfd_systime.value), "lane": j, "beat": beat, "grid0": grid0})
            values = [symbols[k][t] if k is not None else 0 for k, t in lanes]
            dut.acq_mf_vld.value = 1
            dut.acq_mf_tap.value = lanes[0][1]
            dut.acq_mf_i.value = pack([int(round(v.real)) for v in values], MF_W)
            dut.acq_mf_q.value = pack([int(round(v.imag)) for v in values], MF_W)
            position += LANES
            beat += 1
            await FallingEdge(dut.clk)
            if stop_on_mode and int(dut.sfd_mf_mode.value) != mode:
                break
        dut.acq_mf_vld.value = 0
        return record

    async def read_bank(self, bank, taps):
        dut = self.dut
        values = []
        for tap in taps:
            dut.hif_cir_rd.value = 1
            dut.hif_cir_bank.value = bank
            dut.hif_cir_tap.value = tap
            await FallingEdge(dut.clk)
            dut.hif_cir_rd.value = 0
            await ClockCycles(dut.clk, 2)
            await ReadOnly()
            assert int(dut.cir_hif_rvld.value), "no readback data"
            word = int(dut.cir_hif_rdata.value)
            values.append((signed(word, 16), signed(word >> 16, 16)))
            await FallingEdge(dut.clk)
        return values


def quantize(values):
    return [complex(int(round(v.real)), int(round(v.imag))) for v in values]


def bank_model(symbols, commits, length):
    model = BfpBank(length)
    for symbol, commit in zip(symbols, commits):
        if commit:
            model.add([int(v.real) for v in symbol], [int(v.imag) for v in symbol])
    return model


def full_bank(model, length):
    h_i = list(model.m_i) + [0] * (CIR_TAPS - length)
    h_q = list(model.m_q) + [0] * (CIR_TAPS - length)
    return h_i, h_q


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def frame_through_backend(dut):
    """Accumulation, SFD, first path on both banks and the timestamp, with the three units joined."""
    rng = np.random.default_rng(8)
    random.seed(8)
    nsts = 1
    bench = Backend(dut, nsts, ppm=-20 * 256)
    await bench.start()
    await bench.pulse("rrc_rx_arm")
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    await bench.pulse("acq_det")
    dut.trk_lock.value = 1
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["ACCUM"]

    # preamble and SFD symbols of one channel
    skip = bench.sfd_fields["ACC_SKIP"]
    classes = [1] * (skip + 20) + list(DEFAULT_SFD)
    h = profile(SYM_LEN, 64.3, 1500)
    symbols = []
    for cls in classes:
        noise = 40 * (rng.standard_normal(SYM_LEN) + 1j * rng.standard_normal(SYM_LEN))
        symbols.append(quantize(cls * h + noise))
    record = await bench.play(symbols, SYM_LEN, MF_PRE)
    assert len(record) == len(classes), f"stream stopped after {len(record)} symbols"

    dut.trk_ppm.value = bench.ppm & 0xFFFF
    await bench.pulse("trk_ppm_vld")
    for _ in range(400):
        await FallingEdge(dut.clk)
        if any(e[0] == "ts" for e in bench.events):
            break
    done = [e for e in bench.events if e[0] == "fp_done"]
    assert done and done[0][2] == 0, "no first path on the preamble bank"

    commits = [0] * skip + [int(c == 1) for c in classes[skip:-1]] + [0]
    pre = bank_model(symbols, commits, SYM_LEN)
    ref = Reference(*full_bank(pre, SYM_LEN), bench.fp_fields)
    assert (done[0][3], done[0][4], done[0][5]) == (ref.tap, ref.frac, ref.peak_tap), \
        f"preamble first path {done[0][3:]} expected {(ref.tap, ref.frac, ref.peak_tap)}"
    start = [e for e in bench.events if e[0] == "fp_start"][0]
    run = done[0][1] - start[1]
    dut._log.info("preamble first path at tap %d%+d/128, run of %d cycles", ref.tap, ref.frac, run)

    # timestamp from the committed symbols
    fields = bench.sfd_fields
    committed = [r for r, c in zip(record, commits) if c]
    boundary = record[-1]
    first_cycle = committed[0]["time"] >> 10
    inv = recip(len(committed))
    sum_cyc = sum((r["time"] >> 10) - first_cycle for r in committed)
    rel = (boundary["time"] >> 10) - first_cycle
    expected = boundary["grid0"] + 1024 * boundary["beat"] + 128 * (boundary["lane"] + 4) - fields["RX_LAT"]
    expected += 128 * ref.tap + ref.frac
    delta = rel + (SYM_LEN >> 4) - ((sum_cyc * inv) >> 16)
    expected += (-bench.ppm * delta * 17180) >> 32
    expected = expected - fields["ANT_DELAY"]
    assert not [e for e in bench.events if e[0] == "ts"], "timestamp before the STS run"

    # sts symbols on the same channel, after the correlator delay of one symbol
    await ClockCycles(dut.clk, CIR_TAPS // 8 - 40)
    await FallingEdge(dut.clk)
    h_sts = profile(CIR_TAPS, 64.3, 1200)
    sts = [quantize(h_sts + 40 * (rng.standard_normal(CIR_TAPS) + 1j * rng.standard_normal(CIR_TAPS)))
           for _ in range(nsts)]
    await bench.play(sts, CIR_TAPS, MF_STS, stop_on_mode=False)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["DATA"]
    for _ in range(1200):
        await FallingEdge(dut.clk)
        if len([e for e in bench.events if e[0] == "fp_done"]) == 2:
            break
    done = [e for e in bench.events if e[0] == "fp_done"]
    assert len(done) == 2 and done[1][2] == 1, "no first path on the STS bank"
    sts_model = bank_model(sts, [1] * nsts, CIR_TAPS)
    ref_sts = JointReference(full_bank(pre, SYM_LEN), full_bank(sts_model, CIR_TAPS), bench.fp_fields, ref)
    assert (done[1][3], done[1][4]) == (ref_sts.tap, ref_sts.frac), \
        f"STS first path {done[1][3:]} expected {(ref_sts.tap, ref_sts.frac)}"

    # the timestamp takes the joint first path once the STS run ends without falling back
    for _ in range(64):
        await FallingEdge(dut.clk)
        if any(e[0] == "ts" for e in bench.events):
            break
    if ref_sts.joint:
        expected += 128 * (ref_sts.tap - ref.tap) + ref_sts.frac - ref.frac
    expected &= (1 << 40) - 1
    stamps = [e for e in bench.events if e[0] == "ts"]
    assert stamps and stamps[0][2] == expected, f"timestamp {stamps} expected {expected} (joint {ref_sts.joint})"

    # data, end of the receive, then both banks read back
    await bench.play([[0j] * 128] * 3, 128, MF_DATA, stop_on_mode=False)
    await bench.pulse("pay_rx_done")
    await FallingEdge(dut.clk)
    ends = [e for e in bench.events if e[0] == "end"]
    assert len(ends) == 1 and ends[0][2] == ST_OK
    taps = sorted(random.sample(range(SYM_LEN), 12)) + [60, 64, 65, SYM_LEN - 1]
    got = await bench.read_bank(0, taps)
    assert got == [(int(pre.m_i[t]), int(pre.m_q[t])) for t in taps], "preamble bank readback"
    assert int(dut.cir_exp_pre.value) == pre.exp
    taps = sorted(random.sample(range(CIR_TAPS), 12)) + [CIR_TAPS - 1]
    got = await bench.read_bank(1, taps)
    assert got == [(int(sts_model.m_i[t]), int(sts_model.m_q[t])) for t in taps], "STS bank readback"
