import cocotb
import numpy as np

from common.records import RxRecord
from common.scenarios import ADC_WIDTH, TS_TOLERANCE_TICKS
from npl_model import channel, frame, timing
from npl_model.headers import DEFS
from rxfront import LANES, LEAD_CHIPS, PPM_MAX, TAIL_CHIPS, Playback, Stimulus, frame_faults

TIMEOUT_MS = 40

# +12 dB per pulse: 12 LSB pulses with about 2 LSB of noise per rail on the 6-bit converter
WEAK_AMPLITUDE = 12.0 * 2.0 ** (ADC_WIDTH - 6)
WEAK_SNR_DB = 12.0


def stimulus_at(bench, config, tx_ppm, amplitude, snr_db):
    """One frame of the frame model through the channel model, the receiver at 0 ppm."""
    lead = int(bench.gen.integers(*LEAD_CHIPS))
    built = frame.build_chips(config)
    link = channel.ChannelConfig(amplitude=amplitude, snr_db=snr_db, tx_ppm=tx_ppm, rx_ppm=0.0,
                                 carrier_phase=float(bench.gen.uniform(0, 2 * np.pi)), adc_width=ADC_WIDTH,
                                 seed=int(bench.gen.integers(1 << 30)))
    tail = TAIL_CHIPS + (-(lead + len(built.chips) + TAIL_CHIPS)) % LANES
    start_s = (lead + float(bench.gen.uniform(0, 1))) * timing.CHIP_S
    i, q, _, _ = channel.transmit(built.chips, link, lead_in_chips=lead, tail_chips=tail, start_s=start_s)
    rmarker_s = start_s + built.rmarker * timing.CHIP_S / (1 + tx_ppm * 1e-6)
    return Stimulus(config, i, q, rmarker_s / timing.CHIP_S, tx_ppm, 0.0)


def model_faults(stimulus):
    """A frame that the model receiver does not decode, or places off the true arrival, tests nothing."""
    model = stimulus.model()
    faults = []
    if model["payload"] != stimulus.config.payload or not model["crc_ok"]:
        faults.append("the model receiver does not decode the payload")
    error = (model["arrival_rx_chips"] - stimulus.arrival_chips) * timing.TICKS_PER_CHIP
    if abs(error) > TS_TOLERANCE_TICKS:
        faults.append(f"the model receiver's arrival is {error:+.0f} ticks off")
    return faults


# frames without STS

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def no_sts_clean_frame(dut):
    """A clean frame with NSTS 0 (K = 127, L = 4, 64-symbol preamble, 5 payload bytes) ends RX OK with
    STS_CHK NONE, FP_JOINT clear, its PHR and its payload."""
    bench = Playback(dut)
    config = bench.frame_config(n_pre=64, n_sts=0, payload=bytes([0x5a, 0x01, 0xc3, 0x7e, 0x20]))
    await bench.start(config)
    stimulus = bench.stimulus(config, 0.0, 0.0)
    outcome = await bench.receive(stimulus)
    dut._log.info("NSTS 0: %s", outcome.describe())
    faults = model_faults(stimulus) + frame_faults(outcome, stimulus)
    if outcome.status == "OK":
        rx = RxRecord(outcome.record)
        if rx.sts_chk != DEFS.STS_CHK_NONE:
            faults.append(f"STS_CHK {rx.sts_chk}, expected NONE")
        if rx.fp_joint:
            faults.append("FP_JOINT set on a frame without STS")
        if rx.sts_fail:
            faults.append("STS_FAIL set on a frame without STS")
    assert not faults, "; ".join(faults)


# P = 124 (K = 31, L = 4, a symbol of 15.5 cycles), NSTS 2

async def short_symbols(dut, cases, amplitude=None, snr_db=None):
    bench = Playback(dut)
    await bench.start(bench.frame_config(k=31, l_log2=2, n_pre=64, n_sts=2))
    faults = []
    for tx_ppm, length in cases:
        payload = bytes(int(b) for b in bench.gen.integers(0, 256, length))
        config = bench.frame_config(k=31, l_log2=2, n_pre=64, n_sts=2, payload=payload)
        if amplitude is None:
            stimulus = bench.stimulus(config, tx_ppm, 0.0)
        else:
            stimulus = stimulus_at(bench, config, tx_ppm, amplitude, snr_db)
        outcome = await bench.receive(stimulus)
        dut._log.info("P 124, %d bytes at %+.0f ppm: %s", length, tx_ppm, outcome.describe())
        found = model_faults(stimulus) + frame_faults(outcome, stimulus)
        faults += [f"{length} bytes at {tx_ppm:+.0f} ppm: {fault}" for fault in found]
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def p124_frames_0ppm(dut):
    await short_symbols(dut, [(0.0, 0), (0.0, 3), (0.0, 5)])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def p124_frames_fast_tx(dut):
    await short_symbols(dut, [(PPM_MAX, 1), (PPM_MAX, 4)])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def p124_frames_slow_tx(dut):
    await short_symbols(dut, [(-PPM_MAX, 2), (-PPM_MAX, 5)])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def p124_frames_12db(dut):
    """The same format at +12 dB per pulse, where the detection is seldom strong."""
    await short_symbols(dut, [(0.0, 3), (PPM_MAX, 1), (-PPM_MAX, 4)], amplitude=WEAK_AMPLITUDE,
                        snr_db=WEAK_SNR_DB)


# P = 248, whose SFD decision comes under one symbol after the end of the SFD

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def p248_frame(dut):
    bench = Playback(dut)
    config = bench.frame_config(k=31, l_log2=3, n_pre=32, n_sts=2, payload=bytes([0x3c, 0x81]))
    await bench.start(config)
    stimulus = bench.stimulus(config, PPM_MAX, 0.0)
    outcome = await bench.receive(stimulus)
    dut._log.info("P 248 at %+.0f ppm: %s", PPM_MAX, outcome.describe())
    faults = model_faults(stimulus) + frame_faults(outcome, stimulus)
    assert not faults, "; ".join(faults)
