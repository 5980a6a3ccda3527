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
