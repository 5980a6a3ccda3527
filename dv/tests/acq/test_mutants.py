import random

import cocotb

import test_acq_search as search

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
