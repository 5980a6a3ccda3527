import os

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge
from scipy import stats

from common.records import RxRecord
from npl_model import channel, codec, frame, rx, timing
from test_ppm_target import ADC_WIDTH, AMPLITUDE, LEAD_CHIPS, TAIL_CHIPS, PlaybackBench

# frames per SNR point; the suite runs the reduced count
FRAMES = int(os.environ.get("NPL_DATA_FER_FRAMES", "2"))
SNR_POINTS = [float(v) for v in os.environ.get("NPL_DATA_FER_SNR", "-10").split(",")]
PPM_MAX = float(os.environ.get("NPL_DATA_FER_PPM", "40"))
PAYLOAD = bytes(range(0x30, 0x40))
BOUND_FRAMES = 400
# frames that end before the data are counted apart
DATA_STATUS = ("OK", "STS_FAIL", "PHR_ERROR", "CRC_ERROR")


def samples(bench, chips, ppm, snr_db):
    lead = int(bench.gen.integers(*LEAD_CHIPS))
    fraction = float(bench.gen.uniform(0, 1))
    config = channel.ChannelConfig(amplitude=AMPLITUDE, snr_db=snr_db, tx_ppm=ppm, rx_ppm=0.0,
                                   carrier_phase=float(bench.gen.uniform(0, 2 * np.pi)),
                                   adc_width=ADC_WIDTH, seed=int(bench.gen.integers(1 << 30)))
    tail = TAIL_CHIPS + (-(lead + len(chips) + TAIL_CHIPS)) % 8
    i, q, _, _ = channel.transmit(chips, config, lead_in_chips=lead, tail_chips=tail,
                                  start_s=(lead + fraction) * timing.CHIP_S)
    return i, q


def model_ok(i, q, config):
    """Whether the model receiver decodes the payload, and the soft amplitude its phase loop takes."""
    try:
        result = rx.receive(np.asarray(i) + 1j * np.asarray(q), config)
    except (ValueError, IndexError):
        return False, None
    return bool(result["crc_ok"]) and result["payload"] == config.payload, result["soft_amplitude"]


async def watch_soft(dut, values):
    """Soft bits of the payload unit, which set the loop gain of the RTL."""
    pay = dut.u_b.u_pay
    while True:
        await RisingEdge(dut.clk_b)
        await ReadOnly()
        if int(pay.soft_vld.value):
            value = int(pay.soft_value.value)
            values.append(value - 16 if value >= 8 else value)


def energy_bound(snr_db, frames, rng):
    """Frame error rate that the data symbol's energy allows: 16 pulses a coded bit, antipodal, coherent,
    with the decoder of the model."""
    coded = np.array(codec.coded_bits(PAYLOAD))
    sigma = 1 / np.sqrt(2 * 16 * 10 ** (snr_db / 10))
    errors = 0
    for _ in range(frames):
        soft = (1.0 - 2.0 * coded) + sigma * rng.standard_normal(len(coded))
        _, data, crc_ok = codec.decode_frame(soft)
        errors += not (crc_ok and data == PAYLOAD)
    return errors


def consistent(errors_a, errors_b, frames):
    """Two-sided Fisher test at 1 % on two error counts out of the same number of frames."""
    table = [[errors_a, frames - errors_a], [errors_b, frames - errors_b]]
    return stats.fisher_exact(table)[1] >= 0.01


async def measure(dut):
    bench = PlaybackBench(dut)
    await bench.start()
    soft = []
    cocotb.start_soon(watch_soft(dut, soft))
    rows = []
    for snr_db in SNR_POINTS:
        rtl_errors = model_errors = frames = lost = 0
        for trial in range(FRAMES):
            ppm = float(bench.gen.uniform(-PPM_MAX, PPM_MAX))
            config = bench.frame_config()
            config.payload = PAYLOAD
            i, q = samples(bench, frame.build_chips(config).chips, ppm, snr_db)
            ok_model, model_amplitude = model_ok(i, q, config)
            soft.clear()
            record, stuck = await bench.receive(i, q)
            if soft and model_amplitude is not None:
                dut._log.info("%+.1f dB trial %d: mean soft magnitude %.2f on the RTL, model loop at a soft amplitude of "
                              "%.2f", snr_db, trial, np.mean(np.abs(soft)), model_amplitude)
            status = "stuck" if stuck is not None else record.status_name
            if status not in DATA_STATUS:
                lost += 1
                dut._log.info("%+.1f dB trial %d at %+.2f ppm: RTL %s before the data", snr_db, trial, ppm, status)
                continue
            ok_rtl = status in ("OK", "STS_FAIL") and RxRecord(record).payload == PAYLOAD
            frames += 1
            rtl_errors += not ok_rtl
            model_errors += not ok_model
            dut._log.info("%+.1f dB trial %d at %+.2f ppm: RTL %s %s, model %s", snr_db, trial, ppm, status,
                          "ok" if ok_rtl else "error", "ok" if ok_model else "error")
        rows.append((snr_db, rtl_errors, model_errors, frames))
        bound = energy_bound(snr_db, BOUND_FRAMES, np.random.default_rng(1))
        dut._log.info("%+.1f dB per pulse: data frame error rate RTL %d/%d, model %d/%d, %d frames lost before "
                      "the data, energy bound %d/%d", snr_db, rtl_errors, frames, model_errors, frames, lost, bound,
                      BOUND_FRAMES)
    return rows


@cocotb.test(timeout_time=4000, timeout_unit="sec")
async def data_frame_error_rate(dut):
    """Frame error rate of the RTL and of the floating-point model receiver on the same samples."""
    rows = await measure(dut)
    for snr_db, rtl_errors, model_errors, frames in rows:
        assert frames > 0, f"no frame reached the data at {snr_db:+.1f} dB"
        assert consistent(rtl_errors, model_errors, frames), (
            f"at {snr_db:+.1f} dB the RTL lost {rtl_errors} of {frames} frames in the data and the model "
            f"{model_errors}")
