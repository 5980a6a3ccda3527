"""Acquisition target on the acquisition and CIR units. The channel model writes the samples
of every trial into files, the plain testbench plays them, and several simulations run at
once. The first trials are also run through the integer reference of the search, which
must take the same decisions."""

import os
import re
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path
from xml.sax.saxutils import quoteattr

import numpy as np
from scipy.stats import beta

import acq_ref
import acq_search_ref
from npl_model import channel, frame, timing

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))
TRK_W = 10
FULL = os.environ.get("NPL_ACQ_TARGET_FULL", "") == "1"
SEED = int(os.environ.get("NPL_SEED", "1"))
# a seed set other than the default draws its own trials, so that a full run can be repeated
SEED_SET = int(os.environ.get("NPL_ACQ_TARGET_SEEDS", "0"))

K = int(os.environ.get("NPL_ACQ_TARGET_CODE", "127"))
LOG2L = int(os.environ.get("NPL_ACQ_TARGET_LOG2L", "2" if K == 127 else "4"))
P = K << LOG2L
LANES = 8
SNR_DB = float(os.environ.get("NPL_ACQ_TARGET_SNR", "-15"))
AMPLITUDE = 2.0
PPM = 40.0
PREAMBLE_SYMBOLS = 16
LEAD_MAX = 64
TAIL_SYMBOLS = 4
WINDOW_SYMBOLS = 64
TAP_TOLERANCE = 3

# The search starts after one delay line of samples, so that every window of the first
# pass is filled. This prefix is two symbols, and the first pass starts at sample P. With
# the length-31 code the search starts half a symbol before the first pass is filled.
PREFIX_CYCLES = CIR_TAPS // LANES - 1 if K == 127 else (P // 2 + (K - 1) * (1 << LOG2L)) // LANES + 4
PREFIX = LANES * PREFIX_CYCLES
FIRST_PASS = P

HEADER = Path(__file__).resolve().parents[3] / "sw" / "npl_regs.h"


def reset_word(name):
    match = re.search(rf"#define {name} 0x([0-9A-Fa-f]+)u", HEADER.read_text())
    if not match:
        raise RuntimeError(f"{name} missing from the register header")
    return int(match.group(1), 16)


def reset_settings():
    """The acquisition and CIR fields at their reset values, from the register header."""
    acq = reset_word("NPL_ACQ_CFG_RESET_W0")
    cir = reset_word("NPL_CIR_CFG_RESET_W0")
    cthr = reset_word("NPL_ACQ_CFG_RESET_W1") & ((1 << 28) - 1)

    def bits(word, lsb, width):
        return (word >> lsb) & ((1 << width) - 1)

    return acq_search_ref.Settings(win=bits(acq, 0, 3), qshift=bits(acq, 4, 4), nmin=bits(acq, 8, 5),
                                   dthr=bits(acq, 16, 10), cthr=cthr, leak=bits(cir, 0, 4),
                                   seg_shift=bits(cir, 8, 4), prod_shift=bits(cir, 16, 5))


SETTINGS = reset_settings()

# The suite runs a reduced count. A search that meets the target fails it with
# probability under 0.05 %: at 99 % detection, 9 or more misses in 200 trials have
# probability 0.021 %; at one false alarm in 1,000 windows, 5 or more in 500 windows have
# probability 0.017 %. make acq-target runs the full count against the target itself.
TRIALS_PER_SIGN = int(os.environ.get("NPL_ACQ_TARGET_TRIALS", "2000" if FULL else "100"))
FA_WINDOWS = int(os.environ.get("NPL_ACQ_TARGET_WINDOWS", "10000" if FULL else "500"))
MISS_BOUND = 9
FA_BOUND = 5
REFERENCE_TRIALS = 12
CONFIDENCE = 0.95
REFERENCE_WINDOWS = 4
PARTS = int(os.environ.get("NPL_ACQ_TARGET_PARTS", str(max(1, min(8, os.cpu_count() or 1)))))


