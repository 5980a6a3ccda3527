"""Integer reference of the preamble search of the acquisition and CIR units together,
from tracker samples to the first detection. It follows the search sections of the
reference manual and shares the second stage with the acquisition bench's reference."""

from dataclasses import dataclass

import numpy as np

import acq_ref

LANES = 8
CIR_W = 16
MID_W = 24


@dataclass
class Settings:
    win: int = 2
    qshift: int = 5
    nmin: int = 8
    dthr: int = 240
    cthr: int = 0
    leak: int = 3
    seg_shift: int = 2
    prod_shift: int = 6


def saturate(values, width):
    top = (1 << (width - 1)) - 1
    return np.clip(values, -top - 1, top)


def quantize(values, shift):
    rounded = values + ((1 << (shift - 1)) if shift else 0)
    return np.clip(rounded >> shift, -acq_ref.Q_MAX, acq_ref.Q_MAX)


def correlate(i, q, code, spacing):
    """Full-code correlation for every window start that the samples cover."""
    count = len(i) - (len(code) - 1) * spacing
    out_i = np.zeros(count, dtype=np.int64)
    out_q = np.zeros(count, dtype=np.int64)
    for n, chip in enumerate(code):
        out_i += int(chip) * i[n * spacing: n * spacing + count]
        out_q += int(chip) * q[n * spacing: n * spacing + count]
    return out_i, out_q


def stage_one(seg_i, seg_q, settings):
    """Window sums of the leaky differential sum over the stream and their magnitudes, one
    row per pass of full-code correlations; the sum is zero on the first pass."""
    passes, period = seg_i.shape
    y_i = saturate(seg_i >> settings.seg_shift, CIR_W)
    y_q = saturate(seg_q >> settings.seg_shift, CIR_W)
    d_i = np.zeros((passes, period), dtype=np.int64)
    d_q = np.zeros((passes, period), dtype=np.int64)
    for k in range(1, passes):
        re = y_i[k] * y_i[k - 1] + y_q[k] * y_q[k - 1]
        im = y_q[k] * y_i[k - 1] - y_i[k] * y_q[k - 1]
        d_i[k] = saturate(d_i[k - 1] - (d_i[k - 1] >> settings.leak)
                          + saturate(re >> settings.prod_shift, MID_W), CIR_W)
        d_q[k] = saturate(d_q[k - 1] - (d_q[k - 1] >> settings.leak)
                          + saturate(im >> settings.prod_shift, MID_W), CIR_W)

    # window sums over the stream, which runs on across the pass edges
    flat_i = d_i.reshape(-1)
    flat_q = d_q.reshape(-1)
    sum_i = flat_i.copy()
    sum_q = flat_q.copy()
    for w in range(1, settings.win):
        sum_i[w:] += flat_i[:-w]
        sum_q[w:] += flat_q[:-w]
    abs_i = np.abs(sum_i)
    abs_q = np.abs(sum_q)
    mag = (np.maximum(abs_i, abs_q) + (np.minimum(abs_i, abs_q) >> 1)).reshape(passes, period)
    return sum_i, sum_q, mag


def sectors(x, y):
    """Turn of every window sum in eighths, as acq_ref.sector does for one."""
    a, b = np.abs(x), np.abs(y)
    turn = np.where(128 * b <= 53 * a, 0,
                    np.where(x >= 0, np.where(53 * b <= 128 * a, 1, 2), np.where(128 * a <= 53 * b, 2, 0)))
    return np.where(y < 0, -turn, turn)


