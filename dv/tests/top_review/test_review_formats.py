import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.review import new_records
from common.scenarios import SESSION, Bench
from npl_model.headers import DEFS

WINDOWS = 12


async def watch_symbol_counts(device, searches):
    """A search counts a stored symbol at most once in P taps of its own words, plus the one it
    starts in. The derotation's count of the acquisition unit is held to that bound."""
    derot = device.instance.u_acq.u_derot
    words = 0
    while True:
        await RisingEdge(device.clock)
        await ReadOnly()
        if not int(derot.enable.value):
            words = 0
            continue
        period = int(derot.period.value)
        if int(derot.in_vld.value):
            if words == 0:
                searches.append((period, int(derot.in_tap.value)))
            words += 1
        count = int(derot.count.value)
        assert count <= (8 * words) // period + 1, (
            f"{count} stored symbols counted after {words} words of a search at P = {period}, "
            f"first label {searches[-1][1] if searches else None}")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def noise_windows_alternating_period(dut):
    """Noise-only receive windows of 300 to 1,500 cycles, the frame format alternating between
    K = 31, L = 32 (P = 992) and K = 31, L = 8 (P = 248). Each search after a change to the
    shorter period takes the tracker's labels modulo the new period, so the bound checkers
    hold, and every window ends with one RX record that is not OK."""
    bench = Bench(dut)
    long_format = dataclasses.replace(bench.frame_config(), k=31, l_log2=5, code=None)
    short_format = dataclasses.replace(long_format, l_log2=3)
    await bench.start(long_format)
    pick = random.Random(bench.rng.getrandbits(31))
    searches = []
    cocotb.start_soon(watch_symbol_counts(bench.b, searches))

    for window in range(WINDOWS):
        config = long_format if window % 2 == 0 else short_format
        await bench.b.program_frame(config)
        length = pick.randrange(300, 1501)
        await bench.b.arm_rx(SESSION, 0x40 + window, length)
        record = await bench.b.wait_record(DEFS.RTYPE_RX)
        dut._log.info("window %d, P = %d, %d cycles: %s", window, config.symbol_chips, length, record.status_name)
        assert record.status != DEFS.ST_OK, f"window {window} received a frame from noise: {record}"
        await ClockCycles(bench.b.clock, pick.randrange(8, 64))
    dut._log.info("searches (period, first label): %s", searches)
    assert not [r for r in await new_records(bench.b) if r.type == DEFS.RTYPE_RX], "more than one record a window"