def pack_fields(fields):
    word = 0
    for lsb, width, value in fields:
        word |= (value & ((1 << width) - 1)) << lsb
    return word


def settings_words():
    acq = pack_fields([(0, 3, SETTINGS.win), (4, 4, SETTINGS.qshift), (8, 5, SETTINGS.nmin),
                       (16, 10, SETTINGS.dthr), (32, 28, SETTINGS.cthr)])
    cir = pack_fields([(0, 4, SETTINGS.leak), (8, 4, SETTINGS.seg_shift), (16, 5, SETTINGS.prod_shift)])
    frm = K | (LOG2L << 8) | (PREAMBLE_SYMBOLS << 16)
    table = 0
    for index, chip in enumerate(frame.default_code(K)):
        table |= {0: 0, 1: 1, -1: 3}[int(chip)] << (2 * index)
    return [acq, cir, frm, table]


def received(chips, fraction, tx_ppm, gen):
    config = channel.ChannelConfig(amplitude=AMPLITUDE, snr_db=SNR_DB, tx_ppm=tx_ppm, rx_ppm=0.0,
                                   carrier_phase=float(gen.uniform(0, 2 * np.pi)), adc_width=ADC_WIDTH,
                                   seed=int(gen.integers(1 << 30)))
    if not np.any(chips):
        return channel.Link(config).sample(channel.clock_times(len(chips), 0.0))
    i, q, _, _ = channel.transmit(chips, config, lead_in_chips=0, tail_chips=0, start_s=fraction * timing.CHIP_S)
    return i, q


def detection_trial(seed, tx_ppm):
    """Samples from the start of the prefix, and the start of the 16th full correlation."""
    gen = np.random.default_rng(seed)
    lead = int(gen.integers(0, LEAD_MAX + 1)) * P + int(gen.integers(0, P))
    fraction = float(gen.uniform(0, 1))
    symbol = np.zeros(P, dtype=int)
    symbol[:: 1 << LOG2L] = frame.default_code(K)
    chips = np.concatenate([np.zeros(PREFIX + lead, dtype=int), np.tile(symbol, PREAMBLE_SYMBOLS),
                            np.zeros(TAIL_SYMBOLS * P, dtype=int)])
    chips = np.concatenate([chips, np.zeros((-len(chips)) % LANES, dtype=int)])
    i, q = received(chips, fraction, tx_ppm, gen)
    # the transmitter's clock stretches the lead-in as well as the preamble
    stretch = 1.0 / (1.0 + tx_ppm * 1e-6)
    last = (PREFIX + lead + (PREAMBLE_SYMBOLS - 1) * P) * stretch + fraction
    return i, q, last


def noise_window(seed):
    gen = np.random.default_rng(seed)
    i, q = received(np.zeros(PREFIX + WINDOW_SYMBOLS * P, dtype=int), 0.0, 0.0, gen)
    return i, q, None


def build(job):
    kind, seed, tx_ppm = job
    return detection_trial(seed, tx_ppm) if kind == "detection" else noise_window(seed)


def write_inputs(folder, jobs):
    """Writes the files of one simulation and returns the trials' last correlation starts."""
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "settings.hex").write_text("".join(f"{word:064x}\n" for word in settings_words()))
    lines = []
    lasts = []
    with open(folder / "samples.bin", "wb") as handle:
        for job in jobs:
            i, q, last = build(job)
            cycles = len(i) // LANES
            # one cycle is 16 bytes, Q of lane 7 first and I of lane 0 last
            rows = np.concatenate([q[: cycles * LANES].reshape(cycles, LANES)[:, ::-1],
                                   i[: cycles * LANES].reshape(cycles, LANES)[:, ::-1]], axis=1)
            handle.write(rows.astype(np.int8).tobytes())
            lines.append(f"{cycles} {PREFIX_CYCLES}\n")
            lasts.append(last)
    (folder / "trials.txt").write_text("".join(lines))
    return lasts


