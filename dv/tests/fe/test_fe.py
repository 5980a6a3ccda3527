import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from fe_bench import ADC_WIDTH, LANES, WATCHDOG_CYCLES, FeBench, pack_lanes, quantize, unpack_lanes

FE_SCALE = 1 << (10 - ADC_WIDTH)


def rng():
    return np.random.default_rng(random.getrandbits(32))


def to_fe(codes):
    return codes * FE_SCALE


def dc_model(codes_i, block_log2, leak):
    """Leaky average of block means, four fraction bits, as a plain integer recursion."""
    wide = to_fe(codes_i)
    block = 1 << block_log2
    level = 0
    levels = []
    for start in range(0, wide.shape[0] - block + 1, block):
        total = int(wide[start : start + block].sum())
        mean = total >> (block_log2 + 3 - 4)
        level += (mean - level) >> leak
        levels.append(level)
    return levels


@cocotb.test()
async def dc_removal(dut):
    """A DC offset on each rail is removed, and the level follows the leaky block average."""
    bench = FeBench(dut)
    await bench.start(dc_block=4, dc_leak=3)
    gen = rng()
    cycles = 3000
    offset_i, offset_q = 6.3, -4.7
    x_i = quantize(gen.normal(offset_i, 10.0, (cycles, LANES)))
    x_q = quantize(gen.normal(offset_q, 10.0, (cycles, LANES)))
    out = await bench.run(x_i, x_q)

    # the model's blocks start one cycle apart from the hardware's, so the levels agree to half a sample
    levels_i = dc_model(x_i, 4, 3)
    levels_q = dc_model(x_q, 4, 3)
    status = bench.status(2)
    level_i = (status & 0xFFFF) - ((status & 0x8000) << 1)
    level_q = (status >> 16) - ((status & 0x80000000) >> 15)
    assert min(abs(level_i - value) for value in levels_i[-3:]) <= 8, f"dc level I {level_i} against {levels_i[-3:]}"
    assert min(abs(level_q - value) for value in levels_q[-3:]) <= 8, f"dc level Q {level_q} against {levels_q[-3:]}"

    tail = slice(cycles - 1500, cycles)
    assert out["vld"][tail].all()
    in_mean_i = to_fe(x_i[tail]).mean()
    in_mean_q = to_fe(x_q[tail]).mean()
    out_mean_i = out["i"][tail].mean()
    out_mean_q = out["q"][tail].mean()
    # the subtracted level changes once a block, so average the model's rounded levels over the tail
    tail_blocks = slice((cycles - 1500) // 16, cycles // 16 - 1)
    expected_i = in_mean_i - np.mean([(level + 8) // 16 for level in levels_i[tail_blocks]])
    expected_q = in_mean_q - np.mean([(level + 8) // 16 for level in levels_q[tail_blocks]])
    dut._log.info("mean in %.2f %.2f, out %.2f %.2f, expected %.2f %.2f", in_mean_i, in_mean_q, out_mean_i, out_mean_q, expected_i, expected_q)
    assert abs(out_mean_i - expected_i) < 0.3 and abs(out_mean_q - expected_q) < 0.3
    assert abs(out_mean_i) < 0.05 * abs(in_mean_i) + 1.0
    assert abs(out_mean_q) < 0.05 * abs(in_mean_q) + 1.0
    ratio = out["i"][tail].std() / to_fe(x_i[tail]).std()
    assert 0.95 < ratio < 1.05, f"noise changed by {ratio}"


@cocotb.test()
async def clip_count(dut):
    """Full-scale samples are counted per window, and windows over the threshold raise an event."""
    bench = FeBench(dut)
    window_log2 = 6
    threshold = 40
    await bench.start(clip_win=window_log2, clip_thr=threshold)
    gen = rng()
    window = 1 << window_log2
    windows = 40
    lead = 5
    cycles = lead + window * windows + 40
    adc_bounds = low, high = (-(1 << (ADC_WIDTH - 1)), (1 << (ADC_WIDTH - 1)) - 1)
    x_i = gen.integers(low + 1, high, (cycles, LANES))
    x_q = gen.integers(low + 1, high, (cycles, LANES))
    rate = gen.choice([0.0, 0.02, 0.04, 0.08], windows)
    for k in range(windows):
        rows = slice(lead + k * window, lead + (k + 1) * window)
        for rail in (x_i, x_q):
            hits = gen.random((window, LANES)) < rate[k]
            rail[rows][hits] = gen.choice(adc_bounds, hits.sum())
    rx_on = np.zeros(cycles, dtype=bool)
    rx_on[lead:] = True
    out = await bench.run(x_i, x_q, rx_on=rx_on)

    counts = []
    for k in range(windows):
        rows = slice(lead + k * window, lead + (k + 1) * window)
        flags = (x_i[rows] == low) | (x_i[rows] == high)
        flags_q = (x_q[rows] == low) | (x_q[rows] == high)
        counts.append(int(flags.sum() + flags_q.sum()))
    expected = [k for k, count in enumerate(counts) if count > threshold]
    pulses = np.flatnonzero(out["clip"])
    dut._log.info("window counts %s", counts)
    ends = [lead + (k + 1) * window - 1 for k in expected]
    latency = {int(p - e) for p, e in zip(pulses, ends)}
    assert len(pulses) == len(expected), f"{len(pulses)} events, expected {len(expected)}"
    assert len(latency) == 1 and 0 < latency.pop() < 8, "events not at window ends"
    status = bench.status(0)
    assert status >> 16 == len(expected)
    assert status & 0xFFFF == counts[-1]


@cocotb.test()
async def clip_every_cycle_one_cycle_window(dut):
    """CLIP_WIN 0 makes every cycle a window. With CLIP_THR 0 and one full-scale sample in every
    cycle, every window raises its event, so the events come in consecutive cycles."""
    bench = FeBench(dut)
    await bench.start(clip_win=0, clip_thr=0)
    gen = rng()
    lead = 5
    on = 200
    cycles = lead + on + 20
    adc_bounds = low, high = (-(1 << (ADC_WIDTH - 1)), (1 << (ADC_WIDTH - 1)) - 1)
    x_i = gen.integers(low + 1, high, (cycles, LANES))
    x_q = gen.integers(low + 1, high, (cycles, LANES))
    x_i[np.arange(cycles), gen.integers(0, LANES, cycles)] = gen.choice(adc_bounds, cycles)
    rx_on = np.zeros(cycles, dtype=bool)
    rx_on[lead:lead + on] = True
    out = await bench.run(x_i, x_q, rx_on=rx_on)

    pulses = np.flatnonzero(out["clip"])
    assert len(pulses) == on, f"{len(pulses)} events, expected one in each of {on} windows"
    assert np.all(np.diff(pulses) == 1), "events not in consecutive cycles"
    assert 0 < pulses[0] - lead < 8, f"first event {pulses[0] - lead} cycles after the first window"
    status = bench.status(0)
    assert status >> 16 == on, f"{status >> 16} windows over the threshold, expected {on}"
    assert status & 0xFFFF == 1


@cocotb.test()
async def notch_suppression(dut):
    """A tone in noise is cancelled, measured as the drop of its DFT bin."""
    bench = FeBench(dut)
    tone = 0.0731
    start_word = round((tone + 0.0004) * (1 << 20))
    await bench.start(notch_en=1, notch_freq=start_word)
    gen = rng()
    cycles = 9000
    n = np.arange(cycles * LANES).reshape(cycles, LANES)
    amplitude = 30.0
    phasor = amplitude * np.exp(2j * np.pi * (tone * n + gen.random()))
    x_i = quantize(phasor.real + gen.normal(0, 6.0, (cycles, LANES)))
    x_q = quantize(phasor.imag + gen.normal(0, 6.0, (cycles, LANES)))
    out = await bench.run(x_i, x_q)

    tail = slice(cycles - 3000, cycles)
    probe = np.exp(-2j * np.pi * tone * n[tail])
    tone_in = abs((to_fe(x_i[tail] + 1j * x_q[tail]) * probe).mean())
    latency = 7
    shifted = np.exp(-2j * np.pi * tone * (n[tail] - latency * LANES))
    tone_out = abs(((out["i"][tail] + 1j * out["q"][tail]) * shifted).mean())
    suppression = 20 * np.log10(tone_in / max(tone_out, 1e-9))
    freq_word = bench.status(3) & 0xFFFFF
    dut._log.info("tone suppression %.1f dB, frequency word %d for %d", suppression, freq_word, round(tone * (1 << 20)))
    assert abs(freq_word - tone * (1 << 20)) < 40
    assert suppression > 30.0
    sample_in = to_fe(x_i[tail] + 1j * x_q[tail])
    noise_in = sample_in - (sample_in * probe).mean() * np.conj(probe)
    ratio = np.std(out["i"][tail] + 1j * out["q"][tail]) / np.std(noise_in)
    dut._log.info("residual against noise %.3f", ratio)
    assert ratio < 1.2


@cocotb.test()
async def gain_hysteresis_and_freeze(dut):
    """The gain code steps by one when the window power leaves the band, and holds during a frame."""
    bench = FeBench(dut)
    window_log2 = 6
    high, low = 1024, 256
    await bench.start(agc_en=1, agc_win=window_log2, pwr_high=high, pwr_low=low, gain_init=32)
    gen = rng()
    cycles = 5000
    window = 1 << window_log2
    sigma_at_32 = np.full(cycles, 60.0)
    sigma_at_32[3200:] = 200.0
    frame = np.zeros(cycles, dtype=bool)
    frame[3000:4200] = True
    dut = bench.dut
    gains = np.zeros(cycles, dtype=int)
    powers = np.zeros(cycles, dtype=int)
    driven_power = np.zeros(cycles)
    for cycle in range(cycles):
        gain = dut.fe_gain.value.to_unsigned()
        sigma = sigma_at_32[cycle] * 10 ** ((gain - 32) / 20)
        x_i = quantize(gen.normal(0, sigma, LANES))
        x_q = quantize(gen.normal(0, sigma, LANES))
        scale = 1 << (8 - ADC_WIDTH)
        driven_power[cycle] = (((x_i * scale) ** 2 + (x_q * scale) ** 2).sum())
        dut.adc_i.value = pack_lanes(x_i, ADC_WIDTH)
        dut.adc_q.value = pack_lanes(x_q, ADC_WIDTH)
        dut.rrc_rx_on.value = 1
        dut.sfd_frame_active.value = int(frame[cycle])
        await FallingEdge(dut.clk)
        bench.cycle += 1
        assert bench.cycle < WATCHDOG_CYCLES
        gains[cycle] = dut.fe_gain.value.to_unsigned()
        powers[cycle] = bench.status(1) >> 16

    # window means from the driven samples, aligned by the first update of the status
    means = [int(driven_power[k * window : (k + 1) * window].sum()) >> (window_log2 + 3) for k in range(cycles // window)]
    updates = [c for c in range(1, cycles) if powers[c] != powers[c - 1]]
    first = updates[0]
    latency = first - (window - 1)
    checked = 0
    for k, mean in enumerate(means):
        at = (k + 1) * window - 1 + latency
        if at + 1 >= cycles:
            break
        assert powers[at] == min(mean, 0xFFFF), f"window {k} power {powers[at]} against {mean}"
        before = gains[at]
        after = gains[at + 1]
        frozen = frame[at + 1]
        if frozen:
            assert after == before, f"gain moved during the frame at {at}"
        elif mean > high and before > 0:
            assert after == before - 1, f"window {k} over the band, gain {before} to {after}"
        elif mean < low and before < 63:
            assert after == before + 1, f"window {k} under the band, gain {before} to {after}"
        else:
            assert after == before, f"window {k} in the band, gain {before} to {after}"
        checked += 1
    changes = np.count_nonzero(np.diff(gains))
    dut._log.info("windows checked %d, gain changes %d, final gain %d", checked, changes, gains[-1])
    assert gains[2999] < 32 and gains[2999] == gains[2500], "gain did not settle in the band"
    assert (gains[3000:4200 + latency] == gains[3000]).all(), "gain not frozen"
    assert gains[-1] < gains[3000], "gain did not fall after the frame"


@cocotb.test()
async def soft_reset_mid_traffic(dut):
    """A soft reset in mid-traffic clears the estimators and the gain, and valid returns after the pipeline."""
    bench = FeBench(dut)
    await bench.start(agc_en=1, agc_win=4, gain_init=40, pwr_high=64, pwr_low=16)
    gen = rng()
    cycles = 600
    x_i = quantize(gen.normal(3.0, 40.0, (cycles, LANES)))
    x_q = quantize(gen.normal(-3.0, 40.0, (cycles, LANES)))
    reset_at = 300

    def control(cycle):
        dut.srst.value = int(reset_at <= cycle < reset_at + 3)

    out = await bench.run(x_i, x_q, on_cycle=control)
    assert out["gain"][reset_at - 1] < 40, "gain did not move before the reset"
    assert out["gain"][reset_at + 1] == 40, "gain not back at its start value"
    assert not out["vld"][reset_at : reset_at + 3].any()
    first = reset_at + 3 + np.argmax(out["vld"][reset_at + 3 :])
    assert first - (reset_at + 3) == 6, f"valid back after {first - reset_at - 3} cycles"
    assert out["vld"][first:].all()
