"""Integer reference of the two-stage preamble search, written from the acquisition
section of the reference manual. Streams are lists of cycles as seen at the ports."""

from dataclasses import dataclass, field

import numpy as np

LANES = 8
D_W = 24
Q_MAX = 7
BINS = 32
TWIDDLE_GAIN = 127 * 127
STRONG_MIN = 2
# before NMIN the length-31 code reads the last EARLY_DEPTH stored symbols
EARLY_DEPTH = 2
COS_TABLE = [127, 126, 125, 122, 117, 112, 106, 98, 90, 81, 71, 60, 49, 37, 25, 12, 0]


def cosine(k):
    """127 cos(2 pi k / 64), rounded."""
    k %= 64
    quadrant, r = divmod(k, 16)
    if quadrant == 0:
        return COS_TABLE[r]
    if quadrant == 1:
        return -COS_TABLE[16 - r]
    if quadrant == 2:
        return -COS_TABLE[r]
    return COS_TABLE[16 - r]


def dft(values, freq):
    """One bin at freq 64ths of a turn per stored value."""
    xr = 0
    xi = 0
    for n, value in enumerate(values):
        c = cosine(freq * n)
        s = cosine(freq * n - 16)
        vr, vi = int(value.real), int(value.imag)
        xr += vr * c + vi * s
        xi += vi * c - vr * s
    return xr, xi


def dft_bins(period):
    """Bins of the DFT in the order evaluated: 13 and 23 about bin 0 at P = 124 and 248, else 32."""
    half = {124: 6, 248: 11}.get(period)
    if half is None:
        return list(range(BINS))
    return [(b + BINS) % BINS for b in range(-half, half + 1)]


def bin_energy(lead, rest, freq, pair):
    """Energy of the window; with a two-tap window each tap alone, doubled, may win."""
    lr, li = dft(lead, freq)
    rr, ri = dft(rest, freq)
    energy = (lr + rr) ** 2 + (li + ri) ** 2
    if pair:
        energy = max(energy, 2 * (lr * lr + li * li), 2 * (rr * rr + ri * ri))
    return energy


def saturate(value, width=D_W):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, int(value)))


def quantize(value, shift):
    value = int(value)
    if shift:
        value += 1 << (shift - 1)
    value >>= shift
    return max(-Q_MAX, min(Q_MAX, value))


def edge_lane(tap0, period):
    """Lane of the symbol edge in a cycle whose lane 0 is at tap0, or None."""
    if tap0 == 0:
        return 0
    if tap0 + 8 > period:
        return period - tap0
    return None


def magnitude(i, q):
    a, b = abs(i), abs(q)
    return max(a, b) + (min(a, b) >> 1)


@dataclass
class Candidate:
    tap: int
    d_i: int
    d_q: int
    edge: int


def stage_one(d_cycles, period, win, cthr):
    """d_cycles: (tap0, d_i[8], d_q[8]) per valid cycle. One candidate (or None) per edge."""
    prev_i = [0, 0, 0]
    prev_q = [0, 0, 0]
    best = None
    out = []
    for tap0, d_i, d_q in d_cycles:
        ext_i = prev_i + list(d_i)
        ext_q = prev_q + list(d_q)
        lanes = []
        for j in range(LANES):
            si = sum(ext_i[j + 3 - w] for w in range(win))
            sq = sum(ext_q[j + 3 - w] for w in range(win))
            lanes.append((magnitude(si, sq), j, si, sq))
        prev_i = list(d_i[5:])
        prev_q = list(d_q[5:])
        edge = edge_lane(tap0, period)
        old = [x for x in lanes if x[0] > cthr and (edge is None or x[1] < edge)]
        new = [x for x in lanes if x[0] > cthr and edge is not None and x[1] >= edge]
        for x in old:
            if best is None or x[0] > best[0][0]:
                best = (x, tap0)
        if edge is not None:
            if best is None:
                out.append(None)
            else:
                (mag, lane, si, sq), base = best
                tap = (base + lane + 1 - win) % period
                out.append(Candidate(tap, saturate(si), saturate(sq), len(out)))
            best = None
            for x in new:
                if best is None or x[0] > best[0][0]:
                    best = (x, tap0)
    return out


@dataclass
class History:
    period: int
    long_code: bool
    symbols: list = field(default_factory=list)
    energy: list = field(default_factory=list)


