"""Reach of the rake's carrier phase loop on synthetic rake sums: python3 loop_reach.py [frames]."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from npl_model import codec, pulse, rx, timing  # noqa: E402

SHIFT = 16
TURN_PER_PPM = 1e-6 * timing.CARRIER_HZ * 128 * timing.CHIP_S
CHIPS_PER_PPM = 1e-6 * 128
FINGERS = np.arange(-4, 12)


def rake_gain(lag, shifts):
    """Rake sums of one path at lag (chips after a sample) with the data moved by each of shifts
    chips, against the sum without the move."""
    weights = pulse.shape(FINGERS - lag)
    moved = pulse.shape(FINGERS[None, :] - lag - np.asarray(shifts, dtype=float)[:, None])
    return moved @ weights / np.sum(weights**2)
CLEAN_DB = 24.0
LOW_DB = 2.0


def run_frame(rng, ppm, phase, amplitude, snr_db, kp=rx.LOOP_KP, ki=rx.LOOP_KI, length=127):
    """One frame of rake sums whose carrier turns by ppm from phase (turns), through the loop and
    the decoder. The same error moves the data against the rake position by ppm x 128e-6 chip a
    symbol, which the position does not follow. snr_db is per coded bit, at the clean rake sum.
    Returns the decode result and the loop's phase error in turns at every symbol."""
    payload = bytes(rng.integers(0, 256, length).tolist())
    coded = np.array(codec.coded_bits(payload))
    index = np.arange(len(coded))
    carrier = phase + TURN_PER_PPM * ppm * index
    lag = rng.uniform()
    gain = rake_gain(lag, CHIPS_PER_PPM * ppm * index)
    sigma = amplitude / np.sqrt(2 * 10 ** (snr_db / 10))
    noise = sigma * (rng.standard_normal(len(index)) + 1j * rng.standard_normal(len(index)))
    sums = ((1 - 2 * coded) * amplitude * gain * np.exp(2j * np.pi * carrier) + noise) * 2**SHIFT
    loop = rx.PhaseLoop(kp, ki, SHIFT)
    soft = np.zeros(len(index))
    error = np.zeros(len(index))
    for n, value in enumerate(sums):
        error[n] = (carrier[n] - loop.theta / 2**rx.LOOP_PHASE_BITS + 0.5) % 1 - 0.5
        soft[n], _ = loop.step(int(round(value.real)), int(round(value.imag)))
    _, data, crc_ok = codec.decode_frame(soft)
    return bool(crc_ok and data == payload), error


def frequency_reach(rng, amplitude, frames, step=0.25, phase_limit=60.0, start=1.0):
    """Largest residual error (ppm, in steps) at which every frame of 127 bytes (2,120 coded bits)
    decodes, both signs, with the start phase drawn within phase_limit degrees."""
    reach = 0.0
    ppm = start
    while ppm < 10:
        for trial in range(frames):
            sign = 1 if trial % 2 else -1
            start = rng.uniform(-phase_limit, phase_limit) / 360
            if not run_frame(rng, sign * ppm, start, amplitude, CLEAN_DB)[0]:
                return reach
        reach = ppm
        ppm += step
    return reach


def phase_reach(rng, amplitude, frames, ppm, step=5.0, start=60.0):
    """Largest start phase (degrees, in steps) at which every frame decodes at +-ppm."""
    reach = 0.0
    degrees = start
    while degrees < 90:
        for trial in range(frames):
            sign = 1 if trial % 2 else -1
            if not run_frame(rng, sign * ppm, sign * degrees / 360, amplitude, CLEAN_DB)[0]:
                return reach
        reach = degrees
        degrees += step
    return reach


def low_snr(rng, amplitude, frames, ppm, kp=rx.LOOP_KP, ki=rx.LOOP_KI, settle=100):
    """Frame errors, rms phase error after settle symbols (degrees) and frames with a cycle slip
    (a phase error past a quarter turn after settle symbols) at 2 dB per coded bit."""
    errors = slips = 0
    squares = []
    for trial in range(frames):
        sign = 1 if trial % 2 else -1
        ok, error = run_frame(rng, sign * ppm, rng.uniform(-0.125, 0.125), amplitude, LOW_DB, kp, ki)
        errors += not ok
        if kp:
            tail = error[settle:]
            squares.append(np.mean(tail**2))
            slips += bool(np.any(np.abs(tail) > 0.25))
    jitter = 360 * np.sqrt(np.mean(squares)) if squares else 0.0
    return errors, jitter, slips


def main(frames):
    rng = np.random.default_rng(7)
    print(f"gains KP {rx.LOOP_KP}, KI {rx.LOOP_KI}, {frames} frames a point")
    for amplitude in (3.0, 4.5, 6.0, 7.0):
        reach = frequency_reach(rng, amplitude, frames)
        print(f"soft amplitude {amplitude}: frequency reach {reach:.2f} ppm, start phase reach "
              f"{phase_reach(rng, amplitude, frames, 0.0):.0f} deg at 0 ppm, "
              f"{phase_reach(rng, amplitude, frames, reach / 2):.0f} deg at {reach / 2:.2f} ppm")
    for amplitude, errors in ((2.0, (0.0, 0.5, 1.0, 1.5, 2.0)), (6.0, (0.0, 0.5, 1.0))):
        for ppm in errors:
            errors, jitter, slips = low_snr(rng, amplitude, 5 * frames, ppm)
            off, _, _ = low_snr(rng, amplitude, 5 * frames, ppm, kp=0, ki=0)
            print(f"-10 dB, soft amplitude {amplitude}, {ppm} ppm: {errors} of {5 * frames} frames lost, "
                  f"{jitter:.1f} deg rms, {slips} frames with a slip, loop off {off} lost")


if __name__ == "__main__":
    main(int(sys.argv[1]) if len(sys.argv) > 1 else 20)
