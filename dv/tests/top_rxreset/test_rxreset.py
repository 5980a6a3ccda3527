import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from common.device import unit_config
from common.scenarios import EPOCH, FIELDS, ROOT_KEY, SESSION
from npl_model import timing
from npl_model.headers import DEFS
from rxfront import LEAD_CHIPS, Playback, frame_faults

SEED = int(os.environ.get("NPL_TOP_RXRESET_SEED", "83"))
TIMEOUT_MS = 40
SYMBOL_CYCLES = 508 // 8
POLL_LIMIT = 4000

# acquisition word 0 at its reset values (WIN 2, QSHIFT 10, NMIN 8, DTHR 360), and with DTHR one
# higher, which the host leaves in place before each reset
ACQ_RESET_WORD = (2 << FIELDS.ACQ_WIN_LSB | 10 << FIELDS.ACQ_QSHIFT_LSB | 8 << FIELDS.ACQ_NMIN_LSB
                  | 360 << FIELDS.ACQ_DTHR_LSB)
ACQ_MARK_WORD = ACQ_RESET_WORD + (1 << FIELDS.ACQ_DTHR_LSB)
ACQ_WORD = unit_config(DEFS.UNIT_ACQ, 0)


async def restore(bench):
    device = bench.device
    await device.program_frame(bench.frame_config())
    await device.load_root_key(ROOT_KEY)
    await device.derive(SESSION, EPOCH)
    await device.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_RX_DONE)


async def reset_and_access(bench, where):
    """rst_n at once, released at a random point of a cycle, then the acquisition word read in the
    first cycle after the release is synchronized, and written and read back."""
    dut = bench.dut
    device = bench.device
    device.reset_n.value = 0
    device.apb.idle()
    await ClockCycles(device.clock, 3)
    await Timer(int(bench.gen.integers(100, 15000)), unit="ps")
    device.reset_n.value = 1
    await RisingEdge(device.clock)
    await RisingEdge(device.clock)

    data, error = await device.apb.transfer(ACQ_WORD, aligned=False)
    assert error is False and data == ACQ_RESET_WORD, (
        f"reset {where}: acquisition word 0 read {data} (pslverr {error}) in the first cycle, reset value "
        f"{ACQ_RESET_WORD:#x}")
    assert await device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
    await device.apb.write(ACQ_WORD, ACQ_MARK_WORD)
    assert await device.apb.read(ACQ_WORD) == ACQ_MARK_WORD, f"reset {where}: acquisition word not written"
    await device.apb.write(ACQ_WORD, ACQ_RESET_WORD)
    level = await device.apb.read(DEFS.REG_FIFO_LEVEL)
    assert level == 512 << DEFS.FIFO_FREE_LSB, f"reset {where}: FIFO_LEVEL {level:#x}"
    phase = await bench.phase()
    assert phase == DEFS.PH_IDLE, f"reset {where}: receive phase {phase} after the reset"
    assert not int(dut.irq_b.value), f"reset {where}: irq high after the reset"


async def wait_phase_left_search(bench, limit=POLL_LIMIT):
    """Poll the receive phase until it enters SEARCH and leaves it again. Returns the cycle count of
    the time base at the first read that saw it leave."""
    searching = False
    for _ in range(limit):
        phase = await bench.phase()
        if phase == DEFS.PH_SEARCH:
            searching = True
        elif searching:
            assert phase == DEFS.PH_LOCK, f"receive phase {phase} after SEARCH"
            return (bench.device.systime - bench.origin) // timing.TICKS_PER_CYCLE
    raise AssertionError(f"no detection within {limit} phase reads")


async def interrupted_then_clean(bench, where, symbols=None, after_detection=None):
    """A frame cut by rst_n in SEARCH (`symbols` symbols of preamble played) or `after_detection`
    cycles after the phase left SEARCH, then a clean frame with its code boundary half a symbol
    away, which must end OK with its payload and timestamp."""
    dut = bench.dut
    device = bench.device
    await device.apb.write(ACQ_WORD, ACQ_MARK_WORD)
    lead = int(bench.gen.integers(*LEAD_CHIPS))
    cut = bench.stimulus(bench.frame_config(), 0.0, 0.0, lead_chips=lead)
    await bench.load(cut)
    await device.arm_rx(SESSION, cut.config.sts_counter, cut.cycles)
    await bench.play()
    if symbols is not None:
        await ClockCycles(device.clock, max(8, lead // 8 + int(symbols * SYMBOL_CYCLES)))
        phase = await bench.phase()
        assert phase == DEFS.PH_SEARCH, f"reset {where}: receive phase {phase}, not SEARCH"
    else:
        seen = await wait_phase_left_search(bench)
        await ClockCycles(device.clock, after_detection)
        phase = await bench.phase()
        dut._log.info("reset %s: LOCK seen %d cycles after the preamble start, phase %d at the reset", where,
                      seen - lead // 8, phase)
    await reset_and_access(bench, where)
    await restore(bench)

    clean = bench.stimulus(bench.frame_config(), 0.0, 0.0, lead_chips=lead + 254)
    outcome = await bench.receive(clean)
    dut._log.info("reset %s: clean frame after it %s", where, outcome.describe())
    return [f"reset {where}: {fault}" for fault in frame_faults(outcome, clean)]


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def rst_n_in_search(dut):
    """rst_n in SEARCH in the noise before the preamble and after 0.5, 1.5 and 2.5 symbols of it, the
    last with candidates under test, each time an access in the first cycle after the reset and then a
    clean frame."""
    bench = Playback(dut)
    bench.gen = np.random.default_rng(SEED)
    await bench.start(bench.frame_config())
    faults = []
    for symbols in (-0.25, 0.5, 1.5, 2.5):
        faults += await interrupted_then_clean(bench, f"{symbols:+.2f} symbols into the preamble", symbols=symbols)
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def rst_n_after_detection(dut):
    """rst_n as soon as the phase read shows the detection, and 40 cycles later inside the coarse
    frequency, each time an access in the first cycle after the reset and then a clean frame."""
    bench = Playback(dut)
    bench.gen = np.random.default_rng(SEED + 1)
    await bench.start(bench.frame_config())
    faults = []
    for delay in (0, 40):
        faults += await interrupted_then_clean(bench, f"{delay} cycles after detection", after_detection=delay)
    assert not faults, "; ".join(faults)
