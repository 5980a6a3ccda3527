import cmath
import random

import cocotb
from cocotb.triggers import ClockCycles

from common.records import signed
from common.scenarios import FIELDS, set_fields
from npl_model import attack, ranging, timing
from npl_model.channel import Path
from npl_model.headers import DEFS
from ranging_bench import ExchangeCheck, RangingBench, key_epochs, plain_session
from ranging_scenarios import cycles_of

THIRTY_CM = timing.m_to_ticks(0.30)
ROUND_MS = 1.5
# The short-preamble settings raise the peak factor to 1/4, which hides a path 10 dB under the
# strongest, so the responder is given back the reset value.
RESET_PEAK_FACTOR = [(DEFS.UNIT_FP, FIELDS.FP_PF_LSB, FIELDS.FP_PF_W, 13)]


async def weak_responder_round(dut, ppm_a, ppm_b):
    """One DS-TWR round, initiator on a and responder on b. Every frame toward the responder has its
    first path 10 dB under a path 3 to 10 chips later, and the responder's ToF must lie within 30 cm
    of the channel's delay."""
    bench = RangingBench(dut, ppm_a, ppm_b)
    later = random.uniform(3.0, 10.0)
    bench.link_ab.paths = [Path(0.0, attack.db_gain(-10) * cmath.exp(2j * cmath.pi * random.random())),
                           Path(later * timing.CHIP_S, cmath.exp(2j * cmath.pi * random.random()))]
    session = plain_session(bench.frame)
    bench.max_cycles = cycles_of(session) + 6000
    await bench.bring_up({session.index: session.ident})
    await set_fields(bench.b, RESET_PEAK_FACTOR)
    await bench.start_sessions([session], [session.peer()])
    check = ExchangeCheck(bench, session, key_epochs(session), "a")
    await bench.run(check.complete)
    await ClockCycles(bench.a.clock, 512)
    await bench.run(lambda b: True)

    records = bench.session_records("b", session.index)
    for record in records:
        dut._log.info("responder record %s", record)
    ranges = [r for r in records if r.type == DEFS.RTYPE_RANGE]
    assert ranges, "no RANGE record at the responder"
    record = ranges[-1]
    assert record.status == DEFS.ST_OK, f"responder RANGE record {record}"
    tof = signed(record.words[0], 32)
    true_ticks = ranging.true_tof_ticks(bench.channel_delay_s)
    error = tof / 16 - true_ticks
    dut._log.info("strongest path %.1f chips after the first, ToF %.2f ticks (%.3f m) against the channel's "
                  "%.2f ticks, error %.1f cm", later, tof / 16, timing.ticks_to_m(tof / 16), true_ticks,
                  100 * timing.ticks_to_m(error))
    assert abs(error) <= THIRTY_CM, (
        f"ToF {tof / 16:.2f} ticks against the channel's {true_ticks:.2f} ticks, {100 * timing.ticks_to_m(error):.1f} "
        f"cm off")


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def weak_first_path_round_0ppm(dut):
    await weak_responder_round(dut, 0.0, 0.0)


@cocotb.test(timeout_time=ROUND_MS, timeout_unit="ms")
async def weak_first_path_round_40ppm(dut):
    await weak_responder_round(dut, 40.0, -40.0)
