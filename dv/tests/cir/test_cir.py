import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from cir_bench import (CIR_TAPS, DEFS, LANES, MF_W, PH_ACCUM, PH_IDLE, PH_SEARCH, PH_STS, BfpBank, CirBench,
                       SearchModel, cir_config, frame_config, pack)

ROWS = CIR_TAPS // 8
MF_LATENCY = 4
BANK_PRE = 0
BANK_STS = 1


def random_symbols(count, length, scale):
    return [([random.randint(-scale, scale) for _ in range(length)],
             [random.randint(-scale, scale) for _ in range(length)]) for _ in range(count)]


def cir_profile(count, length, peak, noise, tap=64):
    """Symbols of a first path and two echoes at a fixed carrier phase, with noise."""
    taps = np.arange(length)
    shape = np.zeros(length, dtype=complex)
    for delay, gain in ((tap, 1.0), (tap + 3, 0.5), (tap + 11, 0.3)):
        shape += gain * np.exp(1j * 0.7) * np.sinc(taps - delay)
    symbols = []
    for _ in range(count):
        value = peak * shape + noise * (np.random.randn(length) + 1j * np.random.randn(length))
        symbols.append(([int(v) for v in np.round(value.real)], [int(v) for v in np.round(value.imag)]))
    return symbols


async def check_bank(bench, bank, model, length):
    taps_i, taps_q = await bench.read_rows(bank, list(range(ROWS)))
    expected_i = list(model.m_i) + [0] * (CIR_TAPS - length)
    expected_q = list(model.m_q) + [0] * (CIR_TAPS - length)
    bad = [t for t in range(CIR_TAPS) if taps_i[t] != expected_i[t] or taps_q[t] != expected_q[t]]
    assert not bad, (f"{len(bad)} taps differ, first {bad[0]}: got {taps_i[bad[0]]},{taps_q[bad[0]]} "
                     f"expected {expected_i[bad[0]]},{expected_q[bad[0]]}")
    exp = int(bench.dut.cir_exp_pre.value if bank == BANK_PRE else bench.dut.cir_exp_sts.value)
    assert exp == model.exp, f"exponent {exp}, expected {model.exp}"
    for tap in random.sample(range(length), 8):
        value = await bench.read_hif(bank, tap)
        assert value == (int(model.m_i[tap]), int(model.m_q[tap])), f"host read of tap {tap}: {value}"


async def accumulate(dut, k, llog2, count, scale, gap_prob, commit_prob=0.7, symbols=None, start_tap=0):
    length = k << llog2
    bench = CirBench(dut)
    await bench.start(frame_config(k, llog2))
    if symbols is None:
        symbols = random_symbols(count, length, scale)
    commits = [random.random() < commit_prob for _ in symbols]
    bench.set_phase(PH_ACCUM)
    await FallingEdge(dut.clk)
    await bench.stream(symbols, length, gap_prob=gap_prob, commits=commits, start_tap=start_tap)
    if start_tap:
        commits[0] = False
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    assert int(dut.cir_busy.value) & 1, "preamble bank not busy while accumulating"
    bench.set_phase(PH_IDLE)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    model = BfpBank(length)
    for symbol, commit in zip(symbols, commits):
        if commit:
            model.add(symbol[0], symbol[1])
    stat = int(dut.cir_stat.value)
    assert stat & 0xFF == sum(commits), f"committed count {stat & 0xFF}, expected {sum(commits)}"
    await check_bank(bench, BANK_PRE, model, length)
    return bench, model


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def accumulate_with_commits(dut):
    """Committed symbols only, 508-tap symbols starting on lanes 0 and 4 in turn, idle cycles between beats."""
    await accumulate(dut, 127, 2, 12, 3000, gap_prob=0.1)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def accumulate_lane_zero_grid(dut):
    """496-tap symbols (K 31, L 16), every symbol on lane 0."""
    await accumulate(dut, 31, 4, 10, 3000, gap_prob=0.05)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def block_floating_point_strong(dut):
    """64 strong symbols push the exponent up without a saturated tap."""
    np.random.seed(5)
    symbols = cir_profile(64, 508, peak=14000, noise=60)
    bench, model = await accumulate(dut, 127, 2, 64, 0, gap_prob=0.02, commit_prob=1.1, symbols=symbols)
    assert model.exp >= 4, f"exponent only {model.exp}"
    stat = int(dut.cir_stat.value)
    assert (stat >> DEFS["NPL_CIR_ST_ACC_SAT_LSB"]) & 0xFFFF == 0, "accumulation saturated"
    assert model.saturated == 0


