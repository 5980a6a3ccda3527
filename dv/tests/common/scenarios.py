import os
import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from npl_model import channel, crypto, frame, timing
from npl_model.channel import ChannelConfig, Path
from npl_model.headers import DEFS, Defs

from .device import Device
from .radio import LINE_DELAY_S, Radio
from .records import RxRecord, tx_timestamp

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))
TS_TOLERANCE_TICKS = timing.m_to_ticks(0.10)
ROOT_KEY = bytes.fromhex("3c4fcf098815f7aba6d2ae2816157e2b")
SESSION = 0
EPOCH = 0x00000101
WATCHDOG_CYCLES = 40000
SRST_CYCLES = 16

FIELDS = Defs(("npl_defs.vh", "npl_regs.vh", "npl_acq_regs.vh", "npl_trk_regs.vh", "npl_sfd_regs.vh",
               "npl_fp_regs.vh"))

# A 16-symbol preamble needs these receive settings, or accumulation starts after the SFD has
# gone by. The peak factor is the model receiver's 1/4, which keeps the first path off the first
# sidelobe of the reference pulse on these single-path channels.
SHORT_PREAMBLE = [
    (DEFS.UNIT_ACQ, FIELDS.ACQ_NMIN_LSB, FIELDS.ACQ_NMIN_W, 4),
    (DEFS.UNIT_TRK, FIELDS.TRK_FINE_PAIRS_LSB, FIELDS.TRK_FINE_PAIRS_W, 0),
    (DEFS.UNIT_TRK, FIELDS.TRK_ZK_SKIP_LSB, FIELDS.TRK_ZK_SKIP_W, 0),
    (DEFS.UNIT_SFD, FIELDS.SFD_ACC_SKIP_LSB, FIELDS.SFD_ACC_SKIP_W, 1),
    (DEFS.UNIT_FP, FIELDS.FP_PF_LSB, FIELDS.FP_PF_W, 64),
]


async def set_fields(device, fields):
    for unit, lsb, width, value in fields:
        word = lsb // 32
        shift = lsb % 32
        mask = ((1 << width) - 1) << shift
        old = await device.apb.read(DEFS.UNIT_BASE + unit * DEFS.UNIT_STRIDE + 4 * word)
        await device.write_unit(unit, word, (old & ~mask) | (value << shift))


