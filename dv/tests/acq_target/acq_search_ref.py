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

    # history: symbol 0 is the part before the first pass, symbol k + 1 is pass k
    hist = acq_ref.History(period, False)
    hist.symbols.append({})
    hist.energy.append(0)
    val_i = quantize(seg_i, settings.qshift)
    val_q = quantize(seg_q, settings.qshift)
    for k in range(passes):
        hist.symbols.append({t: [complex(val_i[k, t], val_q[k, t]), 0j] for t in range(period)})
        hist.energy.append(int((val_i[k] ** 2 + val_q[k] ** 2).sum()))

    evaluations = []
    for k in range(passes):
        best = int(np.argmax(mag[k]))
        if mag[k, best] <= settings.cthr:
            continue
        e = k * period + best
        cand = acq_ref.Candidate((best + 1 - settings.win) % period, int(saturate(sum_i[e], acq_ref.D_W)),
                                 int(saturate(sum_q[e], acq_ref.D_W)), k + 1)
        result = acq_ref.evaluate(cand, hist, settings.win, settings.nmin, settings.dthr)
        if result is None:
            continue
        evaluations.append((k, result))
        if result.found:
            break
    return evaluations
