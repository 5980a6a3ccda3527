import random

import cocotb
import numpy as np
from cocotb.handle import Force, Release

from npl_model import rx
from test_trk import PH_LOCK, PH_SEARCH, SRC_FINE, Stream, carrier_for_ppm, carrier_phase, detect, window_time
from trk_bench import TrkBench, frame_word

PHASE_NAMES = {True: "single, strong", False: "single, not strong"}
# window halves that put the pulse 0.3 sample after the window centre, and a noise window at a tenth of z
PULSE_OFFSET = 0.3
NOISE_SHARE = 0.1
ZK_NOISE_TURNS = 0.0005
ZK_AMPLITUDE = 1.5e6


def rng():
    return np.random.default_rng(random.getrandbits(32))


def drive_zk(bench, phase_turns):
    """Present one z_k with its window halves and noise window for the next cycle."""
    dut = bench.dut
    value = ZK_AMPLITUDE * np.exp(2j * np.pi * phase_turns)
    diff = 1.82 * PULSE_OFFSET * value
    noise = NOISE_SHARE * value * np.exp(0.7j)
    for name, word in (("sfd_zk_i", value.real), ("sfd_zk_q", value.imag), ("sfd_zk_diff_i", diff.real),
                       ("sfd_zk_diff_q", diff.imag), ("sfd_zk_noise_i", noise.real), ("sfd_zk_noise_q", noise.imag)):
        getattr(dut, name).value = int(round(word)) & 0x3FFFFF
    dut.sfd_zk_split.value = 1
    dut.sfd_zk_commit.value = 0
    dut.sfd_zk_vld.value = 1


