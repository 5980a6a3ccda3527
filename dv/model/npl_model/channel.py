import bisect
from dataclasses import dataclass, field

import numpy as np

from . import pulse, timing

GAIN_STEP_DB = 1.0
GAIN_REFERENCE_CODE = 32
LANES = 8

# Noise is drawn ahead in blocks. The normal stream of a generator does not depend on how
# its draws are split, so the samples are those of one draw per call.
NOISE_BLOCK = 1 << 14
QUIET_CYCLES = 256


@dataclass
class Path:
    delay_s: float
    gain: complex = 1.0


@dataclass
class Tone:
    offset_hz: float
    amplitude: float
    phase: float = 0.0


@dataclass
class ChannelConfig:
    """One direction of the link. Amplitudes are in converter LSBs at the reference gain code."""

    paths: list = field(default_factory=lambda: [Path(0.0, 1.0)])
    amplitude: float = 6.0
    snr_db: float = None
    tx_ppm: float = 0.0
    rx_ppm: float = 0.0
    carrier_phase: float = 0.0
    tone: Tone = None
    adc_width: int = 6
    seed: int = 1

    @property
    def carrier_offset_hz(self):
        """Carrier of the transmitter less the receiver's own, as seen at baseband."""
        return timing.CARRIER_HZ * (self.tx_ppm - self.rx_ppm) * 1e-6

    @property
    def pulse_energy(self):
        return self.amplitude**2 * sum(abs(p.gain) ** 2 for p in self.paths)

    @property
    def noise_sigma(self):
        """Per-rail noise deviation for the stated per-pulse SNR (Es/N0 at one sample per chip)."""
        if self.snr_db is None:
            return 0.0
        n0 = self.pulse_energy / 10 ** (self.snr_db / 10)
        return np.sqrt(n0 / 2)

    @property
    def first_path_delay_s(self):
        return min(p.delay_s for p in self.paths)


def gain_factor(code):
    return 10 ** ((int(code) - GAIN_REFERENCE_CODE) * GAIN_STEP_DB / 20)


def quantize(samples, width, gain_code=GAIN_REFERENCE_CODE):
    """Round each rail and clip it to the signed converter range."""
    scaled = np.asarray(samples) * gain_factor(gain_code)
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    i = np.clip(np.round(scaled.real), low, high).astype(np.int64)
    q = np.clip(np.round(scaled.imag), low, high).astype(np.int64)
    clipped = (np.abs(scaled.real) > high + 0.5) | (np.abs(scaled.imag) > high + 0.5)
    return i, q, clipped


def render(chip_times, chip_values, sample_times, config, chip_period=timing.CHIP_S):
    """Noise-free received baseband at sample_times from the nonzero chips given with their times."""
    chip_times = np.asarray(chip_times, dtype=float)
    chip_values = np.asarray(chip_values, dtype=float)
    sample_times = np.asarray(sample_times, dtype=float)
    out = np.zeros(len(sample_times), dtype=complex)
    if len(chip_times) == 0 or len(sample_times) == 0:
        return out
    reach = pulse.SPAN_CHIPS * chip_period
    for path in config.paths:
        local = sample_times - path.delay_s
        low = np.searchsorted(chip_times, local - reach, side="left")
        high = np.searchsorted(chip_times, local + reach, side="right")
        width = int(np.max(high - low)) if len(low) else 0
        if width == 0:
            continue
        index = low[:, None] + np.arange(width)[None, :]
        valid = index < high[:, None]
        index = np.minimum(index, len(chip_times) - 1)
        offsets = (local[:, None] - chip_times[index]) / chip_period
        contribution = np.where(valid, chip_values[index] * pulse.shape(offsets), 0.0)
        out += path.gain * contribution.sum(axis=1)
    out *= config.amplitude
    out *= np.exp(1j * (2 * np.pi * config.carrier_offset_hz * sample_times + config.carrier_phase))
    return out


