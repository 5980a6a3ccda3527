import os

import cocotb
import numpy as np

from common.records import RxRecord
from npl_model import frame
from npl_model.headers import DEFS
from test_ppm_target import FIELDS, PPM_LSB, PPM_MAX, TARGET_PPM, LockWatch, PlaybackBench, reduced_bound

FULL = os.environ.get("NPL_PPM_TARGET_FULL", "") == "1"

# the reference pulse at -10 dB per pulse against 8 LSB rms of noise per rail
SNR_DB = -10.0
AMPLITUDE = 8.0 * np.sqrt(0.2)

# frames with both ends at 0 ppm, and frames with one end at +40 ppm and the other at -40 ppm
CENTRE_FRAMES = int(os.environ.get("NPL_FIT_FULL_CENTRE_FRAMES", "126" if FULL else "12"))
CORNER_FRAMES = int(os.environ.get("NPL_FIT_FULL_CORNER_FRAMES", "126" if FULL else "4"))

# Lock time of the latest frame that the bound of the method (design manual, Budgets) gives a full fit:
# a detection by symbol 11, the coarse step 1.3 symbols later and a lock phase of 20 symbols. The model
# of the fit still gives FIT_MIN z_k for a detection up to 0.7 symbols later, and locks in between are
# not judged.
DETECTION_LATEST = 11.0
COARSE_SYMBOLS = 1.3
LOCK_PHASE_SYMBOLS = 20
COVERED_LOCK = DETECTION_LATEST + COARSE_SYMBOLS + LOCK_PHASE_SYMBOLS

# The bound counts the 8 fine-stage angles and every preamble symbol after the lock as committed. A
# preamble symbol classified 0 is left out of the fit by the method itself, so a frame is judged only
# when its +1 symbols (SFD status word 3) and the ring still make FIT_MIN.
RING = 8

TRIM_RESET = 128
# 1 code a ppm, so any update of the trim would show on xtal_trim
TRIM_GAIN = 256


def schedule():
    """Transmitter and receiver offsets of each frame, the corner frames spread among the others with
    their signs in turn."""
    slots = [((k + 0.5) / CENTRE_FRAMES, (0.0, 0.0)) for k in range(CENTRE_FRAMES)]
    for k in range(CORNER_FRAMES):
        sign = 1.0 if k % 2 == 0 else -1.0
        slots.append(((k + 0.25) / CORNER_FRAMES, (sign * PPM_MAX, -sign * PPM_MAX)))
    return [offsets for _, offsets in sorted(slots, key=lambda slot: slot[0])]