async def search(dut, k, llog2, count):
    length = k << llog2
    two_seg = length > 508
    bench = CirBench(dut)
    leak, seg_shift, prod_shift = 3, 2, 10
    await bench.start(frame_config(k, llog2), cir_config(leak, seg_shift, prod_shift))
    segs = []
    for _ in range(count):
        seg = [[random.randint(-60000, 60000) for _ in range(length)] for _ in range(4)]
        if not two_seg:
            seg[2] = [0] * length
            seg[3] = [0] * length
        segs.append(seg)
    symbols = [(s[0], s[1]) for s in segs]
    bench.set_phase(PH_SEARCH)
    await FallingEdge(dut.clk)
    await bench.stream(symbols, length, gap_prob=0.1, segs=segs)
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    model = SearchModel(length, two_seg, leak, seg_shift, prod_shift)
    expected = {}
    for index, seg in enumerate(segs):
        d_i, d_q = model.symbol(seg[0], seg[1], seg[2], seg[3])
        for tap in range(length):
            expected[(index, tap)] = (int(d_i[tap]), int(d_q[tap]))
    got = {}
    symbol = 0
    previous = None
    for tap0, d_i, d_q in bench.d_beats:
        for lane in range(8):
            tap = (tap0 + lane) % length
            if previous is not None and tap == 0:
                symbol += 1
            previous = tap
            if (symbol, tap) not in got and tap0 + lane < length + 8:
                got[(symbol, tap)] = (d_i[lane], d_q[lane])
    assert len(bench.d_beats) * 8 >= count * length - 8, f"only {len(bench.d_beats)} beats of D"
    bad = [key for key in expected if got.get(key) != expected[key]]
    assert not bad, f"{len(bad)} D values differ, first {bad[0]}: got {got.get(bad[0])} expected {expected[bad[0]]}"
    assert int(dut.cir_busy.value) == 3, "search holds both banks"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def search_statistic_one_segment(dut):
    """Leaky differential sum D against NumPy, whole-symbol segments."""
    await search(dut, 127, 2, 6)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def search_statistic_two_segments(dut):
    """Leaky differential sum D against NumPy, two half-code segments a symbol (P 1016). Builds with fewer
    taps have no symbol over 508 taps and run the 496-tap grid instead."""
    k, llog2 = (127, 3) if CIR_TAPS >= 1016 else (31, 4)
    await search(dut, k, llog2, 5)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def sts_bank_accumulates(dut):
    """Two STS symbols of CIR_TAPS lags, starting on lane 4, into the STS bank."""
    bench = CirBench(dut)
    await bench.start(frame_config(127, 2, nsts=2))
    symbols = random_symbols(3, CIR_TAPS, 5000)
    bench.set_phase(PH_STS)
    await FallingEdge(dut.clk)
    # the matched filter gives its first STS word four cycles after the phase changes
    await bench.stream(symbols, CIR_TAPS, gap_prob=0.05, lead_beats=MF_LATENCY - 1)
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    assert int(dut.cir_busy.value) & 2 == 0, "STS bank still busy after its symbols"
    model = BfpBank(CIR_TAPS)
    for symbol in symbols[:2]:
        model.add(symbol[0], symbol[1])
    await check_bank(bench, BANK_STS, model, CIR_TAPS)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sts_after_preamble_in_flight(dut):
    """At P = 124 the four preamble words still in the matched filter when the phase changes to STS hold a
    tap 0, which starts no STS pass. The STS words then begin inside the windows that start in the SFD, and
    the bank holds the two STS symbols after them."""
    bench = CirBench(dut)
    await bench.start(frame_config(31, 2, nsts=2))
    symbols = random_symbols(3, CIR_TAPS, 5000)
    bench.set_phase(PH_STS)
    for tap in (100, 108, 116, 0):
        dut.acq_mf_vld.value = 1
        dut.acq_mf_tap.value = tap
        dut.acq_mf_i.value = pack([random.randint(-5000, 5000) for _ in range(LANES)], MF_W)
        dut.acq_mf_q.value = pack([random.randint(-5000, 5000) for _ in range(LANES)], MF_W)
        await FallingEdge(dut.clk)
    await bench.stream(symbols, CIR_TAPS, start_tap=136)
    await ClockCycles(dut.clk, 10)
    await FallingEdge(dut.clk)
    model = BfpBank(CIR_TAPS)
    for symbol in symbols[1:]:
        model.add(symbol[0], symbol[1])
    await check_bank(bench, BANK_STS, model, CIR_TAPS)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def soft_reset_mid_accumulation(dut):
    """A soft reset in mid-symbol frees the bank, and a read in the first cycle after it is answered."""
    bench = CirBench(dut)
    await bench.start(frame_config(127, 2))
    symbols = random_symbols(3, 508, 2000)
    bench.set_phase(PH_ACCUM)
    await FallingEdge(dut.clk)
    task = cocotb.start_soon(bench.stream(symbols, 508, commits=[True] * 3))
    await ClockCycles(dut.clk, 100)
    await FallingEdge(dut.clk)
    dut.srst.value = 1
    bench.set_phase(PH_IDLE)
    task.cancel()
    dut.acq_mf_vld.value = 0
    await ClockCycles(dut.clk, 16)
    await FallingEdge(dut.clk)
    dut.srst.value = 0
    await bench.read_hif(BANK_PRE, 5)
    await ReadOnly()
    assert int(dut.cir_busy.value) == 0, "bank busy after the soft reset"
    assert not int(dut.cir_d_vld.value)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def stream_starts_at_any_block(dut):
    """Streams that begin inside a symbol at several block offsets, on lanes 0 and 4, with idle cycles."""
    for start_tap in (4, 12, 100, 252, 500):
        await accumulate(dut, 127, 2, 5, 3000, gap_prob=0.15, start_tap=start_tap)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def longest_symbols(dut):
    """The longest symbols of the build: 992 taps (K 31, L 32) where they fit, else 508."""
    k, llog2 = (31, 5) if CIR_TAPS >= 992 else (127, 2)
    await accumulate(dut, k, llog2, 6, 3000, gap_prob=0.1)
    await search(dut, k, llog2, 4)
