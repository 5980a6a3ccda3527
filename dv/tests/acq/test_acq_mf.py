import cocotb
import numpy as np

from acq_bench import (
    CIR_TAPS,
    LANES,
    MF_DATA,
    MF_PRE,
    MF_STS,
    PH_IDLE,
    S,
    TRK_W,
    AcqBench,
    correlate,
    data_pattern,
    pack,
    rng,
)

SAMPLE_MAX = (1 << (TRK_W - 1)) - 1

# Values read just after a rising edge are those of the edge before, so an output
# registered three edges after its input is read four iterations later.
READ_LAG = 4


def random_samples(gen, count):
    i = gen.integers(-SAMPLE_MAX - 1, SAMPLE_MAX + 1, count)
    q = gen.integers(-SAMPLE_MAX - 1, SAMPLE_MAX + 1, count)
    return i + 1j * q


def random_code(gen, k):
    return gen.choice([-1, 0, 1], size=k, p=[0.45, 0.1, 0.45])


def segment_bounds(k):
    return 2 * ((k + 1) // 4) - 1


async def play(bench, x, taps, modes, gen, gaps=0.1, coefs=None):
    """Drive one valid cycle per entry of taps, with random idle cycles between.

    Returns the outputs as (iteration, tap, i, q, seg_i, seg_q) and the valid index
    of every iteration's input (or -1).
    """
    dut = bench.dut
    cycles = len(taps)
    outputs = []
    in_index = []
    v = 0
    sym = 0
    if coefs is not None:
        dut.sts_coef.value = pack(coefs[0], 1)
        dut.sts_coef_vld.value = 1
    while v < cycles or len(in_index) < v + 8:
        if v < cycles and gen.random() >= gaps:
            lane = x[8 * v : 8 * v + 8]
            dut.trk_i.value = pack(lane.real, TRK_W)
            dut.trk_q.value = pack(lane.imag, TRK_W)
            dut.trk_tap.value = int(taps[v])
            dut.sfd_mf_mode.value = int(modes[v])
            dut.trk_vld.value = 1
            in_index.append(v)
            v += 1
        else:
            dut.trk_vld.value = 0
            in_index.append(-1)
        await bench.step()
        if coefs is not None and int(dut.acq_coef_take.value):
            sym += 1
            dut.sts_coef.value = pack(coefs[min(sym, len(coefs) - 1)], 1)
        out = bench.read_mf()
        if out is not None:
            outputs.append((len(in_index) - 1,) + out)
    dut.trk_vld.value = 0
    return outputs, in_index


def window_starts(outputs, in_index, span):
    """Sample index of each output lane's window start, from the fixed latency."""
    rows = []
    for entry in outputs:
        source = in_index[entry[0] - READ_LAG]
        assert source >= 0, f"output at iteration {entry[0]} without its input {READ_LAG} cycles before"
        rows.append(8 * source + np.arange(LANES) - span)
    return rows


async def check_preamble(bench, gen, k, log2l, offset):
    spacing = 1 << log2l
    period = k << log2l
    span = (k - 1) * spacing
    code = bench.code
    cycles = span // 8 + 24
    x = random_samples(gen, 8 * cycles)
    x[: 8 * 4] = -SAMPLE_MAX - 1 - 1j * (SAMPLE_MAX + 1)
    tap0 = (int(gen.integers(0, period // 8)) * 8 + offset) % period
    taps = [(tap0 + 8 * v) % period for v in range(cycles)]
    outputs, in_index = await play(bench, x, taps, [MF_PRE] * cycles, gen)
    starts = window_starts(outputs, in_index, span)
    half = segment_bounds(k)
    code0 = np.where(np.arange(k) < half, code, 0)
    code1 = np.where(np.arange(k) >= half, code, 0)
    checked = 0
    for entry, s in zip(outputs, starts):
        _, tap, out_i, out_q, seg_i, seg_q = entry
        ok = s >= 0
        if not ok.any():
            continue
        sv = s[ok]
        label = (np.array([taps[t // 8] for t in sv]) + sv % 8) % period
        got = (tap + np.arange(LANES)[ok]) % period
        assert np.array_equal(got, label), f"K={k} L={spacing}: labels {got} expected {label}"
        ref = correlate(x, code, spacing, sv)
        assert np.array_equal(out_i[ok], ref.real.astype(int)), f"K={k} L={spacing} I: {out_i[ok]} vs {ref.real}"
        assert np.array_equal(out_q[ok], ref.imag.astype(int)), f"K={k} L={spacing} Q"
        if period > 508:
            r0 = correlate(x, code0, spacing, sv)
            r1 = correlate(x, code1, spacing, sv)
            assert np.array_equal(seg_i[ok, 0], r0.real.astype(int)), "segment 0"
            assert np.array_equal(seg_q[ok, 1], r1.imag.astype(int)), "segment 1"
        else:
            assert np.array_equal(seg_i[ok, 0], out_i[ok]) and not seg_q[ok, 1].any(), "short segments"
        checked += int(ok.sum())
    assert checked >= 8 * 16, f"only {checked} outputs checked"


async def preamble_case(dut, k, log2l):
    gen = rng()
    bench = AcqBench(dut)
    code = random_code(gen, k)
    await bench.start(k=k, log2l=log2l, code=code)
    for offset in range(8):
        dut.srst.value = 1
        await bench.step()
        dut.srst.value = 0
        await check_preamble(bench, gen, k, log2l, offset)


@cocotb.test()
async def mf_k127_l4(dut):
    """Code length 127 at spacing 4: outputs, labels and segments at all eight lane offsets."""
    await preamble_case(dut, 127, 2)


@cocotb.test(skip=CIR_TAPS < 1016)
async def mf_k127_l8(dut):
    """Code length 127 at spacing 8 (P = 1016): half-code segments at all lane offsets."""
    await preamble_case(dut, 127, 3)


@cocotb.test()
async def mf_k31_l16(dut):
    """Code length 31 at spacing 16 at all eight lane offsets."""
    await preamble_case(dut, 31, 4)


@cocotb.test(skip=CIR_TAPS < 992)
async def mf_k31_l32(dut):
    """Code length 31 at spacing 32 (P = 992): half-code segments at all lane offsets."""
    await preamble_case(dut, 31, 5)


async def sts_data_case(dut, start_lane):
    gen = rng()
    bench = AcqBench(dut)
    k, log2l = 127, 2
    n_sts = 2
    period = k << log2l
    await bench.start(k=k, log2l=log2l, n_sts=n_sts, code=random_code(gen, k))
    coefs = [gen.integers(0, 2, 127) for _ in range(n_sts + 3)]

    # grid boundary at the chosen lane, mode change some cycles later
    pre_cycles = 90
    tap0 = (period - 8 * 40 - start_lane) % period
    taps = [(tap0 + 8 * v) % period for v in range(pre_cycles)]
    boundaries = [8 * v + j for v in range(pre_cycles) for j in range(8) if (taps[v] + j) % period == 0]
    chosen = [b for b in boundaries if b % 8 == start_lane][-1]
    switch = chosen // 8 + int(gen.integers(1, 5))
    sts_start = max(b for b in boundaries if b <= 8 * switch + 7)
    data_start = sts_start + (n_sts + 1) * 8 * S
    data_switch = data_start // 8
    cycles = data_start // 8 + 64
    taps = [(tap0 + 8 * v) % period for v in range(cycles)]
    modes = [MF_PRE if v < switch else MF_STS if v < data_switch else MF_DATA for v in range(cycles)]
    x = random_samples(gen, 8 * cycles)
    outputs, in_index = await play(bench, x, taps, modes, gen, coefs=coefs)

    checked_sts = 0
    checked_data = 0
    for entry in outputs:
        it, tap, out_i, out_q, _, _ = entry
        src = in_index[it - READ_LAG]
        mode = modes[src]
        span = 8 * (S - 1) if mode == MF_STS else 8 * 15 if mode == MF_DATA else (k - 1) * 4
        s = 8 * src + np.arange(LANES) - span
        if mode == MF_STS:
            rel = s - sts_start
            assert np.array_equal((tap + np.arange(LANES)) % (8 * S), rel % (8 * S)), "sts lag labels"
            for lane in np.nonzero(rel >= 0)[0]:
                # windows that start in the gap keep the last symbol's coefficients
                sym = min(rel[lane] // (8 * S), n_sts - 1)
                coef = 1 - 2 * coefs[sym][:S]
                ref = correlate(x, coef, 8, [s[lane]])[0]
                assert out_i[lane] == ref.real and out_q[lane] == ref.imag, (
                    f"sts symbol {sym} lag {rel[lane] % (8 * S)} lane {lane}: {out_i[lane]} vs {ref.real}"
                )
                checked_sts += 1
        elif mode == MF_DATA:
            rel = s - data_start
            ok = rel >= 0
            assert np.array_equal(((tap + np.arange(LANES)) % 128)[ok], (rel % 128)[ok]), "data lag labels"
            ref = correlate(x, data_pattern(), 8, s[ok])
            assert np.array_equal(out_i[ok], ref.real.astype(int)), "data outputs"
            assert np.array_equal(out_q[ok], ref.imag.astype(int)), "data outputs"
            checked_data += int(ok.sum())
    assert checked_sts >= n_sts * 8 * S, f"{checked_sts} sts outputs checked"
    assert checked_data >= 8 * 40, f"{checked_data} data outputs checked"


@cocotb.test()
async def mf_sts_data_lane0(dut):
    """STS lags with a new coefficient set every symbol, then data mode, symbols on lane 0."""
    await sts_data_case(dut, 0)


@cocotb.test()
async def mf_sts_data_lane4(dut):
    """The same with STS symbols starting on lane 4, where a cycle spans two coefficient sets."""
    await sts_data_case(dut, 4)


@cocotb.test()
async def mf_sts_data_lane3(dut):
    """The same with the STS grid on lane 3, which the realigner never produces."""
    await sts_data_case(dut, 3)
