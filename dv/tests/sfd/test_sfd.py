import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from sfd_bench import (CIR_TAPS, DEFAULT_SFD, DEFS, MF_DATA, MF_STS, PH, SfdBench, reference_timestamp)

ST_OK = DEFS["NPL_ST_OK"]
ST_SFD_TIMEOUT = DEFS["NPL_ST_SFD_TIMEOUT"]
ST_PHR_ERROR = DEFS["NPL_ST_PHR_ERROR"]
BANK_PRE = 0
BANK_STS = 1
END_WAIT = DEFS["NPL_SFD_END_WAIT"]


async def wait_for(dut, predicate, limit, what):
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if predicate():
            return
    raise AssertionError(f"timed out waiting for {what}")


async def lock(bench):
    dut = bench.dut
    await bench.pulse("rrc_rx_arm")
    assert int(dut.sfd_phase.value) == PH["SEARCH"]
    assert not int(dut.sfd_frame_active.value)
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    await bench.pulse("acq_det")
    assert int(dut.sfd_phase.value) == PH["LOCK"]
    assert int(dut.sfd_frame_active.value)
    dut.trk_lock.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["ACCUM"]


def expected_commits(classes, skip, sfd_len):
    commits = []
    for index, cls in enumerate(classes):
        if index < skip:
            commits.append(0)
        elif index == len(classes) - 1:
            commits.append(0)
        else:
            commits.append(int(cls == 1))
    return commits


async def preamble_run_done(dut, bench, ppm, fp_tap, fp_frac):
    """The clock-offset estimate, then the preamble run's first path."""
    dut.trk_ppm.value = ppm & 0xFFFF
    await bench.pulse("trk_ppm_vld")
    dut.fp_tap.value = fp_tap
    dut.fp_frac.value = fp_frac & 0x7F
    dut.fp_bank.value = BANK_PRE
    await bench.pulse("fp_done")


def slip_sigma(bench, time):
    delay = (bench.fields["SLIP_DELAY"] + 1) * 1024
    # a dropped sample (direction 1) moves every later grid sample one sample later
    return sum((1 if direction else -1) for slip_time, direction in bench.slip_cycles if time >= slip_time + delay)


