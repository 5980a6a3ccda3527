import os
from collections import deque

import cocotb
import numpy as np

import acq_ref
from acq_bench import CIR_TAPS, D_W, LANES, TRK_W, AcqBench, pack, unpack
from npl_model import channel, frame, timing
from test_acq_search import D_LATENCY, READ_LAG, CirStandIn

ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))
QSUM_W = 16
PH_LOCK = 2
PH_SEARCH = 1
MF_PRE = 1
LEAD_CYCLES = 40
RESET_CFG = {"win": 2, "qshift": 10, "nmin": 8, "dthr": 360, "cthr": 0}

# Latest strong acq_det after the first preamble chip at the acquisition input that a 16-symbol
# preamble leaves with the tracker's strong lock phase (design manual, acquisition budget).
STRONG_DEADLINE = {124: 137, 248: 327, 496: 639, 992: 1383}


def short_frame(gen, log2l, adc_width, symbols=16, snr_db=12.0, ppm=None, tail=2):
    """Tracker words of a clean length-31 preamble (12 LSB against 2 LSB rms a rail at +12 dB on the
    6-bit converter, 6 against 1 on the 5-bit one), the first chip LEAD_CYCLES after the search
    starts, at one of 0, +-20 and +-40 ppm."""
    period = 31 << log2l
    symbol = np.zeros(period, dtype=int)
    symbol[:: 1 << log2l] = frame.default_code(31)
    lead = 8 * LEAD_CYCLES
    chips = np.concatenate([np.zeros(lead, dtype=int), np.tile(symbol, symbols), np.zeros(tail * period, dtype=int)])
    if ppm is None:
        ppm = float(gen.choice([-40.0, -20.0, 0.0, 20.0, 40.0]))
    config = channel.ChannelConfig(amplitude=12.0 if adc_width == 6 else 6.0, snr_db=snr_db, tx_ppm=ppm,
                                   carrier_phase=float(gen.uniform(0, 2 * np.pi)), adc_width=adc_width,
                                   seed=int(gen.integers(1 << 30)))
    fraction = float(gen.uniform())
    i, q, _, _ = channel.transmit(chips, config, lead_in_chips=0, tail_chips=0, start_s=fraction * timing.CHIP_S)
    scale = TRK_W - adc_width
    x = (np.asarray(i, dtype=np.int64) << scale) + 1j * (np.asarray(q, dtype=np.int64) << scale)
    return x[: 8 * (len(x) // 8)]


async def run_short(dut, log2l, x, tap0, cfg):
    """Drive the search with tracker words x until acq_det. Returns the evaluations in order, the
    detection and the streams that the integer reference needs."""
    bench = AcqBench(dut)
    code = frame.default_code(31)
    period = 31 << log2l
    await bench.start(k=31, log2l=log2l, code=code, **cfg)
    cir = CirStandIn(period, period >= 512)
    dut.sfd_phase.value = PH_SEARCH
    cycles = len(x) // 8
    queue = deque()
    seg_cycles, quart_cycles, d_cycles, evals, starts, in_index = [], [], [], [], [], []
    det = None
    v = 0
    it = 0
    while v < cycles and det is None:
        lane = x[8 * v: 8 * v + 8]
        dut.trk_i.value = pack(lane.real, TRK_W)
        dut.trk_q.value = pack(lane.imag, TRK_W)
        dut.trk_tap.value = (tap0 + 8 * v) % period
        dut.sfd_mf_mode.value = MF_PRE
        dut.trk_vld.value = 1
        in_index.append(v)
        v += 1
        if queue and queue[0][0] <= it:
            _, tap_d, d_i, d_q = queue.popleft()
            dut.cir_d_vld.value = 1
            dut.cir_d_tap.value = tap_d
            dut.cir_d_i.value = pack(d_i, D_W)
            dut.cir_d_q.value = pack(d_q, D_W)
            d_cycles.append((tap_d, d_i, d_q))
        else:
            dut.cir_d_vld.value = 0
        await bench.step()
        it += 1
        out = bench.read_mf()
        if out is not None:
            tap_m, _, _, seg_i, seg_q = out
            seg_cycles.append((tap_m, seg_i.tolist(), seg_q.tolist()))
            # first sample of the window of each lane
            starts.append([8 * in_index[it - 1 - READ_LAG] + j - 30 * (1 << log2l) for j in range(LANES)])
            quart_cycles.append((tap_m,
                                 np.array(unpack(int(dut.u_mf.quart_i.value), QSUM_W, 4 * LANES)).reshape(LANES, 4).tolist(),
                                 np.array(unpack(int(dut.u_mf.quart_q.value), QSUM_W, 4 * LANES)).reshape(LANES, 4).tolist()))
            d_i, d_q = cir.update(tap_m, seg_i, seg_q)
            queue.append((it + D_LATENCY, tap_m, d_i, d_q))
        if int(dut.u_eval.eval_done.value):
            evals.append((int(dut.u_eval.found_tap.value), int(dut.u_eval.found_bin.value),
                          int(dut.u_eval.best_energy.value), int(dut.u_eval.found.value)))
        if int(dut.acq_det.value):
            det = (it, int(dut.acq_det_strong.value), int(dut.acq_det_tap.value), int(dut.acq_det_bin.value),
                   unpack(int(dut.acq_det_diff_i.value), D_W, 1)[0], unpack(int(dut.acq_det_diff_q.value), D_W, 1)[0])
            dut.sfd_phase.value = PH_LOCK
    dut.trk_vld.value = 0
    dut.cir_d_vld.value = 0
    await bench.step()
    return evals, det, seg_cycles, quart_cycles, d_cycles, starts


def reference(log2l, cfg, seg_cycles, quart_cycles, d_cycles):
    """The reference's evaluations up to its first detection, and the stored symbols of the search."""
    period = 31 << log2l
    long_code = period >= 512
    ref = acq_ref.search(d_cycles, seg_cycles, period, long_code, win=cfg["win"], cthr=cfg["cthr"],
                         shift=cfg["qshift"], nmin=cfg["nmin"], dthr=cfg["dthr"], code_len=31,
                         quart_cycles=quart_cycles)
    if not long_code:
        seg_cycles = acq_ref.derotate(d_cycles, quart_cycles, period, cfg["win"])
    hist = acq_ref.history(seg_cycles, period, long_code, acq_ref.segment_shift(cfg["qshift"], 31, long_code))
    return ref, hist


def first_filled(seg_cycles, starts, period, tap):
    """Stored symbol whose value at the window's first tap is the first whose window starts on the
    first preamble chip or later."""
    count = 0
    for (tap0, _, _), first in zip(seg_cycles, starts):
        edge = acq_ref.edge_lane(tap0, period)
        for j in range(LANES):
            symbol = count + (1 if edge is not None and j >= edge else 0)
            if (tap0 + j) % period == tap and symbol > 0 and first[j] >= 8 * LEAD_CYCLES:
                return symbol
        if edge is not None:
            count += 1
    return None


def match_in_order(dut, evals, ref):
    """Every evaluation of the design up to its decision is one of the reference's, in order;
    candidates dropped while the evaluator is busy are skipped."""
    want = [(e.tap, e.bin, e.energy, int(e.found)) for e in ref]
    index = 0
    for n, got in enumerate(evals):
        while index < len(want) and want[index] != got:
            index += 1
        assert index < len(want), f"evaluation {n} {got} has no match in the reference after the previous one: {want}"
        if want[index][3]:
            # evaluations that end between the decision and acq_det are not declared
            break
        index += 1


async def short_preamble_case(dut, log2l, frames, seed):
    """Clean 16-symbol length-31 preambles at +12 dB per pulse with the reset settings, each from a
    random grid phase: the evaluations match the integer reference, the detection is the
    reference's first and strong, it comes at the second stored symbol that the preamble fills
    (the third when stage one moved its window there), and acq_det meets the strong deadline."""
    period = 31 << log2l
    gen = np.random.default_rng(seed)
    lines = []
    late = []
    for _ in range(frames):
        x = short_frame(gen, log2l, ADC_WIDTH)
        tap0 = 4 * int(gen.integers(0, period // 4))
        evals, det, seg_cycles, quart_cycles, d_cycles, starts = await run_short(dut, log2l, x, tap0, RESET_CFG)
        ref, hist = reference(log2l, RESET_CFG, seg_cycles, quart_cycles, d_cycles)
        match_in_order(dut, evals, ref)
        assert ref and ref[-1].found, "the reference declares nothing"
        first = ref[-1]
        assert det is not None, f"no acq_det; evaluations {evals}, reference {[(e.tap, e.found) for e in ref]}"
        assert det[2:] == (first.tap, first.bin, first.d_i, first.d_q), f"detection {det} vs reference {first}"
        assert first.strong and det[1] == 1, f"the detection is not strong: {det}"
        filled = first_filled(seg_cycles, starts, period, first.tap)
        assert filled is not None, "the preamble fills no stored symbol at the boundary"
        # the second filled symbol, or the third when stage one moved its window between the first two
        assert filled + 1 <= first.edge <= filled + 2, (
            f"declared at stored symbol {first.edge}, the preamble fills {filled} first")
        since = det[0] - (LEAD_CYCLES + 1)
        lines.append(f"tap0 {tap0}: first filled {filled}, declared {first.edge}, acq_det {since} cycles "
                     f"after the first chip")
        if since > STRONG_DEADLINE[period]:
            late.append(lines[-1])
    for line in lines:
        dut._log.info("P = %d: %s", period, line)
    assert not late, f"acq_det past the strong deadline of {STRONG_DEADLINE[period]} cycles: {late}"


@cocotb.test()
async def short_preamble_strong_p124(dut):
    """P = 124: declared strong at the second stored symbol that the preamble fills."""
    await short_preamble_case(dut, 2, 6, 124)


@cocotb.test()
async def short_preamble_strong_p248(dut):
    """P = 248: declared strong at the second stored symbol that the preamble fills."""
    await short_preamble_case(dut, 3, 4, 248)


@cocotb.test()
async def short_preamble_strong_p496(dut):
    """P = 496: declared strong at the second stored symbol that the preamble fills."""
    await short_preamble_case(dut, 4, 3, 496)


@cocotb.test(skip=CIR_TAPS < 1016)
async def short_preamble_strong_p992(dut):
    """P = 992, two half-code segments a symbol: declared strong at the second stored symbol that
    the preamble fills."""
    await short_preamble_case(dut, 5, 2, 992)


@cocotb.test()
async def lone_symbol_k31_not_declared(dut):
    """One length-31 symbol at +20 dB per pulse at P = 124 and 248, then noise alone: the early
    strong test sees a window that only one of its two symbols holds and declares nothing, and every
    evaluation matches the reference."""
    gen = np.random.default_rng(31)
    for log2l in (2, 3):
        for _ in range(3):
            x = short_frame(gen, log2l, ADC_WIDTH, symbols=1, snr_db=20.0, tail=12)
            tap0 = 4 * int(gen.integers(0, (31 << log2l) // 4))
            evals, det, seg_cycles, quart_cycles, d_cycles, _ = await run_short(dut, log2l, x, tap0, RESET_CFG)
            ref, _ = reference(log2l, RESET_CFG, seg_cycles, quart_cycles, d_cycles)
            match_in_order(dut, evals, ref)
            assert len(evals) >= 3, f"only {len(evals)} evaluations"
            assert det is None and not any(e.found for e in ref), f"declared on a lone symbol: {det}"
