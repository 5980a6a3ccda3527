import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from clean import FULL, CleanBench, FrameSpec, phr_of
from common.records import RxRecord
from common.scenarios import SESSION
from npl_model import frame, timing
from npl_model.headers import DEFS
from rxfront import frame_faults

# P = 124

# The code table holds the length-31 m-sequence in entries 0 to 30 and zeros above.
P124_OFFSETS = (0.0, 40.0, -40.0)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def p124_frames(dut):
    """K = 31, L = 4 frames with a 64-symbol preamble, NSTS 2 and 0 to 5 payload bytes."""
    bench = CleanBench(dut)
    specs = []
    for index, offset in enumerate(P124_OFFSETS):
        gen = np.random.default_rng([3000, index])
        specs.append(FrameSpec(seed=3000 + index, k=31, l_log2=2, n_pre=64, n_sts=2,
                               length=int(gen.integers(0, 6)), offset_ppm=offset, fraction=float(gen.uniform(0, 1))))
    code = frame.default_code(31)
    await bench.start(bench.spec_config(specs[0], code=code))
    faults = []
    for spec in specs:
        outcome, stimulus = await bench.run_spec(spec, code=code)
        dut._log.info("%s: %s", spec.describe(), outcome.describe())
        found = [fault for fault in frame_faults(outcome, stimulus) if not fault.startswith("timestamp")]
        faults += [f"{spec.describe()}: {fault}" for fault in found]
    assert not faults, " | ".join(faults)


# NSTS 0

# The record of a frame without an STS run is due E + 3 cycles after the frame's own end E. The
# ports do not show E, which lies within the decoder's latency after the last data chip, so the
# record is held to the STS-run term of the record bound, 1,212 cycles after the last chip.
RECORD_ALLOWANCE_CYCLES = 1212
STUCK_CYCLES = 40000


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def nsts0_frame(dut):
    """A clean K = 127, L = 4 frame with a 64-symbol preamble, no STS and 5 payload bytes."""
    await nsts0_check(dut)


async def nsts0_check(dut):
    bench = CleanBench(dut)
    spec = FrameSpec(seed=4000, k=127, l_log2=2, n_pre=64, n_sts=0, length=5, offset_ppm=0.0, fraction=0.3)
    config = bench.spec_config(spec)
    await bench.start(config)
    stimulus = bench.spec_stimulus(spec, config)
    built = frame.build_chips(config)
    last_chip_cycle = (stimulus.arrival_chips + len(built.chips) - built.rmarker) / 8

    await bench.load(stimulus)
    await bench.device.arm_rx(SESSION, config.sts_counter, stimulus.cycles)
    await bench.play()
    ended = await bench.wait_irq(STUCK_CYCLES)
    record_cycle = (bench.device.systime - bench.origin) // timing.TICKS_PER_CYCLE
    if not ended:
        phase = await bench.phase()
        await bench.device.command(DEFS.CMD_ABORT)
        await bench.wait_irq(1000)
        raise AssertionError(f"no record {STUCK_CYCLES} cycles after the playback started, receive phase {phase}")
    record = await bench.rx_record()
    outcome = bench.outcome(record, stimulus)
    late = record_cycle - last_chip_cycle
    dut._log.info("%s: %s, %s, RX_DONE %.0f cycles after the last chip", spec.describe(), record,
                  outcome.describe(), late)

    faults = []
    if record.status != DEFS.ST_OK:
        faults.append(f"status {record.status_name}")
    if record.length >= DEFS.RX_FIXED_WORDS:
        rx = RxRecord(record)
        if rx.sts_chk != DEFS.STS_CHK_NONE:
            faults.append(f"STS_CHK {rx.sts_chk}")
        if rx.fp_joint:
            faults.append("FP_JOINT set")
        if rx.phr != phr_of(config.payload):
            faults.append(f"PHR {rx.phr:#x}, expected {phr_of(config.payload):#x}")
    if not outcome.payload_ok:
        faults.append("payload wrong or missing")
    if late > RECORD_ALLOWANCE_CYCLES:
        faults.append(f"RX_DONE {late:.0f} cycles after the last chip of the frame")
    await bench.finish_playback()
    assert not faults, "; ".join(faults)


# alternating formats

# Noise-only host receive windows of 300 to 1,500 cycles, alternating between P = 992 and P = 248.
# The design's checkers are bound in, so a checker failure ends the run.
ALTERNATE_FORMATS = [(31, 5), (31, 3)]
ALTERNATE_SEED = int(os.environ.get("NPL_RXCLEAN_WINDOW_SEED", "5100"))
ALTERNATE_FIRST = int(os.environ.get("NPL_RXCLEAN_FIRST_WINDOW", "0"))
ALTERNATE_WINDOWS = int(os.environ.get("NPL_RXCLEAN_WINDOWS", "200" if FULL else "24"))


@cocotb.test(timeout_time=400 if FULL else 40, timeout_unit="ms")
async def alternating_formats(dut):
    bench = CleanBench(dut)
    gen = np.random.default_rng(ALTERNATE_SEED)
    lengths = [int(gen.integers(300, 1501)) for _ in range(ALTERNATE_FIRST + ALTERNATE_WINDOWS)]
    faults = []
    for index in range(ALTERNATE_FIRST, ALTERNATE_FIRST + ALTERNATE_WINDOWS):
        k, l_log2 = ALTERNATE_FORMATS[index % 2]
        spec = FrameSpec(seed=ALTERNATE_SEED + index, k=k, l_log2=l_log2, n_pre=64, n_sts=1, length=0,
                         offset_ppm=0.0, fraction=0.0)
        config = bench.spec_config(spec)
        if index == ALTERNATE_FIRST:
            await bench.start(config)
        else:
            await bench.device.program_frame(config)
        window = lengths[index]
        # the noise starts before the arm, so that the first cycles of a search are not zero
        noise = bench.noise(window + 256, seed=ALTERNATE_SEED + index)
        await bench.load(noise)
        await bench.play()
        await bench.device.arm_rx(SESSION, config.sts_counter, window)
        if not await bench.wait_irq(window + 2000):
            faults.append(f"window {index}: no RX_DONE")
            break
        await bench.device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_RX_DONE)
        records = [r for r in await bench.records_after() if r.type == DEFS.RTYPE_RX]
        dut._log.info("window %d, K %d, L %d, %d cycles: %s", index, k, 1 << l_log2, window,
                      ", ".join(str(r) for r in records))
        if len(records) != 1:
            faults.append(f"window {index} ({window} cycles at P = {k << l_log2}): {len(records)} RX records")
        await bench.finish_playback()
        await ClockCycles(dut.clk_b, 16)
    assert not faults, "; ".join(faults)
