"""What the preamble search reaches in the model at the reset settings of the register header."""
import dataclasses
import os
import pathlib
import re
import warnings
from concurrent.futures import ProcessPoolExecutor

import numpy as np
import pytest

import acq_model
from npl_model import crypto, frame, rx, timing

FULL = os.environ.get("NPL_ACQ_BOUND_FULL", "") == "1"
TRIALS = int(os.environ.get("NPL_ACQ_BOUND_TRIALS", "4000" if FULL else "200"))
WINDOWS = int(os.environ.get("NPL_ACQ_BOUND_WINDOWS", "10000" if FULL else "400"))
JOBS = int(os.environ.get("NPL_ACQ_BOUND_JOBS", "2"))
SEED = int(os.environ.get("NPL_ACQ_BOUND_SEED", "7"))
HEADER = pathlib.Path(__file__).resolve().parents[3] / "sw" / "npl_regs.h"
ROOT_KEY = bytes.fromhex("3c4fcf098815f7aba6d2ae2816157e2b")

# A search that meets the target fails the reduced count with probability under 0.1 %: at 99 %
# detection, 7 or more misses in 200 trials have probability 0.05 %; at one false alarm in
# 1,000 windows, 4 or more in 400 windows have probability 0.08 %.
MISS_BOUND = 7 if not FULL else TRIALS // 100
FA_BOUND = 4 if not FULL else WINDOWS // 1000


def header_word(name):
    match = re.search(rf"#define {name} 0x([0-9A-Fa-f]+)u", HEADER.read_text())
    assert match, f"{name} missing from the register header"
    return int(match.group(1), 16)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def reset_settings():
    acq = header_word("NPL_ACQ_CFG_RESET_W0")
    cir = header_word("NPL_CIR_CFG_RESET_W0")
    return acq_model.Settings(win=field(acq, 0, 3), qshift=field(acq, 4, 4), nmin=field(acq, 8, 5),
                              leak=field(cir, 0, 4), seg_shift=field(cir, 8, 4),
                              prod_shift=field(cir, 16, 5)), field(acq, 16, 10)


def decision(passes, settings, dthr):
    """Index of the first pass that one of the tests declares, or None."""
    normal = (passes.done >= settings.nmin) & (passes.stat * 16 > dthr)
    strong = strong_passes(passes, settings, dthr)
    hits = np.flatnonzero(normal | strong)
    return int(hits[0]) if len(hits) else None


def strong_passes(passes, settings, dthr):
    """Passes that a strong test declares. Before NMIN the length-31 code takes the early strong
    test in place of the strong test."""
    strong = (passes.done >= 2) & (passes.strong > dthr)
    if passes.early is not None:
        strong = np.where(passes.done < settings.nmin, (passes.done >= 2) & (passes.early * 8 > dthr), strong)
    return strong


def strong_decision(passes, settings, dthr):
    """Whether the first declared pass is declared by a strong test."""
    hit = decision(passes, settings, dthr)
    return hit is not None and bool(strong_passes(passes, settings, dthr)[hit])


def detection_job(args):
    seed, ppm, settings, dthr = args
    passes, ok = acq_model.detection_trial(seed, ppm, settings)
    hit = decision(passes, settings, dthr)
    return hit is not None and bool(ok[hit]), float(passes.stat[-1])


def noise_job(args):
    seed, settings, dthr = args
    passes = acq_model.noise_window(seed, settings)
    largest = float(np.max(np.where(passes.done >= settings.nmin, passes.stat, 0)))
    return decision(passes, settings, dthr) is not None, largest


