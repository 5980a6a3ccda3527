import cocotb
import numpy as np

from fe_bench import LANES, FeBench, quantize

BLOCK_LOG2 = 4
TONE_WORD = 76_651
TONE_AMPLITUDE = 100.0
PHASE_CYCLES = 1600
OFF_CYCLES = 40


async def restart(bench):
    """Hardware reset with the converter idle, so that every run starts from the same state."""
    bench.dut.rst_n.value = 0
    idle = np.zeros((OFF_CYCLES, LANES), dtype=int)
    await bench.run(idle, idle)
    bench.dut.rst_n.value = 1


def tone_rows(start, cycles):
    n = np.arange(start * LANES, (start + cycles) * LANES).reshape(cycles, LANES)
    return n, TONE_AMPLITUDE * np.exp(2j * np.pi * (TONE_WORD / (1 << 20) * n + 0.3))


def blocks_to_tenth(out, n):
    """Blocks until the tone left in the output falls under a tenth of its first level."""
    probe = np.exp(-2j * np.pi * TONE_WORD / (1 << 20) * n)
    block = 1 << BLOCK_LOG2
    levels = []
    for start in range(0, out["i"].shape[0] - block + 1, block):
        rows = slice(start, start + block)
        levels.append(abs(((out["i"][rows] + 1j * out["q"][rows]) * probe[rows]).mean()))
    below = [k for k, level in enumerate(levels) if level < 0.1 * levels[0]]
    return (below[0] if below else None), levels


@cocotb.test()
async def lms_step_follows_notch_mu(dut):
    """Each step of NOTCH_MU halves the amplitude step, so a clean tone takes longer to cancel."""
    bench = FeBench(dut)

    # the frequency loop is held by NOTCH_MIN, and the start frequency is the tone's own
    await bench.start(dc_en=0, notch_en=1, notch_block=BLOCK_LOG2, notch_min=63, notch_freq=TONE_WORD)
    times = {}
    for mu in (1, 2, 3):
        bench.configure(notch_mu=mu)
        await restart(bench)
        n, phasor = tone_rows(0, PHASE_CYCLES)
        out = await bench.run(quantize(phasor.real), quantize(phasor.imag))
        times[mu], levels = blocks_to_tenth(out, n)
        dut._log.info("NOTCH_MU %d: %s blocks to a tenth, levels %s", mu, times[mu], np.round(levels[:40:4], 1).tolist())
        assert times[mu] is not None, f"NOTCH_MU {mu}: tone not cancelled to a tenth"

    # a step of 2^-mu leaves (1 - 2^-mu)^k after k updates, so the times to a tenth go as 1 : 2.4 : 5.2
    assert 1.8 < times[2] / times[1] < 3.2, f"NOTCH_MU 2 against 1: {times}"
    assert 1.7 < times[3] / times[2] < 2.8, f"NOTCH_MU 3 against 2: {times}"


@cocotb.test()
async def frequency_step_independent_of_amplitude(dut):
    """While the amplitude estimate grows from zero, the frequency steps do not depend on its size."""
    bench = FeBench(dut)
    start_word = TONE_WORD
    offset = 400
    await bench.start(dc_en=0, notch_en=1, notch_block=BLOCK_LOG2, notch_min=0, notch_kf=4, notch_freq=start_word)

    # with a small amplitude step the estimate grows along the same path at any scale, so only the
    # scale differs between the two runs, and the phase turn between blocks is the same
    steps = {}
    for mu in (9, 15):
        bench.configure(notch_mu=mu)
        await restart(bench)
        n = np.arange(400 * LANES).reshape(400, LANES)
        phasor = TONE_AMPLITUDE * np.exp(2j * np.pi * ((start_word + offset) / (1 << 20) * n + 0.3))
        words = []

        # the word reads zero until the reset ends
        def watch(cycle):
            word = bench.status(3) & 0xFFFFF
            if word not in (0, start_word) and (not words or words[-1] != word - start_word):
                words.append(word - start_word)

        await bench.run(quantize(phasor.real), quantize(phasor.imag), on_cycle=watch)
        steps[mu] = words[:3]
        dut._log.info("NOTCH_MU %d: frequency word offsets %s", mu, words[:6])
        assert len(words) >= 3, f"NOTCH_MU {mu}: fewer than three frequency steps"
    for small, large in zip(steps[15], steps[9]):
        assert abs(small - large) <= 0.1 * abs(large) + 10, f"steps {steps[15]} at NOTCH_MU 15, {steps[9]} at 9"


def rounded_step(error, shift):
    """Frequency step of the specification: error / 2^shift, to the nearest integer, halves up."""
    if shift == 0:
        return error
    return (error + (1 << (shift - 1))) >> shift


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@cocotb.test()
async def frequency_step_rounds_half_up(dut):
    """Every step of the frequency word is the loop error shifted by NOTCH_KF and rounded, halves up."""
    bench = FeBench(dut)
    notch = dut.u_notch
    start_word = TONE_WORD
    cycles = 1200
    half_cases = 0
    updates = 0

    await bench.start(dc_en=0, notch_en=1, notch_block=BLOCK_LOG2, notch_mu=1, notch_min=0, notch_freq=start_word)

    # the error is read inside the canceller, the step at the status port
    for shift, offset in ((4, 300), (5, -400), (7, 900)):
        bench.configure(notch_kf=shift)
        await restart(bench)
        n = np.arange(cycles * LANES).reshape(cycles, LANES)
        phasor = TONE_AMPLITUDE * np.exp(2j * np.pi * ((start_word + offset) / (1 << 20) * n + 0.3))
        trace = []

        def watch(cycle):
            trace.append((int(notch.freq_load.value), signed(int(notch.error.value), 16), bench.status(3) & 0xFFFFF))

        await bench.run(quantize(phasor.real), quantize(phasor.imag), on_cycle=watch)
        steps = []
        for (load, error, word), (_, _, next_word) in zip(trace, trace[1:]):
            if not load:
                continue
            step = signed((next_word - word) & 0xFFFFF, 20)
            steps.append((error, step))
            half_cases += shift > 0 and (error & ((1 << shift) - 1)) >= 1 << (shift - 1)
            assert step == rounded_step(error, shift), f"NOTCH_KF {shift}: error {error} stepped {step}"
        updates += len(steps)
        dut._log.info("NOTCH_KF %d: %d updates, first (error, step) %s", shift, len(steps), steps[:6])
        assert len(steps) >= 10, f"NOTCH_KF {shift}: {len(steps)} frequency updates"

    # halves and above are the cases where rounding and truncation differ
    dut._log.info("%d updates, %d with a remainder of half a step or more", updates, half_cases)
    assert half_cases >= 5, f"{half_cases} updates with a remainder of half a step or more"
