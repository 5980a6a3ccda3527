import os
from dataclasses import dataclass

import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer

from common.records import RxRecord
from common.scenarios import ADC_WIDTH, SESSION, set_fields
from npl_model import channel, codec, timing
from npl_model.headers import DEFS
from rxfront import LANES, LONGEST_DATA_CYCLES, Playback, Stimulus, frame_faults

FULL = os.environ.get("NPL_RXCLEAN_FULL", "") == "1"

# +12 dB per pulse: 12 LSB pulses with about 2 LSB of noise per rail on the 6-bit converter,
# the same against full scale on a narrower one
AMPLITUDE = 12.0 * 2.0 ** (ADC_WIDTH - 6)
SNR_DB = 12.0

OFFSETS_PPM = (0.0, 20.0, -20.0, 40.0, -40.0)
PREAMBLES = (48, 110)
LONGEST_PAYLOAD = 40

# (K, log2 L) of the clean-frame runs
CLEAN_FORMATS = [(127, 2), (31, 3), (31, 4)]

# Frames played with a fixed lead have their first chip this many cycles after the RX_ARM
# command takes effect. The command acts ARM_TO_SAMPLE_CYCLES before sample 0 of the playback.
WINDOW_LEAD_CYCLES = 40
ARM_TO_SAMPLE_CYCLES = 2

STS_CHECKS = {DEFS.STS_CHK_NONE: "NONE", DEFS.STS_CHK_PASS: "PASS", DEFS.STS_CHK_FAIL: "FAIL",
              DEFS.STS_CHK_UNVERIFIED: "UNVERIFIED"}


@dataclass
class FrameSpec:
    seed: int
    k: int
    l_log2: int
    n_pre: int
    n_sts: int
    length: int
    offset_ppm: float
    fraction: float

    def describe(self):
        return (f"seed {self.seed}: K {self.k}, L {1 << self.l_log2}, NPRE {self.n_pre}, NSTS {self.n_sts}, "
                f"{self.length} bytes, {self.offset_ppm:+.0f} ppm, pulse {self.fraction:.3f} chip after a sample")


def draw_frame(seed, formats=CLEAN_FORMATS, preambles=PREAMBLES, longest_payload=LONGEST_PAYLOAD):
    gen = np.random.default_rng(seed)
    k, l_log2 = formats[int(gen.integers(len(formats)))]
    return FrameSpec(seed=seed, k=k, l_log2=l_log2, n_pre=int(gen.integers(preambles[0], preambles[1] + 1)),
                     n_sts=int(gen.integers(1, 7)), length=int(gen.integers(0, longest_payload + 1)),
                     offset_ppm=float(gen.choice(OFFSETS_PPM)), fraction=float(gen.uniform(0, 1)))


def long_k31_frames(seeds):
    return [draw_frame(seed, formats=[(31, 3), (31, 4)], preambles=(96, 110), longest_payload=8) for seed in seeds]


def seeds_from_env(default):
    """Frame seeds of a run, NPL_RXCLEAN_SEEDS (comma separated) replacing the test's own."""
    text = os.environ.get("NPL_RXCLEAN_SEEDS", "")
    return sorted(int(word) for word in text.split(",") if word.strip()) if text else list(default)


