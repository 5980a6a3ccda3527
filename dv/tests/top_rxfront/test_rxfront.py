import os

import cocotb
from cocotb.triggers import First, RisingEdge, Timer

from common.scenarios import SESSION, TS_TOLERANCE_TICKS
from npl_model import timing
from npl_model.headers import DEFS
from rxfront import (FULL, FORMATS, PPM_MAX, LONGEST_DATA_CYCLES, Playback, allowed_losses, frame_faults,
                     offset_pair)

# simulated time, with room for every frame of a full run to end on its longest PHR
TIMEOUT_MS = 400 if FULL else 40

# 16-symbol preambles
#
# At least 99 % of the frames must reach their SFD and report a timestamp within 10 cm of the
# true arrival. The full count is held to that figure. The reduced count allows the largest
# number of losses that a receiver losing exactly 1 % of its frames exceeds with probability
# under 1 % (binomial), which is 1 of the 4 frames, one of each kind of offset pair.
SHORT_FRAMES = int(os.environ.get("NPL_RXFRONT_SHORT_FRAMES", "300" if FULL else "4"))
SHORT_LOSS = 0.01
SHORT_RISK = 0.01


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def short_preamble_reset_defaults(dut):
    """16-symbol preambles at 20 dB per pulse with the reset settings, ends up to +40 against
    -40 ppm."""
    bench = Playback(dut)
    await bench.start(bench.frame_config())
    lost = []
    for index in range(SHORT_FRAMES):
        tx_ppm, rx_ppm = offset_pair(index, bench.gen)
        stimulus = bench.stimulus(bench.frame_config(), tx_ppm, rx_ppm)
        outcome = await bench.receive(stimulus)
        reported = outcome.has_timestamp and abs(outcome.timestamp_error) <= TS_TOLERANCE_TICKS
        if not reported:
            model = stimulus.model()
            lost.append((index, round(tx_ppm, 1), round(rx_ppm, 1), outcome.describe()))
            dut._log.info("frame %d at %+.1f against %+.1f ppm: %s (model receiver: payload %s, arrival %+.2f "
                          "chips from the truth)", index, tx_ppm, rx_ppm, outcome.describe(),
                          "right" if model["payload"] == stimulus.config.payload else "wrong",
                          model["arrival_rx_chips"] - stimulus.arrival_chips)
        else:
            dut._log.info("frame %d at %+.1f against %+.1f ppm: %s", index, tx_ppm, rx_ppm, outcome.describe())
    allowed = int(SHORT_FRAMES * SHORT_LOSS) if FULL else allowed_losses(SHORT_FRAMES, SHORT_LOSS, SHORT_RISK)
    dut._log.info("%d of %d frames without a timestamp, %d allowed", len(lost), SHORT_FRAMES, allowed)
    assert len(lost) <= allowed, f"{len(lost)} of {SHORT_FRAMES} frames without a timestamp ({allowed} allowed): {lost}"


# frames at +40 against -40 ppm over the preamble lengths

# The suite takes two lengths at each sign, the full run every length at both signs.
SLIP_LENGTHS = [16, 24, 40, 64]
SLIP_FRACTIONS = [0.0, 0.25, 0.5, 0.75] if FULL else [None]


async def slips(dut, tx_ppm, rx_ppm, lengths):
    bench = Playback(dut)
    await bench.start(bench.frame_config())
    faults = []
    for n_pre in SLIP_LENGTHS if FULL else lengths:
        for fraction in SLIP_FRACTIONS:
            config = bench.frame_config(n_pre=n_pre)
            await bench.device.program_frame(config)
            stimulus = bench.stimulus(config, tx_ppm, rx_ppm, fraction=fraction)
            outcome = await bench.receive(stimulus)
            dut._log.info("%d-symbol preamble: %s", n_pre, outcome.describe())
            faults += [f"{n_pre} symbols: {fault}" for fault in frame_faults(outcome, stimulus)]
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def slips_fast_tx(dut):
    await slips(dut, PPM_MAX, -PPM_MAX, [16, 40])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def slips_slow_tx(dut):
    await slips(dut, -PPM_MAX, PPM_MAX, [24, 64])


# the frame format alone
#
# The peak tap and the slip delay follow from the format, so the host writes nothing but the
# frame-format block and the tables. A wrong coarse branch lies a whole segment turn (at least
# 152 ppm) from the truth, so the clock-offset check below only confirms the lock.

FORMAT_PREAMBLE = 32
LOCK_TOLERANCE_PPM = 2.0