def history(seg_cycles, period, long_code, shift):
    """seg_cycles: (tap0, seg_i[8][2], seg_q[8][2]) per valid preamble cycle in search.

    Symbol 0 is the part before the first edge; each symbol maps tap to its quantized
    segment pair (complex), and energy holds the symbol's noise-floor sum.
    """
    hist = History(period, long_code)
    current = {}
    acc = 0
    for tap0, seg_i, seg_q in seg_cycles:
        edge = edge_lane(tap0, period)
        new_part = {}
        new_acc = 0
        for j in range(LANES):
            values = [complex(quantize(seg_i[j][s], shift), quantize(seg_q[j][s], shift)) for s in range(2)]
            e = sum(int(v.real) ** 2 + int(v.imag) ** 2 for v in values)
            tap = (tap0 + j) % period
            if edge is not None and j >= edge:
                new_part[tap] = values
                new_acc += e
            else:
                current[tap] = values
                acc += e
        if edge is not None:
            hist.symbols.append(current)
            hist.energy.append(acc)
            current = new_part
            acc = new_acc
    return hist


@dataclass
class Evaluation:
    tap: int
    bin: int
    energy: int
    found: bool
    d_i: int
    d_q: int
    strong: bool = False
    edge: int = 0


def evaluate(cand, hist, win, nmin, dthr, code_len=127, same_window=True):
    """Stage two for the candidate closed at edge number cand.edge (counted from 0). Before NMIN the
    length-31 code reads the last two stored symbols and takes the early strong test in place of the
    strong test, and only a candidate whose window lies within one tap of that of the candidate
    before (same_window) is evaluated."""
    done = cand.edge  # complete symbols 1 .. edge, symbol 0 is partial
    # the strong test runs from STRONG_MIN stored symbols on, the normal one from NMIN on
    if done < max(min(nmin, STRONG_MIN), 1):
        return None
    early = code_len == 31 and done < nmin
    if early and not same_window:
        return None
    depth = 3 if hist.long_code else 15
    avail = min(done, EARLY_DEPTH if early else depth)
    taps = [(cand.tap + w) % hist.period for w in range(win)]
    lead = []
    rest = []
    segs = 2 if hist.long_code else 1
    for sym in range(cand.edge - avail + 1, cand.edge + 1):
        values = hist.symbols[sym]
        for s in range(segs):
            lead.append(values[taps[0]][s])
            rest.append(sum((values[t][s] for t in taps[1:]), complex(0, 0)))
    # oldest valid sample first, positions of missing symbols are zero
    missing = [complex(0, 0)] * ((depth - avail) * segs)
    lead = missing + lead
    rest = missing + rest
    pair = win == 2
    best_bin, best_energy = None, -1
    for b in dft_bins(hist.period):
        energy = bin_energy(lead, rest, 2 * b, pair)
        if energy > best_energy:
            best_bin, best_energy = b, energy
    # half bins either side of the best bin raise the energy but keep the bin
    for freq in (2 * best_bin - 1, 2 * best_bin + 1):
        best_energy = max(best_energy, bin_energy(lead, rest, freq, pair))
    # The floor is the energy of every stored value of the symbols read, less the window's own
    # values. The normal test takes it as at least 2 n P, the strong tests as at least P / 2.
    own = sum(int(v.real) ** 2 + int(v.imag) ** 2
              for sym in range(cand.edge - avail + 1, cand.edge + 1)
              for t in taps for v in hist.symbols[sym][t][:segs])
    floor = sum(hist.energy[cand.edge - avail + 1: cand.edge + 1]) - own
    least = 2 * avail * hist.period
    span = hist.period - win
    strong_floor = max(floor, hist.period // 2)
    if early:
        # both symbols must hold the window: 2 E > 3 v 127^2 O with v values a tap read
        coherent = 2 * best_energy > 3 * avail * segs * TWIDDLE_GAIN * own
        strong = coherent and best_energy * span * 8 > dthr * win * TWIDDLE_GAIN * strong_floor
    else:
        strong = done >= STRONG_MIN and best_energy * span > dthr * win * TWIDDLE_GAIN * strong_floor
    normal = done >= nmin and best_energy * span * 16 > dthr * win * TWIDDLE_GAIN * max(floor, least)
    found = strong or normal
    return Evaluation(cand.tap, best_bin, best_energy, found, cand.d_i, cand.d_q, strong, cand.edge)


# 256 times the cosine and sine of s/64 turn (inner quarters) and 3s/64 turn (outer quarters)
TURN_COEF = {0: (256, 0, 256, 0), 1: (255, 25, 245, 74), 2: (251, 50, 213, 142)}
TURN_FROM = 4
MF_W = 18


def sector(x, y):
    """Angle of x + jy in eighths of a turn, ties toward the smaller turn, tan(pi/8) as 53/128;
    0 beyond 5/16 turn and for a zero sum."""
    a, b = abs(x), abs(y)
    if 128 * b <= 53 * a:
        turn = 0
    elif x >= 0:
        turn = 1 if 53 * b <= 128 * a else 2
    else:
        turn = 2 if 128 * a <= 53 * b else 0
    return -turn if y < 0 else turn


def turn_quarters(qi, qq, s):
    """Sum of the quarter sums, quarter q turned by -s (2q - 3) / 64 turn, rounded half up."""
    c1, s1, c3, s3 = TURN_COEF[abs(s)]
    sign = -1 if s < 0 else 1
    d12_i, d12_q = sign * (qi[1] - qi[2]), sign * (qq[1] - qq[2])
    d03_i, d03_q = sign * (qi[0] - qi[3]), sign * (qq[0] - qq[3])
    re = c1 * (qi[1] + qi[2]) - s1 * d12_q + c3 * (qi[0] + qi[3]) - s3 * d03_q + 128
    im = c1 * (qq[1] + qq[2]) + s1 * d12_i + c3 * (qq[0] + qq[3]) + s3 * d03_i + 128
    return saturate(re >> 8, MF_W), saturate(im >> 8, MF_W)


def lane_symbols(tap0, period, count):
    """Stored-symbol number of each lane of a cycle, and the count after it."""
    edge = edge_lane(tap0, period)
    numbers = [count + (1 if edge is not None and j >= edge else 0) for j in range(LANES)]
    return numbers, count + (1 if edge is not None else 0)


def derotate(d_cycles, quart_cycles, period, win, stats=None):
    """Stored values of the derotated search: (tap0, seg_i[8][2], seg_q[8][2]) per cycle of
    quart_cycles, whose entries are (tap0, quart_i[8][4], quart_q[8][4]). The turn of a tap in
    stored symbol n is that of the stage-one window sum ending at the tap in symbol n - 1, used
    only when symbol n - 2 gave the same turn and from stored symbol TURN_FROM on."""
    turns = {}
    prev_i = [0, 0, 0]
    prev_q = [0, 0, 0]
    count = 0
    for tap0, d_i, d_q in d_cycles:
        ext_i = prev_i + list(d_i)
        ext_q = prev_q + list(d_q)
        numbers, count = lane_symbols(tap0, period, count)
        for j in range(LANES):
            si = sum(ext_i[j + 3 - w] for w in range(win))
            sq = sum(ext_q[j + 3 - w] for w in range(win))
            turns[((tap0 + j) % period, numbers[j])] = sector(si, sq)
        prev_i = list(d_i[5:])
        prev_q = list(d_q[5:])
    out = []
    count = 0
    for tap0, qi, qq in quart_cycles:
        numbers, count = lane_symbols(tap0, period, count)
        seg_i = []
        seg_q = []
        for j in range(LANES):
            tap = (tap0 + j) % period
            s = 0
            if numbers[j] >= TURN_FROM:
                last = turns[(tap, numbers[j] - 1)]
                s = last if last == turns[(tap, numbers[j] - 2)] else 0
            vi, vq = turn_quarters(qi[j], qq[j], s)
            if stats is not None and s:
                stats["turned"] = stats.get("turned", 0) + 1
            seg_i.append([vi, 0])
            seg_q.append([vq, 0])
        out.append((tap0, seg_i, seg_q))
    return out


def segment_shift(shift, code_len, long_code):
    """QSHIFT less one for a half code of the length-127 code and two for the length-31 code."""
    cut = 2 if code_len == 31 else (1 if long_code else 0)
    return max(shift - cut, 0)


def search(d_cycles, seg_cycles, period, long_code, win=2, cthr=0, shift=5, nmin=8, dthr=240, code_len=127,
           quart_cycles=None, stats=None):
    """Every evaluation in order, up to and including the first detection. Up to P = 508 the
    stored values are derotated from quart_cycles."""
    if not long_code:
        seg_cycles = derotate(d_cycles, quart_cycles, period, win, stats)
    hist = history(seg_cycles, period, long_code, segment_shift(shift, code_len, long_code))
    evaluations = []
    last_tap = None
    for cand in stage_one(d_cycles, period, win, cthr):
        if cand is None or cand.edge >= len(hist.symbols):
            continue
        same = last_tap is not None and (cand.tap - last_tap + 1) % period <= 2
        last_tap = cand.tap
        result = evaluate(cand, hist, win, nmin, dthr, code_len, same)
        if result is None:
            continue
        evaluations.append(result)
        if result.found:
            break
    return evaluations
