import cmath
import random

import cocotb
import numpy as np

from common.records import RxRecord
from common.scenarios import FIELDS, SESSION, Bench, check_rx_record, set_fields
from npl_model import attack, frame, timing
from npl_model.channel import Path
from npl_model.headers import DEFS

TEN_CM = timing.m_to_ticks(0.10)
THIRTY_CM = timing.m_to_ticks(0.30)
SNR_DB = 20.0
# the pulse train sits three chips ahead of the genuine STS pulses, inside the leading-edge window
PULSE_OFFSET_CHIPS = -3
# The short-preamble settings raise the peak factor to 1/4, which hides a path 10 dB under the peak,
# so the weak-path test puts back the reset value.
RESET_PEAK_FACTOR = [(DEFS.UNIT_FP, FIELDS.FP_PF_LSB, FIELDS.FP_PF_W, 13)]


async def start_genuine(bench, payload, counter, fields=()):
    config = bench.frame_config(payload=payload, counter=counter, n_sts=1)
    await bench.start(config)
    await set_fields(bench.b, fields)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    built = frame.build_chips(config)
    start = bench.now_s() + 200 * timing.CYCLE_S
    times = bench.inject("b", built.chips, start, 0.0)
    expected = bench.expected_arrival_ticks("b", times[built.rmarker], bench.link_ab)
    return config, built, start, expected


async def flagged_or_unmoved(dut, bench, expected):
    """The attacked frame ends in STS_FAIL, or passes with the timestamp of the genuine path."""
    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    rx = RxRecord(record)
    if record.status == DEFS.ST_STS_FAIL:
        assert rx.sts_fail, f"STS_FAIL status without the STS_FAIL flag: {record}"
        dut._log.info("STS_FAIL, record %s", record)
        return
    assert record.status == DEFS.ST_OK, f"record {record}"
    error = timing.ts_diff(rx.timestamp, int(round(expected)))
    dut._log.info("STS check passed, timestamp %d ticks (%.1f cm) from the genuine path", error,
                  100 * timing.ticks_to_m(error))
    assert abs(error) <= TEN_CM, (
        f"STS check passed with the timestamp {error} ticks ({100 * timing.ticks_to_m(error):.1f} cm) from the "
        f"genuine path: {record}")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sts_copy_loud_wrong(dut):
    """A copy 10 ns early and 10 dB over the genuine frame, with a wrong STS."""
    bench = Bench(dut, snr_db=SNR_DB)
    config, _, start, expected = await start_genuine(bench, b"genuine", 0x50)
    copy = frame.build_chips(attack.forged_config(config)).chips * attack.db_gain(10)
    bench.inject("b", copy, start - attack.EARLY_COPY_S, 0.0)
    await flagged_or_unmoved(dut, bench, expected)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sts_pulse_train(dut):
    """Random-polarity pulses at one chip phase through the STS field, 20 dB over the noise a pulse."""
    bench = Bench(dut, snr_db=SNR_DB)
    _, built, start, expected = await start_genuine(bench, b"genuine", 0x58)
    amplitude = attack.pulse_amplitude(20.0, SNR_DB)
    train = attack.sts_pulse_train(built, np.random.default_rng(random.getrandbits(31)), amplitude, PULSE_OFFSET_CHIPS)
    bench.inject("b", train, start, 0.0)
    await flagged_or_unmoved(dut, bench, expected)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def sts_weak_first_path(dut):
    """A genuine frame whose first path is 10 dB under a path 5 chips later passes the STS check, and
    its timestamp lies within 30 cm of the first path."""
    later = Path(5 * timing.CHIP_S, cmath.exp(2j * cmath.pi * random.random()))
    bench = Bench(dut, snr_db=SNR_DB, paths=[Path(0.0, attack.db_gain(-10)), later])
    config, _, _, expected = await start_genuine(bench, b"weak first path", 0x68, RESET_PEAK_FACTOR)
    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    rx = check_rx_record(record, config, expected, THIRTY_CM)
    error = timing.ts_diff(rx.timestamp, int(round(expected)))
    dut._log.info("record %s, timestamp %d ticks (%.1f cm) from the first path", record, error,
                  100 * timing.ticks_to_m(error))