class Bench:
    def __init__(self, dut, ppm_a=0.0, ppm_b=0.0, snr_db=20.0, paths=None, seed=None):
        self.dut = dut
        seed = seed if seed is not None else random.getrandbits(31)
        self.rng = random.Random(seed)
        paths = paths or [Path(0.0, 1.0)]
        self.link_ab = ChannelConfig(paths=paths, amplitude=6.0, snr_db=snr_db, tx_ppm=ppm_a, rx_ppm=ppm_b,
                                     carrier_phase=self.rng.uniform(0, 2 * np.pi), adc_width=ADC_WIDTH,
                                     seed=self.rng.getrandbits(31))
        self.link_ba = ChannelConfig(paths=paths, amplitude=6.0, snr_db=snr_db, tx_ppm=ppm_b, rx_ppm=ppm_a,
                                     carrier_phase=self.rng.uniform(0, 2 * np.pi), adc_width=ADC_WIDTH,
                                     seed=self.rng.getrandbits(31))
        self.a = Device(dut, "a", WATCHDOG_CYCLES)
        self.b = Device(dut, "b", WATCHDOG_CYCLES)
        self.radio = Radio(dut, self.a, self.b, self.link_ab, self.link_ba, ADC_WIDTH)
        self.keys = crypto.kdf(ROOT_KEY, SESSION, EPOCH)
        dut.period_a_as.value = round(1e18 * timing.CYCLE_S / (1 + ppm_a * 1e-6))
        dut.period_b_as.value = round(1e18 * timing.CYCLE_S / (1 + ppm_b * 1e-6))
        dut.start_b_as.value = self.rng.randrange(1, round(1e18 * timing.CYCLE_S))
        for side in "ab":
            getattr(dut, f"adc_{side}_i").value = 0
            getattr(dut, f"adc_{side}_q").value = 0
            getattr(dut, f"rst_{side}_n").value = 0

    def frame_config(self, payload=b"nopal frame", counter=0x10, n_sts=1, key=None):
        keys = key or self.keys
        return frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=n_sts, cir_taps=CIR_TAPS,
                                 sts_key=keys.sts_key, upper96=keys.upper96, sts_counter=counter,
                                 payload=payload)

    async def start(self, config):
        await Timer(1, unit="ns")
        resets = [cocotb.start_soon(self.a.hardware_reset()), cocotb.start_soon(self.b.hardware_reset())]
        for task in resets:
            await task
        cocotb.start_soon(self.radio.run("a"))
        cocotb.start_soon(self.radio.run("b"))
        for device in (self.a, self.b):
            assert await device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
            await device.program_frame(config)
            await set_fields(device, SHORT_PREAMBLE)
            await device.load_root_key(ROOT_KEY)
            await device.derive(SESSION, EPOCH)
            sets = await device.read_status(DEFS.UNIT_KEY, 1)
            device.dut._log.info("%s key sets: ready %02x pending %02x active %02x", device.side, sets & 0xFF,
                                 (sets >> 8) & 0xFF, (sets >> 16) & 0xFF)

    # expected values

    def rmarker_time_s(self, tx_frame, config):
        """Physical send time of the RMARKER chip of a recorded transmission."""
        expected = frame.build_chips(config)
        observed = np.array(tx_frame["chips"])
        first = int(np.flatnonzero(observed)[0])
        start = first - int(np.flatnonzero(expected.chips)[0])
        return tx_frame["start"] + (start + expected.rmarker) * self.radio.a.period_s / 8, start

    def check_tx_chips(self, tx_frame, config):
        expected = frame.build_chips(config).chips
        observed = np.array(tx_frame["chips"])
        first = int(np.flatnonzero(observed)[0]) - int(np.flatnonzero(expected)[0])
        sent = observed[first:first + len(expected)]
        mismatch = np.flatnonzero(sent != expected[:len(sent)])
        assert len(sent) == len(expected), f"frame cut short: {len(sent)} of {len(expected)} chips"
        assert len(mismatch) == 0, (
            f"{len(mismatch)} chips differ from the model, first at chip {mismatch[0]} "
            f"(expected {expected[mismatch[0]]}, sent {sent[mismatch[0]]})")
        assert not observed[first + len(expected):].any(), "chips after the end of the frame"

    def expected_arrival_ticks(self, side, send_time_s, config_link):
        arrival = send_time_s + LINE_DELAY_S + config_link.first_path_delay_s
        return self.radio.systime_at(side, arrival)

    def inject(self, side, chips, start_s, ppm):
        """The model's own transmitter, sending straight into the link toward one instance.

        Returns the send time of every chip."""
        times = channel.clock_times(len(chips), ppm, start_s)
        self.radio.link[side].push(times + LINE_DELAY_S, chips)
        return times

    def now_s(self):
        return get_sim_time("fs") * 1e-15


def check_rx_record(record, config, expected_ts=None, ts_tolerance=TS_TOLERANCE_TICKS):
    assert record.type == DEFS.RTYPE_RX, f"record {record}"
    assert record.status == DEFS.ST_OK, f"RX status {record.status_name}, record {record}"
    rx = RxRecord(record)
    assert rx.phr == len(config.payload), f"PHR {rx.phr:#x}, expected {len(config.payload)}"
    assert rx.payload_length == len(config.payload)
    assert rx.payload == config.payload, f"payload {rx.payload!r}, expected {config.payload!r}"
    assert not rx.crc_error and not rx.phr_error and not rx.sts_fail
    assert rx.fp_tap <= rx.peak_tap, f"first path {rx.fp_tap} after peak {rx.peak_tap}"
    if expected_ts is not None:
        error = timing.ts_diff(rx.timestamp, int(round(expected_ts)))
        assert abs(error) <= ts_tolerance, (
            f"timestamp {rx.timestamp:#x} is {error} ticks ({timing.ticks_to_m(error):.3f} m) from the "
            f"true arrival {int(round(expected_ts)):#x}")
    return rx


async def wait_in_air(bench, cycles):
    """Wait until instance a has been sending its first frame for the given number of its cycles."""
    for _ in range(WATCHDOG_CYCLES):
        await RisingEdge(bench.a.clock)
        if len(bench.radio.a.tx_cycles) >= cycles:
            return
    await bench.a.drain()
    records = " ".join(str(r) for r in bench.a.records)
    raise AssertionError(f"a never sent {cycles} cycles of a frame (a records: {records or 'none read'})")