def derotated(i, q, code, spacing, first, passes, sum_i, sum_q):
    """Stored values before the quantizer, pass by pass, as acq_ref.derotate gives them: pass k
    from k = 3 on takes the turn of the window sums of pass k - 1 at each tap when pass k - 2
    gave the same turn."""
    period = len(code) * spacing
    step = (len(code) + 1) // 4
    bounds = [0, step - 1, 2 * step - 1, 3 * step - 1, len(code)]
    part_i = []
    part_q = []
    for quarter in range(4):
        mask = np.zeros(len(code), dtype=int)
        mask[bounds[quarter]: bounds[quarter + 1]] = code[bounds[quarter]: bounds[quarter + 1]]
        pi, pq = correlate(i, q, mask, spacing)
        part_i.append(pi[first: first + passes * period].reshape(passes, period))
        part_q.append(pq[first: first + passes * period].reshape(passes, period))
    raw = sectors(sum_i.reshape(passes, period), sum_q.reshape(passes, period))
    turn = np.zeros((passes, period), dtype=np.int64)
    if passes > acq_ref.TURN_FROM - 1:
        last = raw[acq_ref.TURN_FROM - 2: passes - 1]
        before = raw[acq_ref.TURN_FROM - 3: passes - 2]
        turn[acq_ref.TURN_FROM - 1:] = np.where(last == before, last, 0)
    coef = np.array([acq_ref.TURN_COEF[m] for m in range(3)], dtype=np.int64)[np.abs(turn)]
    c1, s1, c3, s3 = (coef[..., n] for n in range(4))
    sign = np.where(turn < 0, -1, 1)
    d12_i, d12_q = sign * (part_i[1] - part_i[2]), sign * (part_q[1] - part_q[2])
    d03_i, d03_q = sign * (part_i[0] - part_i[3]), sign * (part_q[0] - part_q[3])
    re = c1 * (part_i[1] + part_i[2]) - s1 * d12_q + c3 * (part_i[0] + part_i[3]) - s3 * d03_q + 128
    im = c1 * (part_q[1] + part_q[2]) + s1 * d12_i + c3 * (part_q[0] + part_q[3]) + s3 * d03_i + 128
    return saturate(re >> 8, acq_ref.MF_W), saturate(im >> 8, acq_ref.MF_W)


def search(i, q, code, spacing, first, settings):
    """i, q: tracker-scale samples, tap 0 at sample 0; the search runs from the pass whose
    first window starts at sample `first` (a multiple of the symbol length P) to the end.

    Returns (pass, evaluation) of every evaluation up to the first detection, where pass k
    covers the windows that start in [first + kP, first + (k + 1)P).
    """
    period = len(code) * spacing
    seg_i, seg_q = correlate(np.asarray(i, dtype=np.int64), np.asarray(q, dtype=np.int64), code, spacing)
    passes = (len(seg_i) - first) // period
    seg_i = seg_i[first: first + passes * period].reshape(passes, period)
    seg_q = seg_q[first: first + passes * period].reshape(passes, period)

    sum_i, sum_q, mag = stage_one(seg_i, seg_q, settings)
    if period < 512:
        seg_i, seg_q = derotated(np.asarray(i, dtype=np.int64), np.asarray(q, dtype=np.int64), code, spacing, first,
                                 passes, sum_i, sum_q)

    # history: symbol 0 is the part before the first pass, symbol k + 1 is pass k
    hist = acq_ref.History(period, False)
    hist.symbols.append({})
    hist.energy.append(0)
    shift = acq_ref.segment_shift(settings.qshift, len(code), False)
    val_i = quantize(seg_i, shift)
    val_q = quantize(seg_q, shift)
    for k in range(passes):
        hist.symbols.append({t: [complex(val_i[k, t], val_q[k, t]), 0j] for t in range(period)})
        hist.energy.append(int((val_i[k] ** 2 + val_q[k] ** 2).sum()))

    evaluations = []
    last_tap = None
    for k in range(passes):
        best = int(np.argmax(mag[k]))
        if mag[k, best] <= settings.cthr:
            continue
        e = k * period + best
        cand = acq_ref.Candidate((best + 1 - settings.win) % period, int(saturate(sum_i[e], acq_ref.D_W)),
                                 int(saturate(sum_q[e], acq_ref.D_W)), k + 1)
        same = last_tap is not None and (cand.tap - last_tap + 1) % period <= 2
        last_tap = cand.tap
        result = acq_ref.evaluate(cand, hist, settings.win, settings.nmin, settings.dthr, len(code), same)
        if result is None:
            continue
        evaluations.append((k, result))
        if result.found:
            break
    return evaluations
