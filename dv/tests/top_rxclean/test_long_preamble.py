import os

import cocotb
import numpy as np
from cocotb.triggers import Timer

from clean import FULL, CleanBench, FrameSpec, seeds_from_env
from common.records import signed
from common.scenarios import FIELDS, SESSION, set_fields
from npl_model.headers import DEFS
from rxfront import LANES, LONGEST_DATA_CYCLES, frame_faults

# preamble lengths of each format, as (K, log2 L): (shortest, longest)
LONG_FORMATS = {(31, 3): (40, 255), (127, 2): (155, 255)}
LONG_OFFSETS_PPM = (0.0, 2.0, -2.0, 5.0, -5.0)
LONG_PAYLOAD = 16

# An accumulation of up to 255 symbols outlasts the reset TIMEOUT of 128.
LONG_TIMEOUT = [(DEFS.UNIT_SFD, FIELDS.SFD_TIMEOUT_LSB, FIELDS.SFD_TIMEOUT_W, 255)]

K31_FRAMES = int(os.environ.get("NPL_RXCLEAN_LONG_FRAMES", "300" if FULL else "4"))
K127_FRAMES = int(os.environ.get("NPL_RXCLEAN_LONG_FRAMES", "150" if FULL else "2"))

# simulated time, with room for every frame of a run to end on its longest PHR
TIMEOUT_MS = 1000 if FULL else 40

# runs whose last frame takes one slip among its committed symbols
SLIP_RUNS = [[101177], [200427, 200443]]

# a 0 ppm run whose fourth frame takes a slip and fails its STS check, though the same frame
# received alone or after the third alone takes none
SLIP_STS_RUN = [301351, 301585, 301627, 301860]

# a run whose fourth frame, at +2 ppm, takes a slip and loses its payload
SLIP_CRC_RUN = [201080, 201125, 201172, 201330]


def draw_long_frame(seed, k, l_log2):
    gen = np.random.default_rng([seed, k, l_log2])
    shortest, longest = LONG_FORMATS[(k, l_log2)]
    return FrameSpec(seed=seed, k=k, l_log2=l_log2, n_pre=int(gen.integers(shortest, longest + 1)),
                     n_sts=int(gen.integers(1, 5)), length=int(gen.integers(0, LONG_PAYLOAD + 1)),
                     offset_ppm=float(gen.choice(LONG_OFFSETS_PPM)), fraction=float(gen.uniform(0, 1)))


async def receive(bench, spec):
    """One frame into a host receive, as the playback bench does it, with the SFD unit's counts read
    once the receive has left the preamble. The counts are cleared when the receive ends."""
    config = bench.spec_config(spec)
    await bench.device.program_frame(config)
    stimulus = bench.spec_stimulus(spec, config)
    await bench.load(stimulus)
    await bench.device.arm_rx(SESSION, config.sts_counter, stimulus.cycles)
    await bench.play()

    # a timer until the RMARKER, so that no Python runs over the preamble
    await Timer(16 * int(stimulus.arrival_chips / LANES), unit="ns")
    counts = None
    for _ in range(64):
        phase = await bench.phase()
        if phase in (DEFS.PH_STS, DEFS.PH_GAP, DEFS.PH_DATA):
            counts = await bench.device.read_status(DEFS.UNIT_SFD, 0)
            break
        if phase == DEFS.PH_IDLE:
            break
        await Timer(16 * 16, unit="ns")

    hung = await bench.wait_rx_done(2 * stimulus.cycles + LONGEST_DATA_CYCLES)
    record = await bench.rx_record()
    outcome = bench.outcome(record, stimulus, hung is not None)
    if record.status != DEFS.ST_OK:
        outcome.trace = await bench.status_trace(record)
    await bench.finish_playback()
    if counts is None:
        text = "SFD counts not read"
    else:
        text = (f"committed {counts >> FIELDS.SFD_ST_COMMITS_LSB & 0xFF}, slip sum "
                f"{signed(counts >> FIELDS.SFD_ST_SLIPS_LSB, 8)}, accumulated "
                f"{counts >> FIELDS.SFD_ST_SYMS_LSB & 0xFF}")
    return outcome, stimulus, text


async def long_run(dut, specs):
    """The frames of specs in one run without a reset, each in its own host receive. Returns what was
    wrong with each frame."""
    bench = CleanBench(dut)
    await bench.start(bench.spec_config(specs[0]))
    await set_fields(bench.device, LONG_TIMEOUT)
    faults = []
    for index, spec in enumerate(specs):
        outcome, stimulus, state = await receive(bench, spec)
        found = frame_faults(outcome, stimulus)
        dut._log.info("frame %d, %s: %s; %s", index, spec.describe(), outcome.describe(), state)
        if found:
            model = stimulus.model()
            dut._log.info("frame %d, model receiver: payload %s, arrival %+.2f chips from the truth", index,
                          "right" if model["payload"] == stimulus.config.payload else "wrong",
                          model["arrival_rx_chips"] - stimulus.arrival_chips)
            faults.append(f"frame {index}, {spec.describe()}: {'; '.join(found)} ({state})")
    dut._log.info("%d of %d frames wrong", len(faults), len(specs))
    return faults


def judge(faults, frames):
    assert not faults, f"{len(faults)} of {frames} frames wrong: " + " | ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def long_preamble_k31(dut):
    """K = 31, L = 8 frames of 40 to 255 symbols at 0, +-2 and +-5 ppm, one run."""
    seeds = seeds_from_env(range(6000, 6000 + K31_FRAMES))
    judge(await long_run(dut, [draw_long_frame(seed, 31, 3) for seed in seeds]), len(seeds))


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def long_preamble_k127(dut):
    """K = 127, L = 4 frames of 155 to 255 symbols at 0, +-2 and +-5 ppm, one run."""
    seeds = seeds_from_env(range(7000, 7000 + K127_FRAMES))
    judge(await long_run(dut, [draw_long_frame(seed, 127, 2) for seed in seeds]), len(seeds))


async def slip_runs(dut, runs):
    if os.environ.get("NPL_RXCLEAN_SEEDS"):
        runs = [seeds_from_env([])]
    faults = []
    for seeds in runs:
        faults += await long_run(dut, [draw_long_frame(seed, 31, 3) for seed in seeds])
    judge(faults, sum(len(seeds) for seeds in runs))


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def long_preamble_slip(dut):
    """The runs of SLIP_RUNS, each from a reset."""
    await slip_runs(dut, SLIP_RUNS)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def long_preamble_slip_sts(dut):
    """The run of SLIP_STS_RUN from a reset."""
    await slip_runs(dut, [SLIP_STS_RUN])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def long_preamble_slip_crc(dut):
    """The run of SLIP_CRC_RUN from a reset."""
    await slip_runs(dut, [SLIP_CRC_RUN])
