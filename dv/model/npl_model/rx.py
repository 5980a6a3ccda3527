from dataclasses import dataclass

import numpy as np

from . import codec, frame, headers, pulse, timing

def peak_tap(period):
    """Grid tap of the code boundary: P/8 rounded up to a multiple of 8, at most 64."""
    return min(64, -(-period // 64) * 8)


# matched filters

def matched_filter(x, code, spacing):
    """y[n] = sum_k code[k] x[n + k*spacing], window starting at sample n, zero past the end."""
    x = np.asarray(x, dtype=complex)
    code = np.asarray(code, dtype=float)
    span = len(code) * spacing
    padded = np.concatenate([x, np.zeros(span, dtype=complex)])
    y = np.zeros(len(x), dtype=complex)
    for k, c in enumerate(code):
        if c:
            y += c * padded[k * spacing: k * spacing + len(x)]
    return y


def segment_filters(x, code, spacing, segments=4):
    """Partial sums of the matched filter over consecutive parts of the code."""
    code = np.asarray(code, dtype=float)
    bounds = np.linspace(0, len(code), segments + 1).astype(int)
    parts = []
    for s in range(segments):
        masked = np.zeros_like(code)
        masked[bounds[s]:bounds[s + 1]] = code[bounds[s]:bounds[s + 1]]
        parts.append(matched_filter(x, masked, spacing))
    return parts, bounds * spacing


# two-stage preamble search

def differential_search(symbols, leak_log2=2, window=2):
    """Leaky differential sum per tap and the window of largest magnitude after each symbol.

    symbols is (count, P) matched-filter output on the symbol grid. Returns (D, candidates)
    with D after the last symbol and one (start tap, magnitude) per symbol from the second on.
    """
    symbols = np.asarray(symbols)
    diff = np.zeros(symbols.shape[1], dtype=complex)
    candidates = []
    for k in range(1, symbols.shape[0]):
        diff = diff - diff / (1 << leak_log2) + symbols[k] * np.conj(symbols[k - 1])
        windowed = sum(np.roll(diff, -w) for w in range(window))
        start = int(np.argmax(np.abs(windowed)))
        candidates.append((start, float(np.abs(windowed[start]))))
    return diff, candidates


def coherent_confirm(symbols, start, window=2, bins=32):
    """Energy at each of `bins` carrier bins for the taps start..start+window-1.

    Returns (best bin, best energy, noise floor, statistic). The statistic is the best bin
    energy over (stored symbols x window x noise floor), so noise alone gives about 1.
    """
    symbols = np.asarray(symbols)
    count, period = symbols.shape
    taps = [(start + w) % period for w in range(window)]
    spectrum = np.fft.fft(symbols[:, taps], n=bins, axis=0)
    energy = np.sum(np.abs(spectrum) ** 2, axis=1)
    best = int(np.argmax(energy))
    noise = float(np.mean(np.abs(symbols) ** 2))
    statistic = float(energy[best] / (count * window * noise)) if noise > 0 else np.inf
    return best, float(energy[best]), noise, statistic


def bin_frequency(bin_index, symbol_s, bins=32):
    signed = bin_index - bins if bin_index >= bins // 2 else bin_index
    return signed / (bins * symbol_s)


def ideal_threshold(period, symbols=16, window_symbols=64, false_alarm=1e-3):
    """Threshold, in units of the noise energy of a cell, of a detector that tests every tap
    of the symbol at every symbol boundary of a noise-only window, at `symbols` independent
    frequencies each, so that the window raises an alarm with probability false_alarm. The cells
    are taken as independent, which sets the threshold slightly high."""
    cells = window_symbols * period * symbols
    return float(-np.log(-np.expm1(np.log1p(-false_alarm) / cells)))


def ideal_detection(code_len, snr_db, period, symbols=16, window_symbols=64, false_alarm=1e-3):
    """Detection probability of the ideal search over `symbols` symbols: the whole code
    correlated coherently across the symbols at the true tap, sample phase and carrier, against
    the threshold of ideal_threshold. snr_db is Es/N0 per pulse, as in the channel model."""
    from scipy.stats import ncx2

    signal = symbols * code_len * 10 ** (snr_db / 10)
    threshold = ideal_threshold(period, symbols, window_symbols, false_alarm)
    return float(ncx2.sf(2 * threshold, 2, 2 * signal))


def ideal_snr(code_len, period, target=0.99, symbols=16, window_symbols=64, false_alarm=1e-3):
    """Per-pulse SNR in dB at which ideal_detection reaches target."""
    from scipy.optimize import brentq

    return float(brentq(lambda snr: ideal_detection(code_len, snr, period, symbols, window_symbols, false_alarm)
                        - target, -40.0, 20.0, xtol=1e-4))


# carrier and clock

def fine_frequency(z, lag, symbol_s, coarse_hz=0.0):
    """Frequency from the angle of z_k conj(z_{k-lag}), branch picked nearest the coarse value."""
    z = np.asarray(z)
    angle = np.angle(np.sum(z[lag:] * np.conj(z[:-lag])))
    span = lag * symbol_s
    turns = np.round(coarse_hz * span - angle / (2 * np.pi))
    return (angle / (2 * np.pi) + turns) / span


def phase_fit(phases):
    """Least-squares intercept and slope (radians per symbol) of unwrapped phases."""
    phases = np.unwrap(np.asarray(phases, dtype=float))
    index = np.arange(len(phases))
    slope, intercept = np.polyfit(index, phases, 1)
    return float(intercept), float(slope)


def lock_length(zk_skip=2, blocks=2, block_len=4, lag=4, pairs=4):
    """Symbols from the coarse step to the lock when every fine pair is taken: the z_k dropped after
    the coarse load, the skip, the timing blocks, the z_k that comes while the last correction is
    computed, and the pairs after it."""
    return 1 + zk_skip + blocks * block_len + 1 + lag + pairs


def lock_deadline(zk_skip=2, blocks=2, block_len=4, lag=4, pairs=4):
    """Symbols from the coarse step after which the lock exits on the coarse estimate."""
    return zk_skip + blocks * block_len + lag + pairs + 3


# lock timeline in cycles of the tracker's sequencer, counted in clock edges from the one that takes acq_det

# to the coarse load: the adjacent-period angle alone at P <= 248, the four quarter-sum angles before it
# from P = 496 on
COARSE_CYCLES_SHORT = 21
COARSE_CYCLES_LONG = 81
# a z_k is kept from this many cycles beyond P/8 after an oscillator change
SETTLE_EXTRA = 12
SETTLE_EDGES = 2
# take of a z_k to its decision: the angle alone, a measured z_k, and the last z_k of a timing block
ZK_DECIDE = 15
MEASURED_DECIDE = 15
BLOCK_DECIDE = 15
# take of the last z_k of a block to the first edge at which the lock may follow its correction
CORRECTION_READY = 25
# decision on the last pair to the lock pulse
LOCK_TAIL = 2
# z_k of preamble symbol s after the first preamble chip: at least (s + 1) P/8 cycles plus this latency
ZK_ARRIVAL = 17

# one-block lock phases as (timing block length, D, M); the single phase after a detection that is not
# strong takes D = 1 at P = 992 and 1016
ONE_BLOCK_PHASES = {
    "single, strong": (1, 1, 1),
    "single, not strong": (2, 2, 1),
    "consecutive": (1, 1, 8),
}


def coarse_cycles(period):
    return COARSE_CYCLES_SHORT if period <= 248 else COARSE_CYCLES_LONG


def lock_cycles(period, phase, zk_phase, slipped=None):
    """Cycles from acq_det to the lock pulse in a one-block lock phase, ZK_SKIP 0. z_k reach the tracker
    at floor(zk_phase + k P/8) cycles after acq_det. A z_k is kept from P/8 + 12 cycles (P/8 rounded up)
    and two edges after the coarse load, waits in the one hold register while the sequencer is busy, and
    is overwritten by the next one if that arrives before its take. The pairs start with the timing
    block, and the lock waits for the block's correction. The kept z_k of index `slipped` took a slip:
    it is neither measured nor paired and clears the ring."""
    block, lag, pairs = ONE_BLOCK_PHASES[phase]
    if period > 508 and phase == "single, not strong":
        lag = 1
    symbol = period / 8
    first = coarse_cycles(period) + int(np.ceil(symbol)) + SETTLE_EXTRA + SETTLE_EDGES
    arrivals = [int(np.floor(zk_phase + k * symbol)) for k in range(80)]
    arrivals = [t for t in arrivals if t >= first]
    free = 0
    measured = 0
    ring = 0
    taken_pairs = 0
    ready = 0
    for index, arrival in enumerate(arrivals):
        take = max(arrival + 1, free)
        # a z_k still held when the next one arrives is overwritten
        if index + 1 < len(arrivals) and arrivals[index + 1] < take:
            raise AssertionError(f"z_k at {arrival} overwritten in the hold register")
        if index == slipped:
            free = take + ZK_DECIDE + 1
            ring = 0
            continue
        if measured < block:
            measured += 1
            decide = take + (BLOCK_DECIDE if measured == block else MEASURED_DECIDE)
            if measured == block:
                ready = take + CORRECTION_READY
        else:
            decide = take + ZK_DECIDE
        free = decide + 1
        if ring >= lag:
            taken_pairs += 1
            if taken_pairs == pairs:
                return max(decide + LOCK_TAIL, ready)
        ring += 1
    raise AssertionError("no lock within 80 z_k")


def lock_cycles_max(period, phase, slip=False, steps=64):
    """Longest acq_det to lock over the phase of the z_k stream, and with slip over the kept z_k that
    takes one slip as well."""
    symbol = period / 8
    slips = range(10) if slip else [None]
    return max(lock_cycles(period, phase, symbol * k / steps, slipped) for k in range(steps) for slipped in slips)


def lock_latest(npre, period, acc_skip=2):
    """Latest lock pulse, in cycles after the first preamble chip, from which the first classified symbol
    (the (acc_skip + 1)-th z_k that arrives in a later cycle than the lock) is no later than the first
    SFD symbol."""
    return (npre - acc_skip + 1) * period / 8 + ZK_ARRIVAL


def detection_latest(npre, period, phase, acc_skip=2, slip=False):
    """Latest acq_det in cycles after the first preamble chip that a preamble of npre symbols allows."""
    return lock_latest(npre, period, acc_skip) - lock_cycles_max(period, phase, slip)


def fit_indices(detection, preamble=64, sfd=None, coarse_symbols=1.3, lock_symbols=None, ring=8,
                acc_skip=2):
    """Symbol indices since the coarse step of the z_k that the fit takes: the fine-stage angles
    in the ring, the committed preamble symbols and the +1 SFD symbols before the last one. The
    SFD unit commits from acc_skip symbols after the lock, and the z_k in the settle time of the
    fine load (the first after the lock) is dropped whatever acc_skip."""
    sfd = sfd if sfd is not None else [0, 1, 0, -1, 1, 0, 0, -1]
    lock_symbols = lock_length() if lock_symbols is None else lock_symbols
    coarse = int(np.ceil(detection + coarse_symbols))
    fine = list(range(max(lock_symbols - ring, 1), lock_symbols))
    first = lock_symbols + max(acc_skip, 1)
    committed = list(range(first, preamble - coarse))
    committed += [preamble - coarse + k for k, value in enumerate(sfd[:-1]) if value > 0]
    return np.asarray(fine + committed, dtype=float)


def fit_slope_error_ppm(indices, sigma_rad, ppm_per_rad=24.1):
    """Standard deviation of the least-squares slope over the given abscissas, in ppm, for
    independent phase errors of sigma_rad on each z_k."""
    x = np.asarray(indices, dtype=float)
    return float(sigma_rad / np.sqrt(np.sum((x - x.mean()) ** 2)) * ppm_per_rad)


# lock error and the turn that it leaves on the preamble CIR

# lock phases as (D, M): spacing of a pair in symbols and pairs averaged
LOCK_PHASES = {
    "paired, FINE_PAIRS 1": (4, 2),
    "paired, FINE_PAIRS 2": (4, 4),
    "paired, FINE_PAIRS 3": (4, 8),
    "single": (2, 1),
    "single, strong": (1, 1),
    "consecutive": (1, 8),
}

# fitted z_k after which the oscillator takes the fit's slope during accumulation
ACCUM_STEPS = (8, 16, 32, 64, 128)
# the unwrapping reference moves half way to each fitted phase
UNWRAP_LEAK_LOG2 = 1
# cycles from the arrival of the z_k that reaches a step count to the first sample of the new frequency,
# for a step in accumulation and for the step that follows the lock after the eight ring angles
STEP_CYCLES = 81
LOCK_STEP_CYCLES = 160
# samples from the centre of a correlation window to its z_k, beyond half a symbol
ZK_LATENCY = 160


def step_samples(period, cycles=STEP_CYCLES):
    """T of a step: samples from the window centre of its newest fitted z_k to the new frequency."""
    return 8 * cycles + period // 2 + ZK_LATENCY


def step_reach(period, cycles=STEP_CYCLES):
    """Reach q of a step's load in symbols: the phase jump, a cycle before the new frequency, lies
    q - 1/2 symbols after the window centre of the newest fitted z_k."""
    return (step_samples(period, cycles) - 8) / period + 0.5


def step_move(distance, reach):
    """g_d of a z_k d symbols after the newest fitted z_k of a step: the mean, in symbols, over its
    window of the distance by which the oscillator phase after the load departs from the old line.
    The step moves the z_k's angle by -s g_d."""
    share = np.clip(reach - np.asarray(distance, dtype=float), 0.0, 1.0)
    return share * (2 * np.asarray(distance, dtype=float) - 1 + share) / 2


def step_timing(period):
    """Symbols after the newest fitted z_k that a step leaves at the old frequency in the preamble
    CIR, those whose windows start before the load."""
    return int(np.ceil(step_reach(period) - 0.5))


def straddle_error(k, spread_log2, slope, distance, reach, offset=0.0):
    """Angle error in rad of a z_k moved by -s g_d against the new line, for a noise-free window of the
    code of k chips, 2^spread_log2 samples a chip, whose samples before the load keep the old oscillator
    phase and those after it take the step of slope rad a symbol. The load lies offset samples later
    than the reach says, the quantization of the z_k's arrival to a cycle."""
    code = np.asarray(frame.default_code(k), dtype=float)
    period = k << spread_log2
    samples = np.arange(period)
    chips = np.repeat(code, 1 << spread_log2) * ((samples % (1 << spread_log2)) == 0)
    # sample times from the window centre of the newest fitted z_k, in symbols
    time = distance - 0.5 + (samples + 0.5) / period
    load = reach - 0.5 + offset / period
    added = np.where(time >= load, slope * (time - offset / period), 0.0)
    z = np.sum(chips ** 2 * np.exp(-1j * added))
    moved = np.angle(z) - slope * step_move(distance, reach)
    return float(np.angle(np.exp(1j * (moved + slope * distance))))


def straddle_bound(k, spread_log2, jump, cycles=(STEP_CYCLES, LOCK_STEP_CYCLES), offsets=(-4, 0, 4)):
    """Largest error in rad of a moved z_k over the reaches of the steps near the given cycles (a cycle
    either way), the z_k at every distance, arrival offsets of half a cycle and the slope whose phase
    jump is `jump` rad. A z_k arrives in the first cycle after its window and latency, so its window
    lies up to half a cycle either way of where the cycle count puts it."""
    period = k << spread_log2
    worst = 0.0
    for base in cycles:
        for cycles_now in range(base - 1, base + 2):
            reach = step_reach(period, cycles_now)
            slope = jump / (reach - 0.5)
            for offset in offsets:
                for distance in range(1, int(np.ceil(reach)) + 1):
                    worst = max(worst, abs(straddle_error(k, spread_log2, slope, distance, reach, offset)))
    return worst


def window_gain(offset):
    """Energy of the pulse in a two-tap peak window against the whole pulse energy, with the pulse
    offset samples from the window centre."""
    amplitude = pulse.shape(-0.5 - np.asarray(offset)) + pulse.shape(0.5 - np.asarray(offset))
    return amplitude ** 2 / 2


def zk_angles(gen, k, snr_db, shape, corrected=True):
    """Angles in rad of z_k of zero carrier phase: the code of k pulses summed over a two-tap window,
    the pulse placed by the timing loop between 0.75 sample early and 0.25 late (one draw a trial).
    Before the correction the pulse lies within half a sample of the window centre at the coarse step
    and d sweeps it by up to half a sample more either way."""
    trials = shape[0]
    if corrected:
        offset = gen.uniform(-0.75, 0.25, trials)
    else:
        offset = gen.uniform(-0.5, 0.5, trials) - gen.uniform(-0.5, 0.5, trials)
    amplitude = np.sqrt(k * 10 ** (snr_db / 10) * 2 * window_gain(offset))
    noise = gen.normal(0, 1, shape) + 1j * gen.normal(0, 1, shape)
    return np.angle(amplitude.reshape((trials,) + (1,) * (len(shape) - 1)) + noise)


def lock_error(gen, k, snr_db, lag, pairs, trials=4000, corrected=True):
    """Frequency error in rad a symbol that a lock phase leaves: the mean of `pairs` wrapped pair
    angles, each over `lag` symbols, divided by the lag, with the pulse offset after or before the
    timing correction."""
    angles = zk_angles(gen, k, snr_db, (trials, lag + pairs), corrected)
    steps = np.angle(np.exp(1j * (angles[:, lag:] - angles[:, :-lag])))
    return steps.mean(axis=1) / lag


def accumulation(gen, k, snr_db, error, committed, ring=8, steps=ACCUM_STEPS, lead=1,
                 leak_log2=UNWRAP_LEAK_LOG2, period=508):
    """Preamble accumulation after a lock that left `error` rad a symbol (one value a trial).

    The fit takes `ring` fine-stage angles and the committed symbols after one dropped symbol, each
    unwrapped against a reference that leaks by 2^-leak_log2 (None: against the last angle). When the
    fit count reaches one of `steps`, the oscillator takes the fitted slope with its phase held on the
    line at the newest fitted symbol, and the sums move onto the new line. The load lands after the
    symbols of step_timing, which stay at the old frequency in the CIR, and their angles are moved
    onto the new line before they are fitted, so the fit drops none. At SFD detection the oscillator
    takes the residual slope and the drift from the centre of the fit to the extrapolation point, less
    the mean offset of the measured phases from the line.

    Returns the signed gain of the preamble CIR against the data (1 for no loss, negative when inverted)
    and the frequency error in rad a symbol left for the STS.
    """
    error = np.asarray(error, dtype=float)
    trials = len(error)
    indices = list(range(ring)) + list(range(ring + 1, ring + 1 + committed))
    noise = zk_angles(gen, k, snr_db, (trials, len(indices)))
    count = 0
    sum_x = sum_xx = 0.0
    sum_y = np.zeros(trials)
    sum_xy = np.zeros(trials)
    shift = np.zeros(trials)
    reference = np.zeros(trials)
    phase_y = np.zeros(trials)
    corrections = []
    cir = np.zeros(trials, dtype=complex)
    old = step_timing(period)
    for position, x in enumerate(indices):
        true = error * x - sum(df * (x - x0) for x0, df in corrections if x > x0 + old)
        if x > ring:
            cir += np.exp(1j * true)
        line = error * x - sum(df * (x - x0) for x0, df in corrections)
        angle = np.angle(np.exp(1j * (line + noise[:, position])))
        phase_y = angle if count == 0 else reference + np.angle(np.exp(1j * (angle - reference)))
        if leak_log2 is None or count == 0:
            reference = phase_y
        else:
            reference = reference + (phase_y - reference) / 2 ** leak_log2
        count += 1
        sum_x += x
        sum_xx += x * x
        sum_y += phase_y
        sum_xy += phase_y * x
        if count in steps:
            df = (count * sum_xy - sum_x * sum_y) / (count * sum_xx - sum_x ** 2)
            corrections.append((x, df))
            sum_y -= df * (sum_x - count * x)
            sum_xy -= df * (sum_xx - x * sum_x)
            shift += df * (sum_x - count * x)
    slope = (count * sum_xy - sum_x * sum_y) / (count * sum_xx - sum_x ** 2)
    residual = error - sum(df for _, df in corrections)
    extrapolated = indices[-1] + lead
    step = slope * (extrapolated - sum_x / count) - shift / count
    true_end = error * extrapolated - sum(df * (extrapolated - x0) for x0, df in corrections)
    gain = np.abs(cir) / committed * np.cos(true_end - step - np.angle(cir))
    return gain, residual - slope


def zk_noise_swept(gen, k, snr_db, indices, trials, drift):
    """Angle noise in rad of z_k at the given symbol indices, with the pulse swept by the clock offset
    through the timing loop's range (drift samples a symbol, 0.041 at 80 ppm and P = 508) from a random
    start, and slipped back by a sample at each edge."""
    start = gen.uniform(0.0, 1.0, (trials, 1))
    position = (start + drift * np.asarray(indices, dtype=float)) % 1.0
    offset = -0.75 + position if drift >= 0 else 0.25 - position
    amplitude = np.sqrt(k * 10 ** (snr_db / 10) * 2 * window_gain(offset))
    noise = gen.normal(0, 1, offset.shape) + 1j * gen.normal(0, 1, offset.shape)
    return np.angle(amplitude + noise)


# phase jump of a step's load, in turns, above which a z_k whose window straddles the load is dropped
STRADDLE_JUMP = 1 / 16


def fit_frames(seed=1, trials=2000, detections=(8, 9, 10), drift=0.0, snr_db=-10.0, k=127, period=508,
               fit_min=40, ppm_per_rad=24.1, lag=4, pairs=4, lock_symbols=None):
    """Clock-offset estimates of 64-symbol frames: the reset lock phase leaves its error, the fit takes
    the z_k of fit_indices, each step at 8, 16, 32 and 64 moves the sums and every later z_k onto its
    line, and a z_k whose window straddles a load behind a phase jump of STRADDLE_JUMP or more is
    dropped. The estimate is the oscillator frequency after the SFD correction. Returns the fitted z_k
    counts, the share of full fits and the rms error in ppm of the full fits, over frames whose
    detection is drawn evenly from the detections given."""
    gen = np.random.default_rng(seed)
    counts, errors = [], []
    for detection in detections:
        indices = fit_indices(detection, lock_symbols=lock_symbols)
        n = trials // len(detections)
        error = lock_error(gen, k, snr_db, lag, pairs, n)
        noise = zk_noise_swept(gen, k, snr_db, indices, n, drift)
        ring = int(np.sum(indices < indices[0] + 8))
        for trial in range(n):
            count = 0
            sum_x = sum_xx = sum_y = sum_xy = 0.0
            reference = 0.0
            steps = pivot = 0.0
            straddler = None
            for position, x in enumerate(indices):
                if x == straddler:
                    continue
                line = (error[trial] - steps) * x + pivot
                angle = np.angle(np.exp(1j * (line + noise[trial, position])))
                phase_y = angle if count == 0 else reference + np.angle(np.exp(1j * (angle - reference)))
                reference = phase_y if count == 0 else reference + (phase_y - reference) / 2 ** UNWRAP_LEAK_LOG2
                count += 1
                sum_x += x
                sum_xx += x * x
                sum_y += phase_y
                sum_xy += phase_y * x
                if count in ACCUM_STEPS:
                    df = (count * sum_xy - sum_x * sum_y) / (count * sum_xx - sum_x ** 2)
                    # the new line runs through the newest fitted z_k, and every later angle is moved onto it
                    steps += df
                    pivot += df * x
                    sum_y -= df * (sum_x - count * x)
                    sum_xy -= df * (sum_xx - x * sum_x)
                    reach = step_reach(period, LOCK_STEP_CYCLES if count == ring == 8 else STEP_CYCLES)
                    if abs(df) * (reach - 0.5) >= 2 * np.pi * STRADDLE_JUMP:
                        straddler = x + np.ceil(reach - 1)
            slope = (count * sum_xy - sum_x * sum_y) / (count * sum_xx - sum_x ** 2)
            counts.append(count)
            errors.append((error[trial] - steps - slope) * ppm_per_rad)
    counts = np.asarray(counts)
    errors = np.asarray(errors)
    full = counts >= fit_min
    rms = float(np.sqrt(np.mean(errors[full] ** 2))) if full.any() else float("nan")
    return counts, float(full.mean()), rms, float(np.sqrt(np.mean(errors ** 2)))


def fit_bound(seed=1, trials=2000, detections=((8, 9, 10), (11,), (12,))):
    """Rows of fit_frames for 64-symbol frames of the length-127 code at P = 508 at -10 dB per pulse, at 0
    and +-80 ppm relative (0.041 samples a symbol), with the detection drawn evenly from each set given,
    as (ppm, detections, counts, share of full fits, rms error in ppm of the full fits, rms error in
    ppm of every estimate)."""
    rows = []
    for ppm, drift in ((0, 0.0), (80, 0.041), (-80, -0.041)):
        for chosen in detections:
            counts, share, rms, rms_all = fit_frames(seed, trials, detections=chosen, drift=drift)
            rows.append((ppm, chosen, counts, share, rms, rms_all))
    return rows


def lock_phase_occurs(name, code, snr_db, npre):
    """Whether a lock phase can follow the detection of a frame: a strong detection needs a high SNR, and
    its phase is single on a short preamble and consecutive on a long one."""
    long_preamble = npre >= (32 if code == 31 else 48)
    if name == "single, strong":
        return snr_db > 0 and not long_preamble
    if name == "consecutive":
        return snr_db > 0 and long_preamble
    return True


def accumulation_bound(seed=1, trials=2000, preambles=(32, 64, 128, 255), lead_in=16):
    """Lock error of every lock phase and what the accumulation leaves, for both codes at +12 and -15 dB
    per pulse, at P = 508 and 124. A frame commits NPRE - lead_in symbols. Returns rows of (code, SNR, lock phase, rms lock
    error, 99.9th percentile of the lock error, {NPRE: (share of frames whose CIR gain against the data
    is under 0.5, 99th percentile of the frequency error left for the STS), or None where the phase does
    not occur}), errors in rad a symbol."""
    gen = np.random.default_rng(seed)
    rows = []
    for code in (127, 31):
        for snr_db in (12.0, -15.0):
            for name, (lag, pairs) in LOCK_PHASES.items():
                error = lock_error(gen, code, snr_db, lag, pairs, trials)
                ring = min(8, lag + pairs) if name.startswith("single") else 8
                result = {}
                for npre in preambles:
                    if not lock_phase_occurs(name, code, snr_db, npre):
                        result[npre] = None
                        continue
                    gain, left = accumulation(gen, code, snr_db, error, npre - lead_in, ring=ring,
                                          period=508 if code == 127 else 124)
                    result[npre] = (float(np.mean(gain < 0.5)), float(np.quantile(np.abs(left), 0.99)))
                rows.append((code, snr_db, name, float(np.sqrt(np.mean(error ** 2))),
                             float(np.quantile(np.abs(error), 0.999)), result))
    return rows


def frequency_to_ppm(offset_hz, carrier_hz=timing.CARRIER_HZ):
    """Transmitter clock less receiver clock, in ppm of the receiver's."""
    return offset_hz / carrier_hz * 1e6


# first path

ANCHOR_TAPS = 2
REFERENCE_BITS = 14
PHI_MIN, PHI_MAX = -64, 63


@dataclass
class FirstPath:
    tap: int
    fraction: int
    peak_tap: int
    fp_power: float
    peak_power: float
    noise: float
    threshold: float
    edge: int = 0

    @property
    def ticks(self):
        return timing.TICKS_PER_CHIP * self.tap + self.fraction


def leading_edge(h, low, high, threshold):
    """Smallest tap t in [low, high] with |h[t]|^2 > T or |h[t] + h[t+1]|^2 > 2T, else high.

    The pair test catches a path halfway between two taps, where each tap alone holds less than
    half of its energy. Past the end of the bank h is zero.
    """
    h = np.asarray(h)
    power = np.abs(h) ** 2
    pair = np.abs(h + np.append(h[1:], 0)) ** 2
    hits = (power[low:high + 1] > threshold) | (pair[low:high + 1] > 2 * threshold)
    above = np.nonzero(hits)[0]
    return low + int(above[0]) if len(above) else high


def anchor(power, edge, span=ANCHOR_TAPS):
    """Tap of largest power among edge..edge + span inside the bank, the lowest on a tie."""
    last = min(edge + span, len(power) - 1)
    return edge + int(np.argmax(power[edge:last + 1]))


def first_path(h, noise_start, noise_log2, noise_factor, peak_fraction, window):
    """Leading edge under the adaptive threshold, then the strongest tap just after it."""
    power = np.abs(np.asarray(h)) ** 2
    peak = int(np.argmax(power))
    length = 1 << noise_log2
    noise_taps = [(noise_start + n) % len(power) for n in range(length)]
    noise = float(np.mean(power[noise_taps]))
    threshold = max(noise_factor * noise, peak_fraction * power[peak])
    edge = leading_edge(h, max(0, peak - window), peak, threshold)
    tap = anchor(power, edge)
    fraction = subchip_fraction(h, tap)
    return FirstPath(tap, fraction, peak, float(power[tap]), float(power[peak]), noise, float(threshold), edge)


def residue_floors(power, noise_start, noise_log2):
    """Mean power of the noise-window taps of each residue t mod 8."""
    power = np.asarray(power)
    taps = (noise_start + np.arange(1 << noise_log2)) % len(power)
    return np.array([np.mean(power[taps[taps % 8 == r]]) for r in range(8)])


def residue_norm(floors):
    """Floor of each residue: the largest of its own and its two neighbours'."""
    return np.array([max(floors[(r - 1) % 8], floors[r], floors[(r + 1) % 8]) for r in range(8)])


@dataclass
class JointSettings:
    noise_start: int = 256
    noise_log2: int = 8
    window: int = 32
    noise_factor: float = 8.0
    peak_fraction: float = 13 / 256
    noise_factor_sts: float = 6.0
    peak_fraction_sts: float = 13 / 256
    noise_factor_joint: float = 13.0
    fallback_db: float = 3.0
    present: float = 15.0
    delta_max: int = 256
    ratio_log2: int = 2


@dataclass
class JointResult:
    tap: int
    fraction: int
    joint: bool
    shift: int
    pre: FirstPath
    sts_tap: int
    sts_fraction: int
    present_tap: int
    present: bool
    verifiable: bool
    sts_power: float
    sts_peak_power: float
    pre_power: float
    pre_peak_power: float
    pre_ref_power: float

    @property
    def ticks(self):
        return timing.TICKS_PER_CHIP * self.tap + self.fraction

    @property
    def sts_ticks(self):
        return timing.TICKS_PER_CHIP * (self.sts_tap - self.shift) + self.sts_fraction


def _edge(stat, pair, low, high, threshold):
    hits = (stat[low:high + 1] > threshold) | (pair[low:high + 1] > 2 * threshold)
    above = np.nonzero(hits)[0]
    return low + int(above[0]) if len(above) else high


def joint_first_path(h_pre, h_sts, settings=None):
    """STS run: first path of both banks together, the STS bank's own first path and the STS check inputs.

    Tap t of the STS bank is measured against the largest residue floor of t mod 8 and its neighbours.
    The STS bank is paired with the preamble bank after the whole-chip shift between the two peak
    times, and the fraction of the reported path is fitted on the preamble bank.
    """
    s = settings or JointSettings()
    h_pre, h_sts = np.asarray(h_pre), np.asarray(h_sts)
    taps = len(h_pre)
    pre = first_path(h_pre, s.noise_start, s.noise_log2, s.noise_factor, s.peak_fraction, s.window)
    p_pre = np.abs(h_pre) ** 2
    p_sts = np.abs(h_sts) ** 2
    pair_pre = np.abs(h_pre + np.append(h_pre[1:], 0)) ** 2
    pair_sts = np.abs(h_sts + np.append(h_sts[1:], 0)) ** 2
    floor = residue_norm(residue_floors(p_sts, s.noise_start, s.noise_log2))[np.arange(taps) % 8]
    q_pre, qp_pre = p_pre / pre.noise, pair_pre / pre.noise
    q_sts, qp_sts = p_sts / floor, pair_sts / floor
    peak = pre.peak_tap
    peak_sts = int(np.argmax(p_sts))

    # whole-chip shift between the banks, from the preamble peak and the strongest STS tap near it
    near_peak = [t for t in range(peak - 2, peak + 3) if 0 <= t < taps]
    match = max(near_peak, key=lambda t: (p_sts[t], -t))
    difference = (128 * match + subchip_fraction(h_sts, match)) - (128 * peak + subchip_fraction(h_pre, peak))
    shift = int(np.sign(difference) * np.floor(abs(difference) / 128 + 0.5)) if abs(difference) <= 192 else 0
    shift = max(-1, min(1, shift))
    index = np.arange(taps) + shift
    inside = (index >= 0) & (index < taps)
    moved = np.where(inside, q_sts[np.clip(index, 0, taps - 1)], 0)
    moved_pair = np.where(inside, qp_sts[np.clip(index, 0, taps - 1)], 0)

    joint = q_sts[peak_sts] * 10 ** (s.fallback_db / 10) >= q_pre[peak]
    if joint:
        stat = q_pre + moved
        threshold = max(s.noise_factor_joint, s.peak_fraction * (q_pre[peak] + q_sts[peak_sts]))
        edge = _edge(stat, qp_pre + moved_pair, max(0, peak - s.window), peak, threshold)
        tap = anchor(stat, edge)
    else:
        tap = pre.tap
    fraction = subchip_fraction(h_pre, tap)

    # the STS bank's own first path
    threshold = max(s.noise_factor_sts, s.peak_fraction_sts * q_sts[peak_sts])
    edge = _edge(q_sts, qp_sts, max(0, peak_sts - s.window), peak_sts, threshold)
    sts_tap = anchor(q_sts, edge)
    sts_fraction = subchip_fraction(h_sts, sts_tap)

    # presence at the reported tap or the neighbours the drift allows
    near = [u for u in (tap + shift - 1, tap + shift, tap + shift + 1) if 0 <= u < taps]
    present_tap = max(near, key=lambda u: (q_sts[u], -u))
    present = max(max(q_sts[u], qp_sts[u] / 2) for u in near) >= s.present
    # whether any tap of the STS bank could pass presence, from the STS bank alone
    verifiable = q_sts[peak_sts] >= s.present
    # the strongest preamble power on the path of the STS peak or the neighbours the drift allows,
    # the reference of the ratio test
    reference_tap = min(max(peak_sts - shift, 0), taps - 1)
    reference = max(p_pre[t] for t in (reference_tap - 1, reference_tap, reference_tap + 1) if 0 <= t < taps)
    return JointResult(tap, fraction, bool(joint), shift, pre, sts_tap, sts_fraction, present_tap,
                       bool(present), bool(verifiable), float(p_sts[present_tap]),
                       float(p_sts[peak_sts]), float(p_pre[tap]), float(p_pre[peak]), float(reference))


def sts_check_joint(result, settings=None):
    """Failed tests of the STS check at the reported first path: presence, ratio and time."""
    s = settings or JointSettings()
    ratio = result.sts_power * result.pre_ref_power * (1 << s.ratio_log2) < result.pre_power * result.sts_peak_power
    late = result.sts_ticks - result.pre.ticks > s.delta_max
    return {"presence": not result.present, "ratio": bool(ratio), "time": bool(late)}


def sts_outcome(result, settings=None):
    """Outcome of the STS check: "pass" when the three tests pass, otherwise "unverified" when the STS bank's
    peak is too weak for presence and "fail" when it is not."""
    if not any(sts_check_joint(result, settings).values()):
        return "pass"
    return "fail" if result.verifiable else "unverified"


def reference(phi):
    """Five-tap reference r(m - phi/128), m = -2..2, scaled to unit energy."""
    values = pulse.shape(np.arange(-2, 3) - phi / pulse.STEPS_PER_CHIP)
    return values / np.sqrt(np.sum(values ** 2))


def reference_table(bits=REFERENCE_BITS):
    """Integer five-tap references, entry [m + 2][phi + 64], the largest entry at full scale."""
    full = (1 << (bits - 1)) - 1
    values = np.array([reference(phi) for phi in range(PHI_MIN, PHI_MAX + 1)]).T
    return np.round(full * values / np.max(np.abs(values))).astype(int)


def interpolation_energy(h, tap, phi):
    """Least-squares fit of one pulse at tap + phi/128 to the five taps around tap."""
    h = np.asarray(h)
    m = np.arange(-2, 3)
    index = np.clip(tap + m, 0, len(h) - 1)
    valid = (tap + m >= 0) & (tap + m < len(h))
    return float(np.abs(np.sum(np.where(valid, h[index], 0) * reference(phi))) ** 2)


_REFERENCES = None


def subchip_fraction(h, tap):
    """Exhaustive argmax of E(phi) over phi = -64..63, lowest phi on a tie."""
    global _REFERENCES
    if _REFERENCES is None:
        _REFERENCES = np.array([reference(phi) for phi in range(PHI_MIN, PHI_MAX + 1)])
    h = np.asarray(h)
    index = tap + np.arange(-2, 3)
    valid = (index >= 0) & (index < len(h))
    near = np.where(valid, h[np.clip(index, 0, len(h) - 1)], 0)
    return int(np.argmax(np.abs(_REFERENCES @ near) ** 2)) + PHI_MIN


def subchip_hierarchical(h, tap, steps=7):
    """Halving search as the hardware does it, start at 0 with step 32."""
    phi, step = 0, 32
    for _ in range(steps):
        candidates = [phi - step, phi, phi + step]
        candidates = [min(PHI_MAX, max(PHI_MIN, c)) for c in candidates]
        phi = max(candidates, key=lambda c: interpolation_energy(h, tap, c))
        step = max(1, step // 2)
    return phi


def sts_check(sts_fp_ticks, pre_fp_ticks, delta_max, sts_fp_power, sts_peak_power, pre_fp_power,
              pre_peak_power, ratio_log2):
    """True when the frame fails: STS first path too late or too weak against the preamble's."""
    late = (sts_fp_ticks - pre_fp_ticks) > delta_max
    weak = sts_fp_power * pre_peak_power * (1 << ratio_log2) < pre_fp_power * sts_peak_power
    return bool(late or weak)


# data

def rake_fingers(h, tap, count):
    """Taps tap..tap+count-1 with conjugate weights."""
    h = np.asarray(h)
    taps = [(tap + i) % len(h) for i in range(count)]
    return taps, np.conj(h[taps])


def data_rake(x, first_chip, symbols, taps, weights, origin):
    """Complex rake sums of consecutive data symbols, real part positive for coded bit 0."""
    pattern = frame.data_pattern().astype(float)
    x = np.asarray(x)
    soft = np.zeros(symbols, dtype=complex)
    for d in range(symbols):
        base = origin + first_chip + frame.DATA_CHIPS * d
        total = 0.0 + 0.0j
        for tap, weight in zip(taps, weights):
            index = base + tap + frame.PULSE_SPACING * np.arange(frame.DATA_PULSES)
            if index[-1] >= len(x) or index[0] < 0:
                continue
            total += weight * np.sum(pattern * x[index])
        soft[d] = total
    return soft


def data_soft(x, first_chip, symbols, taps, weights, origin):
    """Rake-combined soft values of consecutive data symbols, positive for coded bit 0."""
    return data_rake(x, first_chip, symbols, taps, weights, origin).real


# carrier phase loop of the rake

LOOP_PHASE_BITS = 24
LOOP_TABLE_BITS = 8
LOOP_KP_SHIFT = 8
LOOP_KI_SHIFT = 2
_PAY = headers.load(("npl_defs.vh", "npl_regs.vh", "npl_pay_regs.vh"))
LOOP_SOFT_LIMIT = _PAY["NPL_PAY_SOFT_LIMIT"]
LOOP_KP = _PAY["NPL_PAY_KP_RESET"]
LOOP_KI = _PAY["NPL_PAY_KI_RESET"]
# RTL soft steps per unit of sum |h|^2 / (K lead) at SHIFT 16 on the 6-bit converter
LOOP_SOFT_SCALE = 0.33
SINE_PEAK = 127
_QUARTER = [round(SINE_PEAK * np.sin(2 * np.pi * (k + 0.5) / (1 << LOOP_TABLE_BITS)))
            for k in range(1 << (LOOP_TABLE_BITS - 2))]


def table_sincos(phase):
    """Cosine and sine of a table phase in 1/256 turn, as the shared quarter-wave table gives them."""
    quarter_bits = LOOP_TABLE_BITS - 2
    mask = (1 << quarter_bits) - 1
    index = phase & mask
    sin_quadrant = (phase >> quarter_bits) & 3
    cos_quadrant = (sin_quadrant + 1) & 3

    def value(quadrant):
        magnitude = _QUARTER[(mask - index) if quadrant & 1 else index]
        return -magnitude if quadrant & 2 else magnitude

    return value(cos_quadrant), value(sin_quadrant)


def _wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class PhaseLoop:
    """Bit-true carrier phase loop of the rake on interpolated integer rake sums.

    theta is in 2^-24 turn and omega in 2^-24 turn a symbol. KP = 0 leaves the sums unturned."""

    def __init__(self, kp=LOOP_KP, ki=LOOP_KI, shift=16, theta=0):
        self.kp = kp
        self.ki = ki
        self.shift = shift
        self.theta = theta
        self.omega = 0

    def _clip(self, value):
        half = (1 << self.shift) >> 1
        return max(-LOOP_SOFT_LIMIT, min(LOOP_SOFT_LIMIT, (value + half) >> self.shift))

    def step(self, real, imag):
        """Soft bit and detector output of one symbol, then the loop update."""
        if self.kp == 0:
            return self._clip(real), 0
        cos, sin = table_sincos(self.theta >> (LOOP_PHASE_BITS - LOOP_TABLE_BITS))
        turned_real = (real * cos + imag * sin) >> 7
        turned_imag = (imag * cos - real * sin) >> 7
        error = self._clip(turned_imag)
        if turned_real < 0:
            error = -error
        self.theta = (self.theta + self.omega + ((self.kp * error) << LOOP_KP_SHIFT)) & ((1 << LOOP_PHASE_BITS) - 1)
        self.omega = _wrap(self.omega + ((self.ki * error) << LOOP_KI_SHIFT), LOOP_PHASE_BITS)
        return self._clip(turned_real), error


def rake_sums_fixed(symbol_i, symbol_q, lags, wi, wq, offset=0, fraction=0, period=frame.DATA_CHIPS, wrap=True):
    """Interpolated integer rake sums (real, imaginary) of one symbol of matched-filter values, 128 for
    a data symbol (lags taken modulo 128) or CIR_TAPS for an STS symbol, where wrap False leaves out a
    finger whose lag falls outside the symbol."""
    sums = []
    for shift in (0, 1):
        real = imag = 0
        for lag, a, b in zip(lags, wi, wq):
            index = lag + offset + shift
            if not wrap and not 0 <= index < period:
                continue
            index %= period
            real += a * int(symbol_i[index]) - b * int(symbol_q[index])
            imag += a * int(symbol_q[index]) + b * int(symbol_i[index])
        sums.append((real, imag))
    (real_a, imag_a), (real_b, imag_b) = sums
    return real_a + (((real_b - real_a) * fraction) >> 6), imag_a + (((imag_b - imag_a) * fraction) >> 6)


def soft_amplitude(h, k, adc_width=6, shift=16):
    """Clean soft value of the RTL's rake in soft steps for fingers h, the first path first.

    The RTL scales its weights by a power of two that puts the larger rail of the first finger
    in 64 to 127, which moves its soft value by up to a factor of sqrt(2) either way of this."""
    h = np.asarray(h)
    lead = max(abs(h[0].real), abs(h[0].imag), 1e-12)
    return LOOP_SOFT_SCALE * 2.0 ** (6 - adc_width + 16 - shift) * np.sum(np.abs(h) ** 2) / (k * lead)


def track_phase(rake, unit, kp=LOOP_KP, ki=LOOP_KI):
    """Floating-point form of the phase loop on complex rake sums, with the detector in soft-bit
    units of size unit. Returns the turned sums."""
    rake = np.asarray(rake, dtype=complex)
    if kp == 0:
        return rake.copy()
    theta = omega = 0.0
    out = np.zeros(len(rake), dtype=complex)
    for n, value in enumerate(rake):
        turned = value * np.exp(-2j * np.pi * theta)
        out[n] = turned
        error = np.clip(turned.imag / unit, -LOOP_SOFT_LIMIT, LOOP_SOFT_LIMIT)
        if turned.real < 0:
            error = -error
        theta += omega + kp * error * 2.0 ** (LOOP_KP_SHIFT - LOOP_PHASE_BITS)
        omega += ki * error * 2.0 ** (LOOP_KI_SHIFT - LOOP_PHASE_BITS)
    return out



# start phase of the data from the STS

STS_ANGLE_BITS = 16
STS_KP_SHIFT = 2
STS_KI_SHIFT = 6
STS_CLIP = 1 << (LOOP_PHASE_BITS - 3)
STS_MIN_SYMBOLS = 8
STS_MISS_SHARE = (3, 16)
STS_SUM_SHIFT = 7
STS_HISTORY = 16


ATAN_STEPS = 13
ATAN_TAN_FRAC = 17
_ATAN_TAN = [round(np.tan(2 * np.pi * 2.0 ** -(k + 4)) * (1 << ATAN_TAN_FRAC)) for k in range(ATAN_STEPS)]


def binary_atan(real, imag, in_bits=24, angle_bits=STS_ANGLE_BITS):
    """Binary-search arctangent of the tracker, bit-true: the vector folded into the first octant and
    left-aligned, then one tangent step of 2^-(k+4) turn a cycle. Returns the angle in 2^-angle_bits
    turn."""
    half = real < 0
    if half:
        real, imag = -real, -imag
    negative = imag < 0
    imag = abs(imag)
    swap = imag > real
    x, y = (imag, real) if swap else (real, imag)
    lead = max((b for b in range(in_bits) if (x >> b) & 1), default=0)
    shift = in_bits - 2 - lead if lead < in_bits - 2 else 0
    x <<= shift
    y <<= shift
    angle = 0
    for step in range(ATAN_STEPS):
        next_x = x + ((y * _ATAN_TAN[step]) >> ATAN_TAN_FRAC)
        next_y = y - ((x * _ATAN_TAN[step]) >> ATAN_TAN_FRAC)
        if next_y >= 0:
            x, y = next_x, next_y
            angle += 1 << (angle_bits - 4 - step)
    if swap:
        angle = (1 << (angle_bits - 2)) - angle
    if negative:
        angle = -angle
    if half:
        angle += 1 << (angle_bits - 1)
    return angle & ((1 << angle_bits) - 1)


def sts_angle(real, imag):
    """Angle of an STS rake sum in 2^-16 turn, from the sums shifted right as the rake gives them to
    the arctangent."""
    return binary_atan(real >> STS_SUM_SHIFT, imag >> STS_SUM_SHIFT)


class StsStart:
    """Bit-true filter of the STS angles and the start phase it gives the carrier phase loop.

    theta and the start are in 2^-24 turn, omega in 2^-24 turn an STS symbol. The start is taken when
    at least STS_MIN_SYMBOLS entered and at most one in STS_MISS_RATIO of the last STS_HISTORY
    missed."""

    def __init__(self):
        self.theta = 0
        self.omega = 0
        self.symbols = 0
        self.history = []

    def step(self, angle):
        mask = (1 << LOOP_PHASE_BITS) - 1
        predicted = (self.theta + self.omega) & mask
        error = _wrap((angle << (LOOP_PHASE_BITS - STS_ANGLE_BITS)) - predicted, LOOP_PHASE_BITS)
        self.history = (self.history + [abs(error) >= STS_CLIP])[-STS_HISTORY:]
        error = max(-(STS_CLIP - 1), min(STS_CLIP - 1, error))
        self.theta = (predicted + (error >> STS_KP_SHIFT)) & mask
        self.omega = _wrap(self.omega + (error >> STS_KI_SHIFT), LOOP_PHASE_BITS)
        self.symbols += 1

    @property
    def taken(self):
        share, whole = STS_MISS_SHARE
        return self.symbols >= STS_MIN_SYMBOLS and whole * sum(self.history) <= share * len(self.history)

    def start(self):
        if not self.taken:
            return 0
        return (self.theta + 2 * self.omega + (self.omega >> 1)) & ((1 << LOOP_PHASE_BITS) - 1)


def sts_first_symbol(cir_taps):
    """First STS symbol that enters the filter with W = 32: the fingers load before lag 0 of the
    symbol before it."""
    return 2 if cir_taps > 512 else 3


def sts_start_errors(gen, slope, phase, cir_taps, period, snr_db, ppm=0.0, max_sts=127, capture=0.9):
    """Start phase error in rad at the first data symbol, from the STS and without it, for every
    N_sts from 1 to max_sts (columns) and every trial (rows), and whether the STS start was taken.
    slope is the tracker's residual in rad a
    preamble symbol and phase the carrier phase against the preamble CIR at the RMARKER."""
    slope = np.asarray(slope, dtype=float)
    phase = np.asarray(phase, dtype=float)
    trials = len(slope)
    pulses = cir_taps // frame.PULSE_SPACING
    turn = slope * cir_taps / period
    amplitude = np.sqrt(pulses * capture * 10 ** (snr_db / 10))
    mask = (1 << LOOP_PHASE_BITS) - 1
    theta = np.zeros(trials, dtype=np.int64)
    omega = np.zeros(trials, dtype=np.int64)
    symbols = 0
    history = np.zeros(trials, dtype=np.int64)
    slip_chips = 1e6 / abs(ppm) if ppm else None
    slip_at = gen.uniform(0, slip_chips, trials) if ppm else None
    first = sts_first_symbol(cir_taps)
    with_sts = np.zeros((trials, max_sts))
    without = np.zeros((trials, max_sts))
    takes = np.zeros((trials, max_sts), dtype=bool)
    for n_sts in range(1, max_sts + 1):
        last = n_sts - 2
        if last >= first:
            gain = np.ones(trials)
            if ppm:
                start_chip = last * cir_taps
                hit = np.floor((start_chip + cir_taps - slip_at) / slip_chips) > np.floor((start_chip - slip_at) / slip_chips)
                gain = np.where(hit, gen.uniform(0.09, 1.0, trials), 1.0)
            truth = phase + turn * (last + 0.5)
            noise = (gen.standard_normal(trials) + 1j * gen.standard_normal(trials)) / np.sqrt(2)
            z = amplitude * gain * np.exp(1j * truth) + noise
            angle = np.floor(np.angle(z) / (2 * np.pi) * (1 << STS_ANGLE_BITS) + 0.5).astype(np.int64)
            angle &= (1 << STS_ANGLE_BITS) - 1
            predicted = (theta + omega) & mask
            error = ((angle << (LOOP_PHASE_BITS - STS_ANGLE_BITS)) - predicted + (1 << (LOOP_PHASE_BITS - 1))) & mask
            error -= 1 << (LOOP_PHASE_BITS - 1)
            missed = np.abs(error) >= STS_CLIP
            history = ((history << 1) | missed) & ((1 << STS_HISTORY) - 1)
            error = np.clip(error, -(STS_CLIP - 1), STS_CLIP - 1)
            theta = (predicted + (error >> STS_KP_SHIFT)) & mask
            omega = omega + (error >> STS_KI_SHIFT)
            omega = ((omega + (1 << (LOOP_PHASE_BITS - 1))) & mask) - (1 << (LOOP_PHASE_BITS - 1))
            symbols += 1
        recent = np.zeros(trials, dtype=np.int64)
        for bit in range(STS_HISTORY):
            recent += (history >> bit) & 1
        window = min(symbols, STS_HISTORY)
        taken = (symbols >= STS_MIN_SYMBOLS) & (STS_MISS_SHARE[1] * recent <= STS_MISS_SHARE[0] * window)
        start = np.where(taken, (theta + 2 * omega + (omega >> 1)) & mask, 0) / (1 << LOOP_PHASE_BITS) * 2 * np.pi
        data = phase + turn * (n_sts + 1 + frame.DATA_CHIPS / 2 / cir_taps)
        with_sts[:, n_sts - 1] = np.angle(np.exp(1j * (data - start)))
        without[:, n_sts - 1] = np.angle(np.exp(1j * data))
        takes[:, n_sts - 1] = taken
    return with_sts, without, takes


def sts_start_slopes(gen, code, snr_db, npre, period, trials=200, lead_in=16):
    """Residual slope (rad a preamble symbol) and start phase at the RMARKER from the model of the
    accumulation, over every lock phase that occurs. The phase is taken from the signed gain of the
    preamble CIR, with a random sign."""
    slopes = []
    phases = []
    for name, (lag, pairs) in LOCK_PHASES.items():
        if not lock_phase_occurs(name, code, snr_db, npre):
            continue
        error = lock_error(gen, code, snr_db, lag, pairs, trials)
        ring = min(8, lag + pairs) if name.startswith("single") else 8
        gain, left = accumulation(gen, code, snr_db, error, npre - lead_in, ring=ring, period=period)
        slopes.append(left)
        phases.append(np.arccos(np.clip(gain, -1.0, 1.0)) * gen.choice((-1.0, 1.0), len(gain)))
    return np.concatenate(slopes), np.concatenate(phases)


STS_BOUND_ROWS = ((31, 124, 12.0, 1016), (31, 124, 12.0, 512), (31, 248, 12.0, 1016), (31, 248, 12.0, 512),
                  (127, 508, 12.0, 1016), (127, 508, 12.0, 512), (127, 1016, 12.0, 1016),
                  (127, 508, -10.0, 1016), (127, 508, -10.0, 512), (127, 1016, -10.0, 1016),
                  (31, 124, -10.0, 1016), (31, 124, -10.0, 512), (31, 248, -10.0, 1016), (31, 248, -10.0, 512))


def sts_start_bound(seed=1, trials=200, preambles=range(32, 65, 4), rows=STS_BOUND_ROWS, offsets=(0.0, 80.0)):
    """Start phase error of the data over NPRE and N_sts 1 to 127, at 0 ppm and at a relative offset
    that slips once every 1e6 / ppm chips. Returns one dict a row (K, P, SNR, CIR_TAPS): the first
    N_sts that can take the STS start, in degrees the largest 99th percentile over the cells and the
    largest error of the cells under it, from it with the STS start and from it without, the share of
    frames from it that did not take the start and that started past 85 degrees, and the 99th
    percentile of the tracker's residual at the data in ppm."""
    gen = np.random.default_rng(seed)
    results = []
    for code, period, snr_db, cir_taps in rows:
        first = sts_first_symbol(cir_taps) + 1 + STS_MIN_SYMBOLS
        cells = {"short": [], "sts": [], "without": []}
        refused = []
        slopes = []
        for npre in preambles:
            slope, phase = sts_start_slopes(gen, code, snr_db, npre, period, trials)
            slopes.append(np.abs(slope))
            for ppm in offsets:
                with_sts, without, takes = sts_start_errors(gen, slope, phase, cir_taps, period, snr_db, ppm)
                cells["short"].append(np.abs(with_sts[:, :first - 1]))
                cells["sts"].append(np.abs(with_sts[:, first - 1:]))
                cells["without"].append(np.abs(without[:, first - 1:]))
                refused.append(~takes[:, first - 1:])
        row = {"format": (code, period, snr_db, cir_taps), "first": first}
        for name in ("short", "sts", "without"):
            row[name] = (float(np.degrees(max(np.max(np.quantile(c, 0.99, axis=0)) for c in cells[name]))),
                         float(np.degrees(max(np.max(c) for c in cells[name]))))
        row["refused"] = float(np.mean(np.concatenate([r.ravel() for r in refused])))
        row["past"] = float(np.mean(np.concatenate([c.ravel() for c in cells["sts"]]) > np.radians(85.0)))
        carrier_per_chip = 2 * np.pi * timing.CARRIER_HZ * timing.CHIP_S
        row["residual_ppm"] = float(np.quantile(np.concatenate(slopes), 0.99) / period / carrier_per_chip * 1e6)
        results.append(row)
    return results

# reference receiver

def resample(x, ratio, count=None):
    """Band-limited interpolation of x at indices m * ratio (16-tap windowed sinc)."""
    x = np.asarray(x, dtype=complex)
    count = count if count is not None else int(len(x) / ratio)
    position = np.arange(count) * ratio
    base = np.floor(position).astype(int)
    fraction = position - base
    taps = np.arange(-7, 9)
    index = base[:, None] + taps[None, :]
    distance = fraction[:, None] - taps[None, :]
    kernel = np.sinc(distance) * (0.5 + 0.5 * np.cos(np.pi * distance / 8.5))
    valid = (index >= 0) & (index < len(x))
    return np.sum(np.where(valid, x[np.clip(index, 0, len(x) - 1)], 0) * kernel, axis=1)


@dataclass
class RxSettings:
    noise_factor: float = 8.0
    peak_fraction: float = 0.25
    window: int = 48
    noise_start: int = 256
    noise_log2: int = 7
    delta_max: int = 256
    ratio_log2: int = 3
    rake: int = 8
    fine_lag: int = 4
    loop_kp: int = LOOP_KP
    loop_ki: int = LOOP_KI
    adc_width: int = 6
    soft_shift: int = 16


def receive(samples, config, settings=None):
    """Floating-point reference receiver for one frame of known format in a sample buffer.

    Returns a dict with the RMARKER arrival in receiver samples (chips of its own clock,
    from sample 0), the first paths, the STS result, the ppm estimate and the decoded payload.
    """
    settings = settings or RxSettings()
    period = config.symbol_chips
    # a frame may start at sample 0, and the cir window reaches back before its peak
    lead = period
    x = np.concatenate([np.zeros(lead, dtype=complex), np.asarray(samples, dtype=complex)])
    spacing = config.spacing
    symbol_s = period * timing.CHIP_S

    # code phase by energy over quarter sums
    parts, _ = segment_filters(x, config.code[:config.k], spacing)
    usable = (len(x) // period) * period
    energy = sum(np.abs(p[:usable]) ** 2 for p in parts).reshape(-1, period)
    phase_tap = int(np.argmax(energy.sum(axis=0)))

    # carrier from quarter sums, then symbol differences
    peaks = np.arange(phase_tap, usable, period)
    strong = energy[:, phase_tap] > 0.25 * np.max(energy[:, phase_tap])
    quarter = sum(np.sum(parts[q + 1][peaks[strong]] * np.conj(parts[q][peaks[strong]])) for q in range(3))
    coarse_hz = np.angle(quarter) / (2 * np.pi * (period / 4) * timing.CHIP_S)
    z = sum(parts)[peaks]
    run = np.nonzero(strong)[0]
    first, last = run[0], run[-1]
    lag = min(settings.fine_lag, max(1, (last - first) // 2))
    offset_hz = fine_frequency(z[first:last + 1], 1, symbol_s, coarse_hz)
    offset_hz = fine_frequency(z[first:last + 1], lag, symbol_s, offset_hz) if last - first > lag else offset_hz

    # derotate and put on the transmitter's chip grid
    times = np.arange(len(x)) * timing.CHIP_S
    x = x * np.exp(-2j * np.pi * offset_hz * times)
    drift = offset_hz / timing.CARRIER_HZ
    ratio = 1.0 - drift
    grid = resample(x, ratio)

    # frame start by symbol pattern
    y = matched_filter(grid, config.code[:config.k], spacing)
    count = len(y) // period
    z = y[phase_tap % period: phase_tap % period + period * (count - 1): period][: count - 1]
    reference = np.array([1.0] * config.n_pre + [float(config.sfd[i]) for i in range(config.n_sfd)])
    scores = [np.abs(np.sum(z[s:s + len(reference)] * reference)) if s + len(reference) <= len(z) else 0
              for s in range(len(z))]
    start = int(np.argmax(scores))
    peak_first = phase_tap % period + start * period

    # preamble cir, first path and timestamp
    peak = peak_tap(period)
    origin = peak_first - peak
    pre = np.array([y[origin + k * period: origin + (k + 1) * period] for k in range(config.n_pre)])
    _, slope = phase_fit(np.angle(pre[:, peak]))
    pre = pre * np.exp(-1j * slope * np.arange(config.n_pre))[:, None]
    h_pre = pre.mean(axis=0)
    fp_pre = first_path(h_pre, settings.noise_start % period, settings.noise_log2, settings.noise_factor,
                        settings.peak_fraction, settings.window)
    rmarker = config.n_pre * period + config.n_sfd * period
    arrival_tx = origin + fp_pre.tap + fp_pre.fraction / pulse.STEPS_PER_CHIP + rmarker
    arrival_rx = arrival_tx * ratio - lead

    # sts cir against the known pulses
    frame_chips = frame.build_chips(config)
    s_count = config.sts_pulses
    symbol_len = config.sts_symbol_chips
    rotation = np.exp(-1j * slope * (rmarker / period))
    h_sts = np.zeros(symbol_len, dtype=complex)
    for s in range(config.n_sts):
        polarity = frame_chips.sts[s * s_count:(s + 1) * s_count]
        base = origin + rmarker + s * symbol_len
        for j in range(s_count):
            index = base + 8 * j + np.arange(symbol_len)
            index = index[index < len(grid)]
            h_sts[:len(index)] += polarity[j] * grid[index]
    h_sts *= rotation * config.k / (s_count * config.n_sts)
    fp_sts = first_path(h_sts, settings.noise_start % symbol_len, settings.noise_log2,
                        settings.noise_factor, settings.peak_fraction, settings.window)
    h_sts_cir = np.pad(h_sts, (0, max(0, len(h_pre) - len(h_sts))))[:len(h_pre)]
    fp_joint = joint_first_path(h_pre, h_sts_cir, JointSettings(
        noise_start=settings.noise_start % symbol_len, noise_log2=settings.noise_log2, window=settings.window,
        noise_factor=settings.noise_factor, peak_fraction=settings.peak_fraction))
    sts_fail = sts_check(fp_sts.ticks, fp_pre.ticks, settings.delta_max, fp_sts.fp_power, fp_sts.peak_power,
                         fp_pre.fp_power, fp_pre.peak_power, settings.ratio_log2)

    # data
    data_start = frame_chips.sections["phr"][0]
    taps, weights = rake_fingers(h_pre, fp_pre.tap, settings.rake)
    phase_at_data = np.exp(-1j * slope * (data_start / period))
    total = codec.data_symbol_count(127)
    available = (len(grid) - origin - data_start - settings.rake) // frame.DATA_CHIPS
    rake = data_rake(grid * phase_at_data, data_start, min(total, max(0, available)), taps, weights, origin)
    clean = frame.DATA_PULSES * np.sum(np.abs(h_pre[taps]) ** 2) / config.k
    amplitude = soft_amplitude(h_pre[taps], config.k, settings.adc_width, settings.soft_shift)
    soft = track_phase(rake, clean / amplitude, settings.loop_kp, settings.loop_ki).real
    phr = payload = None
    crc_ok = False
    if len(soft) >= codec.PHR_CODED:
        phr, _ = codec.decode_phr(soft)
        length = phr & 0x7F
        if len(soft) >= codec.data_symbol_count(length):
            phr, payload, crc_ok = codec.decode_frame(soft[:codec.data_symbol_count(length)])

    return {
        "arrival_rx_chips": float(arrival_rx),
        "arrival_joint_rx_chips": float((arrival_tx + (fp_joint.ticks - fp_pre.ticks) / pulse.STEPS_PER_CHIP) * ratio
                                        - lead),
        "fp_pre": fp_pre,
        "fp_sts": fp_sts,
        "fp_joint": fp_joint,
        "sts_fail": sts_fail,
        "sts_delta_ticks": fp_sts.ticks - fp_pre.ticks,
        "offset_hz": float(offset_hz),
        "ppm": frequency_to_ppm(offset_hz),
        "phr": phr,
        "payload": payload,
        "crc_ok": crc_ok,
        "h_pre": h_pre,
        "soft_amplitude": float(amplitude),
        "h_sts": h_sts,
    }