def read_statistics(folder, count):
    """Largest second-stage energy of each trial, over the expected noise energy of a bin."""
    largest = [0.0] * count
    for line in (folder / "evaluations.txt").read_text().splitlines():
        trial, _, _, energy, floor = (int(word) for word in line.split())
        noise = SETTINGS.win * acq_ref.TWIDDLE_GAIN * floor / (P - SETTINGS.win)
        largest[trial] = max(largest[trial], energy / noise if noise else float("inf"))
    return largest


def read_results(folder, count):
    results = [None] * count
    for line in (folder / "results.txt").read_text().splitlines():
        words = line.split()
        found = None
        if words[1] == "found":
            found = {"pass": int(words[3]), "tap": int(words[4]), "bin": int(words[5])}
        results[int(words[0])] = found
    return results


def run_part(folder, jobs):
    lasts = write_inputs(folder, jobs)
    with open(folder / "sim.log", "w") as log:
        rc = subprocess.run(os.environ["NPL_SIM"], shell=True, cwd=folder, stdout=log,
                            stderr=subprocess.STDOUT).returncode
    results = read_results(folder, len(jobs)) if (folder / "results.txt").exists() else []
    statistics = read_statistics(folder, len(jobs)) if results else []
    return rc, lasts, results, statistics


def interval(count, total):
    """Two-sided Clopper-Pearson interval of a rate."""
    tail = (1 - CONFIDENCE) / 2
    low = beta.ppf(tail, count, total - count + 1) if count else 0.0
    high = beta.ppf(1 - tail, count + 1, total - count) if count < total else 1.0
    return low, high


def score(found, last):
    """One detection trial: ok, late, wrong or missed."""
    if found is None:
        return "missed"
    error = (found["tap"] - last % P + P / 2) % P - P / 2
    if abs(error) > TAP_TOLERANCE:
        return "wrong"
    return "ok" if found["pass"] <= int(last - FIRST_PASS) // P else "late"


def reference_decision(job):
    i, q, _ = build(job)
    scale = TRK_W - ADC_WIDTH
    evaluations = acq_search_ref.search(np.asarray(i, dtype=np.int64) << scale, np.asarray(q, dtype=np.int64) << scale,
                                        frame.default_code(K), 1 << LOG2L, FIRST_PASS, SETTINGS)
    for index, evaluation in evaluations:
        if evaluation.found:
            return {"pass": index, "tap": evaluation.tap, "bin": evaluation.bin}
    return None


def write_junit(cases):
    lines = ['<?xml version="1.0" encoding="UTF-8"?>', '<testsuites><testsuite name="acq_target">']
    for name, message in cases:
        lines.append(f"<testcase classname=\"test_acq_target\" name={quoteattr(name)}>")
        if message:
            lines.append(f"<failure message={quoteattr(message)}/>")
        lines.append("</testcase>")
    lines.append("</testsuite></testsuites>")
    Path("results.xml").write_text("\n".join(lines) + "\n")


