import random

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

import acq_ref
import test_acq_search as search
from acq_bench import D_W, LANES, MF_W, QSUM_W, unpack

# The detection follows the readback of the search statistics, so this range of readback delays
# moves it across most of a symbol. Past about 50 cycles the evaluation reads a history slot
# that is being written, which the checker refuses.
READBACK_DELAYS = list(range(3, 41))


@cocotb.test()
@cocotb.parametrize(delay=READBACK_DELAYS)
async def search_with_late_readback(dut, delay):
    """A four-tap window split over two correlator rows: for every readback delay the quarter
    sums come from one complete pass of the window."""
    random.seed(13)
    search.D_LATENCY = delay
    await search.search_case(dut, 127, 2, dict(search.SHORT_CFG, win=4), 20, 120, 100e3, True)


@cocotb.test()
async def decision_inside_window_pass(dut):
    """The decision comes in the cycle of the row that holds the first two taps of a four-tap
    window, whose last two taps follow in the next row. That pass is skipped, and the quarter
    sums come from the next complete pass."""
    random.seed(13)
    search.D_LATENCY = 3
    win = 4
    result = await search.search_case(dut, 127, 2, dict(search.SHORT_CFG, win=win), 20, 120, 100e3, True,
                                      boundary=108)

    # the stimulus must still place the decision inside a pass
    rows = dict(result["mf_rows"])
    period = result["period"]
    decision = result["decision_it"]

    def offsets(row_it):
        if row_it not in rows:
            return set()
        return {(rows[row_it] + j - result["window_tap"]) % period for j in range(search.LANES)}

    assert 0 in offsets(decision) and win - 1 in offsets(decision + 1), (
        f"decision at tap {rows.get(decision)} for a window at {result['window_tap']}: "
        "the stimulus no longer splits a pass"
    )



async def watch_derotation(dut, seen):
    """Inputs and outputs of the derotation, and the CIR stand-in's differences, as they pass."""
    derot = dut.u_derot
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.cir_d_vld.value):
            seen["d"].append((int(dut.cir_d_tap.value), unpack(int(dut.cir_d_i.value), D_W, LANES),
                              unpack(int(dut.cir_d_q.value), D_W, LANES)))
        if int(derot.in_vld.value) and int(derot.enable.value):
            quart_i = np.array(unpack(int(derot.quart_i.value), QSUM_W, 4 * LANES)).reshape(LANES, 4).tolist()
            quart_q = np.array(unpack(int(derot.quart_q.value), QSUM_W, 4 * LANES)).reshape(LANES, 4).tolist()
            seen["quart"].append((int(derot.in_tap.value), quart_i, quart_q))
        if int(derot.out_vld.value):
            seen["out"].append((int(derot.out_tap.value), unpack(int(derot.out_i.value), MF_W, LANES),
                                unpack(int(derot.out_q.value), MF_W, LANES)))


@cocotb.test()
@cocotb.parametrize(offset_hz=[170e3, -170e3, 300e3])
async def derotated_values_each_tap(dut, offset_hz):
    """Every derotated value of a strong preamble against the reference, lane by lane, at one
    eighth of a turn each way and at two eighths, so that the coefficients of both turn sizes
    show in the low bits of the stored values."""
    random.seed(17)
    search.D_LATENCY = 3
    seen = {"d": [], "quart": [], "out": []}
    watcher = cocotb.start_soon(watch_derotation(dut, seen))
    cfg = dict(search.SHORT_CFG, nmin=16, dthr=1023)
    await search.search_case(dut, 127, 2, cfg, 14, 120, offset_hz, None, sigma=120)
    watcher.cancel()
    stats = {}
    want = acq_ref.derotate(seen["d"], seen["quart"], 127 << 2, cfg["win"], stats)
    got = seen["out"]
    assert len(got) >= len(want) - 4 and len(got) > 1000, f"{len(got)} derotated cycles, {len(want)} inputs"
    for n, ((tap, out_i, out_q), (tap0, seg_i, seg_q)) in enumerate(zip(got, want)):
        assert tap == tap0, f"cycle {n}: tap {tap}, reference {tap0}"
        assert out_i == [value[0] for value in seg_i] and out_q == [value[0] for value in seg_q], (
            f"cycle {n} at tap {tap}: got {out_i} {out_q}, reference {seg_i} {seg_q}")
    assert stats.get("turned", 0) >= 1000, f"{stats.get('turned', 0)} values turned"
    dut._log.info("%d derotated cycles match the reference, %d values turned", len(got), stats.get("turned", 0))