def measure(settings, dthr, name):
    """Detection within 16 symbols at -15 dB per pulse and 40 ppm either way, and false alarms in
    64-symbol noise windows."""
    seeds = np.random.SeedSequence(SEED).generate_state(TRIALS + WINDOWS)
    with ProcessPoolExecutor(JOBS) as pool:
        detections = list(pool.map(detection_job, [(int(seeds[n]), 40.0 if n % 2 == 0 else -40.0, settings, dthr)
                                                  for n in range(TRIALS)], chunksize=8))
        alarms = list(pool.map(noise_job, [(int(seeds[TRIALS + n]), settings, dthr) for n in range(WINDOWS)],
                               chunksize=8))
    misses = sum(1 for hit, _ in detections if not hit)
    false_alarms = sum(1 for hit, _ in alarms if hit)
    largest = np.percentile([x for _, x in alarms], [50, 99, 99.9])
    final = np.percentile([x for _, x in detections], [1, 50])
    # the warning puts the figures into the summary of the run
    warnings.warn(f"{name}: DTHR {dthr}, QSHIFT {settings.qshift}, NMIN {settings.nmin}, PROD_SHIFT "
                  f"{settings.prod_shift}: detection {1 - misses / TRIALS:.4f} ({misses} missed of {TRIALS}), "
                  f"false alarms {false_alarms} in {WINDOWS} windows; largest normal statistic of a noise window "
                  f"over the bin noise: median {largest[0]:.1f}, 99 % {largest[1]:.1f}, 99.9 % {largest[2]:.1f}; "
                  f"at the last pass of the preamble: 1 % {final[0]:.1f}, median {final[1]:.1f}; threshold "
                  f"{dthr / 16:.1f}")
    assert misses <= MISS_BOUND and false_alarms <= FA_BOUND, (
        f"{misses} misses of {TRIALS} (bound {MISS_BOUND}), {false_alarms} false alarms in {WINDOWS} windows "
        f"(bound {FA_BOUND})")


def test_acquisition_target_in_model():
    """The search with derotated stored values, as built, with the reset settings."""
    settings, dthr = reset_settings()
    measure(dataclasses.replace(settings, derotate=True), dthr, "acquisition bound")


def paired_detection_job(args):
    seed, ppm, methods, dthr, snr_db, amplitude, lead_max = args
    results = acq_model.detection_trials(seed, ppm, methods, lead_max=lead_max, snr_db=snr_db, amplitude=amplitude)
    hits = []
    for settings, (passes, ok) in zip(methods, results):
        hit = decision(passes, settings, dthr)
        hits.append(hit if hit is not None and ok[hit] else None)
    return hits


def paired_noise_job(args):
    seed, methods, dthr = args
    return [decision(passes, settings, dthr) is not None
            for settings, passes in zip(methods, acq_model.noise_windows(seed, methods))]


def test_derotated_search_in_model():
    """Plain stored values and derotated ones on the same trials: every derotated value built from
    its quarter sums, each turned back by the carrier turn of the differential sum one symbol
    earlier. Detection is counted at +40 and -40 ppm apart, at -15 dB per pulse, and at +80 and
    -80 ppm as well, where neither method is held to the target."""
    settings, dthr = reset_settings()
    methods = [settings, dataclasses.replace(settings, derotate=True)]
    seeds = np.random.SeedSequence(SEED).generate_state(TRIALS + WINDOWS)
    corner = TRIALS // 10
    jobs = [(int(seeds[n]), 40.0 if n % 2 == 0 else -40.0, methods, dthr, acq_model.SNR_DB, acq_model.AMPLITUDE,
             acq_model.LEAD_MAX) for n in range(TRIALS)]
    jobs += [(int(seeds[n]) + 1, 80.0 if n % 2 == 0 else -80.0, methods, dthr, acq_model.SNR_DB,
              acq_model.AMPLITUDE, acq_model.LEAD_MAX) for n in range(corner)]
    with ProcessPoolExecutor(JOBS) as pool:
        hits = list(pool.map(paired_detection_job, jobs, chunksize=8))
        alarms = list(pool.map(paired_noise_job, [(int(seeds[TRIALS + n]), methods, dthr) for n in range(WINDOWS)],
                               chunksize=8))

    lines = []
    misses = {}
    for index, name in enumerate(("plain", "derotated")):
        counts = []
        for ppm in (40.0, -40.0, 80.0, -80.0):
            chosen = [h[index] for job, h in zip(jobs, hits) if job[1] == ppm]
            missed = sum(1 for h in chosen if h is None)
            counts.append(f"{ppm:+.0f} ppm {len(chosen) - missed}/{len(chosen)}")
            misses[(name, ppm)] = missed
        false_alarms = sum(1 for a in alarms if a[index])
        misses[(name, "fa")] = false_alarms
        lines.append(f"{name}: detected {', '.join(counts)}; false alarms {false_alarms} in {WINDOWS} windows")

    # paired: trials that one method declares earlier than the other, at the target offsets
    target = [h for job, h in zip(jobs, hits) if abs(job[1]) == 40.0]
    late = lambda h: 99 if h is None else h
    earlier = sum(1 for a, b in target if late(b) < late(a))
    later = sum(1 for a, b in target if late(b) > late(a))
    lines.append(f"derotated against plain at 40 ppm: earlier in {earlier}, later in {later} of {len(target)}")
    warnings.warn("derotated bound: " + "; ".join(lines))

    derotated_misses = misses[("derotated", 40.0)] + misses[("derotated", -40.0)]
    assert derotated_misses <= MISS_BOUND and misses[("derotated", "fa")] <= FA_BOUND, "; ".join(lines)


