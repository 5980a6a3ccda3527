import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from common.device import Device
from common.radio import ACTIVE_BITS, CHIP_BITS, SYSTIME_BITS, WEAK_LEVELS, field_value, lane_chips
from common.records import tx_timestamp
from common.scenarios import EPOCH, ROOT_KEY, SESSION, WATCHDOG_CYCLES
from npl_model import crypto, frame, timing
from npl_model.headers import DEFS

TIMEOUT_MS = 5


async def record_transmission(dut, clock, cycles):
    """System time and chip word of every cycle in which the block sends."""
    while True:
        await RisingEdge(clock)
        await ReadOnly()
        bits = str(dut.radio_a.value).translate(WEAK_LEVELS)
        word = field_value(bits[CHIP_BITS])
        active = field_value(bits[ACTIVE_BITS])
        assert word is not None and active is not None, f"radio word unknown: {bits}"
        if active or word:
            cycles.append((field_value(bits[SYSTIME_BITS]), word))


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def transmit_with_record(dut):
    dut.period_a_as.value = round(1e18 * timing.CYCLE_S)
    dut.adc_a_i.value = 0
    dut.adc_a_q.value = 0
    dut.rst_a_n.value = 0
    device = Device(dut, "a", WATCHDOG_CYCLES)
    keys = crypto.kdf(ROOT_KEY, SESSION, EPOCH)
    config = frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=1, sts_key=keys.sts_key,
                               upper96=keys.upper96, sts_counter=0x10, payload=b"gate level")
    await Timer(1, unit="ns")
    await device.hardware_reset()
    sent = []
    cocotb.start_soon(record_transmission(dut, device.clock, sent))

    assert await device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
    await device.program_frame(config)
    await device.load_root_key(ROOT_KEY)
    await device.derive(SESSION, EPOCH)
    dut._log.info("frame format and keys loaded")
    await device.load_payload(config.payload)
    await device.arm_tx(SESSION, config.sts_counter)
    dut._log.info("transmit armed")

    record = await device.wait_record(DEFS.RTYPE_TX)
    assert record.status == DEFS.ST_OK, f"TX record {record}"

    expected = frame.build_chips(config)
    assert sent, "no chip was sent"
    observed = np.concatenate([lane_chips(word)[0] for _, word in sent])
    start = int(np.flatnonzero(observed)[0]) - int(np.flatnonzero(expected.chips)[0])
    assert start >= 0, f"frame starts {-start} chips before its first cycle"
    frame_chips = observed[start:start + len(expected.chips)]
    assert len(frame_chips) == len(expected.chips), f"frame cut short: {len(frame_chips)} chips"
    mismatch = np.flatnonzero(frame_chips != expected.chips)
    assert len(mismatch) == 0, f"{len(mismatch)} chips differ from the model, first at chip {mismatch[0]}"
    assert not observed[start + len(expected.chips):].any(), "chips after the end of the frame"

    rmarker_systime = sent[0][0] + (start + expected.rmarker) * timing.TICKS_PER_CHIP
    assert tx_timestamp(record) == timing.tx_timestamp(rmarker_systime), (
        f"TX timestamp {tx_timestamp(record):#x}, RMARKER sent at {rmarker_systime:#x}")
    dut._log.info("TX record %s", record)
