import random

import cocotb
import numpy as np
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge

from npl_model import rx
from trk_bench import (
    CMD_TRIM_LOAD,
    LANES,
    PH_ACCUM,
    PH_IDLE,
    PH_LOCK,
    PH_SEARCH,
    RATIO,
    SRC_COARSE,
    SRC_FINE,
    SRC_FIT,
    TrkBench,
    frame_word,
    pack_lanes,
    peak_tap,
    ppm_model,
    signed,
    unpack_lanes,
)

RATIO_REAL = RATIO / 65536.0
# samples from the centre of a correlation window to the z_k that it gives, beyond half a symbol
ZK_LATENCY = 160


# z_k that a lock may need: skip, two timing blocks of four, and four pairs over D = 4, with room
LOCK_ZK_MAX = 24


def rng():
    return np.random.default_rng(random.getrandbits(32))


def carrier_for_ppm(ppm):
    """Carrier offset in turns per sample for a clock offset in ppm, with the chip/carrier ratio."""
    return ppm * 1e-6 / RATIO_REAL


class Stream:
    """Eight samples a cycle from a function of the sample index, with a record of what came out."""

    def __init__(self, bench, sample):
        self.bench = bench
        self.sample = sample
        self.index = 0
        self.valid = True
        self.words = []

    async def run(self):
        dut = self.bench.dut
        while True:
            values = self.sample(np.arange(self.index, self.index + LANES))
            dut.fe_i.value = pack_lanes(np.round(values.real))
            dut.fe_q.value = pack_lanes(np.round(values.imag))
            dut.fe_vld.value = int(self.valid)
            await FallingEdge(dut.clk)
            self.index += LANES
            record = {
                "cycle": self.bench.cycle,
                "vld": bool(dut.trk_vld.value),
                "tap": dut.trk_tap.value.to_unsigned(),
                "slip": bool(dut.trk_slip.value),
                "dir": bool(dut.trk_slip_dir.value),
                "lock": bool(dut.trk_lock.value),
            }
            if record["vld"]:
                record["i"] = unpack_lanes(dut.trk_i.value.to_unsigned())
                record["q"] = unpack_lanes(dut.trk_q.value.to_unsigned())
            self.words.append(record)


async def pulse(bench, signal, cycles=1):
    signal.value = 1
    await bench.tick(cycles)
    signal.value = 0


async def detect(bench, freq, tap, gen, quarter_freq=None, segment=None):
    """Present a detection whose quarter sums, bin and adjacent-period product carry the carrier offset.
    The quarter sums may carry another offset, which moves the branch of the coarse estimate. The
    adjacent-period product and the bin span one search segment, half the symbol at P = 1016."""
    dut = bench.dut
    period = bench.period
    start = gen.random()
    quarter_freq = freq if quarter_freq is None else quarter_freq
    qsum_i = 0
    qsum_q = 0
    for quarter in range(4):
        value = 20000 * np.exp(2j * np.pi * (start + quarter_freq * period / 4 * quarter)) + gen.normal(0, 300, 2) @ [1, 1j]
        qsum_i |= (int(round(value.real)) & 0x3FFFF) << (18 * quarter)
        qsum_q |= (int(round(value.imag)) & 0x3FFFF) << (18 * quarter)
    turn = freq * (segment or period)
    diff = 2_000_000 * np.exp(2j * np.pi * turn) + gen.normal(0, 2e4, 2) @ [1, 1j]
    dut.acq_det_qsum_i.value = qsum_i
    dut.acq_det_qsum_q.value = qsum_q
    dut.acq_det_diff_i.value = int(round(diff.real)) & 0xFFFFFF
    dut.acq_det_diff_q.value = int(round(diff.imag)) & 0xFFFFFF
    dut.acq_det_bin.value = int(round(turn * 32)) % 32
    dut.acq_det_tap.value = tap
    await pulse(bench, dut.acq_det)


async def send_zk(bench, phase_turns, commit=0, amplitude=1.5e6, gap=64):
    dut = bench.dut
    value = amplitude * np.exp(2j * np.pi * phase_turns)
    dut.sfd_zk_i.value = int(round(value.real)) & 0x3FFFFF
    dut.sfd_zk_q.value = int(round(value.imag)) & 0x3FFFFF
    timing = getattr(bench, "timing", None)
    if timing is not None:
        # the later less the earlier half of a two-tap window, and a noise-window sum, both along z
        diff = timing["ratio"] * value
        noise = timing["noise"] * value * np.exp(0.7j)
        if len(timing["sent"]) in timing.get("noisy", ()):
            noise = timing["noisy"][len(timing["sent"])] * abs(value) * 1j
        words = [int(round(v)) for v in (value.real, value.imag, diff.real, diff.imag, noise.real, noise.imag)]
        dut.sfd_zk_diff_i.value = words[2] & 0x3FFFFF
        dut.sfd_zk_diff_q.value = words[3] & 0x3FFFFF
        dut.sfd_zk_noise_i.value = words[4] & 0x3FFFFF
        dut.sfd_zk_noise_q.value = words[5] & 0x3FFFFF
        dut.sfd_zk_split.value = 1
        timing["sent"].append(words)
    dut.sfd_zk_commit.value = commit
    await pulse(bench, dut.sfd_zk_vld)
    dut.sfd_zk_commit.value = 0
    await bench.tick(gap - 1)


def window_time(bench):
    """Sample time of the window centre of a z_k sent now."""
    return LANES * bench.cycle - bench.period / 2 - ZK_LATENCY


