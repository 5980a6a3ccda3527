"""Vectorized model of the two-stage preamble search. It gives the normalized second-stage
statistic of every pass, so that detection and false alarms can be counted for any threshold
from one run of the channel model."""

from dataclasses import dataclass

import numpy as np

from npl_model import channel, frame, timing

import acq_ref
from acq_search_ref import correlate, derotated, quantize, saturate, stage_one

K = 127
LOG2L = 2
P = K << LOG2L
LANES = 8
TRK_SHIFT = 4
CIR_W = 16
MID_W = 24
DEPTH = 15
BINS = 32
TWIDDLE_GAIN = 127 * 127
COS_TABLE = [127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0]


@dataclass
class Settings:
    win: int = 2
    qshift: int = 10
    nmin: int = 8
    leak: int = 3
    seg_shift: int = 2
    prod_shift: int = 8
    depth: int = DEPTH
    derotate: bool = False


def cosine(k):
    quadrant, r = divmod(k % 64, 16)
    return (COS_TABLE[r], -COS_TABLE[16 - r], -COS_TABLE[r], COS_TABLE[16 - r])[quadrant]


def twiddles(depth):
    """Rows are the 64 half-bin frequencies, columns the stored symbols, oldest first."""
    w = np.zeros((64, depth), dtype=complex)
    for f in range(64):
        for n in range(depth):
            w[f, n] = cosine(f * n) - 1j * cosine(f * n - 16)
    return w


TWIDDLES = {DEPTH: twiddles(DEPTH)}


@dataclass
class Passes:
    tap: np.ndarray
    stat: np.ndarray
    strong: np.ndarray
    done: np.ndarray
    early: np.ndarray = None


def search_passes(i, q, first, settings, code=None, log2l=LOG2L):
    """Candidate tap and the statistics of the normal and the strong test (best energy over the
    expected noise energy of a bin, each with its own least floor) of every pass. Pass k covers
    the windows that start in [first + kP, first + (k + 1)P) and is tested with k + 1 stored
    symbols."""
    code = frame.default_code(K) if code is None else code
    spacing = 1 << log2l
    period = len(code) << log2l
    shift = max(settings.qshift - (2 if len(code) == 31 else 0), 0)
    seg_i, seg_q = correlate(np.asarray(i, dtype=np.int64) << TRK_SHIFT,
                             np.asarray(q, dtype=np.int64) << TRK_SHIFT, code, spacing)
    passes = (len(seg_i) - first) // period
    seg_i = seg_i[first: first + passes * period].reshape(passes, period)
    seg_q = seg_q[first: first + passes * period].reshape(passes, period)

    # stage one
    sum_i, sum_q, mag = stage_one(seg_i, seg_q, settings)
    best = np.argmax(mag, axis=1)
    cand = (best + 1 - settings.win) % period

    # stage two, with the turns, coefficients and rounding of the hardware
    if settings.derotate and period < 512:
        seg_i, seg_q = derotated(np.asarray(i, dtype=np.int64) << TRK_SHIFT,
                                        np.asarray(q, dtype=np.int64) << TRK_SHIFT, code, spacing, first, passes,
                                        sum_i, sum_q)
    val = quantize(seg_i, shift) + 1j * quantize(seg_q, shift)
    floor = (quantize(seg_i, shift) ** 2 + quantize(seg_q, shift) ** 2).sum(axis=1)
    stat, strong, _ = stage_two(val, floor, cand, settings.depth, settings)
    # Before NMIN the length-31 code takes the early strong test over the last two stored symbols,
    # on a window within one tap of the one that stage one gave at the boundary before.
    early = None
    if len(code) == 31:
        _, early_strong, coherence = stage_two(val, floor, cand, acq_ref.EARLY_DEPTH, settings)
        same = np.zeros(passes, dtype=bool)
        same[1:] = (cand[1:] - cand[:-1] + 1) % period <= 2
        early = np.where(same & (coherence > 1.5 * acq_ref.EARLY_DEPTH), early_strong, 0.0)
    return Passes(cand, stat, strong, np.arange(passes) + 1, early)


