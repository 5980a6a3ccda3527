import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from clean import CleanBench, FrameSpec, zeroize_in_sts
from common.scenarios import ADC_WIDTH, CIR_TAPS, SESSION
from npl_model.headers import DEFS
from rxfront import Stimulus

# clip events in consecutive cycles

CLIP_CYCLES = 600
CLIP_WINDOW = CLIP_CYCLES + 200

# the receive front takes a few cycles from the arm command to its first sample
WINDOW_LEAD = 16


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def clip_every_cycle(dut):
    """CLIP_WIN 0 and CLIP_THR 0, with one full-scale sample on lane 0 in every cycle of a receive."""
    bench = CleanBench(dut)
    spec = FrameSpec(seed=6000, k=127, l_log2=2, n_pre=64, n_sts=1, length=0, offset_ppm=0.0, fraction=0.0)
    await bench.start(bench.spec_config(spec))
    await bench.device.write_unit(DEFS.UNIT_FE, 2, 0)

    # lane 0 of I alternates between both ends of the converter, every other rail is zero
    low, high = -(1 << (ADC_WIDTH - 1)), (1 << (ADC_WIDTH - 1)) - 1
    i = np.zeros((CLIP_CYCLES, 8), dtype=np.int64)
    i[:, 0] = np.where(np.arange(CLIP_CYCLES) % 2, low, high)
    q = np.zeros_like(i)
    stimulus = Stimulus(None, i.reshape(-1), q.reshape(-1), 0.0, 0.0, 0.0)

    # the window opens before the samples start and closes after they end
    await bench.load(stimulus)
    await bench.device.arm_rx(SESSION, 0x10, CLIP_WINDOW)
    await ClockCycles(dut.clk_b, WINDOW_LEAD)
    await bench.play()
    await ClockCycles(dut.clk_b, CLIP_CYCLES // 2)
    during = await bench.device.read_status(DEFS.UNIT_FE, 0)
    assert await bench.wait_irq(CLIP_WINDOW + 1000), "no RX_DONE"
    after = await bench.device.read_status(DEFS.UNIT_FE, 0)
    irq = await bench.device.apb.read(DEFS.REG_IRQ_STATUS)
    records = [r for r in await bench.records_after() if r.type == DEFS.RTYPE_RX]
    dut._log.info("fe status %#010x while clipping, %#010x after; IRQ_STATUS %#x; records %s", during, after, irq,
                  ", ".join(str(r) for r in records))
    faults = []
    if during & 0xFFFF != 1:
        faults.append(f"{during & 0xFFFF} clipped samples in the last window while clipping, expected 1")
    if after >> 16 != CLIP_CYCLES:
        faults.append(f"{after >> 16} windows over CLIP_THR, expected {CLIP_CYCLES}")
    if not irq >> DEFS.IRQ_CLIP & 1:
        faults.append("no CLIP interrupt event")
    if len(records) != 1:
        faults.append(f"{len(records)} RX records")
    assert not faults, "; ".join(faults)


# ZEROIZE at an STS symbol edge

# An STS symbol edge lies about 101 cycles into the STS phase at S = 127 and 38 at S = 64. The
# phase is read back to back, so it is seen up to three cycles late, and the delays sweep the
# cycles around the edge one at a time.
EDGE_CYCLES = 101 if CIR_TAPS >= 1016 else 38
ZEROIZE_DELAYS = [int(word) for word in os.environ.get("NPL_RXCLEAN_ZEROIZE_DELAYS", "").split(",") if word] \
    or list(range(EDGE_CYCLES - 6, EDGE_CYCLES + 5))


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def zeroize_at_sts_edge(dut):
    """A clean frame with a 40-symbol preamble and NSTS 4, ZEROIZE at an STS symbol edge."""
    await zeroize_sweep(dut)


async def zeroize_sweep(dut):
    bench = CleanBench(dut)
    spec = FrameSpec(seed=7000, k=127, l_log2=2, n_pre=40, n_sts=4, length=5, offset_ppm=0.0, fraction=0.5)
    faults = []
    for delay in ZEROIZE_DELAYS:
        faults += [f"delay {delay}: {fault}" for fault in await zeroize_in_sts(dut, bench, spec, delay)]
    assert not faults, "; ".join(faults)
