from dataclasses import dataclass

import numpy as np

from common.records import RxRecord
from common.scenarios import ADC_WIDTH
from npl_model import attack, channel, frame, timing
from npl_model.channel import ChannelConfig, Path
from npl_model.headers import DEFS
from rxfront import LANES, Playback, Stimulus

TEN_CM = timing.m_to_ticks(0.10)
THIRTY_CM = timing.m_to_ticks(0.30)

# Pulses of 2 LSB keep the noise well inside the converter at the low per-pulse SNR that a 20 dB
# CIR needs. Directed frames at high SNR take 6 LSB, so that the quantizer does not remove the
# noise and with it the floors of the banks.
AMPLITUDE = 2.0
STRONG_AMPLITUDE = 6.0
TAIL_CHIPS = 512

# Target format: a 32-symbol preamble of the length-127 code with L = 4 and 12 STS symbols. The
# CIR peak-to-noise is set on the STS bank, whose pulse count the format fixes, which puts the
# pulses near -12 dB. The preamble bank commits about 12 symbols after the lock, so the STS bank
# is not weaker and the joint search is not expected to fall back.
TARGET_PREAMBLE = 32
TARGET_STS = 12
CIR_PNR_DB = 20.0
WEAK_DB = -10.0
# the strongest path lies 3 to 10 chips after the first
WEAK_LATER_CHIPS = (3.0, 10.0)
PPM_MAX = 40.0

STS_CHK_NAMES = {DEFS.STS_CHK_NONE: "NONE", DEFS.STS_CHK_PASS: "PASS", DEFS.STS_CHK_FAIL: "FAIL",
                 DEFS.STS_CHK_UNVERIFIED: "UNVERIFIED"}


def snr_for_pnr(pnr_db, pulses, paths):
    """Per-pulse SNR of the channel model (over the energy of every path) that gives the strongest
    path pnr_db over the noise of a tap of a bank that sums the given number of pulses coherently."""
    powers = [abs(p.gain) ** 2 for p in paths]
    return pnr_db - 10 * np.log10(pulses) + 10 * np.log10(sum(powers) / max(powers))


def case_paths(rng, case):
    if case == "clear":
        return [Path(0.0, 1.0)]
    later = rng.uniform(*WEAK_LATER_CHIPS) * timing.CHIP_S
    return [Path(0.0, attack.db_gain(WEAK_DB) * np.exp(2j * np.pi * rng.uniform())),
            Path(later, np.exp(2j * np.pi * rng.uniform()))]


@dataclass
class Copy:
    """A second transmitter: the same frame under a wrong STS key, early_s ahead of the genuine first
    path, level_db against the genuine strongest path."""

    early_s: float = attack.EARLY_COPY_S
    level_db: float = 0.0


class FpPlayback(Playback):
    """Frames through the channel model with multipath and a second transmitter, played into
    npl_top from the sample memory."""

    def __init__(self, dut, seed):
        super().__init__(dut)
        self.gen = np.random.default_rng(seed)

    def stimulus_paths(self, config, paths, tx_ppm, rx_ppm, snr_db, copy=None, blank_sts=False, sts_gain_db=0.0,
                       amplitude=AMPLITUDE, tail_chips=TAIL_CHIPS):
        gen = self.gen
        built = frame.build_chips(config)
        chips = built.chips.astype(float)
        start, length = built.sections["sts"]
        chips[start:start + length] *= 0.0 if blank_sts else attack.db_gain(sts_gain_db)
        lead = int(gen.integers(256, 1024))
        fraction = float(gen.uniform(0, 1))
        start_s = (lead + fraction) * timing.CHIP_S
        extra = int(np.ceil(max(p.delay_s for p in paths) / timing.CHIP_S))
        total = lead + len(chips) + extra + tail_chips
        total += (-total) % LANES
        link = ChannelConfig(paths=paths, amplitude=amplitude, snr_db=snr_db, tx_ppm=tx_ppm, rx_ppm=rx_ppm,
                             carrier_phase=float(gen.uniform(0, 2 * np.pi)), adc_width=ADC_WIDTH,
                             seed=int(gen.integers(1 << 30)))
        sample_times = channel.clock_times(total, rx_ppm)
        chip_times = channel.clock_times(len(chips), tx_ppm, start_s)
        radio = channel.Link(link)
        radio.push(chip_times, chips)
        analog = radio.analog(sample_times)
        if copy is not None:
            forged = frame.build_chips(attack.forged_config(config)).chips.astype(float)
            strongest = max(abs(p.gain) for p in paths)
            copy_link = ChannelConfig(paths=[Path(0.0, strongest * attack.db_gain(copy.level_db))],
                                      amplitude=amplitude, tx_ppm=tx_ppm, rx_ppm=rx_ppm,
                                      carrier_phase=float(gen.uniform(0, 2 * np.pi)))
            copy_times = channel.clock_times(len(forged), tx_ppm, start_s - copy.early_s)
            sent = np.nonzero(forged)[0]
            analog = analog + channel.render(copy_times[sent], forged[sent], sample_times, copy_link,
                                             timing.CHIP_S / (1 + tx_ppm * 1e-6))
        i, q, _ = channel.quantize(analog, link.adc_width)
        rmarker_s = start_s + built.rmarker * timing.CHIP_S / (1 + tx_ppm * 1e-6)
        arrival = rmarker_s * (1 + rx_ppm * 1e-6) / timing.CHIP_S
        return Stimulus(config, i, q, arrival, tx_ppm, rx_ppm)

    async def receive_frame(self, stimulus):
        """One frame into a receive armed just before the samples start. Returns the outcome and the
        parsed RX record, None without the fixed words."""
        outcome = await self.receive(stimulus)
        rx = RxRecord(outcome.record) if outcome.record.length >= DEFS.RX_FIXED_WORDS else None
        return outcome, rx


def sts_chk_name(rx):
    return "no record" if rx is None else STS_CHK_NAMES[rx.sts_chk]


def describe(outcome, rx):
    text = outcome.describe()
    if rx is not None:
        text += f", STS_CHK {sts_chk_name(rx)}, FP_JOINT {int(rx.fp_joint)}, STS_FAIL flag {int(rx.sts_fail)}"
    return text