def carrier_phase(bench, freq_true, phase0, time):
    """Phase in turns of a carrier at freq_true after the oscillator, at a sample time."""
    cycle = max(0, int(time // LANES))
    return phase0 + freq_true * time - bench.nco_phase[min(cycle, len(bench.nco_phase) - 1)]


def window_phase(bench, freq_true, phase0, centre):
    """Phase in turns of the correlation of one symbol of carrier after the oscillator: the angle of the
    sum over the window's pulses, one every 2^LLOG2 samples and placed evenly about the centre, so that
    a window across an oscillator change mixes the two phases as the correlator does."""
    code_len = 31 if bench.period % 31 == 0 else 127
    spacing = bench.period // code_len
    times = centre - bench.period / 2 + spacing * (np.arange(code_len) + 0.5)
    cycles = np.clip((times // LANES).astype(int), 0, len(bench.nco_phase) - 1)
    # the phase of a cycle runs on at the word that the next cycle records, as the record sums it
    start = cycles.min()
    phase = np.array(bench.nco_phase[start:cycles.max() + 1])
    words = np.array(bench.nco_words[start + 1:cycles.max() + 2], dtype=float)
    words = np.concatenate([words, np.full(len(phase) - len(words), bench.nco_words[-1], dtype=float)])
    oscillator = phase[cycles - start] + words[cycles - start] / 2**32 * (times - LANES * cycles)
    phases = phase0 + freq_true * times - oscillator
    mean = np.sum(np.exp(2j * np.pi * (phases - phases[0])))
    return phases[0] + np.angle(mean) / (2 * np.pi)


async def send_carrier_zk(bench, freq_true, phase0, gen, noise, commit=0, gap=64):
    """A z_k built from the carrier model, recorded with its window time and noise."""
    time = window_time(bench)
    error = gen.normal(0, noise) + getattr(bench, "zk_extra", {}).get(len(bench.sent), 0.0)
    phase = window_phase(bench, freq_true, phase0, time) + error
    bench.sent.append({"time": time, "noise": error, "commit": commit, "cycle": bench.cycle, "phase": phase})
    await send_zk(bench, phase, commit=commit, gap=gap)


def fine_word(bench):
    """Oscillator word that the lock loaded, before any accumulation step."""
    change = next(c for c in bench.osc_changes if c >= bench.sent[-1]["cycle"])
    return bench.nco_words[change + 3]


async def wait_for(bench, signal, limit):
    for _ in range(limit):
        if signal.value:
            return True
        await bench.tick()
    return False


async def lock(bench, freq_true, tap, gen, gap=64):
    """Search, detection, coarse, fine: returns the oscillator words after coarse and after fine."""
    dut = bench.dut
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    # the search segment is half the symbol at P = 992 and 1016
    await detect(bench, freq_true, tap, gen, segment=bench.period // 2 if bench.period > 508 else None)
    dut.sfd_phase.value = PH_LOCK
    await bench.tick(400)
    coarse = bench.nco_freq()
    bench.phase0 = gen.random()
    bench.sent = []
    locked = False
    # the timing blocks come first when the bench sends window halves, then the fine pairs
    for _ in range(LOCK_ZK_MAX):
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0005, gap=gap)
        if bench.status(0) >> 17 & 1:
            locked = True
            break
    for _ in range(200):
        if locked:
            break
        await bench.tick()
        locked = bool(bench.status(0) >> 17 & 1)
    assert locked, "no trk_lock after the fine symbols"
    # the tracker drops every z_k within a symbol and 12 cycles of an oscillator change
    await bench.tick(max(40, bench.period // 8 + 14))
    return coarse, fine_word(bench)


@cocotb.test()
async def atan_against_numpy(dut):
    """Binary-search arctangent over all octants and magnitudes, against numpy.arctan2."""
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()
    vectors = [(1 << 22, 0), (0, 1 << 22), (-(1 << 23), 0), (0, -(1 << 23)), (5000, 5000), (-7, 7), (1, 0)]
    for _ in range(400):
        magnitude = 2 ** gen.uniform(5, 22.9)
        angle = gen.uniform(-np.pi, np.pi)
        vectors.append((int(magnitude * np.cos(angle)), int(magnitude * np.sin(angle))))
    worst = 0.0
    for re, im in vectors:
        dut.atan_re.value = re & 0xFFFFFF
        dut.atan_im.value = im & 0xFFFFFF
        await pulse(bench, dut.atan_start)
        assert await wait_for(bench, dut.atan_done, 60), "arctangent did not finish"
        got = signed(dut.atan_angle.value.to_unsigned(), 16) / 65536.0
        expected = np.arctan2(im, re) / (2 * np.pi)
        error = (got - expected + 0.5) % 1.0 - 0.5
        limit = 4 / 65536 + 1.0 / (2 * np.pi * np.hypot(re, im))
        assert abs(error) <= limit, f"atan({im}, {re}) = {got}, expected {expected}"
        worst = max(worst, abs(error))
    dut._log.info("arctangent worst error %.2e turn (%.1f LSB)", worst, worst * 65536)


@cocotb.test()
async def nco_derotation(dut):
    """A tone at the programmed oscillator frequency comes out at one phase, with a free-running grid."""
    bench = TrkBench(dut)
    freq = 2.9e-4
    word = int(round(freq * 2**32))
    await bench.start(freq_init=word)
    gen = rng()
    start = gen.random()
    stream = Stream(bench, lambda n: 300 * np.exp(2j * np.pi * (start + freq * n)))
    cocotb.start_soon(stream.run())
    await bench.tick(1200)
    assert bench.nco_freq() == word
    words = [w for w in stream.words[100:] if w["vld"]]
    assert len(words) > 1000
    out = np.array([np.array(w["i"]) + 1j * np.array(w["q"]) for w in words]).ravel()
    rotation = np.angle(out * np.conj(out.mean())) / (2 * np.pi)
    offset = word / 2**32 - freq
    drift = offset * len(out)
    dut._log.info("output phase spread %.2e turn, rms %.3f, drift over the run %.2e turn", rotation.std(), np.abs(out).mean(), drift)
    assert np.abs(rotation).max() < 0.004 + abs(drift)
    assert abs(np.abs(out).mean() - 300 * 511 / 512) < 1.0
    taps = [w["tap"] for w in words]
    for first, second in zip(taps, taps[1:]):
        assert second == (first + 8) % bench.period, "grid does not run freely"


def settle_cycles(bench):
    """Cycles after an oscillator change in which every z_k is dropped."""
    return -(-bench.period // 8) + 12


def fit_emulation(bench, lock_count, coarse, fine, skip, sfd_gap):
    """The fitted z_k as (symbol index, phase in turns) and the fit with its accumulation steps, from numpy.

    The ring angles are moved onto the line of the fine frequency. In accumulation the committed z_k are
    fitted. Each time the fit count reaches a step count, the fit's slope is taken and the phases so far
    move onto the line of the new frequency. A later z_k takes, in place of the step's phase, the mean
    over the samples of its window before the load of the phase that the step adds after it, so that it
    lands on the new line. A z_k whose window straddles the load is dropped when the load's phase jump
    is 1/16 turn or more. ZK_SKIP leaves its z_k out of the ring and applies to the lock phase alone."""
    sent = bench.sent
    fine_cycle = next(c for c in bench.osc_changes if c >= sent[lock_count - 1]["cycle"])
    switch = next(c for c in range(fine_cycle, len(bench.nco_words)) if bench.nco_words[c] == fine)
    fine_time = LANES * switch
    ring = list(range(lock_count))[skip:][-8:]
    points = [(n, sent[n]["phase"] + (fine - coarse) / 2**32 * (fine_time - sent[n]["time"])) for n in ring]
    steps = []
    state = {"count": 0, "sx": 0.0, "sxx": 0.0, "sy": 0.0, "sxy": 0.0, "shift": 0.0}
    moved = {}

    def add(x, y, after):
        state["count"] += 1
        state["sx"] += x
        state["sxx"] += x * x
        state["sy"] += y
        state["sxy"] += x * y
        count = state["count"]
        if count in rx.ACCUM_STEPS:
            slope = (count * state["sxy"] - state["sx"] * state["sy"]) / (count * state["sxx"] - state["sx"] ** 2)
            change = next(c for c in bench.osc_changes if c > after)
            steps.append((x, slope, change))
            state["sy"] -= slope * (state["sx"] - count * x)
            state["sxy"] -= slope * (state["sxx"] - x * state["sx"])
            state["shift"] += slope * (state["sx"] - count * x)
            for key in moved:
                moved[key] -= slope * (key - x)

    def step_moves(n):
        """Phase that the steps move z_k n by, or None when a straddle behind a large jump drops it."""
        total = 0.0
        spacing = bench.period // (31 if bench.period % 31 == 0 else 127)
        for x, slope, change in steps:
            if n <= x:
                continue
            # samples of the window before the load, from the window centre of the step's newest z_k
            centre = sent[x]["time"]
            # the phase jump lands in the cycle of the change, a cycle before the frequency
            load = LANES * change
            times = sent[n]["time"] - bench.period / 2 + spacing * (np.arange(bench.period // spacing) + 0.5)
            before = times < load
            if before.any() and not before.all() and abs(bench.phase_steps.get(change, 0.0)) >= 1 / 16:
                return None
            total += slope / bench.period * np.sum(times[before] - centre) / len(times)
        return total

    for x, y in points:
        moved[x] = y
        add(x, y, fine_cycle)
    last = len(sent) - 1
    for n in range(lock_count, len(sent)):
        # the decision comes before the angle of the last SFD symbol is added when it follows within 16 cycles
        if not sent[n]["commit"] or (n == last and sfd_gap < 16):
            continue
        shift = step_moves(n)
        if shift is None:
            continue
        moved[n] = sent[n]["phase"] - shift
        add(n, moved[n], sent[n]["cycle"])
    indices = np.array(sorted(moved))
    phases = np.array([moved[x] for x in indices])
    slope, intercept = np.polyfit(indices, phases, 1)
    residual = phases - (slope * indices + intercept)
    return indices, slope, steps, state["shift"], residual


async def fit_run(dut, ppm, commit_share, count, carrier_tolerance=300, sfd_gap=64, lock_extra=None, fitted=None,
                  llog2=2, **config):
    """Lock, then accumulation z_k from the carrier model with a share of them committed, and the SFD.
    The fit takes the fine-stage angles, moved onto the line of the fine frequency, and the committed
    symbols, each at its symbol index since the coarse step. During accumulation the oscillator takes
    the fit's slope at every step count, and at SFD detection the rest, whatever LS_EN."""
    bench = TrkBench(dut)
    await bench.start(**config)
    dut.cfg_frm.value = frame_word(llog2=llog2)
    bench.period = 127 << llog2
    # z_k a symbol apart, rounded up to whole cycles
    gap = max(64, -(-bench.period // 8))
    gen = rng()
    freq_true = carrier_for_ppm(ppm) + 2.5e-6
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    bench.zk_extra = lock_extra or {}
    coarse, fine = await lock(bench, freq_true, 100, gen, gap=gap)
    bench.zk_extra = {}
    lock_count = len(bench.sent)
    dut._log.info("coarse %d, fine %d, true %.1f", coarse, fine, freq_true * 2**32)
    if lock_extra is None:
        # coarse: the adjacent-period angle carries 0.01 rad of noise; fine: 5e-4 turn per symbol over D = 4
        assert abs(coarse - freq_true * 2**32) < 4 * 0.01 / (2 * np.pi) / bench.period * 2**32, "coarse frequency"
        assert abs(fine - freq_true * 2**32) < 4000, "fine frequency"
    lock_ppm = signed(dut.trk_ppm.value.to_unsigned(), 16)
    assert lock_ppm == ppm_model(fine)
    assert not dut.trk_ppm_full.value, "fine estimate flagged as a full fit"
    assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE, "lock estimate not from the fine stage"
    skip = bench.config["zk_skip"]
    ls_en = bench.config["ls_en"]

    reports = []

    async def watch_reports():
        while True:
            await FallingEdge(dut.clk)
            if dut.trk_ppm_vld.value:
                reports.append(bench.cycle)

    watcher = cocotb.start_soon(watch_reports())
    dut.sfd_phase.value = PH_ACCUM
    for _ in range(skip):
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.002, commit=1, gap=gap)
    if fitted is None:
        for symbol in range(count):
            commit = int(symbol < 3 or symbol == count - 1 or gen.random() < commit_share)
            await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.002, commit=commit,
                                  gap=sfd_gap if symbol == count - 1 else gap)
    else:
        # committed symbols until the fit holds one under the count asked for, then the last SFD symbol
        while bench.status(3) & 0x1FF < fitted - 1:
            await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.002, commit=1, gap=gap)
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.002, commit=1, gap=sfd_gap)
    sfd_index = len(bench.sent) - 1
    bench.freq_true, bench.sfd_index, bench.lock_count = freq_true, sfd_index, lock_count
    assert not reports, f"estimate reported during accumulation at cycles {reports}"
    dut.sfd_sfd_det.value = 1
    await bench.tick()
    decision = bench.cycle
    dut.sfd_sfd_det.value = 0
    # a step still running at the decision loads first, and the SFD correction is the last change
    await bench.tick(300)
    changes = [c for c in bench.osc_changes if c >= decision]
    assert changes, "no phase step after the fit"
    landed = changes[-1]
    step = bench.phase_steps.get(landed)
    assert step is not None, "the last oscillator change after the decision holds no phase step"
    before = bench.nco_words[landed]
    dut._log.info("SFD correction %d cycles after the decision, %d changes", landed - decision, len(changes))
    if ls_en:
        assert reports and reports[-1] > landed, "no ppm after the fit"
    else:
        assert not reports, "estimate reported at SFD detection with LS_EN low"
    watcher.cancel()
    full = bool(dut.trk_ppm_full.value)
    trim_before = bench.status(3) >> 16 & 0xFF
    await bench.tick(5)

    indices, slope, steps, shift, residual = fit_emulation(bench, lock_count, coarse, fine, skip, sfd_gap)
    got_slope = bench.fit_slope() / 2**20
    dut._log.info("%d symbols fitted, %d steps, slope %.6e turn/symbol, numpy %.6e, worst residual %.4f turn",
                  len(indices), len(steps), got_slope, slope, np.abs(residual[indices >= lock_count]).max())
    # The tracker moves the ring angles from its own estimate of the fine step's time, which may differ from
    # the oscillator's by two cycles, so a large fine correction widens the tolerance.
    tolerance = 1e-5 + abs(fine - coarse) / 2**32 * 2 * LANES
    assert abs(got_slope - slope) < tolerance, "fitted slope"
    # every step keeps the oscillator phase on the line from its newest fitted z_k
    assert np.abs(residual[indices >= lock_count]).max() < 0.01, "measured phases off the fitted line after a step"
    for x, step_slope, change in steps:
        moved = (bench.nco_words[change + 6] - bench.nco_words[change - 1]) / 2**32 * bench.period
        dut._log.info("step after symbol %d, loaded %d cycles after its arrival: oscillator %.6e turn/symbol, "
                      "numpy %.6e", x, change - bench.sent[x]["cycle"], moved, step_slope)
        assert abs(moved - step_slope) < tolerance, "oscillator step during accumulation"
    expected_step = got_slope * (sfd_index + bench.config["lead"] - np.mean(indices)) - shift / len(indices)
    dut._log.info("phase step %.6f turn, expected %.6f", step, expected_step)
    assert abs(step - expected_step) < 1e-4, "phase step"
    after = bench.nco_freq()
    expected_freq = got_slope / bench.period * 2**32
    dut._log.info("oscillator step %d, expected %.1f, error against the carrier %.1f", after - before, expected_freq,
                  after - freq_true * 2**32)
    assert abs((after - before) - expected_freq) < 3
    # four standard deviations of the slope of the fitted z_k, 0.002 turn each
    spread = 0.002 / np.sqrt(np.sum((indices - indices.mean()) ** 2)) / bench.period * 2**32
    assert abs(after - freq_true * 2**32) < max(carrier_tolerance, 4 * spread + 50), \
        "oscillator off the carrier after the fit"
    if ls_en:
        assert dut.trk_ppm_src.value.to_unsigned() == SRC_FIT, "estimate after the fit not from the fit"
        assert signed(dut.trk_ppm.value.to_unsigned(), 16) == ppm_model(after)
    else:
        assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE, "estimate with LS_EN low not the lock's"
        assert signed(dut.trk_ppm.value.to_unsigned(), 16) == lock_ppm, "estimate moved with LS_EN low"
    assert bench.status(3) & 0x1FF == len(indices)
    expected_full = bool(ls_en) and len(indices) >= bench.config["fit_min"]
    assert full == expected_full, f"full-fit flag {full} for {len(indices)} fitted z_k"
    return bench, len(indices), full, trim_before


@cocotb.test()
async def fit_and_ppm(dut):
    """Coarse and fine lock, then the least-squares slope, the phase step, ppm and the oscillator update
    against numpy and against the carrier."""
    await fit_run(dut, 23.0, 1.0, 40)


@cocotb.test()
async def fit_with_skipped_symbols(dut):
    """The same with about a third of the accumulation symbols not committed."""
    await fit_run(dut, -17.0, 0.7, 48)


@cocotb.test()
async def fit_without_last_sfd_symbol(dut):
    """The SFD decision 4 cycles after a committed last SFD symbol: that symbol stays out of the fit."""
    await fit_run(dut, 23.0, 1.0, 40, sfd_gap=4)


@cocotb.test()
async def fit_with_sfd_during_step(dut):
    """The last SFD symbol brings the fit count to 32, and the decision comes while that step runs: the step
    loads first, and the SFD solve reads the moved sums."""
    await fit_run(dut, -9.0, 1.0, None, fitted=32, sfd_gap=40)


@cocotb.test()
async def fit_with_sfd_during_step_long_symbols(dut):
    """The same at P = 1016, whose steps drop one z_k and whose oscillator word takes half the slope."""
    await fit_run(dut, 17.0, 1.0, None, fitted=32, sfd_gap=40, llog2=3)


@cocotb.test()
async def abort_during_step(dut):
    """A receive that returns to idle while a step runs: the step never loads, and the oscillator keeps the
    start frequency."""
    start_word = 4321
    bench = TrkBench(dut)
    await bench.start(freq_init=start_word)
    gen = rng()
    freq_true = carrier_for_ppm(14.0)
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    await lock(bench, freq_true, 100, gen)
    dut.sfd_phase.value = PH_ACCUM
    solver = dut.u_trk.u_est.u_accum.u_solve
    while bench.status(3) & 0x1FF < 15:
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.002, commit=1)
    await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.002, commit=1, gap=1)
    assert await wait_for(bench, solver.owns, 100), "no step at a fit count of 16"
    # abort in the last cycle of the step's sequence, before the load
    assert await wait_for(bench, solver.done, 100), "step did not finish"
    dut.sfd_phase.value = PH_IDLE
    await bench.tick(200)
    assert bench.nco_freq() == start_word, "oscillator not at the start frequency after the abort"
    assert bench.status(3) & 0x1FF == 0, "fit count not cleared"


@cocotb.test()
async def fit_correction_with_ls_en_low(dut):
    """With LS_EN low the oscillator takes the same steps and SFD correction, while the estimate stays the
    lock's, with no report at SFD detection."""
    await fit_run(dut, 23.0, 1.0, 40, ls_en=0)


def data_against_cir(bench):
    """Signed gain of the preamble CIR of the committed symbols against the carrier phase that the data
    take, one symbol past the last SFD symbol under the oscillator after the SFD correction."""
    sent = bench.sent
    committed = [n for n in range(bench.lock_count, bench.sfd_index + 1) if sent[n]["commit"]]
    cir = np.sum([np.exp(2j * np.pi * (sent[n]["phase"] - sent[n]["noise"])) for n in committed])
    time = sent[bench.sfd_index]["time"] + bench.config["lead"] * bench.period
    cycle = bench.cycle
    oscillator = bench.nco_phase[cycle] + bench.nco_words[cycle] / 2**32 * (time - LANES * cycle)
    data = bench.phase0 + bench.freq_true * time - oscillator
    return np.abs(cir) / len(committed) * np.cos(2 * np.pi * data - np.angle(cir)), len(committed)


async def lock_error_run(dut, extra, count, **config):
    """A lock whose pair carries an outlier, so that the lock leaves a known error, then a long preamble.
    The preamble CIR must stay in phase with the data as the model of the accumulation steps says."""
    bench, fitted, _, _ = await fit_run(dut, 7.0, 1.0, count, lock_extra=extra, **config)
    lock_error = (bench.nco_words[bench.sent[bench.lock_count]["cycle"]] / 2**32 - bench.freq_true) * bench.period
    gain, committed = data_against_cir(bench)
    ring = min(8, bench.lock_count - bench.config["zk_skip"])
    model, _ = rx.accumulation(np.random.default_rng(1), 127, 60.0, np.array([2 * np.pi * lock_error]), committed,
                               ring=ring)
    turn = 2 * np.pi * lock_error * committed
    dut._log.info("lock error %.5f turn a symbol (%.2f pi over %d committed symbols), CIR against the data %.3f, "
                  "model %.3f", lock_error, turn / np.pi, committed, gain, model[0])
    assert abs(turn) > 2 * np.pi, "lock error too small to invert a CIR"
    assert gain > 0.9 and abs(gain - model[0]) < 0.05, f"CIR against the data {gain:.3f}, model {model[0]:.3f}"


@cocotb.test()
async def lock_error_left_off_cir_single_phase(dut):
    """FINE_PAIRS 0 after a detection that is not strong, on a long preamble: the one pair is 0.02 turn
    off, so the lock leaves 0.01 turn a symbol, which would turn a CIR of 130 symbols by 2.6 pi."""
    await lock_error_run(dut, {2: 0.02}, 130, fine_pairs_log2=0, zk_skip=0)


@cocotb.test()
async def lock_error_left_off_cir_ls_en_low(dut):
    """The same lock error with LS_EN low: the oscillator still takes the steps."""
    await lock_error_run(dut, {2: 0.02}, 130, fine_pairs_log2=0, zk_skip=0, ls_en=0)


@cocotb.test()
async def accumulation_bound(dut):
    """Model bound of the turn that the lock error leaves on the preamble CIR against the data, with the
    oscillator stepped during accumulation, for every lock phase, both codes, +12 and -15 dB per pulse and
    NPRE 32 to 255."""
    del dut
    rows = rx.accumulation_bound()
    for code, snr_db, name, rms, top, result in rows:
        cells = ", ".join(f"NPRE {npre}: {cell[0]:.2%} under half, STS {cell[1] * 1e3:.2f} mrad"
                          for npre, cell in result.items() if cell is not None)
        cocotb.log.info("K = %d, %+.0f dB, %s: lock error %.1f mrad rms, N to 1.5 pi %.0f; %s", code, snr_db, name,
                        rms * 1e3, 1.5 * np.pi / top, cells)
    for code, snr_db, name, rms, top, result in rows:
        shares = [cell[0] for cell in result.values() if cell is not None] or [0.0]
        if snr_db > 0:
            assert max(shares) == 0, f"K = {code}, {name}: a CIR under half at +12 dB"
        elif code == 127 and name.startswith("paired"):
            assert max(shares) < 0.025, f"K = {code}, {name}: {max(shares):.2%} under half at -15 dB"
    # the lock error of the reset pairs alone falls short of 255 symbols with the length-31 code
    assert all(1.5 * np.pi / top < 255 for code, snr_db, name, rms, top, _ in rows
               if code == 31 and name == "paired, FINE_PAIRS 2")


@cocotb.test()
async def fit_below_minimum(dut):
    """A fit of one z_k under FIT_MIN reports its estimate without the full-fit flag and leaves the trim."""
    bench = TrkBench(dut)
    minimum = bench.config["fit_min"]
    bench, fitted, full, trim_before = await fit_run(dut, 11.0, 1.0, None, carrier_tolerance=1000,
                                                    fitted=minimum - 1, trim_auto=1, trim_gain=0x0100)
    assert fitted == minimum - 1 and not full, f"{fitted} fitted z_k, flag {full}"
    dut.sfd_phase.value = PH_IDLE
    await bench.tick(5)
    await pulse(bench, dut.rrc_trim_take)
    await bench.tick(5)
    assert bench.status(3) >> 16 & 0xFF == trim_before == 128, "trim moved by an estimate without a full fit"


@cocotb.test()
async def fit_at_minimum(dut):
    """A fit of exactly FIT_MIN z_k is a full fit. The automatic trim takes it only on the round
    controller's strobe, by at most TRIM_STEP codes."""
    await trim_run(dut, 11.0, {}, expected=128 + 8)


def trim_model(ppm_raw, gain, step, trim, low=0, high=255):
    """Trim code after one update: ppm times gain rounded to codes, limited to the step, clamped."""
    delta = (ppm_raw * gain + (1 << 15)) >> 16
    delta = max(-step, min(step, delta))
    return max(low, min(high, trim + delta))


async def trim_run(dut, ppm, config, expected, search_before_take=False):
    bench = TrkBench(dut)
    minimum = bench.config["fit_min"]
    settings = {"trim_auto": 1, "trim_gain": 0x0100}
    settings.update(config)
    bench, fitted, full, trim_before = await fit_run(dut, ppm, 1.0, None, carrier_tolerance=1000, fitted=minimum,
                                                    **settings)
    assert fitted == minimum and full, f"{fitted} fitted z_k, flag {full}"
    ppm_raw = signed(dut.trk_ppm.value.to_unsigned(), 16)
    dut.sfd_phase.value = PH_IDLE
    await bench.tick(5)
    assert bench.status(3) >> 16 & 0xFF == 128, "trim moved without the round controller's strobe"
    if search_before_take:
        dut.sfd_phase.value = PH_SEARCH
        await bench.tick(3)
        dut.sfd_phase.value = PH_IDLE
        await bench.tick(3)
    await pulse(bench, dut.rrc_trim_take)
    await bench.tick(5)
    trim = bench.status(3) >> 16 & 0xFF
    model = 128 if search_before_take else trim_model(ppm_raw, bench.config["trim_gain"], bench.config["trim_step"],
                                                      128, bench.config.get("trim_min", 0), bench.config["trim_max"])
    dut._log.info("estimate %d (2^-8 ppm), trim %d, model %d, expected %d", ppm_raw, trim, model, expected)
    assert trim == model == expected, f"trim {trim}, model {model}, expected {expected}"
    await pulse(bench, dut.rrc_trim_take)
    await bench.tick(5)
    assert bench.status(3) >> 16 & 0xFF == trim, "a second strobe moved the trim again"


@cocotb.test()
async def trim_step_limit_register(dut):
    """With TRIM_STEP 20 the same estimate moves the trim by its whole 11 codes."""
    await trim_run(dut, 11.0, {"trim_step": 20}, expected=128 + 11)


@cocotb.test()
async def trim_clamped_to_pull_range(dut):
    """The trim code stays inside [TRIM_MIN, TRIM_MAX] after an update, here a negative one."""
    await trim_run(dut, -11.0, {"trim_min": 124}, expected=124)


@cocotb.test()
async def trim_estimate_dropped_at_next_search(dut):
    """A strobe after the next receive has started its search finds no estimate and leaves the trim."""
    await trim_run(dut, 11.0, {}, expected=128, search_before_take=True)


async def coarse_branch_run(dut, ppm, quarter_turns, expected_turns):
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()
    freq_true = carrier_for_ppm(ppm)
    quarter_freq = freq_true + quarter_turns / bench.period
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    await detect(bench, freq_true, 100, gen, quarter_freq=quarter_freq)
    dut.sfd_phase.value = PH_LOCK
    await bench.tick(400)
    coarse = bench.nco_freq() / 2**32
    expected = freq_true + expected_turns / bench.period
    dut._log.info("true %+.1f ppm, quarter sums one branch %+d, coarse %.4e turn/sample, expected %.4e", ppm,
                  quarter_turns, coarse, expected)
    assert abs(coarse - expected) < 0.05 / bench.period, "coarse frequency on the wrong branch"


@cocotb.test()
async def coarse_branch_range_check(dut):
    """A coarse branch one symbol rate off, beyond 88 ppm, is taken back one turn."""
    await coarse_branch_run(dut, 25.0, 1, 0)


@cocotb.test()
async def coarse_branch_range_check_negative(dut):
    """The same below zero."""
    await coarse_branch_run(dut, -31.0, -1, 0)


@cocotb.test()
async def coarse_branch_at_80ppm_kept(dut):
    """A branch at 80 ppm lies inside the range and is kept."""
    await coarse_branch_run(dut, 80.0, 0, 0)


async def slip_run(dut, ppm):
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()
    freq_true = carrier_for_ppm(ppm)
    ramp = lambda n: (30 + 7 * (n % 64)) * np.exp(2j * np.pi * freq_true * n)
    stream = Stream(bench, ramp)
    cocotb.start_soon(stream.run())
    await bench.tick(30)
    det_tap = int(gen.integers(0, bench.period))
    coarse, fine = await lock(bench, freq_true, det_tap, gen)
    dut.sfd_phase.value = PH_ACCUM
    lock_word = next(i for i, w in enumerate(stream.words) if w["lock"])
    run = 9000
    await bench.tick(run)

    # bit-true drift model: the rate is f R / 32 per valid cycle, half a sample is 2^39
    rate = (fine * RATIO) >> 5
    interval = (1 << 40) / abs(rate)
    slips = [(i, w["dir"]) for i, w in enumerate(stream.words) if w["slip"]]
    dut._log.info("%+.0f ppm: oscillator %d, slip every %.1f cycles, slips at %s", ppm, fine, interval, slips)
    assert slips, "no slip"
    assert all(direction == (ppm < 0) for _, direction in slips), "slip direction"
    gaps = np.diff([i for i, _ in slips])
    assert all(abs(gap - interval) <= 2 for gap in gaps), f"slip spacing {gaps}"
    expected = len([k for k in range(20) if (k + 0.5) * interval < (len(stream.words) - lock_word)])
    assert abs(len(slips) - expected) <= 1

    # the realignment puts the detected boundary at the peak tap: find the one grid jump
    valid = [(i, w) for i, w in enumerate(stream.words) if w["vld"]]
    jumps = [k for k in range(1, len(valid)) if valid[k][1]["tap"] != (valid[k - 1][1]["tap"] + 8) % bench.period]
    assert len(jumps) == 1, f"grid jumps at {jumps}"
    before, after_jump = valid[jumps[0] - 1][1], valid[jumps[0]][1]
    gain = 511 / 512
    last = abs(before["i"][7] + 1j * before["q"][7])
    first = abs(after_jump["i"][0] + 1j * after_jump["q"][0])
    advance = int(round((first - last) / (7 * gain))) % 64
    assert int(dut.trk_peak_tap.value) == peak_tap(bench.period)
    shift = (peak_tap(bench.period) - det_tap) % bench.period
    expected_tap = (before["tap"] + 7 + advance + shift) % bench.period
    dut._log.info("detected tap %d, first tap after the realignment %d, expected %d", det_tap, after_jump["tap"], expected_tap)
    assert after_jump["tap"] == expected_tap
    align_index = valid[jumps[0]][0]
    # the drift runs at the coarse rate until the fine estimate lands, then at the fine rate
    coarse_rate = (coarse * RATIO) >> 5
    coarse_part = (lock_word - align_index) * coarse_rate
    first_expected = lock_word + ((1 << 39) - abs(coarse_part)) / abs(rate)
    dut._log.info("first slip at %d, expected %.1f", slips[0][0], first_expected)
    assert abs(slips[0][0] - first_expected) <= 4, "first slip not at half a sample of drift"

    # every symbol starts on lane 0 or 4, and the grid never jumps after the realignment
    after = [w for w in stream.words[lock_word + 30 :] if w["vld"]]
    for first, second in zip(after, after[1:]):
        assert first["tap"] % 4 == 0
        assert second["tap"] == (first["tap"] + 8) % bench.period, "grid jump"

    # samples come out in order: a repeat shows the same ramp value twice, a drop skips one
    values = np.concatenate([np.abs(np.array(w["i"]) + 1j * np.array(w["q"])) for w in after])
    steps = np.round(np.diff(values) / (7 * gain)).astype(int) % 64
    repeats = int(np.sum(steps == 0))
    drops = int(np.sum(steps == 2))
    others = int(np.sum((steps != 1) & (steps != 0) & (steps != 2)))
    dut._log.info("repeats %d, drops %d, other steps %d", repeats, drops, others)
    assert others == 0
    slips_seen = len([1 for i, _ in slips if i >= lock_word + 30])
    assert repeats + drops == slips_seen
    invalid = [w for w in stream.words[lock_word + 30 :] if not w["vld"]]
    assert len(invalid) <= max(0, drops) // 8 + 1
    return bench


@cocotb.test()
async def slips_plus_40ppm(dut):
    """At +40 ppm a sample is repeated every half chip of drift, with lanes kept."""
    await slip_run(dut, 40.0)


@cocotb.test()
async def slips_minus_40ppm(dut):
    """At -40 ppm a sample is dropped every half chip of drift, with lanes kept."""
    await slip_run(dut, -40.0)


@cocotb.test()
async def trim_load_and_hold(dut):
    """The trim code takes the host value on TRIM_LOAD within limits, and waits while a frame is received."""
    bench = TrkBench(dut)
    await bench.start(trim_value=200, trim_min=20, trim_max=180)
    assert dut.trk_trim.value.to_unsigned() == 128
    dut.sfd_phase.value = PH_LOCK
    dut.hif_cmd.value = 1 << CMD_TRIM_LOAD
    await bench.tick()
    dut.hif_cmd.value = 0
    await bench.tick(10)
    assert dut.trk_trim.value.to_unsigned() == 128, "trim moved during a frame"
    dut.sfd_phase.value = PH_IDLE
    await bench.tick(3)
    assert dut.trk_trim.value.to_unsigned() == 180
    bench.configure(trim_value=5)
    dut.hif_cmd.value = 1 << CMD_TRIM_LOAD
    await bench.tick()
    dut.hif_cmd.value = 0
    await bench.tick(3)
    assert dut.trk_trim.value.to_unsigned() == 20


@cocotb.test()
async def soft_reset_after_lock(dut):
    """A soft reset after lock returns the grid to free running and the oscillator to its start frequency."""
    bench = TrkBench(dut)
    start_word = 12345
    await bench.start(freq_init=start_word)
    gen = rng()
    stream = Stream(bench, lambda n: 200 * np.exp(2j * np.pi * carrier_for_ppm(30.0) * n))
    cocotb.start_soon(stream.run())
    await lock(bench, carrier_for_ppm(30.0), 200, gen)
    dut.sfd_phase.value = PH_ACCUM
    await bench.tick(300)
    assert bench.status(0) >> 16 & 1, "not locked"
    dut.srst.value = 1
    await bench.tick(4)
    dut.srst.value = 0
    dut.sfd_phase.value = PH_IDLE
    mark = len(stream.words)
    await bench.tick(1)
    assert not bench.status(0) >> 16 & 1, "still locked after the soft reset"
    await bench.tick(20)
    assert bench.nco_freq() == start_word
    words = [w for w in stream.words[mark + 6 :] if True]
    assert all(w["vld"] for w in words), "output not valid after the soft reset"
    taps = [w["tap"] for w in words]
    assert all(b == (a + 8) % bench.period for a, b in zip(taps, taps[1:]))


@cocotb.test()
async def zk_in_the_cycle_of_the_coarse_load(dut):
    """A z_k that reaches the tracker in the cycle in which the coarse frequency is loaded comes from a
    window on the old grid and frequency, and must be dropped like the z_k after it. With ZK_SKIP 0 and
    one fine pair, such a z_k taken into the ring pairs with the fourth good one and throws the fine step
    off, which is how a POLL at 0 ppm after empty receive windows locked off frequency."""
    bench = TrkBench(dut)
    await bench.start(zk_skip=0, fine_pairs_log2=0)
    gen = rng()
    freq_true = carrier_for_ppm(2.0)
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    await detect(bench, freq_true, 100, gen)
    dut.sfd_phase.value = PH_LOCK
    estimator = dut.u_trk.u_est
    assert await wait_for(bench, estimator.freq_load, 400), "no coarse frequency load"
    await send_zk(bench, gen.random(), gap=1)
    await bench.tick(bench.period // 8 + 14)

    bench.phase0 = gen.random()
    bench.sent = []
    done_after = None
    for index in range(8):
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0005)
        if done_after is None and bench.status(0) >> 17 & 1:
            done_after = index + 1
    error_ppm = (bench.nco_freq() / 2**32 - freq_true) / carrier_for_ppm(1.0)
    dut._log.info("fine decision after %s good z_k, oscillator %+.3f ppm from the carrier", done_after, error_ppm)
    assert done_after == 3, f"fine decision after {done_after} good z_k, expected 3 (2 in the ring and 1 pair)"
    assert abs(error_ppm) < 0.5, f"oscillator {error_ppm:+.3f} ppm from the carrier"


def timing_model(block, first=True, drifts=None):
    """Correction of one block of the timing loop in 2^-8 sample, from the arithmetic of the design
    manual, with the latched drift of each window in 2^-8 sample (zero unless given). None when the
    block is too weak."""
    lead = max(abs(block[0][0]) | abs(block[0][1]), 1).bit_length() - 1
    shift = max(0, lead - 10)
    drifts = drifts or [0] * len(block)

    def scaled(value):
        return max(-32768, min(32767, value >> shift))

    sum_p = sum_z = sum_e = sum_w = 0
    for words, drift in zip(block, drifts):
        zi, zq, di, dq, ni, nq = (scaled(v) for v in words)
        sum_p += zi * di + zq * dq
        sum_z += zi * zi + zq * zq
        sum_e += zi * zi + zq * zq - ni * ni - nq * nq
        sum_w += (zi * zi + zq * zq - ni * ni - nq * nq) * drift
    if sum_e <= 0 or sum_e <= sum_z >> 3:
        return None
    num = 140 * sum_p + sum_w
    quotient = 1023 if abs(num) >= sum_e << 10 else abs(num) // sum_e
    x = -quotient if num < 0 else quotient
    # the loop holds the pulse a quarter sample early in the window
    full = -x - 64
    c = full if first else full >> 2
    return max(-256, min(256, c))


async def timing_run(dut, offset, noise=0.0, noisy=None):
    """Four fine-stage z_k whose window halves say the pulse lies offset samples from the window centre."""
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()
    bench.timing = {"ratio": 1.82 * offset, "noise": noise, "noisy": noisy or {}, "sent": []}
    stream = Stream(bench, lambda n: 300 * np.exp(0.3j) + 0 * n)
    cocotb.start_soon(stream.run())
    first = []

    async def first_correction():
        while not first:
            await FallingEdge(dut.clk)
            if bench.status(0) >> 20 & 0xF:
                first.append(signed(bench.status(3) >> 24, 8))

    watch = cocotb.start_soon(first_correction())
    await bench.tick(30)
    await lock(bench, 0.0, 100, gen)
    await bench.tick(200)
    watch.cancel()
    skip = bench.config["zk_skip"]
    block = bench.timing["sent"][skip:skip + 4]
    expected = timing_model(block)
    count = bench.status(0) >> 20 & 0xF
    last = first[0] if first else None
    lock_word = next(i for i, w in enumerate(stream.words) if w["lock"])
    slips = [(i, w["dir"]) for i, w in enumerate(stream.words[:lock_word]) if w["slip"]]
    bench.placed = [(i, w["dir"]) for i, w in enumerate(stream.words) if w["slip"] and i >= lock_word]
    dut._log.info("offset %+.2f: expected correction %s (2^-8 sample), status %d corrections, last %s (2^-6), "
                  "slips %s in the lock phase, %s after the fine step at word %d", offset, expected, count,
                  "none" if last is None else last, slips, bench.placed, lock_word)
    return bench, expected, count, last, slips


def expected_placement(bench, drift):
    """Slips after the fine step: one repeat when the rate is zero or positive and d, in samples, is zero
    or more (Sample timing)."""
    return [False] if bench.nco_freq() >= 0 and drift >= 0 else []


@cocotb.test()
async def timing_loop_late_pulse(dut):
    """A pulse 0.75 sample late in the peak window: the first block moves d a sample below the quarter-sample
    target, which drops one sample at once, and the placement after the fine step repeats one when d and
    the rate are not negative."""
    bench, expected, count, last, slips = await timing_run(dut, 0.75)
    assert expected is not None and count >= 1, "no correction"
    assert abs(last - (expected >> 2)) <= 1, f"correction {last} (2^-6 sample), expected {expected >> 2}"
    assert len(slips) == 1 and slips[0][1], f"slips {slips}, expected one drop"
    placed = [direction for _, direction in bench.placed]
    assert placed == expected_placement(bench, expected / 256 + 1), f"slips after the fine step {bench.placed}"


@cocotb.test()
async def timing_loop_early_pulse(dut):
    """A pulse 0.3 sample early, near the quarter-sample target: d moves to +0.05 with no slip in the lock
    phase, and the placement after the fine step repeats one sample when the rate is not negative."""
    bench, expected, count, last, slips = await timing_run(dut, -0.3)
    assert expected is not None and count >= 1, "no correction"
    assert abs(last - (expected >> 2)) <= 1, f"correction {last} (2^-6 sample), expected {expected >> 2}"
    assert not slips, f"slips {slips}"
    placed = [direction for _, direction in bench.placed]
    assert placed == expected_placement(bench, expected / 256), f"slips after the fine step {bench.placed}"


@cocotb.test()
async def timing_loop_weak_block(dut):
    """A block whose noise window holds as much energy as the peak window makes no correction."""
    bench, expected, count, last, slips = await timing_run(dut, 0.75, noise=1.0)
    assert expected is None and count == 0 and last is None, f"{count} corrections from a block without signal"
    assert not slips and not bench.placed, f"slips {slips} and {bench.placed}"


@cocotb.test()
async def timing_loop_noisy_window(dut):
    """A second block in which one noise window holds more energy than its peak window, with the drift
    latched after the first correction: the correction follows the model and does not saturate."""
    skip = 2
    noisy_index = skip + 5
    bench, first, count, _, slips = await timing_run(dut, -0.3, noisy={noisy_index: 1.2})
    assert first is not None and count == 2, f"{count} corrections, expected two"
    block = bench.timing["sent"][skip + 4:skip + 8]
    # each window of the second block pairs with the drift before or after the first correction
    bounds = []
    for mask in range(16):
        drifts = [first if mask >> k & 1 else 0 for k in range(4)]
        bounds.append(timing_model(block, first=False, drifts=drifts))
    assert None not in bounds, "model block too weak"
    low, high = min(bounds) >> 2, max(bounds) >> 2
    last = signed(bench.status(3) >> 24, 8)
    dut._log.info("second correction %d (2^-6 sample), model %d to %d", last, low, high)
    assert low - 1 <= last <= high + 1, f"second correction {last} (2^-6 sample) outside the model's {low} to {high}"
    assert not slips, f"slips {slips}"
    assert [direction for _, direction in bench.placed] in ([], [False]), f"slips after the fine step {bench.placed}"


async def deadline_run(dut, strong, expected, npre=64):
    """z_k that all fall within the settle time of the coarse load leave no fine pair, and the lock exits
    on the coarse estimate at the W-th z_k after the coarse step."""
    bench = TrkBench(dut)
    await bench.start()
    dut.cfg_frm.value = frame_word(npre=npre)
    gen = rng()
    freq_true = carrier_for_ppm(7.0)
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    dut.acq_det_strong.value = int(strong)
    await detect(bench, freq_true, 100, gen)
    dut.acq_det_strong.value = 0
    dut.sfd_phase.value = PH_LOCK
    estimator = dut.u_trk.u_est
    assert await wait_for(bench, estimator.freq_load, 400), "no coarse frequency load"
    await bench.tick(2)
    coarse = bench.nco_freq()
    for _ in range(expected - 1):
        await send_zk(bench, gen.random(), gap=3)
    await bench.tick(30)
    assert not bench.status(0) >> 17 & 1, f"lock before the deadline of {expected} z_k"
    await send_zk(bench, gen.random(), gap=3)
    await bench.tick(80)
    assert bench.status(0) >> 17 & 1, f"no lock at the deadline of {expected} z_k"
    assert dut.trk_ppm_src.value.to_unsigned() == SRC_COARSE, "estimate source not the coarse stage"
    assert bench.nco_freq() == coarse, "oscillator moved at a lock without a fine estimate"


@cocotb.test()
async def lock_exits_on_coarse_at_deadline(dut):
    """Reset settings: W = ZK_SKIP + 2 x 4 + D + M + 3 = 21 z_k."""
    await deadline_run(dut, False, rx.lock_deadline(zk_skip=2, blocks=2, block_len=4, lag=4, pairs=4))


@cocotb.test()
async def lock_exits_on_coarse_after_strong_detection(dut):
    """After a strong detection on a preamble under 48 symbols: W = 0 + 1 x 1 + 1 + 1 + 3 = 6 z_k."""
    await deadline_run(dut, True, rx.lock_deadline(zk_skip=0, blocks=1, block_len=1, lag=1, pairs=1), npre=32)


@cocotb.test()
async def lock_exits_on_coarse_after_strong_detection_long_preamble(dut):
    """After a strong detection on a preamble of 48 symbols or more, eight consecutive pairs:
    W = 0 + 1 x 1 + 1 + 8 + 3 = 13 z_k."""
    await deadline_run(dut, True, rx.lock_deadline(zk_skip=0, blocks=1, block_len=1, lag=1, pairs=8), npre=48)


async def strong_lock_run(dut, npre, outlier, **config):
    """A strong detection with the coarse estimate 3 ppm off, then z_k from the carrier model with one
    z_k near the start of the fine stage moved by an outlier. Returns the fine estimate's offset from
    the carrier in ppm and the z_k sent up to the lock."""
    bench = TrkBench(dut)
    await bench.start(**config)
    dut.cfg_frm.value = frame_word(npre=npre)
    gen = rng()
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    await bench.tick(30)
    freq_true = carrier_for_ppm(6.0)
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    dut.acq_det_strong.value = 1
    await detect(bench, freq_true + carrier_for_ppm(3.0), 100, gen)
    dut.acq_det_strong.value = 0
    dut.sfd_phase.value = PH_LOCK
    await bench.tick(400)
    bench.phase0 = gen.random()
    bench.sent = []
    # the outlier is the second z_k of the fine stage
    bench.zk_extra = {1: outlier}
    for _ in range(LOCK_ZK_MAX):
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0005)
        if bench.status(0) >> 17 & 1:
            break
    assert bench.status(0) >> 17 & 1, "no lock"
    await bench.tick(200)
    assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE, "estimate source not the fine stage"
    return (fine_word(bench) / 2**32 - freq_true) / carrier_for_ppm(1.0), len(bench.sent)


@cocotb.test()
async def strong_lock_takes_consecutive_pairs(dut):
    """On a preamble of 48 symbols or more the pairs of a strong detection add up to the angle over eight
    symbols, so a z_k 0.02 turn off inside the stage cancels and the estimate stays within 0.1 ppm, where
    the one pair that holds it would be 3 ppm off."""
    error_ppm, count = await strong_lock_run(dut, 64, 0.02)
    dut._log.info("fine estimate %+.3f ppm from the carrier after %d z_k", error_ppm, count)
    assert abs(error_ppm) < 0.1, f"fine estimate {error_ppm:+.3f} ppm off"
    assert count >= 9, f"lock after {count} z_k, before eight pairs"


@cocotb.test()
async def strong_lock_takes_consecutive_pairs_short_settings(dut):
    """The short-preamble settings (FINE_PAIRS 0, ZK_SKIP 0) leave the consecutive phase of a strong
    detection on a long preamble in place."""
    error_ppm, count = await strong_lock_run(dut, 64, 0.02, fine_pairs_log2=0, zk_skip=0)
    dut._log.info("fine estimate %+.3f ppm from the carrier after %d z_k", error_ppm, count)
    assert abs(error_ppm) < 0.1, f"fine estimate {error_ppm:+.3f} ppm off"
    assert count >= 9, f"lock after {count} z_k, before eight pairs"


@cocotb.test()
async def strong_lock_takes_one_pair_on_short_preamble(dut):
    """Under 48 symbols a strong detection locks on one pair over consecutive symbols, so the same
    outlier moves the estimate by its own turn over one symbol (3 ppm, against 0.1 ppm rms of the
    pair's noise)."""
    error_ppm, count = await strong_lock_run(dut, 47, 0.02)
    expected = 0.02 / 508 / carrier_for_ppm(1.0)
    dut._log.info("fine estimate %+.3f ppm from the carrier after %d z_k, %+.3f expected", error_ppm, count,
                  expected)
    assert abs(error_ppm - expected) < 0.4, f"fine estimate {error_ppm:+.3f} ppm off, {expected:+.3f} expected"


@cocotb.test()
async def fine_pairs_after_last_correction(dut):
    """The z_k of the timing blocks carry a large phase error each. A fine pair that took one of them, or
    straddled a correction, would put the oscillator ppm off, so the lock shows that every pair comes from
    the z_k after the second correction."""
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()
    bench.timing = {"ratio": 1.82 * 0.75, "noise": 0.0, "noisy": {}, "sent": []}
    skip = bench.config["zk_skip"]
    bench.zk_extra = {skip + k: (0.12 if k % 2 else -0.12) for k in range(8)}
    stream = Stream(bench, lambda n: 300 * np.exp(0.3j) + 0 * n)
    cocotb.start_soon(stream.run())
    await bench.tick(30)
    freq_true = carrier_for_ppm(5.0)
    coarse, fine = await lock(bench, freq_true, 100, gen)
    corrections = bench.status(0) >> 20 & 0xF
    error_ppm = (fine / 2**32 - freq_true) / carrier_for_ppm(1.0)
    dut._log.info("%d corrections, %d z_k to the lock, fine oscillator %+.3f ppm from the carrier", corrections,
                  len(bench.sent), error_ppm)
    assert corrections == 2, f"{corrections} timing corrections, expected two"
    # a z_k whose window took the slip of a correction is neither measured nor paired
    assert skip + 16 <= len(bench.sent) <= skip + 18, f"lock after {len(bench.sent)} z_k"
    assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE
    assert abs(error_ppm) < 0.5, f"fine estimate {error_ppm:+.3f} ppm off"


@cocotb.test()
async def fine_reach_at_long_symbols(dut):
    """P = 1016 takes D = 2, which spans as many samples as D = 4 at P = 508: a coarse estimate 12 ppm off,
    beyond the 9.5 ppm of D = 4 at this length, is still corrected."""
    bench = TrkBench(dut)
    await bench.start()
    dut.cfg_frm.value = frame_word(llog2=3)
    bench.period = 127 << 3
    gen = rng()
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    await bench.tick(30)
    freq_true = carrier_for_ppm(-20.0)
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    await detect(bench, freq_true + carrier_for_ppm(12.0), 100, gen, segment=bench.period // 2)
    dut.sfd_phase.value = PH_LOCK
    await bench.tick(400)
    coarse = bench.nco_freq()
    bench.phase0 = gen.random()
    bench.sent = []
    for _ in range(LOCK_ZK_MAX):
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0005, gap=127)
        if bench.status(0) >> 17 & 1:
            break
    assert bench.status(0) >> 17 & 1, "no lock"
    await bench.tick(200)
    coarse_ppm = (coarse / 2**32 - freq_true) / carrier_for_ppm(1.0)
    error_ppm = (bench.nco_freq() / 2**32 - freq_true) / carrier_for_ppm(1.0)
    dut._log.info("coarse %+.2f ppm off, fine %+.3f ppm off after %d z_k", coarse_ppm, error_ppm, len(bench.sent))
    assert abs(coarse_ppm) > 10, "coarse estimate not far enough off to need the reach"
    assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE
    assert abs(error_ppm) < 0.5, f"fine estimate {error_ppm:+.3f} ppm off"


@cocotb.test()
async def fit_bound_at_minus_10_db(dut):
    """Model bound of the clock-offset method: the z_k that the lock schedule and the accumulation steps
    leave in the fit of a 64-symbol preamble, the slope error at the 0.25 rad a z_k seen at -10 dB per
    pulse, and the fit itself over frames at -10 dB at 0 and +-80 ppm relative."""
    del dut
    bounds = {d: rx.fit_slope_error_ppm(rx.fit_indices(d), 0.25) for d in (8, 9, 10)}
    late = rx.fit_slope_error_ppm(rx.fit_indices(9, lock_symbols=rx.lock_deadline()), 0.25)
    counts = {d: len(rx.fit_indices(d)) for d in (8, 9, 10)}
    cocotb.log.info("fit bound %s ppm rms over %s z_k, at the deadline %.4f ppm", bounds, counts, late)
    assert rx.lock_length() == 20 and rx.lock_deadline() == 21
    assert min(counts.values()) >= 40 and len(rx.fit_indices(9, lock_symbols=rx.lock_deadline())) >= 40
    assert max(bounds.values()) < 0.08 and late < 0.08
    for ppm, detections, fits, share, rms, rms_all in rx.fit_bound():
        values, frames = np.unique(fits, return_counts=True)
        cocotb.log.info("%+d ppm, detection at %s: fitted z_k %s in %s frames, %.1f %% full, %.4f ppm rms over the full "
                        "fits, %.4f ppm over every estimate", ppm, detections, values.tolist(), frames.tolist(),
                        share * 100, rms, rms_all)
        # the specification's 0.1 ppm holds for every full fit, and a detection by symbol 10 gives one
        if 10 >= max(detections):
            assert values.min() >= 39 and share > 0.95 and rms < 0.1, f"{ppm:+d} ppm: {share:.1%} full, {rms:.4f} ppm"


@cocotb.test()
async def lock_at_deadline_on_pairs_taken(dut):
    """Two of four pairs are taken, then every window takes a slip. At the deadline the lock takes the
    mean of the two pairs, not the coarse estimate."""
    bench = TrkBench(dut)
    await bench.start()
    gen = rng()
    freq_true = carrier_for_ppm(9.0)
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    await detect(bench, freq_true + carrier_for_ppm(3.0), 100, gen)
    dut.sfd_phase.value = PH_LOCK
    await bench.tick(400)
    coarse = bench.nco_freq()
    bench.phase0 = gen.random()
    bench.sent = []
    skip = bench.config["zk_skip"]
    for _ in range(skip + 4 + 2):
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0005)
    dut.u_trk.window_slip.value = Force(1)
    deadline = rx.lock_deadline()
    while len(bench.sent) < deadline + 2 and not bench.status(0) >> 17 & 1:
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0005)
    dut.u_trk.window_slip.value = Release()
    await bench.tick(200)
    coarse_ppm = (coarse / 2**32 - freq_true) / carrier_for_ppm(1.0)
    error_ppm = (bench.nco_freq() / 2**32 - freq_true) / carrier_for_ppm(1.0)
    dut._log.info("lock after %d z_k, coarse %+.2f ppm off, lock %+.3f ppm off", len(bench.sent), coarse_ppm,
                  error_ppm)
    assert bench.status(0) >> 17 & 1, "no lock"
    assert len(bench.sent) == deadline, f"lock after {len(bench.sent)} z_k, deadline {deadline}"
    assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE, "lock not on the pairs taken"
    assert abs(coarse_ppm) > 1.5 and abs(error_ppm) < 0.5, "lock not on the mean of the pairs"