def main():
    start = time.time()
    entropy = [SEED, SEED_SET] if SEED_SET else SEED
    seeds = np.random.SeedSequence(entropy).generate_state(2 * TRIALS_PER_SIGN + FA_WINDOWS)
    jobs = [("detection", int(seeds[n]), PPM if n % 2 == 0 else -PPM) for n in range(2 * TRIALS_PER_SIGN)]
    jobs += [("noise", int(seeds[n]), 0.0) for n in range(2 * TRIALS_PER_SIGN, len(seeds))]
    members = [list(range(len(jobs)))[p::PARTS] for p in range(PARTS)]
    folders = [Path.cwd() / f"part{p}" for p in range(PARTS)]
    reference_jobs = jobs[:REFERENCE_TRIALS] + jobs[2 * TRIALS_PER_SIGN: 2 * TRIALS_PER_SIGN + REFERENCE_WINDOWS]
    with ProcessPoolExecutor(PARTS) as pool:
        reference = pool.map(reference_decision, reference_jobs)
        outcomes = list(pool.map(run_part, folders, [[jobs[n] for n in part] for part in members]))
        reference = list(reference)
    print(f"{len(jobs)} trials in {PARTS} simulations, {time.time() - start:.0f} s")

    cases = []
    failed = [f"{folder.name}: exit {rc}" for folder, (rc, _, results, _), part in zip(folders, outcomes, members)
              if rc != 0 or len(results) != len(part)]
    if failed:
        write_junit([("acquisition_target", "simulation failed: " + ", ".join(failed))])
        return 1
    found = [None] * len(jobs)
    lasts = [None] * len(jobs)
    largest = [0.0] * len(jobs)
    for part, (_, part_lasts, results, statistics) in zip(members, outcomes):
        for n, last, result, statistic in zip(part, part_lasts, results, statistics):
            lasts[n] = last
            found[n] = result
            largest[n] = statistic

    total = 0
    missed = 0
    for sign in (1, -1):
        counts = {"ok": 0, "late": 0, "wrong": 0, "missed": 0}
        for n in range(2 * TRIALS_PER_SIGN):
            if jobs[n][2] == sign * PPM:
                counts[score(found[n], lasts[n])] += 1
        total += TRIALS_PER_SIGN
        missed += TRIALS_PER_SIGN - counts["ok"]
        print(f"{sign * PPM:+.0f} ppm: {counts['ok']} of {TRIALS_PER_SIGN} detected at the code boundary within "
              f"{PREAMBLE_SYMBOLS} symbols, {counts['late']} later, {counts['wrong']} at another tap, "
              f"{counts['missed']} missed")
    alarms = sum(1 for n in range(2 * TRIALS_PER_SIGN, len(jobs)) if found[n] is not None)
    noise = np.percentile(largest[2 * TRIALS_PER_SIGN:], [50, 99])
    print(f"largest second-stage energy of a noise window over the bin noise: median {noise[0]:.1f}, "
          f"99th percentile {noise[1]:.1f}, threshold {SETTINGS.dthr / 16:.1f}")
    rate = 1 - missed / total
    detect_low, _ = interval(total - missed, total)
    _, alarm_high = interval(alarms, FA_WINDOWS)
    print(f"code length {K}, P = {P}, {SNR_DB:+.1f} dB per pulse, seed set {SEED_SET}")
    print(f"detection {rate:.4f} over {total} trials ({missed} missed), 95 % interval from {detect_low:.4f}; "
          f"false alarms {alarms} in {FA_WINDOWS} windows, 95 % interval up to {alarm_high:.5f}")
    if FULL:
        # The length-31 detection figure is measured and stated, the false-alarm limit holds for both lengths.
        detect_ok = detect_low >= 0.99 or K != 127
        message = None if detect_ok and alarm_high < 0.001 else (
            f"detection {rate:.4f} (95 % interval from {detect_low:.4f}) against 0.99, {alarms} false alarms in "
            f"{FA_WINDOWS} windows (95 % interval up to {alarm_high:.5f}) against 0.001")
    else:
        message = None if missed < MISS_BOUND and alarms < FA_BOUND else (
            f"{missed} misses in {total} trials (bound {MISS_BOUND}), {alarms} false alarms in {FA_WINDOWS} "
            f"windows (bound {FA_BOUND})")
    cases.append(("acquisition_target", message))

    rtl = [found[n] for n in range(REFERENCE_TRIALS)]
    rtl += [found[n] for n in range(2 * TRIALS_PER_SIGN, 2 * TRIALS_PER_SIGN + REFERENCE_WINDOWS)]
    differ = [f"trial {n}: {got} against {want}" for n, (got, want) in enumerate(zip(rtl, reference)) if got != want]
    print(f"reference: {len(reference) - len(differ)} of {len(reference)} decisions equal")
    cases.append(("reference_decisions", "; ".join(differ) if differ else None))
    write_junit(cases)
    return 0


if __name__ == "__main__":
    sys.exit(main())