def test_derotation_at_80ppm_high_snr():
    """At 20 dB per pulse with the amplitude of the top-level tests, 16-symbol preambles at +80 and
    -80 ppm are declared with derotated stored values no later than with plain ones."""
    settings, dthr = reset_settings()
    methods = [settings, dataclasses.replace(settings, derotate=True)]
    jobs = [(3000 + n, ppm, methods, dthr, 20.0, 6.0, 0) for ppm in (80.0, -80.0) for n in range(24)]
    with ProcessPoolExecutor(JOBS) as pool:
        hits = list(pool.map(paired_detection_job, jobs))
    late = [(job[1], job[0], a, b) for job, (a, b) in zip(jobs, hits)
            if b is None or (a is not None and b > a)]
    assert all(a is not None for a, _ in hits), "the search with plain stored values missed a frame"
    assert not late, f"derotation declared later: {late}"


def length31_detection_job(args):
    seed, ppm, methods, dthr = args
    results = acq_model.detection_trials(seed, ppm, methods, k=31, log2l=4)
    return [(lambda hit: hit is not None and bool(ok[hit]))(decision(passes, settings, dthr))
            for settings, (passes, ok) in zip(methods, results)]


def length31_noise_job(args):
    seed, methods, dthr = args
    return [decision(passes, settings, dthr) is not None
            for settings, passes in zip(methods, acq_model.noise_windows(seed, methods, k=31, log2l=4))]


def test_length31_in_model():
    """The length-31 code at P = 496 with the reset settings, plain and derotated, on the same
    trials. Its detection within 16 symbols is stated, not held to 99 %, and the false-alarm limit
    holds."""
    settings, dthr = reset_settings()
    methods = [settings, dataclasses.replace(settings, derotate=True)]
    trials = TRIALS if FULL else TRIALS // 2
    windows = WINDOWS if FULL else WINDOWS // 2
    seeds = np.random.SeedSequence([SEED, 31]).generate_state(trials + windows)
    with ProcessPoolExecutor(JOBS) as pool:
        hits = list(pool.map(length31_detection_job, [(int(seeds[n]), 40.0 if n % 2 == 0 else -40.0, methods, dthr)
                                                      for n in range(trials)], chunksize=8))
        alarms = list(pool.map(length31_noise_job, [(int(seeds[trials + n]), methods, dthr)
                                                    for n in range(windows)], chunksize=8))
    lines = []
    for index, name in enumerate(("plain", "derotated")):
        detected = sum(1 for h in hits if h[index])
        false_alarms = sum(1 for a in alarms if a[index])
        lines.append(f"{name}: detected {detected} of {trials}, false alarms {false_alarms} in {windows} windows")
    warnings.warn("length-31 bound: " + "; ".join(lines))
    limit = FA_BOUND if FULL else FA_BOUND // 2
    assert sum(1 for a in alarms if a[1]) <= limit, "; ".join(lines)


LENGTH31_PERIODS = (124, 248, 496, 992)


def test_ideal_detector_length31():
    """The ideal search of the length-31 code over 16 symbols at the target's false-alarm rule, for
    every spacing, with the figure at -15 dB per pulse checked against draws of the cell statistic."""
    lines = []
    for period in LENGTH31_PERIODS:
        lines.append(f"P = {period}: {rx.ideal_detection(31, -15.0, period):.4f} at -15 dB, 99 % at "
                     f"{rx.ideal_snr(31, period):.2f} dB (threshold {rx.ideal_threshold(period):.2f})")
    warnings.warn("ideal length-31 search: " + "; ".join(lines))

    gen = np.random.default_rng(SEED)
    count = 200000
    signal = np.sqrt(16 * 31 * 10 ** (-15.0 / 10))
    cells = signal + (gen.standard_normal(count) + 1j * gen.standard_normal(count)) / np.sqrt(2)
    drawn = float(np.mean(np.abs(cells) ** 2 > rx.ideal_threshold(496)))
    expected = rx.ideal_detection(31, -15.0, 496)
    assert abs(drawn - expected) < 4 * np.sqrt(expected * (1 - expected) / count), (drawn, expected)
    assert rx.ideal_detection(127, -15.0, 508) > 0.999