def stage_two(val, floor, cand, depth, settings):
    """Statistics of the normal and the strong test over the last depth stored symbols of every pass,
    and the coherence E / (127^2 O) against the window's own energy O."""
    passes, period = val.shape
    pad = np.zeros((depth - 1, period), dtype=complex)
    padded = np.concatenate([pad, val])
    floor_sum = np.concatenate([np.zeros(depth - 1), floor.astype(float)])
    rows = np.arange(passes)[:, None] + np.arange(depth)[None, :]
    taps = (cand[:, None] + np.arange(settings.win)[None, :]) % period
    lead = padded[rows, taps[:, :1]]
    rest = np.zeros_like(lead)
    for w in range(1, settings.win):
        rest += padded[rows, taps[:, w:w + 1]]
    tw = TWIDDLES.setdefault(depth, twiddles(depth))
    x_lead = lead @ tw.T
    x_rest = rest @ tw.T
    energy = np.abs(x_lead + x_rest) ** 2
    if settings.win == 2:
        energy = np.maximum(energy, 2 * np.maximum(np.abs(x_lead) ** 2, np.abs(x_rest) ** 2))
    bins = np.array(acq_ref.dft_bins(period))
    main = energy[:, 2 * bins]
    best_bin = bins[np.argmax(main, axis=1)]
    best_energy = energy[np.arange(passes), 2 * best_bin]
    for step in (-1, 1):
        best_energy = np.maximum(best_energy, energy[np.arange(passes), (2 * best_bin + step) % 64])
    own = np.zeros(passes)
    for w in range(settings.win):
        own += (np.abs(padded[rows, taps[:, w:w + 1]]) ** 2).sum(axis=1)
    nf = floor_sum[rows].sum(axis=1) - own
    least = 2 * np.minimum(np.arange(passes) + 1, depth) * period
    scale = (period - settings.win) / (settings.win * TWIDDLE_GAIN)
    stat = best_energy * scale / np.maximum(nf, least)
    strong = best_energy * scale / np.maximum(nf, period // 2)
    coherence = best_energy / (TWIDDLE_GAIN * np.maximum(own, 1))
    return stat, strong, coherence


# the acquisition target's scenario
SNR_DB = -15.0
AMPLITUDE = 2.0
PPM = 40.0
PREAMBLE_SYMBOLS = 16
LEAD_MAX = 64
TAIL_SYMBOLS = 2
WINDOW_SYMBOLS = 64
TAP_TOLERANCE = 3
PREFIX = 2 * P


def received(chips, fraction, tx_ppm, gen, snr_db=SNR_DB, amplitude=AMPLITUDE):
    config = channel.ChannelConfig(amplitude=amplitude, snr_db=snr_db, tx_ppm=tx_ppm, rx_ppm=0.0,
                                   carrier_phase=float(gen.uniform(0, 2 * np.pi)), adc_width=6,
                                   seed=int(gen.integers(1 << 30)))
    if not np.any(chips):
        return channel.Link(config).sample(channel.clock_times(len(chips), 0.0))
    i, q, _, _ = channel.transmit(chips, config, lead_in_chips=0, tail_chips=0, start_s=fraction * timing.CHIP_S)
    return i, q


def detection_trials(seed, tx_ppm, methods, lead_max=LEAD_MAX, snr_db=SNR_DB, amplitude=AMPLITUDE, k=K, log2l=LOG2L):
    """For each settings of methods, on the same samples: the statistic of every pass up to the one
    that holds the start of the 16th full correlation, and whether each pass's candidate lies at the
    code boundary."""
    period = k << log2l
    prefix = 2 * period
    gen = np.random.default_rng(seed)
    lead = int(gen.integers(0, lead_max + 1)) * period + int(gen.integers(0, period))
    fraction = float(gen.uniform(0, 1))
    symbol = np.zeros(period, dtype=int)
    symbol[:: 1 << log2l] = frame.default_code(k)
    chips = np.concatenate([np.zeros(prefix + lead, dtype=int), np.tile(symbol, PREAMBLE_SYMBOLS),
                            np.zeros(TAIL_SYMBOLS * period, dtype=int)])
    i, q = received(chips, fraction, tx_ppm, gen, snr_db=snr_db, amplitude=amplitude)
    stretch = 1.0 / (1.0 + tx_ppm * 1e-6)
    last = (prefix + lead + (PREAMBLE_SYMBOLS - 1) * period) * stretch + fraction
    limit = int(last - period) // period
    results = []
    for settings in methods:
        passes = search_passes(i, q, period, settings, frame.default_code(k), log2l)
        error = (passes.tap - last % period + period / 2) % period - period / 2
        ok = np.abs(error) <= TAP_TOLERANCE
        n = min(limit + 1, len(passes.stat))
        results.append((Passes(passes.tap[:n], passes.stat[:n], passes.strong[:n], passes.done[:n],
                               None if passes.early is None else passes.early[:n]), ok[:n]))
    return results


def detection_trial(seed, tx_ppm, settings, lead_max=LEAD_MAX, snr_db=SNR_DB, amplitude=AMPLITUDE):
    return detection_trials(seed, tx_ppm, [settings], lead_max=lead_max, snr_db=snr_db, amplitude=amplitude)[0]


def noise_windows(seed, methods, k=K, log2l=LOG2L):
    period = k << log2l
    gen = np.random.default_rng(seed)
    i, q = received(np.zeros(period + WINDOW_SYMBOLS * period + (k - 1) * (1 << log2l), dtype=int), 0.0, 0.0, gen)
    results = []
    for settings in methods:
        passes = search_passes(i, q, period, settings, frame.default_code(k), log2l)
        results.append(Passes(passes.tap[:WINDOW_SYMBOLS], passes.stat[:WINDOW_SYMBOLS],
                              passes.strong[:WINDOW_SYMBOLS], passes.done[:WINDOW_SYMBOLS],
                              None if passes.early is None else passes.early[:WINDOW_SYMBOLS]))
    return results


def noise_window(seed, settings):
    return noise_windows(seed, [settings])[0]


def short_frame_passes(seed, log2l, adc_width, snr_db=12.0, symbols=16, settings=None):
    """A clean length-31 preamble at one of 0, +-20 and +-40 ppm with amplitude 12 LSB on the 6-bit
    converter and 6 on the 5-bit one, searched from the start. Returns the passes and the index of
    the pass that holds the second stored symbol that the preamble fills at its code boundary."""
    period = 31 << log2l
    gen = np.random.default_rng(seed)
    lead = 2 * period + int(gen.integers(0, period))
    fraction = float(gen.uniform())
    ppm = float(gen.choice([-40.0, -20.0, 0.0, 20.0, 40.0]))
    symbol = np.zeros(period, dtype=int)
    symbol[:: 1 << log2l] = frame.default_code(31)
    chips = np.concatenate([np.zeros(lead, dtype=int), np.tile(symbol, symbols), np.zeros(3 * period, dtype=int)])
    config = channel.ChannelConfig(amplitude=12.0 if adc_width == 6 else 6.0, snr_db=snr_db, tx_ppm=ppm,
                                   carrier_phase=float(gen.uniform(0, 2 * np.pi)), adc_width=adc_width,
                                   seed=int(gen.integers(1 << 30)))
    i, q, _, _ = channel.transmit(chips, config, lead_in_chips=0, tail_chips=0, start_s=fraction * timing.CHIP_S)
    global TRK_SHIFT
    saved, TRK_SHIFT = TRK_SHIFT, 10 - adc_width
    try:
        passes = search_passes(i, q, period, settings, frame.default_code(31), log2l)
    finally:
        TRK_SHIFT = saved
    # pass k holds the window at the boundary that starts at period + k P + (lead mod P), filled
    # once that start is the first chip or later
    starts = period + np.arange(len(passes.stat)) * period + lead % period
    filled = np.flatnonzero(starts >= lead)
    return passes, int(filled[1])
