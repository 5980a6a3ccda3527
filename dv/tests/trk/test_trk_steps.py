import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from npl_model import rx
from test_trk import LANES, Stream, carrier_for_ppm, lock, rng, send_carrier_zk
from trk_bench import PH_ACCUM, TrkBench, frame_word, signed


async def accumulate(dut, k=127, llog2=2, count=60, lock_extra=None, **config):
    """Lock, then committed noise-free z_k one symbol apart, the gaps rounded to whole cycles so that they
    keep the symbol's rate. Returns the bench and the fitted count before and after each z_k is sent."""
    bench = TrkBench(dut)
    bench.adds = []
    bench.add_index = []
    bench.adjusts = []
    await bench.start(**config)
    cocotb.start_soon(watch_adds(bench))
    dut.cfg_frm.value = frame_word(k=k, llog2=llog2)
    bench.period = k << llog2
    gen = rng()
    freq_true = carrier_for_ppm(12.0)
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    bench.zk_extra = lock_extra or {}
    await lock(bench, freq_true, 100, gen, gap=-(-bench.period // 8))
    bench.zk_extra = {}
    bench.lock_count = len(bench.sent)
    bench.freq_true = freq_true
    dut.sfd_phase.value = PH_ACCUM
    symbol = bench.period / LANES
    start = bench.cycle
    for n in range(count):
        gap = int(round(start + (n + 1) * symbol)) - int(round(start + n * symbol))
        await send_carrier_zk(bench, freq_true, bench.phase0, gen, 0.0, commit=1, gap=gap)
    await bench.tick(300)
    fine_load = next(c for c in bench.osc_changes if c >= bench.sent[bench.lock_count - 1]["cycle"])
    bench.loads = [c for c in bench.osc_changes if c > fine_load][:len(bench.adjusts)]
    return bench


def fitted(bench):
    return bench.status(3) & 0x1FF


def check_load_times(bench, loads, newest):
    """The phase step of each load is the step times the samples from the window centre of the step's
    newest z_k to the first sample of the new frequency, a cycle after the phase jump, counted from that
    z_k's own arrival."""
    for load, x in zip(loads, newest):
        word_step = (bench.nco_words[load + 2] - bench.nco_words[load - 1]) / 2**32
        samples = bench.phase_steps.get(load, 0.0) / word_step
        actual = LANES * (load + 1) - bench.sent[x]["time"]
        bench.dut._log.info("load at cycle %d after z_k %d: T %.1f samples, %.1f from the bench", load, x, samples,
                            actual)
        assert abs(samples - actual) < 2, f"T of {samples:.1f} samples at the load, {actual:.1f} from the bench"


async def watch_adds(bench):
    """Phase in turns of every z_k that enters the fit, from the change of Sy at each addition."""
    fit = bench.dut.u_trk.u_est.u_accum.u_fit
    solve = bench.dut.u_trk.u_est.u_accum.u_solve
    adds = []
    last_sum = signed(fit.sum_y.value.to_unsigned(), 34)
    last_count = fit.count.value.to_unsigned()
    pending = None
    adjusting = False
    while True:
        await FallingEdge(bench.dut.clk)
        value = signed(fit.sum_y.value.to_unsigned(), 34)
        count = fit.count.value.to_unsigned()
        if value != last_sum and not adjusting:
            pending = (value - last_sum) / 65536.0

        if count == last_count + 1 and pending is not None:
            adds.append(pending)
            bench.add_index.append(fit.index.value.to_unsigned())
            pending = None
        if solve.adjust_go.value:
            bench.adjusts.append(fit.index.value.to_unsigned())
        queue = bench.dut.u_trk.u_est.u_zkin
        bench.depth = max(getattr(bench, "depth", 0), queue.aq_count.value.to_unsigned(),
                          queue.zq_count.value.to_unsigned() + queue.aq_count.value.to_unsigned())
        adjusting = bool(solve.adjust_go.value)
        last_sum, last_count = value, count
        bench.adds = adds


@cocotb.test()
async def zk_count_kept_across_steps(dut):
    """At P = 508 every committed z_k after the lock enters the fit, those around the steps at 16, 32 and
    64 included: 8 ring angles and 60 committed z_k give a fit of 68."""
    bench = await accumulate(dut, count=60)
    dut._log.info("fit count %d after 60 committed z_k, deepest queues %d", fitted(bench), bench.depth)
    check_load_times(bench, bench.loads, bench.adjusts)
    assert fitted(bench) == 8 + 60, f"fit count {fitted(bench)}, expected 68"


@cocotb.test()
async def zk_count_kept_across_steps_p124(dut):
    """At P = 124 (15.5 cycles a symbol) no z_k is lost between the steps or around them."""
    bench = await accumulate(dut, k=31, llog2=2, count=60)
    dut._log.info("fit count %d after 60 committed z_k, deepest queues %d", fitted(bench), bench.depth)
    check_load_times(bench, bench.loads, bench.adjusts)
    assert fitted(bench) == 8 + 60, f"fit count {fitted(bench)}, expected 68"


async def moved_run(dut, extra, k=127, llog2=2, count=40, dropped=0, **config):
    """A single lock phase left off by an outlier in its pair, so that the steps are large, then
    noise-free z_k. Each angle that enters the fit after a step must lie on the line of the new
    oscillator (the carrier at the window centre against the oscillator's line after the load, continued
    back to that centre), a whole window exactly and a straddling one within the model's error of the
    move (rx.straddle_error). A straddling z_k behind a phase jump of 1/16 turn or more is dropped."""
    bench = TrkBench(dut)
    bench.adds = []
    bench.add_index = []
    bench.adjusts = []
    await bench.start(**(config or {"fine_pairs_log2": 0, "zk_skip": 0}))
    cocotb.start_soon(watch_adds(bench))
    dut.cfg_frm.value = frame_word(k=k, llog2=llog2)
    bench.period = k << llog2
    gen = rng()
    bench.freq_true = carrier_for_ppm(12.0)
    stream = Stream(bench, lambda n: np.zeros(n.shape, dtype=complex))
    cocotb.start_soon(stream.run())
    bench.zk_extra = extra
    await lock(bench, bench.freq_true, 100, gen, gap=-(-bench.period // 8))
    bench.zk_extra = {}
    lock_count = len(bench.sent)
    dut.sfd_phase.value = PH_ACCUM
    symbol = bench.period / LANES
    start = bench.cycle
    for n in range(count):
        gap = int(round(start + (n + 1) * symbol)) - int(round(start + n * symbol))
        await send_carrier_zk(bench, bench.freq_true, bench.phase0, gen, 0.0, commit=1, gap=gap)
    await bench.tick(300)

    sent = bench.sent
    ring = sum(index < lock_count for index in bench.add_index)
    fine_load = next(c for c in bench.osc_changes if c >= sent[lock_count - 1]["cycle"])
    loads = [c for c in bench.osc_changes if c > fine_load][:len(bench.adjusts)]
    newest = bench.adjusts
    angles = bench.adds[ring:]
    check_load_times(bench, loads, newest)
    period = k << llog2
    worst = {"before": 0.0, "straddle": 0.0, "after": 0.0}
    checked = {"before": 0, "straddle": 0, "after": 0}
    worst_model = 0.0
    left_out = 0
    position = 0
    for n in range(lock_count, len(sent)):
        steps = [j for j, x in enumerate(newest) if x < n]
        if not steps:
            position += 1
            continue
        load, x = loads[steps[-1]], newest[steps[-1]]
        slopes_now = [(bench.nco_words[loads[j] + 2] - bench.nco_words[loads[j] - 1]) / 2**32 * period for j in steps]
        reaches = [(bench.phase_steps[loads[j]] / slopes_now[i] * period - LANES) / period + 0.5
                   for i, j in enumerate(steps)]
        slope = slopes_now[-1]
        cycle = load + 2
        centre = sent[n]["time"]
        line = bench.nco_phase[cycle] + bench.nco_words[cycle + 1] / 2**32 * (centre - LANES * cycle)
        expected = bench.phase0 + bench.freq_true * centre - line
        # the phase jump, which the window sees first, lands in the cycle of the load
        edge = LANES * load
        kind = "after" if centre - period / 2 >= edge else "before" if centre + period / 2 <= edge else "straddle"
        straddled = [j for j in steps if centre - period / 2 < LANES * loads[j] < centre + period / 2]
        if any(abs(bench.phase_steps[loads[j]]) >= 1 / 16 for j in straddled):
            left_out += 1
            continue
        assert position < len(angles), f"z_k {n} and later not fitted, {len(angles)} of {count} angles fitted"
        error = (angles[position] - expected + 0.5) % 1.0 - 0.5
        # the move of the model against the move made
        move = (sent[n]["phase"] - angles[position] + 0.5) % 1.0 - 0.5
        # the move of every step whose newest z_k came before, two at most within reach
        model = sum(s * float(rx.step_move(n - newest[j], q)) for s, q, j in zip(slopes_now, reaches, steps))
        # the reach and the share are held to 2^-8 symbol
        rounding = sum(abs(s) * (n - newest[j] + 1) / 256 for s, j in zip(slopes_now, steps))
        worst_model = max(worst_model, abs(move - model) - rounding)
        dut._log.info("z_k %d, window %s the load at cycle %d: moved %.5f turn, model %.5f, off the new line %.2e turn",
                      n, kind, load, move, model, error)
        # The windows of the bench follow the cycle of each z_k, so they lie up to a cycle off d P.
        spread = sum(abs(s) * LANES / period * (n - newest[j] + 1 if j in straddled else 1)
                     for s, q, j in zip(slopes_now, reaches, steps) if rx.step_move(n - newest[j], q) > 0)
        # The bench sends the lock phase's z_k a whole cycle count apart and waits after the lock, so a step
        # whose newest z_k is a lock z_k is checked against the model alone.
        if all(newest[j] >= lock_count for j in steps if rx.step_move(n - newest[j], 99) > 0):
            worst[kind] = max(worst[kind], abs(error) - spread)
        checked[kind] += 1
        position += 1
    dut._log.info("ring %d, steps after z_k %s, checked %s, worst beyond the bench's spread %s, against the model "
                  "beyond its rounding %.2e",
                  ring, newest, checked, worst, worst_model)
    assert len(angles) == count - left_out, f"{len(angles)} angles fitted of {count} sent, {left_out} straddlers"
    assert left_out == dropped, f"{left_out} straddling z_k dropped, expected {dropped}"
    assert checked["before"] >= 2 and checked["straddle"] >= 1 - dropped, "no z_k formed before or across a load"
    bench.worst_model = worst_model
    assert worst_model < 5e-5, "move off the model's"
    assert worst["before"] < 1e-4 and worst["after"] < 1e-4, "z_k of a whole window off the new line"
    slopes = [abs(bench.nco_words[c + 2] - bench.nco_words[c - 1]) / 2**32 * period * 2 * np.pi for c in loads]
    bound = max(abs(rx.straddle_error(k, llog2, max(slopes), d, q)) for q in np.arange(1.0, 11.0, 0.1)
                for d in range(1, 12) if max(slopes) * (q - 0.5) < 2 * np.pi / 16)
    dut._log.info("largest step %.4f rad a symbol, model bound of a straddling z_k %.2e rad", max(slopes), bound)
    assert worst["straddle"] < bound / (2 * np.pi) + 1e-4, "straddling z_k off the new line"


@cocotb.test()
async def moved_phase_on_new_line(dut):
    """A lock 0.01 turn a symbol off at P = 508: the z_k formed before each step's load, and the one
    whose window straddles it, enter the fit on the new oscillator's line."""
    await moved_run(dut, {2: 0.02})


@cocotb.test()
async def moved_phase_on_new_line_p124(dut):
    """The same at P = 124, whose z_k are 15.5 cycles apart, with a lock 0.004 turn a symbol off."""
    await moved_run(dut, {2: 0.008}, k=31)


@cocotb.test()
async def straddler_dropped_behind_large_jump(dut):
    """A lock 0.05 turn a symbol off at P = 508: the first step's load jumps by more than 1/16 turn, and
    the one z_k whose window straddles it is left out, every other z_k fitted."""
    await moved_run(dut, {2: 0.1}, dropped=1)


@cocotb.test()
async def moved_phase_across_two_steps_p124(dut):
    """The reset lock phase at P = 124: the step after the lock reaches about 12.6 symbols, past the newest
    z_k of the step at 16, so the z_k between take the moves of both steps."""
    await moved_run(dut, {9: 0.05}, k=31, fine_pairs_log2=2, zk_skip=2)