def length31_snr_job(args):
    seed, ppm, snr_db, settings, dthr = args
    ((passes, ok),) = acq_model.detection_trials(seed, ppm, [settings], snr_db=snr_db, k=31, log2l=4)
    hit = decision(passes, settings, dthr)
    return hit is not None and bool(ok[hit]), bool(ok[-1])


def test_length31_within_1db_of_ideal():
    """The search as built with the length-31 code at P = 496 and +-40 ppm, at the SNR where the
    ideal search reaches 99 % and 1 dB above it, with the share of trials whose last stage-one
    candidate lies at the code boundary. The full count (make acq-bound) holds the search to 99 %
    at 1 dB above the ideal, the reduced count states the figures."""
    settings, dthr = reset_settings()
    settings = dataclasses.replace(settings, derotate=True)
    ideal = rx.ideal_snr(31, 496)
    trials = TRIALS if FULL else TRIALS // 2
    seeds = np.random.SeedSequence([SEED, 31, 1]).generate_state(trials)
    lines = []
    detected = {}
    with ProcessPoolExecutor(JOBS) as pool:
        for snr_db in (ideal, ideal + 1.0):
            jobs = [(int(seeds[n]), 40.0 if n % 2 == 0 else -40.0, snr_db, settings, dthr) for n in range(trials)]
            results = list(pool.map(length31_snr_job, jobs, chunksize=4))
            detected[snr_db] = sum(1 for hit, _ in results if hit)
            candidates = sum(1 for _, good in results if good)
            lines.append(f"{snr_db:.2f} dB: detected {detected[snr_db]} of {trials}, last candidate at the boundary "
                         f"in {candidates}")
    warnings.warn("length-31 search against the ideal: " + "; ".join(lines))
    if FULL:
        assert trials - detected[ideal + 1.0] <= trials // 100, "; ".join(lines)


@pytest.mark.parametrize("payload", [b"aborted", b"nopal frame"])
def test_no_detection_on_data(payload):
    """The STS, gap and data symbols of a frame at 20 dB per pulse, searched from the middle of its
    first STS symbol on, stay under half of either threshold."""
    settings, dthr = reset_settings()
    keys = crypto.kdf(ROOT_KEY, 0, 0x101)
    config = frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=2, cir_taps=1016, sts_key=keys.sts_key,
                               upper96=keys.upper96, sts_counter=0x20, payload=payload)
    built = frame.build_chips(config)
    start = built.rmarker + config.sts_symbol_chips // 2
    chips = np.concatenate([built.chips[start:], np.zeros(8 * acq_model.P, dtype=int)])
    for seed in range(4):
        gen = np.random.default_rng(seed)
        i, q = acq_model.received(chips, gen.uniform(), 0.0, gen, snr_db=20.0, amplitude=6.0)
        passes = acq_model.search_passes(i, q, 0, settings)
        normal = np.max(np.where(passes.done >= settings.nmin, passes.stat, 0)) * 16 / dthr
        strong = np.max(np.where(passes.done >= 2, passes.strong, 0)) / dthr
        assert normal < 0.5 and strong < 0.5


def test_strong_detection_at_high_snr():
    """A 16-symbol preamble at 20 dB per pulse with the amplitude of the top-level tests, at 40 ppm
    either way, passes the strong test at the second stored symbol that it fills."""
    settings, dthr = reset_settings()
    late = []
    for n in range(40):
        gen = np.random.default_rng(1000 + n)
        passes, ok = acq_model.detection_trial(int(gen.integers(1 << 31)), 40.0 if n % 2 else -40.0, settings,
                                               lead_max=0, snr_db=20.0, amplitude=6.0)
        hit = decision(passes, settings, dthr)
        # the preamble starts inside pass 2 at most, so its second full pass is pass 3 at most
        if hit is None or not ok[hit] or hit > 3:
            late.append((n, hit))
    assert not late, f"strong detection late or missing: {late}"