async def lock_time_run(dut, k, llog2, strong, npre=16, ppm=20.0, zk_phase=None, limit=3000, slipped=None):
    """A detection, then z_k every P/8 cycles from the carrier model, the first zk_phase cycles after
    acq_det, with the short-preamble settings. The window of the kept z_k of index slipped (counted from
    the first that arrives P/8 + 14 cycles after the coarse load) takes a slip. Returns the cycles from
    acq_det to trk_lock and the bench, with the cycles of the timing corrections (from acq_det) in
    bench.corrections."""
    bench = TrkBench(dut)
    await bench.start(fine_pairs_log2=0, zk_skip=0)
    period = k << llog2
    bench.period = period
    dut.cfg_frm.value = frame_word(k=k, llog2=llog2, npre=npre)
    gen = rng()
    symbol = period / 8
    zk_phase = gen.uniform(0, symbol) if zk_phase is None else zk_phase
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    await bench.tick(30)
    freq_true = carrier_for_ppm(ppm)
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    dut.acq_det_strong.value = int(strong)
    # the search segment is half the symbol at P = 992 and 1016
    det_cycle = bench.cycle
    await detect(bench, freq_true, 100, gen, segment=period // 2 if period > 508 else None)
    dut.acq_det_strong.value = 0
    dut.sfd_phase.value = PH_LOCK
    phase0 = gen.random()
    due = {det_cycle + int(np.floor(zk_phase + n * symbol)) for n in range(limit // int(symbol) + 2)}
    bench.corrections = []
    estimator = dut.u_trk.u_est
    lock = None
    load = None
    kept = 0
    forced = False
    while lock is None:
        assert bench.cycle - det_cycle < limit, f"no trk_lock within {limit} cycles of acq_det"
        if forced:
            dut.u_trk.window_slip.value = Release()
            forced = False
        if bench.cycle in due:
            phase = carrier_phase(bench, freq_true, phase0, window_time(bench)) + gen.normal(0, ZK_NOISE_TURNS)
            drive_zk(bench, phase)
            if load is not None and bench.cycle - det_cycle >= load + int(np.ceil(symbol)) + 14:
                if kept == slipped:
                    dut.u_trk.window_slip.value = Force(1)
                    forced = True
                kept += 1
        else:
            dut.sfd_zk_vld.value = 0
        await bench.tick()
        if load is None and estimator.freq_load.value:
            load = bench.cycle - 1 - det_cycle
        if estimator.adjust_vld.value:
            bench.corrections.append(bench.cycle - 1 - det_cycle)
        if dut.trk_lock.value:
            lock = bench.cycle - 1 - det_cycle
    dut.sfd_zk_vld.value = 0
    for _ in range(40):
        await bench.tick()
        if estimator.adjust_vld.value:
            bench.corrections.append(bench.cycle - 1 - det_cycle)
    bench.zk_phase = zk_phase
    bench.fine_ppm = (bench.nco_freq() / 2**32 - freq_true) / carrier_for_ppm(1.0)
    return lock, bench


async def lock_time_check(dut, k, llog2, strong, runs=2):
    """The lock comes within the model's longest time for the phase, no z_k of the lock phase is
    overwritten, the fine estimate holds the carrier, and the block's correction lands with the lock."""
    period = k << llog2
    name = PHASE_NAMES[strong]
    bound = rx.lock_cycles_max(period, name)
    for _ in range(runs):
        lock, bench = await lock_time_run(dut, k, llog2, strong)
        expected = rx.lock_cycles(period, name, bench.zk_phase)
        missed = bench.status(0) >> 19 & 1
        dut._log.info("K %d, P %d, %s: lock %d cycles after acq_det (model %d for z_k phase %.1f, longest %d), "
                      "corrections at %s, fine %+.3f ppm off, z_k missed %d", k, period, name, lock, expected,
                      bench.zk_phase, bound, bench.corrections, bench.fine_ppm, missed)
        assert lock <= bound, f"lock {lock} cycles after acq_det, the model's longest is {bound}"
        assert not missed, "a z_k of the lock phase was overwritten in the hold register"
        assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE, "lock not on the fine estimate"
        assert abs(bench.fine_ppm) < 1.5, f"fine estimate {bench.fine_ppm:+.3f} ppm off"
        assert bench.corrections, "no timing correction"
        assert min(bench.corrections) > lock, f"correction at {bench.corrections}, before the lock at {lock}"


@cocotb.test()
async def lock_time_strong_p124(dut):
    """K = 31, L = 4, strong detection: one timing z_k and one pair over consecutive symbols."""
    await lock_time_check(dut, 31, 2, True)


@cocotb.test()
async def lock_time_single_p124(dut):
    """K = 31, L = 4, FINE_PAIRS 0 after a detection that is not strong: a block of two z_k and a pair
    over D = 2."""
    await lock_time_check(dut, 31, 2, False)


@cocotb.test()
async def lock_time_strong_p248(dut):
    await lock_time_check(dut, 31, 3, True)


@cocotb.test()
async def lock_time_single_p248(dut):
    await lock_time_check(dut, 31, 3, False)


@cocotb.test()
async def lock_time_strong_p496(dut):
    await lock_time_check(dut, 31, 4, True)


@cocotb.test()
async def lock_time_single_p508(dut):
    await lock_time_check(dut, 127, 2, False)


@cocotb.test()
async def lock_time_strong_p992(dut):
    await lock_time_check(dut, 31, 5, True)


@cocotb.test()
async def lock_time_single_p1016(dut):
    await lock_time_check(dut, 127, 3, False)


@cocotb.test()
async def lock_time_consecutive_p124(dut):
    """A strong detection on a 32-symbol length-31 preamble takes eight consecutive pairs. At P = 124 the
    sequencer keeps every z_k of the phase, and the lock comes within the model's longest time."""
    period = 31 << 2
    bound = rx.lock_cycles_max(period, "consecutive")
    lock, bench = await lock_time_run(dut, 31, 2, True, npre=32)
    missed = bench.status(0) >> 19 & 1
    dut._log.info("consecutive phase at P = 124: lock %d cycles after acq_det (model %d, longest %d), "
                  "fine %+.3f ppm off, z_k missed %d", lock, rx.lock_cycles(period, "consecutive", bench.zk_phase),
                  bound, bench.fine_ppm, missed)
    assert lock <= bound, f"lock {lock} cycles after acq_det, the model's longest is {bound}"
    assert not missed, "a z_k of the lock phase was overwritten in the hold register"
    assert abs(bench.fine_ppm) < 0.5, f"fine estimate {bench.fine_ppm:+.3f} ppm off"


async def coarse_load_cycles(dut, k, llog2):
    bench = TrkBench(dut)
    await bench.start()
    period = k << llog2
    bench.period = period
    dut.cfg_frm.value = frame_word(k=k, llog2=llog2, npre=16)
    gen = rng()
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(20)
    det_cycle = bench.cycle
    freq_true = carrier_for_ppm(float(gen.uniform(-80, 80)))
    await detect(bench, freq_true, 100, gen)
    dut.sfd_phase.value = PH_LOCK
    estimator = dut.u_trk.u_est
    while not estimator.freq_load.value:
        assert bench.cycle - det_cycle < 400, "no coarse load"
        await bench.tick()
    cycles = bench.cycle - 1 - det_cycle
    await bench.tick(3)
    error_ppm = (bench.nco_freq() / 2**32 - freq_true) / carrier_for_ppm(1.0)
    return cycles, error_ppm, freq_true / carrier_for_ppm(1.0)


@cocotb.test()
async def coarse_step_from_adjacent_angle(dut):
    """At P = 124 and 248 the coarse frequency is loaded within the model's cycles of acq_det, from the
    adjacent-period angle, on its branch over the whole range of 80 ppm either way. The angle noise of the
    bench's detection is about 1 ppm rms at P = 124, and a wrong branch lies 310 or 620 ppm off."""
    for llog2 in (2, 3):
        for _ in range(3):
            cycles, error_ppm, ppm = await coarse_load_cycles(dut, 31, llog2)
            dut._log.info("P = %d at %+.1f ppm: coarse load %d cycles after acq_det, %+.3f ppm off", 31 << llog2,
                          ppm, cycles, error_ppm)
            assert cycles <= rx.COARSE_CYCLES_SHORT, f"coarse load {cycles} cycles after acq_det"
            assert abs(error_ppm) < 5.0, f"coarse estimate {error_ppm:+.3f} ppm off"


@cocotb.test()
async def lock_timeline_bound(dut):
    """Model of the lock timeline: the longest acq_det to lock of the one-block lock phases over the phase
    of the z_k, clean and with one slipped window, and the latest acq_det in symbols after the first
    preamble chip that a 16-symbol preamble allows with ACC_SKIP 2, and a long one (32 symbols with the
    length-31 code, 48 with the length-127 code) in the consecutive phase (Preamble length)."""
    del dut
    rows = {}
    for k, llog2 in ((31, 2), (31, 3), (31, 4), (31, 5), (127, 2), (127, 3)):
        period = k << llog2
        symbol = period / 8
        long_preamble = 32 if k == 31 else 48
        row = []
        for phase, npre in (("single, strong", 16), ("single, not strong", 16), ("consecutive", long_preamble)):
            for slip in (False, True):
                row.append((rx.lock_cycles_max(period, phase, slip),
                            round(rx.detection_latest(npre, period, phase, slip=slip) / symbol, 1)))
        rows[period] = row
        cocotb.log.info("P = %d: (cycles, latest acq_det in symbols) strong %s, not strong %s, consecutive on %d "
                        "symbols %s, each clean and with a slip", period, row[0:2], row[2:4], long_preamble, row[4:6])
    assert rows == {
        124: [(100, 9.6), (132, 7.6), (116, 8.6), (164, 5.5), (212, 18.4), (244, 16.4)],
        248: [(145, 10.9), (207, 8.9), (176, 9.9), (269, 6.9), (362, 19.9), (424, 17.9)],
        496: [(298, 10.5), (422, 8.5), (360, 9.5), (546, 6.5), (732, 19.5), (856, 17.5)],
        992: [(484, 11.2), (732, 9.2), (492, 11.2), (732, 9.2), (1352, 20.2), (1600, 18.2)],
        508: [(303, 10.5), (430, 8.5), (367, 9.5), (557, 6.5), (748, 35.5), (875, 33.5)],
        1016: [(492, 11.3), (746, 9.3), (500, 11.2), (746, 9.3), (1381, 36.3), (1635, 34.3)],
    }, "model figures differ from the design manual's table"


@cocotb.test()
async def lock_error_before_correction(dut):
    """Model: the one-block lock phases pair z_k whose pulse has not had its timing correction, within
    a sample of the window centre, where the corrected pulse lies 0.75 sample early to 0.25 late. The rms
    lock error of each one-block phase then grows by under 10 % at +12 and -15 dB per pulse with both
    codes (Fine stage)."""
    del dut
    gen = np.random.default_rng(1)
    worst = 0.0
    for code in (127, 31):
        for snr_db in (12.0, -15.0):
            for name, (lag, pairs) in (("single, strong", (1, 1)), ("single, not strong", (2, 1)),
                                       ("consecutive", (1, 8))):
                after = rx.lock_error(gen, code, snr_db, lag, pairs, 20000)
                before = rx.lock_error(gen, code, snr_db, lag, pairs, 20000, corrected=False)
                ratio = np.sqrt(np.mean(before ** 2) / np.mean(after ** 2))
                worst = max(worst, ratio)
                cocotb.log.info("K %d, %+.0f dB, %s: rms lock error %.1f mrad a symbol corrected, %.1f before the "
                                "correction (%.3f)", code, snr_db, name, 1e3 * np.sqrt(np.mean(after ** 2)),
                                1e3 * np.sqrt(np.mean(before ** 2)), ratio)
    assert worst < 1.1, f"lock error before the correction {worst:.3f} times that after it"


@cocotb.test()
async def held_correction_dropped_by_search(dut):
    """A strong lock phase at P = 124 whose block correction is held is left for SEARCH before its lock.
    The held correction is dropped unapplied, and the next lock applies its own block's correction alone,
    in the cycle after the lock pulse."""
    bench = TrkBench(dut)
    await bench.start(fine_pairs_log2=0, zk_skip=0)
    period = 31 << 2
    bench.period = period
    dut.cfg_frm.value = frame_word(k=31, llog2=2, npre=16)
    gen = rng()
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    await bench.tick(30)
    freq_true = carrier_for_ppm(15.0)
    estimator = dut.u_trk.u_est
    corrections = []
    locks = []

    async def receive(cycles, zk_until):
        dut.sfd_phase.value = PH_SEARCH
        await bench.tick(20)
        dut.acq_det_strong.value = 1
        start = bench.cycle
        await detect(bench, freq_true, 100, gen)
        dut.acq_det_strong.value = 0
        dut.sfd_phase.value = PH_LOCK
        phase0 = gen.random()
        due = {start + int(np.floor(3.0 + n * period / 8)) for n in range(40) if 3.0 + n * period / 8 < zk_until}
        while bench.cycle - start < cycles and not locks:
            if bench.cycle in due:
                drive_zk(bench, carrier_phase(bench, freq_true, phase0, window_time(bench)))
            else:
                dut.sfd_zk_vld.value = 0
            await bench.tick()
            if estimator.adjust_vld.value:
                corrections.append(bench.cycle)
            if dut.trk_lock.value:
                locks.append(bench.cycle)
        dut.sfd_zk_vld.value = 0

    # the first kept z_k arrives 65 cycles after acq_det, and its correction is ready 24 cycles after its
    # take; the next z_k, which would close the pair, is not sent
    await receive(100, 70)
    held = int(estimator.u_timing.held.value)
    dut._log.info("100 cycles into the first lock phase: locks %s, corrections %s, correction held %d", locks,
                  corrections, held)
    assert not locks and not corrections, "lock or correction within the first lock phase"
    assert held, "the block's correction is not held"
    dut.sfd_phase.value = PH_SEARCH
    await bench.tick(5)
    assert not int(estimator.u_timing.held.value), "the held correction survived the return to SEARCH"
    await receive(400, 400)
    for _ in range(40):
        await bench.tick()
        if estimator.adjust_vld.value:
            corrections.append(bench.cycle)
    dut._log.info("second receive: lock at %s, corrections at %s", locks, corrections)
    assert locks, "no lock in the second receive"
    assert corrections == [locks[0] + 1], f"corrections at {corrections}, expected one after the lock at {locks[0]}"


async def lock_slip_check(dut, k, llog2, strong):
    """With one slipped window among the first three kept z_k, the lock still comes on a fine pair and
    within the model's longest time with a slip."""
    period = k << llog2
    name = PHASE_NAMES[strong]
    bound = rx.lock_cycles_max(period, name, slip=True)
    for slipped in range(3):
        lock, bench = await lock_time_run(dut, k, llog2, strong, slipped=slipped)
        expected = rx.lock_cycles(period, name, bench.zk_phase, slipped)
        dut._log.info("K %d, P %d, %s, kept z_k %d slipped: lock %d cycles after acq_det (model %d, longest %d), "
                      "fine %+.3f ppm off", k, period, name, slipped, lock, expected, bound, bench.fine_ppm)
        assert lock <= bound, f"lock {lock} cycles after acq_det, the model's longest with a slip is {bound}"
        assert dut.trk_ppm_src.value.to_unsigned() == SRC_FINE, "lock not on a fine pair"
        assert abs(bench.fine_ppm) < 1.5, f"fine estimate {bench.fine_ppm:+.3f} ppm off"


@cocotb.test()
async def lock_time_strong_with_slip_p508(dut):
    await lock_slip_check(dut, 127, 2, True)


@cocotb.test()
async def lock_time_single_with_slip_p124(dut):
    await lock_slip_check(dut, 31, 2, False)