async def first_frame(dut, ppm_a, ppm_b):
    bench = Bench(dut, ppm_a, ppm_b)
    config = bench.frame_config(payload=b"first frame!")
    await bench.start(config)

    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)

    tx_record = await bench.a.wait_record(DEFS.RTYPE_TX)
    assert tx_record.status == DEFS.ST_OK, f"TX record {tx_record}"
    frames = bench.radio.transmissions("a")
    assert len(frames) == 1, f"{len(frames)} transmissions seen"
    bench.check_tx_chips(frames[0], config)
    send_s, offset = bench.rmarker_time_s(frames[0], config)
    rmarker_systime = frames[0]["systime"] + (offset + frame.build_chips(config).rmarker) * timing.TICKS_PER_CHIP
    assert tx_timestamp(tx_record) == timing.tx_timestamp(rmarker_systime), (
        f"TX timestamp {tx_timestamp(tx_record):#x}, RMARKER sent at {rmarker_systime:#x}")

    rx_record = await bench.b.wait_record(DEFS.RTYPE_RX)
    expected = bench.expected_arrival_ticks("b", send_s, bench.link_ab)
    rx = check_rx_record(rx_record, config, expected)
    if ppm_a != ppm_b:
        assert rx.ppm_raw != 0, "clock offset estimate is zero"
    dut._log.info("B record %s, ppm field %d", rx_record, rx.ppm_raw)


async def hardware_reset_mid_frame(dut, victim):
    bench = Bench(dut)
    config = bench.frame_config(payload=bytes(range(20)))
    await bench.start(config)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)

    device = bench.a if victim == "a" else bench.b
    await wait_in_air(bench, 1000)
    if victim == "b":
        assert int(dut.rx_en_b.value), "receive window closed before the reset"
    device.reset_n.value = 0
    device.apb.idle()
    await ClockCycles(device.clock, 3)
    await Timer(bench.rng.randrange(100, 15000), unit="ps")
    device.reset_n.value = 1
    await RisingEdge(device.clock)
    await RisingEdge(device.clock)

    # access in the first cycle after the block leaves reset
    data, error = await device.apb.transfer(DEFS.REG_ID, aligned=False)
    assert error is False and data == DEFS.ID_VALUE, f"ID read after reset gave {data}, pslverr {error}"
    level = await device.apb.read(DEFS.REG_FIFO_LEVEL)
    assert level == 0x02000000, f"FIFO_LEVEL {level:#x} after reset"
    if victim == "a":
        assert not int(dut.tx_active_a.value), "still transmitting after reset"
    await device.program_frame(config)
    await set_fields(device, SHORT_PREAMBLE)
    await device.load_root_key(ROOT_KEY)
    await device.derive(SESSION, EPOCH)

    # the other end still ends its own operation with exactly one record
    other = bench.b if victim == "a" else bench.a
    kind = DEFS.RTYPE_RX if victim == "a" else DEFS.RTYPE_TX
    record = await other.wait_record(kind)
    dut._log.info("%s record after %s reset: %s", other.side, victim, record)


async def soft_reset_mid_frame(dut):
    bench = Bench(dut)
    config = bench.frame_config(payload=bytes(range(30)))
    await bench.start(config)
    await bench.b.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_SRST_DONE)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)

    await wait_in_air(bench, 1200)
    await bench.b.command(DEFS.CMD_SRST)
    await First(RisingEdge(dut.irq_b), ClockCycles(bench.b.clock, 4 * SRST_CYCLES))
    if not int(dut.irq_b.value):
        irq_status = await bench.b.apb.read(DEFS.REG_IRQ_STATUS)
        status = await bench.b.apb.read(DEFS.REG_STATUS)
        raise AssertionError(f"no SRST_DONE interrupt within {4 * SRST_CYCLES} cycles of the soft reset "
                             f"(IRQ_STATUS {irq_status:#x}, STATUS {status:#x})")

    # datapath resource in the first cycle after the reset ends
    _, error = await bench.b.apb.transfer(DEFS.TXBUF_BASE, 0x5A5A5A5A, aligned=False)
    assert error is False, "transmit buffer write refused right after the soft reset"
    status = await bench.b.apb.read(DEFS.REG_STATUS)
    assert not status >> DEFS.STATUS_SRST & 1

    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    assert record.status == DEFS.ST_ABORTED, f"record {record}"
    more = await bench.b.drain()
    assert not [r for r in more if r.type == DEFS.RTYPE_RX], "second RX record for one receive"

    # the radio works again
    config2 = bench.frame_config(payload=b"after srst", counter=0x40)
    await bench.a.wait_record(DEFS.RTYPE_TX)
    await bench.b.arm_rx(SESSION, config2.sts_counter, 20000)
    await bench.a.load_payload(config2.payload)
    await bench.a.arm_tx(SESSION, config2.sts_counter)
    check_rx_record(await bench.b.wait_record(DEFS.RTYPE_RX), config2)