def test_differential_angle_at_high_snr():
    """At 25 dB per pulse with the amplitude of the top-level tests and 80 ppm between the ends, the
    leaky differential sum at the code boundary keeps the carrier turn of a symbol to 0.01 turn
    with the reset PROD_SHIFT, so no rail saturates on its own."""
    settings, _ = reset_settings()
    period = acq_model.P
    turn = (80e-6 * timing.CARRIER_HZ * period / timing.CHIP_RATE_HZ) % 1
    symbol = np.zeros(period, dtype=int)
    symbol[:: 1 << acq_model.LOG2L] = frame.default_code(acq_model.K)
    errors = []
    for seed in range(6):
        gen = np.random.default_rng(seed)
        chips = np.concatenate([np.zeros(2 * period + 100, dtype=int), np.tile(symbol, 8)])
        i, q = acq_model.received(chips, gen.uniform(), 80.0, gen, snr_db=25.0, amplitude=6.0)
        seg_i, seg_q = acq_model.correlate(np.asarray(i, dtype=np.int64) << acq_model.TRK_SHIFT,
                                           np.asarray(q, dtype=np.int64) << acq_model.TRK_SHIFT,
                                           frame.default_code(acq_model.K), 1 << acq_model.LOG2L)
        passes = (len(seg_i) - period) // period
        seg_i = seg_i[period: period + passes * period].reshape(passes, period)
        seg_q = seg_q[period: period + passes * period].reshape(passes, period)
        y_i = acq_model.saturate(seg_i >> settings.seg_shift, acq_model.CIR_W)
        y_q = acq_model.saturate(seg_q >> settings.seg_shift, acq_model.CIR_W)
        d_i = np.zeros(period, dtype=np.int64)
        d_q = np.zeros(period, dtype=np.int64)
        for k in range(1, passes):
            re = y_i[k] * y_i[k - 1] + y_q[k] * y_q[k - 1]
            im = y_q[k] * y_i[k - 1] - y_i[k] * y_q[k - 1]
            d_i = acq_model.saturate(d_i - (d_i >> settings.leak)
                                     + acq_model.saturate(re >> settings.prod_shift, acq_model.MID_W), acq_model.CIR_W)
            d_q = acq_model.saturate(d_q - (d_q >> settings.leak)
                                     + acq_model.saturate(im >> settings.prod_shift, acq_model.MID_W), acq_model.CIR_W)
        tap = int(np.argmax(np.abs(seg_i[-1]) + np.abs(seg_q[-1])))
        angle = np.angle(d_i[tap] + 1j * d_q[tap]) / (2 * np.pi)
        errors.append(float((angle - turn + 0.5) % 1 - 0.5))
    assert max(abs(e) for e in errors) < 0.01, f"differential angle off by {errors} turn"


SHORT_PERIOD_LOG2L = (2, 3, 4)


def early_strong_job(args):
    seed, log2l, adc_width, settings, dthr = args
    passes, second = acq_model.short_frame_passes(seed, log2l, adc_width, settings=settings)
    hit = decision(passes, settings, dthr)
    return hit, second, strong_decision(passes, settings, dthr), float(passes.early[second])


def test_early_strong_length31_at_high_snr():
    """Clean length-31 preambles at +12 dB per pulse at P = 124, 248 and 496 on both converter
    widths, at 0, +-20 and +-40 ppm: every one is declared strong by the early test, at the second
    stored symbol that it fills, or at the third where stage one gave the window there first."""
    settings, dthr = reset_settings()
    settings = dataclasses.replace(settings, derotate=True)
    count = 80 if FULL else 24
    seeds = np.random.SeedSequence([SEED, 31, 12]).generate_state(count)
    jobs = [(int(seeds[n]), log2l, width, settings, dthr) for log2l in SHORT_PERIOD_LOG2L for width in (6, 5)
            for n in range(count)]
    with ProcessPoolExecutor(JOBS) as pool:
        results = list(pool.map(early_strong_job, jobs, chunksize=4))
    late = []
    at_second = 0
    least = min(stat for _, _, _, stat in results if stat > 0)
    for (seed, log2l, width, _, _), (hit, second, strong, _) in zip(jobs, results):
        if hit is None or not strong or hit > second + 1 or hit < second:
            late.append((31 << log2l, width, seed, hit, second, strong))
        elif hit == second:
            at_second += 1
    warnings.warn(f"early strong test at +12 dB: {at_second} of {len(jobs)} declared at the second filled stored "
                  f"symbol, {len(jobs) - at_second - len(late)} at the third, least early statistic "
                  f"{least:.1f} against {dthr / 8:.1f}")
    assert not late, f"declared late, early or not strong: {late}"
    assert at_second >= 0.9 * len(jobs)


def short_noise_job(args):
    seed, log2l, settings, dthr = args
    (passes,) = acq_model.noise_windows(seed, [settings], k=31, log2l=log2l)
    return decision(passes, settings, dthr) is not None, float(np.max(passes.early))


