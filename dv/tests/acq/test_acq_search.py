from collections import deque

import cocotb
import numpy as np

import acq_ref
from acq_bench import (
    CIR_TAPS,
    D_W,
    LANES,
    PH_LOCK,
    MF_PRE,
    MF_W,
    PH_SEARCH,
    TRK_W,
    AcqBench,
    correlate,
    pack,
    rng,
    unpack,
)

READ_LAG = 4
QSUM_W = 16
D_LATENCY = 3
D_LEAK = 2
D_SHIFT = 10


class CirStandIn:
    """Leaky differential sum per tap from the segment stream, streamed back later."""

    def __init__(self, period, long_code):
        self.period = period
        self.long_code = long_code
        self.d = np.zeros(period, dtype=complex)
        self.prev = np.zeros(period, dtype=complex)

    def update(self, tap0, seg_i, seg_q):
        out_i, out_q = [], []
        for j in range(LANES):
            t = (tap0 + j) % self.period
            y0 = complex(seg_i[j][0], seg_q[j][0])
            y1 = complex(seg_i[j][1], seg_q[j][1])
            if self.long_code:
                prod = y0 * np.conj(self.prev[t]) + y1 * np.conj(y0)
                self.prev[t] = y1
            else:
                prod = y0 * np.conj(self.prev[t])
                self.prev[t] = y0
            d = self.d[t]
            di = int(d.real) - (int(d.real) >> D_LEAK) + (int(prod.real) >> D_SHIFT)
            dq = int(d.imag) - (int(d.imag) >> D_LEAK) + (int(prod.imag) >> D_SHIFT)
            di, dq = acq_ref.saturate(di), acq_ref.saturate(dq)
            self.d[t] = complex(di, dq)
            out_i.append(di)
            out_q.append(dq)
        return out_i, out_q


def preamble_samples(gen, code, spacing, symbols, lead, amplitude, sigma, offset_hz):
    period = len(code) * spacing
    chips = np.zeros(period)
    chips[::spacing] = code
    total = lead + symbols * period
    x = np.zeros(total, dtype=complex)
    x[lead:] = np.tile(chips, symbols) * amplitude
    x *= np.exp(2j * np.pi * offset_hz * np.arange(total) / 499.2e6)
    x += sigma * (gen.standard_normal(total) + 1j * gen.standard_normal(total))
    limit = (1 << (TRK_W - 1)) - 1
    return np.clip(np.round(x.real), -limit - 1, limit) + 1j * np.clip(np.round(x.imag), -limit - 1, limit)


def tracker_labels(first, period, cycles):
    """Labels of the tracker's realigner, which steps by 8 and takes P off once past P."""
    taps = [first]
    for _ in range(cycles - 1):
        step = taps[-1] + 8
        taps.append(step - period if step >= period else step)
    return taps