async def abort_in_sts(dut):
    bench = Bench(dut)
    config = bench.frame_config(payload=b"aborted", counter=0x20, n_sts=2)
    await bench.start(config)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)

    # wait until the receiver is inside the first STS symbol
    built = frame.build_chips(config)
    await wait_in_air(bench, (built.rmarker + config.sts_symbol_chips // 2) // 8)
    await Timer(LINE_DELAY_S * 1e9 + 20, unit="ns")
    await bench.b.command(DEFS.CMD_ABORT)
    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    assert record.status == DEFS.ST_ABORTED, f"record {record}"

    # a new frame at once, with fresh counters
    config2 = bench.frame_config(payload=b"next frame", counter=0x30, n_sts=2)
    await bench.b.arm_rx(SESSION, config2.sts_counter, 20000)
    await bench.a.wait_record(DEFS.RTYPE_TX)
    await bench.a.load_payload(config2.payload)
    await bench.a.arm_tx(SESSION, config2.sts_counter)
    check_rx_record(await bench.b.wait_record(DEFS.RTYPE_RX), config2)


async def sts_early_copy(dut, forged, ppm_tx=0.0, ppm_rx=0.0):
    bench = Bench(dut, ppm_tx, ppm_rx)
    config = bench.frame_config(payload=b"genuine", counter=0x50)
    await bench.start(config)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    genuine = frame.build_chips(config).chips
    start = bench.now_s() + 200 * timing.CYCLE_S
    times = bench.inject("b", genuine, start, ppm_tx)
    if forged:
        wrong = crypto.SessionKeys(bytes(16), bytes(16), bytes(16), bench.keys.upper96)
        copy = frame.build_chips(bench.frame_config(payload=b"genuine", counter=0x50, key=wrong)).chips
        bench.inject("b", copy, start - 10e-9, ppm_tx)
    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    rx = RxRecord(record)
    dut._log.info("record %s, sts delta %d ticks", record, rx.sts_delta if record.length else 0)
    if forged:
        assert record.status == DEFS.ST_STS_FAIL and rx.sts_fail, f"early copy not flagged: {record}"
        assert rx.payload == config.payload
    else:
        expected = bench.expected_arrival_ticks("b", times[frame.build_chips(config).rmarker], bench.link_ab)
        check_rx_record(record, config, expected)


async def sfd_never_comes(dut):
    bench = Bench(dut)
    config = bench.frame_config()
    await bench.start(config)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    preamble = np.tile(frame.preamble_symbol(config), 250)
    bench.inject("b", preamble, bench.now_s() + 100 * timing.CYCLE_S, 0.0)
    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    assert record.status == DEFS.ST_SFD_TIMEOUT and record.length == 0, f"record {record}"
    await ClockCycles(bench.b.clock, len(preamble) // 8 + 200)
    extra = [r for r in await bench.b.drain() if r.type == DEFS.RTYPE_RX]
    assert not extra, f"more RX records after the timeout: {[str(r) for r in extra]}"


async def one_sts_symbol(dut):
    bench = Bench(dut)
    config = bench.frame_config(payload=bytes(range(40, 57)), counter=0x60, n_sts=1)
    await bench.start(config)
    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)
    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    rx = check_rx_record(record, config)
    delta_max = 0x0100
    assert rx.sts_delta <= delta_max, f"STS first path {rx.sts_delta} ticks after the preamble's"
