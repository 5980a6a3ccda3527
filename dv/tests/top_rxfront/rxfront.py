import os
import random
from dataclasses import dataclass

import numpy as np
from cocotb.triggers import ClockCycles, First, ReadOnly, RisingEdge, Timer
from scipy import stats

from common.device import Device
from common.records import RxRecord, signed
from common.scenarios import ADC_WIDTH, CIR_TAPS, EPOCH, ROOT_KEY, SESSION, TS_TOLERANCE_TICKS
from npl_model import channel, crypto, frame, rx as rx_model, timing
from npl_model.headers import DEFS, Defs

FULL = os.environ.get("NPL_RXFRONT_FULL", "") == "1"

REGS = Defs(("npl_defs.vh", "npl_sfd_regs.vh"))

LANES = 8
DEPTH = int(os.environ.get("NPL_DEPTH", "16384"))
SNR_DB = 20.0
AMPLITUDE = 6.0
PPM_MAX = 40.0
PPM_LSB = 2.0**-8
LEAD_CHIPS = (256, 1024)
TAIL_CHIPS = 1024
# a PHR decoded in error can announce 127 bytes, which keep the receiver in DATA this long
LONGEST_DATA_CYCLES = 16 * (44 + 2 * (8 * 127 + 16 + 6))

# supported formats as (K, log2 L)
FORMATS = [(127, 2), (127, 3), (31, 4), (31, 5)]


def allowed_losses(frames, loss_rate, risk):
    """Largest loss count that a receiver losing exactly loss_rate of its frames exceeds with a
    probability of at most risk."""
    return int(stats.binom.ppf(1.0 - risk, frames, loss_rate))


def offset_pair(index, gen):
    """Transmitter and receiver offsets: +40 against -40 ppm and the reverse for the first two
    frames of every four, random pairs within 40 ppm for the other two."""
    if index % 4 < 2:
        return (PPM_MAX, -PPM_MAX) if index % 2 == 0 else (-PPM_MAX, PPM_MAX)
    return float(gen.uniform(-PPM_MAX, PPM_MAX)), float(gen.uniform(-PPM_MAX, PPM_MAX))


@dataclass
class Stimulus:
    config: frame.FrameConfig
    i: np.ndarray
    q: np.ndarray
    arrival_chips: float
    tx_ppm: float
    rx_ppm: float

    @property
    def cycles(self):
        return len(self.i) // LANES

    def model(self):
        """The model receiver on the same samples."""
        return rx_model.receive(self.i + 1j * self.q, self.config)


@dataclass
class Outcome:
    record: object
    status: str
    timestamp_error: int = None
    ppm: float = None
    payload_ok: bool = False
    hung: bool = False
    trace: str = ""

    @property
    def has_timestamp(self):
        return self.timestamp_error is not None

    def describe(self):
        text = "no record, aborted" if self.hung else self.status
        if self.has_timestamp:
            text += f", timestamp error {self.timestamp_error} ticks ({100 * timing.ticks_to_m(self.timestamp_error):.1f} cm)"
        if self.ppm is not None:
            text += f", ppm {self.ppm:+.3f}"
        if self.record is not None and self.status == "OK" and not self.payload_ok:
            text += ", payload wrong"
        return text + self.trace