async def run_search(dut, code, log2l, x, tap0, cfg, expect_det, boundary=None, min_turned=0, every=True,
                     stale_tap=None):
    bench = AcqBench(dut)
    k = len(code)
    await bench.start(k=k, log2l=log2l, code=code, **cfg)
    spacing = 1 << log2l
    period = k << log2l
    long_code = period >= 512
    cir = CirStandIn(period, long_code)
    dut.sfd_phase.value = PH_SEARCH
    cycles = len(x) // 8
    taps = [(tap0 + 8 * v) % period for v in range(cycles)]
    if stale_tap is not None:
        taps = tracker_labels(stale_tap, period, cycles)
    mf_taps = []
    in_index = []
    seg_cycles = []
    quart_cycles = []
    d_cycles = []
    mf_rows = []
    queue = deque()
    evals = []
    decision_it = None
    cands = []
    det = None
    v = 0
    it = 0
    drain = 0
    while (v < cycles or drain < 200) and det is None:
        if v < cycles:
            lane = x[8 * v : 8 * v + 8]
            dut.trk_i.value = pack(lane.real, TRK_W)
            dut.trk_q.value = pack(lane.imag, TRK_W)
            dut.trk_tap.value = taps[v]
            dut.sfd_mf_mode.value = MF_PRE
            dut.trk_vld.value = 1
            in_index.append(v)
            v += 1
        else:
            dut.trk_vld.value = 0
            in_index.append(-1)
            drain += 1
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
            mf_taps.append(tap_m)
            seg_cycles.append((tap_m, seg_i.tolist(), seg_q.tolist()))
            quart_cycles.append((tap_m, np.array(unpack(int(dut.u_mf.quart_i.value), QSUM_W, 4 * LANES)).reshape(LANES, 4).tolist(),
                                 np.array(unpack(int(dut.u_mf.quart_q.value), QSUM_W, 4 * LANES)).reshape(LANES, 4).tolist()))
            mf_rows.append((it, tap_m))
            d_i, d_q = cir.update(tap_m, seg_i, seg_q)
            queue.append((it + D_LATENCY, tap_m, d_i, d_q))
        if int(dut.u_win.cand_vld.value):
            cands.append((int(dut.u_win.cand_tap.value),))
        if int(dut.u_eval.eval_done.value):
            if decision_it is None and int(dut.u_eval.found.value):
                decision_it = it
            evals.append(
                (
                    int(dut.u_eval.found_tap.value),
                    int(dut.u_eval.found_bin.value),
                    int(dut.u_eval.best_energy.value),
                    int(dut.u_eval.found.value),
                )
            )
        if int(dut.acq_det.value):
            det = (
                it,
                int(dut.acq_det_tap.value),
                int(dut.acq_det_bin.value),
                unpack(int(dut.acq_det_diff_i.value), D_W, 1)[0],
                unpack(int(dut.acq_det_diff_q.value), D_W, 1)[0],
                unpack(int(dut.acq_det_qsum_i.value), MF_W, 4),
                unpack(int(dut.acq_det_qsum_q.value), MF_W, 4),
            )
            dut.sfd_phase.value = PH_LOCK
    dut.trk_vld.value = 0

    # lane 0 of the tracker word is at its label modulo P, and the matched filter labels L taps later
    want_taps = [(t % period + spacing) % period for t in taps[: len(mf_taps)]]
    for n, (got_tap, want_tap) in enumerate(zip(mf_taps, want_taps)):
        assert got_tap == want_tap, f"matched-filter word {n} (tracker label {taps[n]}): tap {got_tap}, want {want_tap}"

    stats = {}
    ref = acq_ref.search(d_cycles, seg_cycles, period, long_code, win=cfg["win"], cthr=cfg.get("cthr", 0),
                         shift=cfg["qshift"], nmin=cfg["nmin"], dthr=cfg["dthr"], code_len=k,
                         quart_cycles=quart_cycles, stats=stats)
    if not every:
        # The DFT outlasts a symbol of P = 124, so a candidate that closes while it runs is
        # dropped. Each evaluation must still match the reference's one of its symbol, in order.
        want = [(e.tap, e.bin, e.energy, int(e.found)) for e in ref]
        index = 0
        for n, g in enumerate(evals):
            while index < len(want) and want[index] != g:
                index += 1
            assert index < len(want), f"evaluation {n} {g} has no match in the reference after the previous one"
            index += 1
        assert len(evals) >= 4, f"only {len(evals)} evaluations"
        dut._log.info("%d evaluations match the reference, %d stored values turned", len(evals), stats.get("turned", 0))
        assert stats.get("turned", 0) >= min_turned, f"{stats.get('turned', 0)} stored values turned"
        return None
    got = evals[: len(ref)]
    want = [(e.tap, e.bin, e.energy, int(e.found)) for e in ref]
    # the stage-two energy is reported without its low four bits
    got = [(t, b, e, f) for t, b, e, f in got]
    want = [(t, b, e, f) for t, b, e, f in want]
    assert len(evals) >= len(ref), f"{len(evals)} evaluations, reference has {len(ref)}"
    for n, (g, w) in enumerate(zip(got, want)):
        assert g == w, f"evaluation {n}: got {g}, reference {w}"
    dut._log.info("%d evaluations match the reference, %d stored values turned", len(ref), stats.get("turned", 0))
    assert stats.get("turned", 0) >= min_turned, f"{stats.get('turned', 0)} stored values turned, {min_turned} wanted"
    if expect_det is None:
        return None

    if not expect_det:
        assert det is None, "detection on noise"
        assert ref and not any(e.found for e in ref)
        return
    assert det is not None, "no detection"
    first = next(e for e in ref if e.found)
    assert det[1:5] == (first.tap, first.bin, first.d_i, first.d_q), f"detection {det[1:5]} vs reference {first}"
    if boundary is not None:
        assert (boundary - det[1]) % period < cfg["win"], f"code boundary {boundary} outside window at {det[1]}"

    # Quarter sums of the first complete pass of the window that starts after the decision. A pass
    # whose first row came in the cycle of the decision or before is skipped.
    win = cfg["win"]
    span = (k - 1) * spacing
    q_len = (k + 1) // 4
    bounds = [0, q_len - 1, 2 * q_len - 1, 3 * q_len - 1, k]
    passes = {}
    first_row = {}
    for row_it, tap_m in mf_rows:
        if row_it > det[0] - 3:
            break
        src = in_index[row_it - 1 - READ_LAG]
        for j in range(LANES):
            rel = (tap_m + j - first.tap) % period
            if rel < win:
                start = 8 * src + j - span - rel
                passes.setdefault(start, set()).add(rel)
                first_row.setdefault(start, row_it)
    complete = [s for s, seen in passes.items() if len(seen) == win and s >= 0]
    assert decision_it is not None, "acq_det without a decision"
    after = [s for s in complete if first_row[s] > decision_it]
    assert after, "no complete pass of the window between the decision and acq_det"
    start = min(after)
    assert start == max(complete), "acq_det skipped the first complete pass after the decision"
    for quarter in range(4):
        mask = np.zeros(k)
        mask[bounds[quarter] : bounds[quarter + 1]] = code[bounds[quarter] : bounds[quarter + 1]]
        ref_q = correlate(x, mask, spacing, [start + w for w in range(win)]).sum()
        assert det[5][quarter] == ref_q.real and det[6][quarter] == ref_q.imag, (
            f"quarter {quarter}: {det[5][quarter]},{det[6][quarter]} vs {ref_q}"
        )
    return {"decision_it": decision_it, "window_tap": first.tap, "period": period, "mf_rows": mf_rows}