async def format_only(dut, k, l_log2, frames, first=0):
    bench = Playback(dut)
    config = bench.frame_config(k=k, l_log2=l_log2, n_pre=FORMAT_PREAMBLE)
    await bench.start(config)
    faults = []
    for index in range(first, first + frames):
        tx_ppm, rx_ppm = (PPM_MAX, -PPM_MAX) if index % 2 == 0 else (-PPM_MAX, PPM_MAX)
        config = bench.frame_config(k=k, l_log2=l_log2, n_pre=FORMAT_PREAMBLE)
        stimulus = bench.stimulus(config, tx_ppm, rx_ppm)
        outcome = await bench.receive(stimulus)
        dut._log.info("K %d, L %d at %+.0f against %+.0f ppm: %s", k, 1 << l_log2, tx_ppm, rx_ppm,
                      outcome.describe())
        faults += [f"frame {index} at {tx_ppm:+.0f} against {rx_ppm:+.0f} ppm: {fault}"
                   for fault in frame_faults(outcome, stimulus, check_ppm=True, ppm_tolerance=LOCK_TOLERANCE_PPM)]
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def format_only_k127_l4(dut):
    await format_only(dut, *FORMATS[0], 8 if FULL else 1)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def format_only_k127_l8(dut):
    await format_only(dut, *FORMATS[1], 8 if FULL else 2)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def format_only_k31_l16(dut):
    await format_only(dut, *FORMATS[2], 8 if FULL else 1, first=1)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def format_only_k31_l32(dut):
    await format_only(dut, *FORMATS[3], 8 if FULL else 1)


# abort in the STS, then the next frame

ABORT_PAYLOAD = bytes(range(0x40, 0x54))
POLL_CYCLES = 48
PHASE_NAMES = {getattr(DEFS, name): name[len("NPL_PH_"):] for name in DEFS._values
               if name.startswith("NPL_PH_") and name != "NPL_PH_W"}


# Polls wait on a timer rather than on clock edges, so that no Python runs between them.
async def pause(cycles):
    await Timer(16 * cycles, unit="ns")


async def wait_phase(bench, phase, max_cycles):
    for _ in range(max_cycles // 16):
        if await bench.phase() == phase:
            return
        await pause(12)
    raise AssertionError(f"receive phase {phase} not reached within {max_cycles} cycles")


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def abort_in_sts_then_next_frame(dut):
    """ABORT while the STS of a 64-symbol frame comes in, a new receive armed at once over the
    data symbols of that frame and the next frame."""
    bench = Playback(dut)
    aborted = bench.frame_config(n_pre=64, n_sts=4, payload=ABORT_PAYLOAD)
    await bench.start(aborted)
    first = bench.stimulus(aborted, 0.0, 0.0, tail_chips=256)
    await bench.load(first)
    await bench.device.arm_rx(SESSION, aborted.sts_counter, first.cycles)
    await bench.play()
    await wait_phase(bench, DEFS.PH_STS, first.cycles)
    await bench.device.command(DEFS.CMD_ABORT)
    await First(RisingEdge(dut.irq_b), Timer(16 * 64, unit="ns"))
    await bench.device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_RX_DONE)
    record = await bench.rx_record()
    assert record.status == DEFS.ST_ABORTED, f"record {record}, expected ABORTED"

    # re-armed over the data symbols of the aborted frame, with the same format because the
    # frame-format block refuses writes while a receive is armed
    following = bench.frame_config(n_pre=64, n_sts=4)
    second = bench.stimulus(following, 0.0, 0.0)
    window = first.cycles + second.cycles + 2048
    await bench.device.arm_rx(SESSION, following.sts_counter, window)
    status = await bench.device.apb.read(DEFS.REG_STATUS)
    assert status >> DEFS.STATUS_BUSY & 1, f"receive not armed after the abort (STATUS {status:#x})"
    phases = []
    polls = 0
    while int(dut.running.value):
        phase = await bench.phase()
        polls += 1
        if not phases or phases[-1][1] != phase:
            phases.append(((bench.device.systime - bench.origin) // timing.TICKS_PER_CYCLE, phase))
        await pause(POLL_CYCLES)
    dut._log.info("receive phase over the rest of the aborted frame, read %d times: %s", polls,
                  ", ".join(f"{PHASE_NAMES[phase]} from cycle {cycle}" for cycle, phase in phases))
    faults = [f"detection on the data of the aborted frame ({PHASE_NAMES[phase]} from cycle {cycle} of its playback)"
              for cycle, phase in phases if phase not in (DEFS.PH_IDLE, DEFS.PH_SEARCH)][:1]
    ended = [str(r) for r in await bench.device.drain()]
    if ended:
        faults.append(f"the new receive ended before the next frame: {ended}")
        raise AssertionError("; ".join(faults))

    await bench.load(second)
    await bench.play()
    hung = await bench.wait_rx_done(second.cycles + LONGEST_DATA_CYCLES)
    record = await bench.rx_record()
    outcome = bench.outcome(record, second, hung is not None)
    if record.status != DEFS.ST_OK:
        outcome.trace = await bench.status_trace(record)
    await bench.finish_playback()
    dut._log.info("next frame: %s", outcome.describe())
    faults += [f"next frame: {fault}" for fault in frame_faults(outcome, second)]
    assert not faults, "; ".join(faults)