class CleanBench(Playback):
    """The playback bench of the receive front-end tests, with every frame drawn from its own seed."""

    # STS counters of successive seeds, at least the AES blocks of the longest STS apart
    counter_step = 0x40

    def spec_config(self, spec, n_sts=None, code=None):
        # The STS counter follows the seed, so that a frame run alone sends the same STS. Seeds
        # therefore run in rising order, to keep every counter above the floor of the last one.
        self.gen = np.random.default_rng([spec.seed, 1])
        self.counter = 0x100 + self.counter_step * spec.seed - 0x10
        payload = bytes(int(b) for b in self.gen.integers(0, 256, spec.length))
        config = self.frame_config(k=spec.k, l_log2=spec.l_log2, n_pre=spec.n_pre,
                                   n_sts=spec.n_sts if n_sts is None else n_sts, payload=payload)
        if code is not None:
            config.code = list(code)
        return config

    def spec_stimulus(self, spec, config, lead_chips=None):
        return self.stimulus(config, spec.offset_ppm, 0.0, snr_db=SNR_DB, fraction=spec.fraction,
                             amplitude=AMPLITUDE, lead_chips=lead_chips)

    async def run_spec(self, spec, code=None):
        config = self.spec_config(spec, code=code)
        await self.device.program_frame(config)
        stimulus = self.spec_stimulus(spec, config)
        outcome = await self.receive(stimulus)
        return outcome, stimulus

    async def run_spec_with_lead(self, spec, code=None):
        """As run_spec, with the first chip WINDOW_LEAD_CYCLES after the RX_ARM command acts. Also
        returns the cycles from the command's write to sample 0, as the ports showed them."""
        config = self.spec_config(spec, code=code)
        await self.device.program_frame(config)
        stimulus = self.spec_stimulus(spec, config, lead_chips=LANES * (WINDOW_LEAD_CYCLES - ARM_TO_SAMPLE_CYCLES))
        await self.load(stimulus)
        await self.device.arm_rx(SESSION, config.sts_counter, stimulus.cycles)
        armed = self.device.systime
        await self.play()
        arm_to_sample = (self.origin - armed) // timing.TICKS_PER_CYCLE
        hung = await self.wait_rx_done(2 * stimulus.cycles + LONGEST_DATA_CYCLES)
        record = await self.rx_record()
        outcome = self.outcome(record, stimulus, hung is not None)
        if record.status != DEFS.ST_OK:
            outcome.trace = await self.status_trace(record)
        await self.finish_playback()
        return outcome, stimulus, arm_to_sample

    def noise(self, cycles, seed):
        """Converter samples of noise alone at the level of the clean frames."""
        link = channel.ChannelConfig(amplitude=AMPLITUDE, snr_db=SNR_DB, adc_width=ADC_WIDTH, seed=seed)
        i, q, _, _ = channel.transmit(np.zeros(0, dtype=np.int8), link, lead_in_chips=LANES * cycles, tail_chips=0)
        return Stimulus(None, i, q, 0.0, 0.0, 0.0)

    async def wait_irq(self, cycles):
        if not int(self.dut.irq_b.value):
            await First(RisingEdge(self.dut.irq_b), Timer(16 * cycles, unit="ns"))
        return bool(int(self.dut.irq_b.value))

    async def records_after(self, cycles=64):
        await ClockCycles(self.dut.clk_b, cycles)
        return await self.device.drain()


async def clean_run(dut, specs, code=None):
    """Each frame of specs into its own host receive. Fails unless every frame ends OK with its payload
    and its timestamp within 10 cm of the true arrival."""
    bench = CleanBench(dut)
    await bench.start(bench.spec_config(specs[0]))
    faults = []
    for spec in specs:
        outcome, stimulus = await bench.run_spec(spec, code=code)
        found = frame_faults(outcome, stimulus)
        if found:
            model = stimulus.model()
            dut._log.info("%s: %s (model receiver: payload %s, arrival %+.2f chips from the truth)",
                          spec.describe(), outcome.describe(),
                          "right" if model["payload"] == stimulus.config.payload else "wrong",
                          model["arrival_rx_chips"] - stimulus.arrival_chips)
            faults.append(f"{spec.describe()}: {'; '.join(found)}")
        else:
            dut._log.info("%s: %s", spec.describe(), outcome.describe())
    dut._log.info("%d of %d frames wrong", len(faults), len(specs))
    assert not faults, f"{len(faults)} of {len(specs)} frames wrong: " + " | ".join(faults)


def phr_of(payload):
    return codec.phr_word(len(payload))