SHORT_CFG = {"win": 2, "qshift": 11, "nmin": 4, "dthr": 240, "cthr": 0}
# QSHIFT is given for the length-127 code; the half codes and the length-31 code take less
LONG_CFG = {"win": 3, "qshift": 11, "nmin": 2, "dthr": 240, "cthr": 0}


async def search_case(dut, k, log2l, cfg, symbols, amplitude, offset_hz, expect_det, boundary=None, sigma=150,
                      tail=0, start_tap=None, min_turned=0, every=True, stale_tap=None):
    gen = rng()
    code = gen.choice([-1, 1], size=k)
    period = k << log2l
    lead = int(gen.integers(0, 3 * period))
    tap0 = 4 * int(gen.integers(0, period // 4)) if start_tap is None else start_tap
    if boundary is not None:
        lead = (boundary - tap0) % period + period
    x = preamble_samples(gen, code, 1 << log2l, symbols, lead, amplitude, sigma, offset_hz)
    if tail:
        x = np.concatenate([x, sigma * (gen.standard_normal(tail * period) + 1j * gen.standard_normal(tail * period))])
        x = np.round(x)
    return await run_search(dut, code, log2l, x, tap0, cfg, expect_det, (tap0 + lead) % period, min_turned, every,
                            stale_tap)


@cocotb.test()
async def search_k127_l4(dut):
    """P = 508 with a noise lead-in and a carrier offset: candidates, bins, energies and the
    detection match the integer reference, and the quarter sums match NumPy."""
    await search_case(dut, 127, 2, SHORT_CFG, 20, 100, 180e3, True)


@cocotb.test()
async def search_k31_l16_window4(dut):
    """P = 496 with a four-tap window and the opposite offset."""
    await search_case(dut, 31, 4, dict(SHORT_CFG, win=4, qshift=12), 24, 160, -150e3, True)


@cocotb.test(skip=CIR_TAPS < 1016)
async def search_k127_l8(dut):
    """P = 1016: two half-code segments a symbol, three stored symbols."""
    await search_case(dut, 127, 3, LONG_CFG, 12, 100, 90e3, True)


@cocotb.test()
async def search_noise_only(dut):
    """Noise alone: every evaluation matches the reference and none detects."""
    await search_case(dut, 127, 2, SHORT_CFG, 14, 0, 0.0, False)


@cocotb.test()
async def strong_detection_before_nmin(dut):
    """A preamble far over the threshold, with the noise under one quantizer step, is declared before NMIN
    stored symbols by the strong test."""
    await search_case(dut, 127, 2, dict(SHORT_CFG, nmin=12, qshift=13), 10, 400, 120e3, True)


@cocotb.test()
async def boundary_on_last_tap(dut):
    """The code boundary on tap P - 1, so that the two-tap window wraps to tap 0 of the same
    stored symbol."""
    await search_case(dut, 127, 2, SHORT_CFG, 20, 100, 60e3, True, boundary=(127 << 2) - 1)


@cocotb.test()
async def lone_symbol_not_declared(dut):
    """One symbol of the code far over the noise, then noise alone: the lone stored value passes
    neither test, and every evaluation matches the reference."""
    await search_case(dut, 127, 2, dict(SHORT_CFG, qshift=10, nmin=4), 1, 400, 0.0, False, sigma=8, tail=12)


@cocotb.test()
async def search_starts_on_tap_zero(dut):
    """The search starts on tap 0 of the grid, so its first symbol is complete and counts. The
    matched filter labels its output L taps after the tracker's tap."""
    await search_case(dut, 127, 2, SHORT_CFG, 20, 100, -90e3, True, start_tap=(127 << 2) - 4)


@cocotb.test()
async def derotated_values_k127_l4(dut):
    """P = 508 with 0.31 turn a symbol, where the turn rounds to 2 eighths: a weak preamble gives
    evaluations past the fourth stored symbol, and every one matches the reference with the
    derotated stored values."""
    await search_case(dut, 127, 2, dict(SHORT_CFG, nmin=16, dthr=1023), 14, 30, 300e3, None, sigma=120,
                      min_turned=200)


@cocotb.test()
async def derotated_values_negative_turn(dut):
    """The opposite turn of one eighth, which swaps the differences of the quarter pairs."""
    await search_case(dut, 127, 2, dict(SHORT_CFG, nmin=16, dthr=1023), 14, 30, -170e3, None, sigma=120,
                      min_turned=200)


@cocotb.test()
async def derotated_values_k31_l4(dut):
    """P = 124, where a tap is read again 15 or 16 cycles after its quarter sums, so the turn
    must be written within that time."""
    await search_case(dut, 31, 2, dict(SHORT_CFG, qshift=9, nmin=16, dthr=1023), 30, 60, 700e3, None, sigma=120,
                      min_turned=100, every=False)


@cocotb.test()
async def labels_past_a_shorter_period(dut):
    """The first search at P = 248 after a receive at P = 992: the tracker's first labels (736,
    496, 256) lie past the new period. Every matched-filter label is taken modulo P, no stored
    symbol is counted from them, and the evaluations with derotated values match the reference
    in order (the DFT outlasts a symbol of P = 248, so a candidate can be dropped)."""
    await search_case(dut, 31, 3, dict(SHORT_CFG, qshift=9, nmin=16, dthr=1023), 30, 60, 350e3, None, sigma=120,
                      min_turned=100, every=False, stale_tap=736)