def test_length31_false_alarms_with_early_test():
    """Noise-only windows of 64 symbols at P = 124 and 248 with the early strong test: the
    false-alarm limit holds, and the early statistic stays far under its threshold."""
    settings, dthr = reset_settings()
    settings = dataclasses.replace(settings, derotate=True)
    windows = WINDOWS if FULL else WINDOWS // 2
    lines = []
    for log2l in (2, 3):
        seeds = np.random.SeedSequence([SEED, 31, log2l]).generate_state(windows)
        with ProcessPoolExecutor(JOBS) as pool:
            alarms = list(pool.map(short_noise_job, [(int(s), log2l, settings, dthr) for s in seeds], chunksize=8))
        false_alarms = sum(1 for hit, _ in alarms if hit)
        largest = max(x for _, x in alarms)
        lines.append(f"P = {31 << log2l}: {false_alarms} false alarms in {windows} windows, largest early "
                     f"statistic {largest:.1f}")
        limit = FA_BOUND if FULL else FA_BOUND // 2
        assert false_alarms <= limit, "; ".join(lines)
        assert largest * 8 < dthr / 2, "; ".join(lines)
    warnings.warn("length-31 noise with the early test: " + "; ".join(lines))


def lone_symbol_job(args):
    seed, log2l, snr_db, settings = args
    period = 31 << log2l
    gen = np.random.default_rng(seed)
    symbol = np.zeros(period, dtype=int)
    symbol[:: 1 << log2l] = frame.default_code(31)
    chips = np.concatenate([np.zeros(2 * period + int(gen.integers(0, period)), dtype=int), symbol,
                            np.zeros(12 * period, dtype=int)])
    i, q = acq_model.received(chips, gen.uniform(), 0.0, gen, snr_db=snr_db, amplitude=12.0)
    passes = acq_model.search_passes(i, q, period, settings, frame.default_code(31), log2l)
    return float(np.max(passes.early))


def test_lone_symbol_length31():
    """One length-31 symbol at +12, +20 and +30 dB per pulse, then noise: the coherence condition
    keeps the early strong statistic under its threshold at P = 124, 248 and 496."""
    settings, dthr = reset_settings()
    settings = dataclasses.replace(settings, derotate=True)
    jobs = [(100 + n, log2l, snr, settings) for log2l in SHORT_PERIOD_LOG2L for snr in (12.0, 20.0, 30.0)
            for n in range(20 if FULL else 6)]
    with ProcessPoolExecutor(JOBS) as pool:
        largest = list(pool.map(lone_symbol_job, jobs, chunksize=4))
    warnings.warn(f"lone length-31 symbol: largest early statistic {max(largest):.1f} against {dthr / 8:.1f}")
    assert max(largest) * 8 < dthr


def test_early_strong_on_aborted_length31_data():
    """The STS and data of an aborted length-31 frame at 20 dB per pulse, searched from four points
    of the first STS symbol on: the largest early strong statistic before NMIN is stated. It is not
    held under the threshold (the design manual gives it as a limit of the early test)."""
    settings, dthr = reset_settings()
    settings = dataclasses.replace(settings, derotate=True)
    keys = crypto.kdf(ROOT_KEY, 0, 0x101)
    lines = []
    for log2l in SHORT_PERIOD_LOG2L:
        period = 31 << log2l
        largest = 0.0
        for payload in (b"aborted", b"nopal frame", bytes(range(40))):
            config = frame.FrameConfig(k=31, l_log2=log2l, n_pre=16, n_sfd=8, n_sts=2, cir_taps=1016,
                                       sts_key=keys.sts_key, upper96=keys.upper96, sts_counter=0x20, payload=payload)
            built = frame.build_chips(config)
            for start in range(0, config.sts_symbol_chips, config.sts_symbol_chips // 4):
                chips = np.concatenate([built.chips[built.rmarker + start:], np.zeros(8 * period, dtype=int)])
                for seed in range(3 if FULL else 1):
                    gen = np.random.default_rng(seed)
                    i, q = acq_model.received(chips, gen.uniform(), 0.0, gen, snr_db=20.0, amplitude=6.0)
                    passes = acq_model.search_passes(i, q, 0, settings, frame.default_code(31), log2l)
                    early = (passes.done >= 2) & (passes.done < settings.nmin)
                    largest = max(largest, float(np.max(np.where(early, passes.early, 0))))
        lines.append(f"P = {period}: {largest:.1f}")
    warnings.warn(f"early strong statistic on aborted length-31 data against {dthr / 8:.1f}: " + "; ".join(lines))