async def lead_faults(dut, specs, settings, code=None):
    """Each frame of specs into its own host receive, with the given fields written after reset and the
    window opened WINDOW_LEAD_CYCLES before the first chip. Returns, by seed, what was wrong with every
    frame that did not end OK with the PHR and payload of the stimulus and its timestamp within 10 cm of
    the true arrival."""
    bench = CleanBench(dut)
    # an STS of 127 symbols takes 126 blocks
    bench.counter_step = 0x80
    await bench.start(bench.spec_config(specs[0], code=code))
    await set_fields(bench.device, settings)
    faults = {}
    for spec in specs:
        outcome, stimulus, arm_to_sample = await bench.run_spec_with_lead(spec, code=code)
        found = frame_faults(outcome, stimulus)
        if outcome.status == "OK":
            phr = RxRecord(outcome.record).phr
            if phr != phr_of(stimulus.config.payload):
                found.append(f"PHR {phr:#x}, expected {phr_of(stimulus.config.payload):#x}")
        text = f"{spec.describe()}, arm write {arm_to_sample} cycles before sample 0: {outcome.describe()}"
        if outcome.record.length >= DEFS.RX_FIXED_WORDS:
            text += f", STS_CHK {STS_CHECKS[RxRecord(outcome.record).sts_chk]}"
        if found:
            model = stimulus.model()
            dut._log.info("%s (model receiver: payload %s, arrival %+.2f chips from the truth)", text,
                          "right" if model["payload"] == stimulus.config.payload else "wrong",
                          model["arrival_rx_chips"] - stimulus.arrival_chips)
            faults[spec.seed] = f"{spec.describe()}: {'; '.join(found)}"
        else:
            dut._log.info("%s", text)
    dut._log.info("%d of %d frames wrong", len(faults), len(specs))
    return faults


async def lead_run(dut, specs, settings, code=None):
    """lead_faults, failing unless every frame was received."""
    faults = await lead_faults(dut, specs, settings, code)
    assert not faults, f"{len(faults)} of {len(specs)} frames wrong: " + " | ".join(faults.values())


async def wait_phase(bench, phase, cycles):
    """Read the receive phase back to back until it is phase. Returns the cycle of the playback in which
    the read that first saw it was decided."""
    for _ in range(cycles // 3):
        if await bench.phase() == phase:
            return (bench.device.systime - bench.origin) // timing.TICKS_PER_CYCLE
    raise AssertionError(f"receive phase {phase} not reached within {cycles} cycles")


async def zeroize_in_sts(dut, bench, spec, delay):
    """A host receive of the frame of spec, with ZEROIZE issued about delay cycles after the receive
    phase turned to STS. Returns the faults seen at the ports."""
    config = bench.spec_config(spec)
    await bench.start(config)
    stimulus = bench.spec_stimulus(spec, config)
    await bench.load(stimulus)
    await bench.device.arm_rx(SESSION, config.sts_counter, stimulus.cycles + LONGEST_DATA_CYCLES)
    await bench.play()

    # a timer until shortly before the RMARKER, so that no Python runs over the preamble
    await Timer(16 * max(int(stimulus.arrival_chips / LANES) - 64, 0), unit="ns")
    seen = await wait_phase(bench, DEFS.PH_STS, stimulus.cycles)

    # the CTRL write is decided two cycles after it starts and acts one cycle later
    await ClockCycles(dut.clk_b, max(delay - 3, 0))
    await bench.device.command(DEFS.CMD_ZEROIZE)
    taken = (bench.device.systime - bench.origin) // timing.TICKS_PER_CYCLE - 1
    faults = []
    if not await bench.wait_irq(256):
        faults.append("no RX_DONE within 256 cycles of ZEROIZE")
    records = [r for r in await bench.records_after() if r.type == DEFS.RTYPE_RX]
    if [r.status for r in records] != [DEFS.ST_ABORTED]:
        faults.append(f"RX records {[str(r) for r in records]}, expected one ABORTED")
    acq = await bench.device.read_status(DEFS.UNIT_ACQ, 3)
    sts = await bench.device.read_status(DEFS.UNIT_STS, 0)
    if acq >> 31 & 1:
        faults.append("acquisition status: STS coefficients late")
    if sts >> 3 & 1:
        faults.append("STS status: coefficients late")
    dut._log.info("delay %d: the STS phase read in cycle %d of the playback, ZEROIZE in effect in cycle %d: %s",
                  delay, seen, taken, "; ".join(faults) or "one ABORTED record, no late flag")
    await bench.finish_playback()
    return faults