class Playback:
    """One npl_top instance fed from the sample memory of the wrapper, with reset settings."""

    def __init__(self, dut):
        self.dut = dut
        self.gen = np.random.default_rng(random.getrandbits(32))
        self.device = Device(dut, "b")
        self.keys = crypto.kdf(ROOT_KEY, SESSION, EPOCH)
        self.counter = 0x100
        self.origin = None

    def frame_config(self, k=127, l_log2=2, n_pre=16, n_sts=1, payload=None):
        if payload is None:
            payload = bytes(int(b) for b in self.gen.integers(0, 256, int(self.gen.integers(1, 3))))
        self.counter += 0x10
        return frame.FrameConfig(k=k, l_log2=l_log2, n_pre=n_pre, n_sfd=8, n_sts=n_sts, cir_taps=CIR_TAPS,
                                 sts_key=self.keys.sts_key, upper96=self.keys.upper96, sts_counter=self.counter,
                                 payload=payload)

    async def start(self, config):
        dut = self.dut
        dut.load.value = 0
        dut.start.value = 0
        dut.length.value = 0
        dut.rst_b_n.value = 1
        await Timer(4, unit="ns")
        await self.device.hardware_reset()
        assert await self.device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
        await self.device.program_frame(config)
        await self.device.load_root_key(ROOT_KEY)
        await self.device.derive(SESSION, EPOCH)
        await self.device.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_RX_DONE)

    # stimulus

    def stimulus(self, config, tx_ppm, rx_ppm, snr_db=SNR_DB, fraction=None, tail_chips=TAIL_CHIPS,
                 amplitude=AMPLITUDE, lead_chips=None):
        lead = int(self.gen.integers(*LEAD_CHIPS))
        if lead_chips is not None:
            lead = lead_chips
        fraction = float(self.gen.uniform(0, 1)) if fraction is None else fraction
        built = frame.build_chips(config)
        link = channel.ChannelConfig(amplitude=amplitude, snr_db=snr_db, tx_ppm=tx_ppm, rx_ppm=rx_ppm,
                                     carrier_phase=float(self.gen.uniform(0, 2 * np.pi)), adc_width=ADC_WIDTH,
                                     seed=int(self.gen.integers(1 << 30)))
        tail = tail_chips + (-(lead + len(built.chips) + tail_chips)) % LANES
        start_s = (lead + fraction) * timing.CHIP_S
        i, q, _, _ = channel.transmit(built.chips, link, lead_in_chips=lead, tail_chips=tail, start_s=start_s)
        rmarker_s = start_s + built.rmarker * timing.CHIP_S / (1 + tx_ppm * 1e-6)
        arrival = rmarker_s * (1 + rx_ppm * 1e-6) / timing.CHIP_S
        return Stimulus(config, i, q, arrival, tx_ppm, rx_ppm)

    def write_samples(self, stimulus):
        cycles = stimulus.cycles
        assert cycles <= DEPTH, f"{cycles} cycles do not fit the sample memory"
        mask = (1 << ADC_WIDTH) - 1
        rail = LANES * ADC_WIDTH
        digits = (2 * rail + 3) // 4
        weights = np.array([1 << (ADC_WIDTH * j) for j in range(LANES)], dtype=object)
        i_words = (np.asarray(stimulus.i).reshape(cycles, LANES) & mask).astype(object) @ weights
        q_words = (np.asarray(stimulus.q).reshape(cycles, LANES) & mask).astype(object) @ weights
        with open("samples.hex", "w") as handle:
            for i_word, q_word in zip(i_words, q_words):
                handle.write(f"{(q_word << rail) | i_word:0{digits}x}\n")

    async def load(self, stimulus):
        self.write_samples(stimulus)
        self.dut.load.value = 1
        await RisingEdge(self.dut.clk_b)
        self.dut.load.value = 0
        self.dut.length.value = stimulus.cycles - 1

    async def play(self):
        """Start the loaded samples. Sample 0 is on the converter port in the cycle after the start,
        so the system time of that cycle is the time of sample 0."""
        dut = self.dut
        dut.start.value = 1
        await RisingEdge(dut.clk_b)
        dut.start.value = 0
        await RisingEdge(dut.clk_b)
        await ReadOnly()
        self.origin = self.device.systime
        await RisingEdge(dut.clk_b)

    def expected_timestamp(self, stimulus):
        return int(round(self.origin + stimulus.arrival_chips * timing.TICKS_PER_CHIP)) & timing.TS_MASK

    async def wait_rx_done(self, cycles):
        """Wait on the interrupt alone, so that no Python runs while the samples play. Returns the
        status words of a receive that had to be aborted."""
        dut = self.dut
        if not int(dut.irq_b.value):
            await First(RisingEdge(dut.irq_b), Timer(16 * cycles, unit="ns"))
        hung = None
        if not int(dut.irq_b.value):
            hung = [await self.device.read_status(unit, 0) for unit in (DEFS.UNIT_RRC, DEFS.UNIT_SFD, DEFS.UNIT_TRK)]
            await self.device.command(DEFS.CMD_ABORT)
            await First(RisingEdge(dut.irq_b), Timer(16 * 1000, unit="ns"))
            assert int(dut.irq_b.value), "no RX_DONE interrupt after an abort"
        await self.device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_RX_DONE)
        return hung

    async def rx_record(self):
        for _ in range(8):
            found = [r for r in await self.device.drain() if r.type == DEFS.RTYPE_RX]
            if found:
                return found[0]
            await ClockCycles(self.dut.clk_b, 16)
        raise AssertionError("RX_DONE without an RX record")

    async def finish_playback(self):
        if int(self.dut.running.value):
            await RisingEdge(self.dut.done)

    async def receive(self, stimulus):
        """One frame into a receive armed just before the samples start, with a window as long as
        the samples."""
        timeout_cycles = stimulus.cycles
        await self.load(stimulus)
        await self.device.arm_rx(SESSION, stimulus.config.sts_counter, timeout_cycles)
        await self.play()
        hung = await self.wait_rx_done(stimulus.cycles + timeout_cycles + LONGEST_DATA_CYCLES)
        record = await self.rx_record()
        result = self.outcome(record, stimulus, hung is not None)
        if record.status != DEFS.ST_OK:
            result.trace = await self.status_trace(record)
        await self.finish_playback()
        return result

    async def status_trace(self, record):
        """Status words of the last reception, for the log of a frame that was not received."""
        device = self.device
        acq = await device.read_status(DEFS.UNIT_ACQ, 0)
        trk = await device.read_status(DEFS.UNIT_TRK, 0)
        sfd = await device.read_status(DEFS.UNIT_SFD, 0)
        classes = await device.read_status(DEFS.UNIT_SFD, 3)
        text = (f" [acq tap {acq & 0x3FF}, bin {acq >> 16 & 0x1F}, stored {acq >> 24 & 0x1F}; trk locked "
                f"{trk >> 16 & 1}, fine {trk >> 17 & 1}, ppm {signed(trk, 16) * PPM_LSB:+.2f}; sfd committed "
                f"{sfd >> 8 & 0xFF}, slips {signed(sfd >> 16, 8)}, accumulated {sfd >> 24}; classified "
                f"{classes & 0xFF} +1, {classes >> 8 & 0xFF} -1, {classes >> 16 & 0xFF} 0")
        if record.length >= DEFS.RX_FIXED_WORDS:
            rx = RxRecord(record)
            text += (f"; first path {rx.fp_tap}, peak {rx.peak_tap}, powers {rx.fp_power}/{rx.peak_power}, "
                     f"STS delta {rx.sts_delta}")
        return text + "]"

    def outcome(self, record, stimulus, hung=False):
        result = Outcome(record, record.status_name, hung=hung)
        if record.length >= DEFS.RX_FIXED_WORDS:
            rx = RxRecord(record)
            result.timestamp_error = timing.ts_diff(rx.timestamp, self.expected_timestamp(stimulus))
            result.ppm = rx.ppm_raw * PPM_LSB
            result.payload_ok = (record.status == DEFS.ST_OK and rx.payload == stimulus.config.payload
                                 and not rx.crc_error and not rx.phr_error)
        return result

    async def phase(self):
        status = await self.device.read_status(DEFS.UNIT_SFD, 0)
        return (status >> REGS.SFD_ST_PHASE_LSB) & ((1 << DEFS.PH_W) - 1)


def frame_faults(outcome, stimulus, check_ppm=False, ppm_tolerance=None):
    """What is wrong with one received frame, against the frame model and the true arrival."""
    faults = []
    if outcome.status != "OK":
        faults.append(f"status {outcome.describe()}")
        return faults
    if not outcome.payload_ok:
        faults.append("payload or CRC wrong")
    if not outcome.has_timestamp or abs(outcome.timestamp_error) > TS_TOLERANCE_TICKS:
        faults.append(f"timestamp {outcome.timestamp_error} ticks from the true arrival")
    if check_ppm:
        truth = stimulus.tx_ppm - stimulus.rx_ppm
        if outcome.ppm is None or abs(outcome.ppm - truth) > ppm_tolerance:
            faults.append(f"ppm {outcome.ppm} against {truth:+.1f}")
    return faults