class Link:
    """One direction of the radio link, fed chip by chip and sampled at the receiver's instants.

    Times are absolute seconds of the shared simulation time.
    """

    def __init__(self, config):
        self.config = config
        self.rng = np.random.default_rng(config.seed)
        self.chip_times = []
        self.chip_values = []
        self.chip_period = timing.CHIP_S / (1 + config.tx_ppm * 1e-6)
        self.clip_count = 0
        self.normals = np.empty(0)
        self.normal_index = 0
        self.quiet = None

    def push(self, times, values):
        """Add chips; a second transmitter's chips may arrive out of time order."""
        for t, v in zip(times, values):
            if not v:
                continue
            if self.chip_times and t < self.chip_times[-1]:
                index = bisect.bisect_right(self.chip_times, float(t))
                self.chip_times.insert(index, float(t))
                self.chip_values.insert(index, float(v))
            else:
                self.chip_times.append(float(t))
                self.chip_values.append(float(v))

    def forget_before(self, time_s):
        keep = bisect.bisect_left(self.chip_times, time_s - 2 * pulse.SPAN_CHIPS * timing.CHIP_S
                                  - max(p.delay_s for p in self.config.paths))
        if keep > 4096:
            del self.chip_times[:keep]
            del self.chip_values[:keep]

    def reserve_normals(self, count):
        if self.normal_index + count > len(self.normals):
            fresh = self.rng.standard_normal(max(count, NOISE_BLOCK))
            self.normals = np.concatenate([self.normals[self.normal_index:], fresh])
            self.normal_index = 0
            self.quiet = None

    def draw_normals(self, count):
        self.reserve_normals(count)
        values = self.normals[self.normal_index:self.normal_index + count]
        self.normal_index += count
        return values

    def chip_span(self, first_s, last_s):
        """Index range of the chips that reach any sample between first_s and last_s."""
        reach = pulse.SPAN_CHIPS * timing.CHIP_S
        delays = [p.delay_s for p in self.config.paths]
        low = bisect.bisect_left(self.chip_times, first_s - max(delays) - reach)
        high = bisect.bisect_right(self.chip_times, last_s - min(delays) + reach)
        return low, high

    def analog(self, sample_times):
        sample_times = np.asarray(sample_times, dtype=float)
        low, high = self.chip_span(sample_times.min(), sample_times.max())
        if high > low:
            signal = render(self.chip_times[low:high], self.chip_values[low:high], sample_times, self.config,
                            self.chip_period)
        else:
            signal = np.zeros(len(sample_times), dtype=complex)
        sigma = self.config.noise_sigma
        if sigma > 0:
            count = len(sample_times)
            noise = self.draw_normals(2 * count)
            signal = signal + sigma * (noise[:count] + 1j * noise[count:])
        tone = self.config.tone
        if tone is not None:
            signal = signal + tone.amplitude * np.exp(1j * (2 * np.pi * tone.offset_hz * sample_times + tone.phase))
        return signal

    def sample(self, sample_times, gain_code=GAIN_REFERENCE_CODE):
        i, q, clipped = quantize(self.analog(sample_times), self.config.adc_width, gain_code)
        self.clip_count += int(np.count_nonzero(clipped))
        return i, q

    def cycle_words(self, start_s, offsets, gain_code, width):
        """Converter port words of one cycle, sampled at start_s plus the rising offsets, as sample
        and lane_words give them."""
        if self.config.tone is None and len(offsets) == LANES and width * LANES <= 64:
            low, high = self.chip_span(start_s + float(offsets[0]), start_s + float(offsets[-1]))
            if high <= low:
                return self.quiet_words(gain_code, width)
        i, q = self.sample(start_s + offsets, gain_code)
        return lane_words(i, width), lane_words(q, width)

    def quiet_words(self, gain_code, width):
        """Words of a cycle that no chip reaches, taken from a block of such cycles worked out ahead.

        The block is worked out again when the gain code, the noise level or the width change, and
        a cycle that carries chips in between takes its noise from the same stream."""
        sigma = self.config.noise_sigma
        if sigma <= 0:
            return 0, 0
        key = (gain_code, width, sigma, self.config.adc_width)
        block = self.quiet
        if block is None or block["key"] != key or block["index"] != self.normal_index \
                or block["row"] >= len(block["i"]):
            block = self.quiet_block(key)
        row = block["row"]
        block["row"] += 1
        self.normal_index += 2 * LANES
        block["index"] = self.normal_index
        self.clip_count += int(block["clipped"][row])
        return int(block["i"][row]), int(block["q"][row])

    def quiet_block(self, key):
        gain_code, width, sigma, adc_width = key
        self.reserve_normals(2 * LANES * QUIET_CYCLES)
        start = self.normal_index
        noise = self.normals[start:start + 2 * LANES * QUIET_CYCLES].reshape(QUIET_CYCLES, 2, LANES)
        signal = np.zeros((QUIET_CYCLES, LANES), dtype=complex)
        signal = signal + sigma * (noise[:, 0, :] + 1j * noise[:, 1, :])
        i, q, clipped = quantize(signal, adc_width, gain_code)
        shifts = (width * np.arange(LANES)).astype(np.uint64)
        mask = np.uint64((1 << width) - 1)
        self.quiet = {
            "key": key,
            "index": start,
            "row": 0,
            "i": ((i.astype(np.uint64) & mask) << shifts).sum(axis=1, dtype=np.uint64),
            "q": ((q.astype(np.uint64) & mask) << shifts).sum(axis=1, dtype=np.uint64),
            "clipped": np.count_nonzero(clipped, axis=1),
        }
        return self.quiet


def clock_times(count, ppm, start_s=0.0, period_s=timing.CHIP_S):
    """Instants of a chip-rate clock that runs ppm fast."""
    return start_s + np.arange(count) * period_s / (1 + ppm * 1e-6)


def transmit(chips, config, lead_in_chips=256, tail_chips=256, start_s=None):
    """Pass a whole chip stream through the channel and sample it on the receiver's own clock.

    Returns (i, q, sample_times, chip_times), all on one absolute time axis.
    """
    chips = np.asarray(chips)
    link = Link(config)
    chip_times = clock_times(len(chips), config.tx_ppm,
                             start_s if start_s is not None else lead_in_chips * timing.CHIP_S)
    link.push(chip_times, chips)
    total = lead_in_chips + len(chips) + tail_chips
    sample_times = clock_times(total, config.rx_ppm)
    i, q = link.sample(sample_times)
    return i, q, sample_times, chip_times


def lane_words(values, width, lanes=8):
    """Pack one cycle of signed samples into a port word, lane j at [j*width +: width]."""
    word = 0
    for j in range(lanes):
        word |= (int(values[j]) & ((1 << width) - 1)) << (width * j)
    return word