@cocotb.test(timeout_time=20000, timeout_unit="sec")
async def full_fit_at_minus_10_db(dut):
    """Reset frame format with one STS symbol and reset receive settings at -10 dB per pulse, at 0 ppm and
    at +-80 ppm relative: every frame that the bound of the method covers by its lock time and its
    committed symbols carries FIT_FULL, the full fits meet the clock-offset figure, and host-armed frames
    never move the trim."""
    # The trim settings do not enter the receive. They are set so that an update offered from any of
    # these frames would move xtal_trim, which must stay put because no frame here is scheduled.
    trim_settings = [
        (DEFS.UNIT_TRK, FIELDS.TRK_TRIM_AUTO, 1, 1),
        (DEFS.UNIT_TRK, FIELDS.TRK_TRIM_GAIN_LSB, FIELDS.TRK_TRIM_GAIN_W, TRIM_GAIN),
    ]
    bench = PlaybackBench(dut, settings=trim_settings, snr_db=SNR_DB, amplitude=AMPLITUDE)
    await bench.start()
    tracker = await bench.device.apb.read(DEFS.UNIT_BASE + DEFS.UNIT_TRK * DEFS.UNIT_STRIDE)
    fit_min = (tracker >> FIELDS.TRK_FIT_MIN_LSB) & ((1 << FIELDS.TRK_FIT_MIN_W) - 1)
    assert tracker >> FIELDS.TRK_LS_EN & 1 and fit_min == 40, "tracker word 0 not at its reset value"
    watch = LockWatch(bench, dut.u_b.trk_lock)

    not_full = []
    lost = []
    errors = []
    full_errors = []
    trim_moves = []
    # A lost frame has no estimate to flag. It is listed, and the loss itself is held by
    # clock_offset_target.
    counts = {"covered": 0, "not judged": 0, "lost": 0}
    for trial, (tx_ppm, rx_ppm) in enumerate(schedule()):
        ppm = (tx_ppm - rx_ppm) / (1 + rx_ppm * 1e-6)
        config = bench.frame_config()
        i, q = bench.samples(frame.build_chips(config).chips, tx_ppm, rx_ppm)
        watch.symbol = None
        record, stuck = await bench.receive(i, q)
        lock = watch.symbol
        early = lock is not None and lock <= COVERED_LOCK

        trim = int(dut.u_b.xtal_trim.value)
        if trim != TRIM_RESET:
            trim_moves.append((trial, trim))

        if stuck is not None or record.length == 0:
            counts["lost"] += 1
            status = "no record" if stuck is not None else record.status_name
            dut._log.info("frame %d at %+.1f ppm: %s, lock %s", trial, ppm, status,
                          "none" if lock is None else f"at symbol {lock:.1f}")
            if early:
                lost.append((trial, round(ppm, 1), round(lock, 1), status))
            continue

        rx = RxRecord(record)
        estimate = rx.ppm_raw * PPM_LSB
        classes = await bench.device.read_status(DEFS.UNIT_SFD, 3)
        committed = classes & 0xFF
        covered = early and committed + RING >= fit_min
        counts["covered" if covered else "not judged"] += 1
        dut._log.info("frame %d at %+.1f ppm: %s, lock at symbol %s, %s, PPM_SRC %d, error %+.4f "
                      "ppm, symbols classified %d +1, %d -1, %d 0, trim %d, %s", trial, ppm, record.status_name,
                      "none" if lock is None else f"{lock:.1f}", "full fit" if rx.fit_full else "no full fit",
                      rx.ppm_src, estimate - ppm, committed, (classes >> 8) & 0xFF, (classes >> 16) & 0xFF,
                      trim, "judged" if covered else "not judged")
        errors.append(estimate - ppm)
        if rx.fit_full:
            full_errors.append(estimate - ppm)
        elif covered:
            not_full.append((trial, round(ppm, 1), round(lock, 1), record.status_name, rx.ppm_src))

    frames = CENTRE_FRAMES + CORNER_FRAMES
    rms = float(np.sqrt(np.mean(np.square(full_errors)))) if full_errors else float("nan")
    every_rms = float(np.sqrt(np.mean(np.square(errors)))) if errors else float("nan")
    # a reduced count is held to the figure with the sampling error of its own count allowed
    bound = TARGET_PPM if FULL else reduced_bound(max(len(full_errors), 1))
    dut._log.info("%d of %d frames judged (lock by symbol %.1f, %d +1 symbols or more), %d not judged, %d without "
                  "an estimate (%s locked by symbol %.1f); %d full fits, %.4f ppm rms against %.3f ppm; every "
                  "estimate %.4f ppm rms over %d frames", counts["covered"], frames, COVERED_LOCK, fit_min - RING,
                  counts["not judged"], counts["lost"], lost, COVERED_LOCK, len(full_errors), rms, bound, every_rms,
                  len(errors))
    failures = []
    if not_full:
        failures.append(f"{len(not_full)} of {counts['covered']} judged frames without FIT_FULL "
                        f"(frame, ppm, lock symbol, status, PPM_SRC): {not_full}")
    if not full_errors:
        failures.append("no full fit to hold to the clock-offset figure")
    elif not rms < bound:
        failures.append(f"full fits {rms:.4f} ppm rms over {len(full_errors)} frames against {bound:.3f} ppm")
    if trim_moves:
        failures.append(f"xtal_trim moved after host-armed frames (frame, code): {trim_moves}")
    assert not failures, "; ".join(failures)