async def frame(dut, preamble, slip_at=None, ppm=0, fp_tap=63, fp_frac=-17, sfd=DEFAULT_SFD, nsts=1, data=6,
                gap_prob=0.0, sym_len=508, phr_error=False, slip_before_grid=None, joint=True, sts_tap=61,
                sts_frac=22, end_first=False, in_wait=None, peak_tap=64, flight=0, sts_lead=0, source_joint=None):
    bench = SfdBench(dut, sym_len=sym_len, sfd=sfd, nsts=nsts, rx_lat=20000, ant_delay=300, peak_tap=peak_tap)
    await bench.start()
    await lock(bench)
    if slip_before_grid is not None:
        # a slip that the grid of the first beat already holds, through the fill of the realigner
        dut.trk_slip_dir.value = slip_before_grid
        await bench.pulse("trk_slip")
        await ClockCycles(dut.clk, 12)
        await FallingEdge(dut.clk)
    skip = bench.fields["ACC_SKIP"]
    classes = [1] * (skip + preamble) + list(sfd)
    record = await bench.play_symbols(classes, slip_at=slip_at, gap_prob=gap_prob, flight=flight)
    assert len(record) == len(classes), f"stream stopped after {len(record)} of {len(classes)} symbols"
    assert int(dut.sfd_mf_mode.value) == MF_STS and int(dut.sfd_phase.value) == PH["STS"]

    # commits and peak-window sums
    want = expected_commits(classes, skip, len(sfd))
    assert bench.commits == want, f"commits {bench.commits} expected {want}"
    committed = [z for z in bench.zk if z[2]]
    assert all((z[0], z[1]) == (2 * 900, -2 * 400) for z in committed), f"committed sums {committed[:3]}"
    await ClockCycles(dut.clk, max(0, 4 - flight))
    await FallingEdge(dut.clk)
    dets = [e for e in bench.events if e[1] == "sfd_sfd_det"]
    starts = [e for e in bench.events if e[1] == "sfd_fp_start"]
    assert len(dets) == 1 and len(starts) == 1 and starts[0][2] == BANK_PRE
    assert starts[0][0] == dets[0][0] + 2, "preamble run not started two cycles after the match"

    # the clock offset and the preamble run, after which the timestamp still waits for the STS run
    await preamble_run_done(dut, bench, ppm, fp_tap, fp_frac)
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    assert not [e for e in bench.events if e[1] == "sfd_ts_vld"], "timestamp before the STS run"
    for index, entry in enumerate(record):
        entry["commit"] = want[index]
        entry["match"] = index == len(record) - 1
        entry["sigma"] = slip_sigma(bench, entry["time"])
    source = joint if source_joint is None else source_joint
    if source:
        expected = reference_timestamp(record, bench.fields, bench.sym_len, sts_tap, sts_frac, ppm)
    else:
        expected = reference_timestamp(record, bench.fields, bench.sym_len, fp_tap, fp_frac, ppm)

    # sts symbols, then the gap, then data
    stat = int(dut.sfd_stat.value)
    assert (stat >> 8) & 0xFF == sum(want), "commit count in the status word"
    await ClockCycles(dut.clk, CIR_TAPS // 8 - 10 - sts_lead)
    await FallingEdge(dut.clk)
    await bench.play_mode(CIR_TAPS, nsts - 1, MF_STS, first=CIR_TAPS - 8 * sts_lead)
    assert int(dut.sfd_phase.value) == PH["STS"] or nsts == 1, "the STS phase ended a symbol early"
    await bench.play_mode(CIR_TAPS, 1, MF_STS)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["DATA"] and int(dut.sfd_mf_mode.value) == MF_DATA
    await ClockCycles(dut.clk, 14)
    await FallingEdge(dut.clk)
    starts = [e for e in bench.events if e[1] == "sfd_fp_start"]
    assert len(starts) == 2 and starts[1][2] == BANK_STS, "no first-path run on the STS bank"
    if not end_first:
        await sts_run_result(bench, joint, sts_tap, sts_frac, expected, source)
    await bench.play_mode(128, data, MF_DATA)
    await FallingEdge(dut.clk)
    marks = [e for e in bench.events if e[1] == "sfd_data_sym"]
    assert len(marks) == data, f"{len(marks)} data symbol marks for {data}"
    if phr_error:
        dut.pay_rx_phr_ok.value = 0
        await bench.pulse("pay_rx_phr_vld")
    else:
        await bench.pulse("pay_rx_done")
    end_cycle = bench.cycle
    status = ST_PHR_ERROR if phr_error else ST_OK
    if end_first:
        # the frame is over, and its end waits in IDLE for the timestamp
        await ClockCycles(dut.clk, 30)
        await FallingEdge(dut.clk)
        assert not [e for e in bench.events if e[1] == "sfd_rx_end"], "end of receive before the timestamp"
        assert int(dut.sfd_end_wait.value) and int(dut.sfd_phase.value) == PH["IDLE"]
        if in_wait in ("rrc_abort", "srst", "rrc_rx_stop"):
            await bench.pulse(in_wait)
            await ClockCycles(dut.clk, END_WAIT + 40)
            await FallingEdge(dut.clk)
            assert not [e for e in bench.events if e[1] in ("sfd_rx_end", "sfd_ts_vld")], "end after a stop"
            assert not int(dut.sfd_end_wait.value)
            await bench.pulse("rrc_rx_arm")
            assert int(dut.sfd_phase.value) == PH["SEARCH"], "no arm after the stop"
            return bench
        if in_wait == "guard":
            # no STS run result: the guard takes the preamble run's first path
            guard = reference_timestamp(record, bench.fields, bench.sym_len, fp_tap, fp_frac, ppm)
            await wait_for(dut, lambda: any(e[1] == "sfd_rx_end" for e in bench.events), END_WAIT + 40, "end")
            stamps = [e for e in bench.events if e[1] == "sfd_ts_vld"]
            ends = [e for e in bench.events if e[1] == "sfd_rx_end"]
            assert len(stamps) == 1 and stamps[0][0] == end_cycle + END_WAIT + 8, f"timestamp {stamps} end {end_cycle}"
            assert int(dut.sfd_ts.value) == guard and not int(dut.sfd_ts_joint.value), "timestamp of the guard"
            assert len(ends) == 1 and ends[0][0] == end_cycle + END_WAIT + 9 and ends[0][3] == status
        else:
            result = await sts_run_result(bench, joint, sts_tap, sts_frac, expected)
            await FallingEdge(dut.clk)
            ends = [e for e in bench.events if e[1] == "sfd_rx_end"]
            assert len(ends) == 1 and ends[0][0] == result + 9, f"end {ends} for an STS run result at {result}"
            assert ends[0][3] == status
    else:
        await FallingEdge(dut.clk)
        ends = [e for e in bench.events if e[1] == "sfd_rx_end"]
        assert len(ends) == 1 and ends[0][0] == end_cycle and ends[0][3] == status, f"ends {ends} end {end_cycle}"
    assert int(dut.sfd_phase.value) == PH["IDLE"] and not int(dut.sfd_frame_active.value)
    assert not int(dut.sfd_end_wait.value)
    return bench


async def sts_run_result(bench, joint, sts_tap, sts_frac, expected, source=None):
    """Gives the STS run's result and checks the timestamp that follows it and its source, the joint run's
    unless source says otherwise; returns the result's cycle."""
    dut = bench.dut
    dut.fp_tap.value = sts_tap
    dut.fp_frac.value = sts_frac & 0x7F
    dut.fp_bank.value = BANK_STS
    dut.fp_joint.value = int(joint)
    await bench.pulse("fp_done")
    result = bench.cycle
    dut.fp_joint.value = 0
    await wait_for(dut, lambda: any(e[1] == "sfd_ts_vld" for e in bench.events), 40, "timestamp")
    stamps = [e for e in bench.events if e[1] == "sfd_ts_vld"]
    assert len(stamps) == 1 and stamps[0][0] == result + 8, f"timestamp at {stamps} for a result at {result}"
    got = int(dut.sfd_ts.value)
    assert got == expected, f"timestamp {got} expected {expected} (difference {got - expected})"
    assert int(dut.sfd_ts_joint.value) == int(joint if source is None else source), "first-path source of the timestamp"
    stat = int(dut.sfd_stat.value)
    assert (stat >> 32) & ((1 << 40) - 1) == got, "timestamp in the status words"
    return result


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def frame_timeline(dut):
    """Lock, accumulation, SFD match, STS, gap, data and the end of the receive."""
    await frame(dut, 12)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sixteen_symbol_sfd(dut):
    """A 16-symbol pattern with two STS symbols."""
    pattern = [1, -1, 0, 1, 0, -1, -1, 0, 1, 1, 0, -1, 0, 1, -1, -1]
    await frame(dut, 8, sfd=pattern, nsts=2)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def timestamp_with_slips(dut):
    """Slips before, inside and after the committed symbols at +40 and -40 ppm."""
    random.seed(7)
    # the tracker repeats samples when its offset is positive and drops them when it is negative
    for ppm, direction in ((40 * 256, 0), (-40 * 256, 1)):
        for place in ("before", "inside", "after", "all"):
            beats = {"before": [20], "inside": [64 * 9], "after": [64 * 23], "all": [20, 64 * 9, 64 * 15, 64 * 23]}
            slips = {beat + random.randint(0, 30): direction for beat in beats[place]}
            await frame(dut, 14, slip_at=slips, ppm=ppm, fp_tap=random.randint(40, 90),
                        fp_frac=random.randint(-64, 63), data=1, gap_prob=0.02, joint=place in ("inside", "all"),
                        sts_tap=random.randint(40, 90), sts_frac=random.randint(-64, 63))
            dut.trk_lock.value = 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def slip_before_first_beat(dut):
    """A slip in the cycles before the first accumulated beat is held by that beat's grid and not counted
    again, though it leaves the slip delay after the beat."""
    random.seed(11)
    for direction in (0, 1):
        await frame(dut, 10, slip_before_grid=direction, data=1)
        dut.trk_lock.value = 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sfd_timeout(dut):
    """No SFD: the receive ends as SFD_TIMEOUT the set number of symbols after lock."""
    bench = SfdBench(dut, timeout=20)
    await bench.start()
    await lock(bench)
    await bench.play_symbols([1] * 40)
    ends = [e for e in bench.events if e[1] == "sfd_rx_end"]
    assert len(ends) == 1 and ends[0][3] == ST_SFD_TIMEOUT, f"ends {ends}"
    assert int(dut.sfd_phase.value) == PH["IDLE"]
    assert len(bench.commits) == 20
    assert not [e for e in bench.events if e[1] == "sfd_sfd_det"]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_and_soft_reset(dut):
    """Abort and soft reset return to idle with no end of receive, the time base runs on, and an arm in the
    first cycle after each is taken."""
    bench = SfdBench(dut)
    await bench.start()
    await lock(bench)
    task = cocotb.start_soon(bench.play_symbols([1] * 6))
    await ClockCycles(dut.clk, 150)
    await FallingEdge(dut.clk)
    await bench.pulse("rrc_abort")
    assert int(dut.sfd_phase.value) == PH["IDLE"]
    await bench.pulse("rrc_rx_arm")
    assert int(dut.sfd_phase.value) == PH["SEARCH"]
    before = int(dut.sfd_systime.value)
    dut.srst.value = 1
    await ClockCycles(dut.clk, 16)
    await FallingEdge(dut.clk)
    dut.srst.value = 0
    assert int(dut.sfd_phase.value) == PH["IDLE"]
    assert int(dut.sfd_systime.value) == before + 16 * 1024, "soft reset touched the time base"
    await bench.pulse("rrc_rx_arm")
    assert int(dut.sfd_phase.value) == PH["SEARCH"]
    task.cancel()
    assert not [e for e in bench.events if e[1] == "sfd_rx_end"]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lane_zero_grid_and_phr_error(dut):
    """496-tap symbols that all start on lane 0, and a receive that ends on a header error."""
    await frame(dut, 10, sym_len=496, phr_error=True, data=2)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def loss_of_signal(dut):
    """A lock whose symbol energy falls to the noise floor goes back to SEARCH without an end of receive,
    and the next lock receives its frame."""
    bench = SfdBench(dut)
    await bench.start()
    await lock(bench)
    skip = bench.fields["ACC_SKIP"]
    # the loss is judged over blocks of 16 symbols, so it comes within 32 symbols of the end of the signal
    await bench.play_symbols([1] * (skip + 6) + [0] * 2 + [1] * 2 + [0] * (20 - skip))
    assert int(dut.sfd_phase.value) == PH["ACCUM"], "loss declared inside a block that holds the preamble"
    await bench.play_symbols([0] * 6)
    assert int(dut.sfd_phase.value) == PH["SEARCH"], f"phase {int(dut.sfd_phase.value)} after the signal ended"
    assert not [e for e in bench.events if e[1] in ("sfd_rx_end", "sfd_sfd_det")], f"events {bench.events}"

    await bench.pulse("acq_det")
    assert int(dut.sfd_phase.value) == PH["LOCK"]
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["ACCUM"]
    bench.commits = []
    classes = [1] * (skip + 8) + list(DEFAULT_SFD)
    await bench.play_symbols(classes)
    assert int(dut.sfd_phase.value) == PH["STS"], "no SFD match after the second lock"
    assert bench.commits == expected_commits(classes, skip, len(DEFAULT_SFD))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def noisy_empty_symbols(dut):
    """Empty SFD symbols with 0.55 of the pulse amplitude in either sign, each one a class error for a count of
    errors: the distance of the pattern stays under SOFT_K / 4 of the squared reference and the SFD matches once,
    on its last symbol."""
    bench = SfdBench(dut)
    await bench.start()
    await lock(bench)
    skip = bench.fields["ACC_SKIP"]
    noisy = [0.55, 1, -0.55, -1, 1, 0.55, -0.55, -1]
    record = await bench.play_symbols([1] * (skip + 10) + noisy)
    assert len(record) == skip + 10 + len(noisy), f"stream stopped after {len(record)} symbols"
    assert int(dut.sfd_phase.value) == PH["STS"], f"phase {int(dut.sfd_phase.value)} after the SFD"
    assert len([e for e in bench.events if e[1] == "sfd_sfd_det"]) == 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def no_match_on_full_symbols(dut):
    """A preamble followed by 40 full-amplitude symbols of random sign and no empty symbol never matches,
    because every empty entry of the pattern adds a whole squared reference to the distance."""
    random.seed(5)
    bench = SfdBench(dut)
    await bench.start()
    await lock(bench)
    skip = bench.fields["ACC_SKIP"]
    await bench.play_symbols([1] * (skip + 10) + [random.choice((1, -1)) for _ in range(40)])
    assert int(dut.sfd_phase.value) == PH["ACCUM"], f"phase {int(dut.sfd_phase.value)}"
    assert not [e for e in bench.events if e[1] == "sfd_sfd_det"], "SFD matched without an SFD"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def no_match_on_silence_or_weak_sfd(dut):
    """After the preamble, empty symbols and then the SFD at 0.3 of the pulse amplitude: neither the silence nor
    the weak pattern, which has no preamble symbols before it, matches."""
    bench = SfdBench(dut)
    await bench.start()
    await lock(bench)
    skip = bench.fields["ACC_SKIP"]
    weak = [0.3 * value for value in DEFAULT_SFD]
    await bench.play_symbols([1] * (skip + 10) + [0] * 6 + weak + [0] * 4)
    assert not [e for e in bench.events if e[1] == "sfd_sfd_det"], "SFD matched on silence or a weak pattern"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def fallback_timestamp(dut):
    """An STS run that fell back leaves the timestamp on the preamble run's first path."""
    await frame(dut, 12, joint=False, fp_tap=70, fp_frac=40, sts_tap=20, sts_frac=-60)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def joint_tap_clipped_next_to_preamble(dut):
    """A joint first path one tap after or before the preamble run's, with its fraction clipped toward it,
    leaves the timestamp on the preamble run's first path. One fraction step inside the clip keeps the
    joint path."""
    for fp_frac, sts_tap, sts_frac, source in ((40, 71, -64, False), (-30, 69, 63, False), (40, 71, -63, True)):
        await frame(dut, 12, fp_tap=70, fp_frac=fp_frac, sts_tap=sts_tap, sts_frac=sts_frac, source_joint=source)
        dut.trk_lock.value = 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def end_waits_for_sts_run(dut):
    """A frame that ends before its STS run gives its end after the timestamp, joint and fallback, also on a
    header error."""
    await frame(dut, 12, data=2, end_first=True)
    await frame(dut, 12, data=2, end_first=True, joint=False, phr_error=True)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def end_wait_guard(dut):
    """An STS run that never reports lets the end through after the guard, on the preamble first path."""
    await frame(dut, 12, data=2, end_first=True, in_wait="guard")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def stop_while_end_waits(dut):
    """An abort, a soft reset or a stop while the end waits gives no end of receive and frees the receiver."""
    for action in ("rrc_abort", "srst", "rrc_rx_stop"):
        await frame(dut, 12, data=2, end_first=True, in_wait=action)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def short_symbol_sts_start(dut):
    """P = 124 with the last SFD symbol on lane 4: the preamble tap wrap that is still in the matched filter
    when the mode changes is not taken as lag 0 of the STS, so the end of the windows that began in the SFD
    is not counted as an STS symbol."""
    await frame(dut, 12, sym_len=124, peak_tap=16, nsts=2, flight=4, sts_lead=40, fp_tap=20, sts_tap=18)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def frame_without_sts(dut):
    """NSTS 0: the timestamp takes the preamble run as soon as it and the clock offset are in, the first STS-mode
    tap wrap ends the gap and starts the data, and the frame ends without a run on the STS bank."""
    fp_tap, fp_frac, ppm = 58, 23, -12 * 256
    bench = SfdBench(dut, nsts=0, rx_lat=20000, ant_delay=300)
    await bench.start()
    await lock(bench)
    skip = bench.fields["ACC_SKIP"]
    classes = [1] * (skip + 12) + list(DEFAULT_SFD)
    record = await bench.play_symbols(classes, flight=4)
    assert len(record) == len(classes), f"stream stopped after {len(record)} of {len(classes)} symbols"
    assert int(dut.sfd_phase.value) == PH["STS"] and int(dut.sfd_mf_mode.value) == MF_STS, \
        f"phase {int(dut.sfd_phase.value)} after the match, expected STS"
    want = expected_commits(classes, skip, len(DEFAULT_SFD))
    assert bench.commits == want, f"commits {bench.commits} expected {want}"

    await preamble_run_done(dut, bench, ppm, fp_tap, fp_frac)
    result = bench.cycle
    await wait_for(dut, lambda: any(e[1] == "sfd_ts_vld" for e in bench.events), 40, "timestamp")
    for index, entry in enumerate(record):
        entry["commit"] = want[index]
        entry["match"] = index == len(record) - 1
        entry["sigma"] = 0
    expected = reference_timestamp(record, bench.fields, bench.sym_len, fp_tap, fp_frac, ppm)
    stamps = [e for e in bench.events if e[1] == "sfd_ts_vld"]
    assert len(stamps) == 1 and stamps[0][0] == result + 8, f"timestamp at {stamps} for a preamble run at {result}"
    assert int(dut.sfd_ts.value) == expected, f"timestamp {int(dut.sfd_ts.value)} expected {expected}"
    assert not int(dut.sfd_ts_joint.value), "joint source on a frame without STS"

    # the gap, then data at the first STS-mode tap wrap
    await ClockCycles(dut.clk, CIR_TAPS // 8 - 10)
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["STS"], "the gap ended before its tap wrap"
    await bench.play_mode(8, 1, MF_STS)
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.sfd_phase.value) == PH["DATA"] and int(dut.sfd_mf_mode.value) == MF_DATA, \
        f"phase {int(dut.sfd_phase.value)} after the gap, expected DATA"
    await bench.play_mode(128, 3, MF_DATA)
    await FallingEdge(dut.clk)
    marks = [e for e in bench.events if e[1] == "sfd_data_sym"]
    assert len(marks) == 3, f"{len(marks)} data symbol marks for 3"
    await bench.pulse("pay_rx_done")
    end_cycle = bench.cycle
    await FallingEdge(dut.clk)
    ends = [e for e in bench.events if e[1] == "sfd_rx_end"]
    assert len(ends) == 1 and ends[0][0] == end_cycle and ends[0][3] == ST_OK, f"ends {ends} end {end_cycle}"
    starts = [e for e in bench.events if e[1] == "sfd_fp_start"]
    assert len(starts) == 1 and starts[0][2] == BANK_PRE, f"first-path runs {starts}"
    assert int(dut.sfd_phase.value) == PH["IDLE"] and not int(dut.sfd_end_wait.value)
