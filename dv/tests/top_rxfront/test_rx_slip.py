import cocotb
import numpy as np

from common.records import signed
from common.scenarios import ADC_WIDTH, FIELDS, set_fields
from npl_model import timing
from npl_model.headers import DEFS
from rxfront import Playback, frame_faults

AMPLITUDE = 12.0 * 2.0 ** (ADC_WIDTH - 6)
SNR_DB = 12.0
SFD_TIMEOUT = 255
N_PRE = 200

# The model bounds a slip in the accumulation at 5.4 ticks while the preamble CIR turns by at most a
# quarter turn, and about 3 ticks are left for the noise at +12 dB per pulse.
SLIP_TOLERANCE_TICKS = 8

# (seed, transmitter ppm, pulse fraction after a sample) of K = 31, L = 8 frames whose drift accumulator
# leaves the lock phase within 0.04 sample of the edge that the drift moves it toward. With the interval
# of the lock phase kept, each slips once 60 to 130 symbols into the accumulation.
RISING = [(53, 2.0, 0.74), (12, 1.0, 0.73)]
FALLING = [(42, -1.0, 0.715), (62, -2.0, 0.70)]
STILL = [(32, 0.0, 0.75), (33, 0.0, 0.76)]


async def edge_frames(dut, frames):
    """Each frame from reset with reset settings and the SFD timeout raised. Every frame must end OK with
    its payload and the timestamp within SLIP_TOLERANCE_TICKS of the true arrival."""
    faults = []
    for seed, ppm, fraction in frames:
        bench = Playback(dut)
        payload = bytes((seed + 17 * n) & 0xFF for n in range(2))
        config = bench.frame_config(k=31, l_log2=3, n_pre=N_PRE, n_sts=2, payload=payload)
        await bench.start(config)
        await set_fields(bench.device, [(DEFS.UNIT_SFD, FIELDS.SFD_TIMEOUT_LSB, FIELDS.SFD_TIMEOUT_W, SFD_TIMEOUT)])
        bench.gen = np.random.default_rng(seed)
        stimulus = bench.stimulus(config, ppm, 0.0, snr_db=SNR_DB, fraction=fraction, amplitude=AMPLITUDE)
        outcome = await bench.receive(stimulus)
        sfd = await bench.device.read_status(DEFS.UNIT_SFD, 0)
        dut._log.info("seed %d, %+.1f ppm, pulse %.3f chip after a sample: %s, %d slips in the accumulation",
                      seed, ppm, fraction, outcome.describe(), signed(sfd >> 16, 8))
        found = frame_faults(outcome, stimulus)
        if not found and abs(outcome.timestamp_error) > SLIP_TOLERANCE_TICKS:
            found.append(f"timestamp {outcome.timestamp_error} ticks "
                         f"({100 * timing.ticks_to_m(outcome.timestamp_error):.1f} cm) from the true arrival")
        faults += [f"seed {seed}: {fault}" for fault in found]
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def slip_edge_rising(dut):
    """Accumulator rising toward +1/2 at +1 and +2 ppm."""
    await edge_frames(dut, RISING)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def slip_edge_falling(dut):
    """Accumulator falling toward -1/2 at -1 and -2 ppm."""
    await edge_frames(dut, FALLING)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def slip_edge_0ppm(dut):
    """Accumulator within 0.07 sample of +1/2 at 0 ppm."""
    await edge_frames(dut, STILL)
