import cocotb
import numpy as np

from common.scenarios import ADC_WIDTH, FIELDS, set_fields
from npl_model import channel, frame, timing
from npl_model.headers import DEFS
from rxfront import LANES, Playback, Stimulus, frame_faults

# +12 dB per pulse: 12 LSB a pulse and 2 LSB of noise a rail at the 6-bit converter, and the same
# against full scale at other widths
AMPLITUDE = 12.0 * 2.0 ** (ADC_WIDTH - 6)
SNR_DB = 12.0
SFD_TIMEOUT = 255
LEAD_CHIPS = (256, 1024)
TAIL_CHIPS = 1024


def clean_stimulus(config, seed, fraction=None):
    """A single-path frame at 0 ppm whose pulse lies the given fraction of a chip after a sample, or a
    fraction drawn from the seed."""
    gen = np.random.default_rng(seed)
    lead = int(gen.integers(*LEAD_CHIPS))
    if fraction is None:
        fraction = float(gen.uniform(0, 1))
    built = frame.build_chips(config)
    link = channel.ChannelConfig(amplitude=AMPLITUDE, snr_db=SNR_DB, carrier_phase=float(gen.uniform(0, 2 * np.pi)),
                                 adc_width=ADC_WIDTH, seed=int(gen.integers(1 << 30)))
    tail = TAIL_CHIPS + (-(lead + len(built.chips) + TAIL_CHIPS)) % LANES
    start_s = (lead + fraction) * timing.CHIP_S
    i, q, _, _ = channel.transmit(built.chips, link, lead_in_chips=lead, tail_chips=tail, start_s=start_s)
    arrival = (start_s + built.rmarker * timing.CHIP_S) / timing.CHIP_S
    return Stimulus(config, i, q, arrival, 0.0, 0.0)


async def clean_frames(dut, k, l_log2, n_pre, n_sts, length, frames):
    """Each frame (seed, fraction) from reset with reset settings and the SFD timeout raised. Every
    frame must end OK with its payload and the timestamp within 10 cm of the true arrival."""
    faults = []
    for seed, fraction in frames:
        bench = Playback(dut)
        payload = bytes((seed + 17 * n) & 0xFF for n in range(length))
        config = bench.frame_config(k=k, l_log2=l_log2, n_pre=n_pre, n_sts=n_sts, payload=payload)
        await bench.start(config)
        await set_fields(bench.device, [(DEFS.UNIT_SFD, FIELDS.SFD_TIMEOUT_LSB, FIELDS.SFD_TIMEOUT_W, SFD_TIMEOUT)])
        stimulus = clean_stimulus(config, seed, fraction)
        outcome = await bench.receive(stimulus)
        dut._log.info("seed %d: %s", seed, outcome.describe())
        faults += [f"seed {seed}: {fault}" for fault in frame_faults(outcome, stimulus)]
    assert not faults, "; ".join(faults)


# the two traced frame formats at 0 ppm, on a seed whose one lock pair lies 2 ppm off

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def traced_k127_93_symbols(dut):
    """K = 127, L = 4, 93 preamble symbols, NSTS 2, 3 payload bytes, the pulse 0.75 chip after a
    sample."""
    await clean_frames(dut, 127, 2, 93, 2, 3, [(7, 0.75)])


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def traced_k127_98_symbols(dut):
    """K = 127, L = 4, 98 preamble symbols, NSTS 3, 5 payload bytes, the pulse 0.816 chip after a
    sample."""
    await clean_frames(dut, 127, 2, 98, 3, 5, [(19, 0.816)])


# long preambles of the length-31 code at P = 248

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def long_k31_l8_200_symbols(dut):
    """K = 31, L = 8, 200 preamble symbols, NSTS 2, 2 payload bytes, the pulse at a fraction of a chip
    drawn from the seed."""
    await clean_frames(dut, 31, 3, 200, 2, 2, [(102, None)])
