import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from fp_bench import CIR_TAPS, FpBench, JointReference, Reference, channel_cir, config

# The preamble run starts about 16 cycles into the symbol after the last SFD symbol and must end before the
# first data-mode output, 2 S + 16 cycles after that symbol starts, with a single STS symbol.
SFD_DECISION_CYCLES = 16


def compare(result, ref):
    assert result["peak_tap"] == ref.peak_tap, f"peak tap {result['peak_tap']} expected {ref.peak_tap}"
    assert result["tap"] == ref.tap, f"first path {result['tap']} expected {ref.tap}"
    assert result["frac"] == ref.frac, f"fraction {result['frac']} expected {ref.frac}"
    assert result["peak_pow"] == ref.peak_pow and result["fp_pow"] == ref.fp_pow, "powers differ"
    assert result["noise"] == ref.noise_pow, f"noise {result['noise']} expected {ref.noise_pow}"
    assert result["mpath"] == ref.mpath and result["nlos"] == ref.nlos, "indicators differ"
    stat = result["stat"]
    fields = (stat & 0x3FF, (stat >> 10) & 0x7F, (stat >> 17) & 1, (stat >> 32) & 0x3FF)
    assert fields == (result["tap"], result["frac"] & 0x7F, result["bank"], result["peak_tap"]), \
        f"status word fields {fields}"


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def first_path_rule(dut):
    """Random channels against the integer reference of the backward-search rule."""
    rng = np.random.default_rng(11)
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    far = 0
    longest = 0
    for trial in range(24):
        paths = [(0.0, 1.0)] if trial % 3 == 0 else [(0.0, 10 ** (-rng.uniform(0, 12) / 20)),
                                                    (rng.uniform(2, 12), 1.0), (rng.uniform(12, 30), 0.4)]
        delay = rng.uniform(40, 80)
        h_i, h_q = channel_cir(rng, delay, paths, rng.uniform(2000, 20000), rng.uniform(12, 30))
        bench.bank[0] = (h_i, h_q)
        result = await bench.run(0)
        ref = Reference(h_i, h_q, cfg)
        compare(result, ref)
        assert result["bank"] == 0
        far += abs(ref.exhaustive() - result["frac"]) > 2
        longest = max(longest, result["cycles"])
        assert result["rake_vld"] == 1
        assert result["fingers"] == ref.fingers, f"fingers {result['fingers']} expected {ref.fingers}"
        assert result["weights"] == ref.weights, f"weights {result['weights']} expected {ref.weights}"
    dut._log.info("run length %d cycles, %d of 24 fractions more than 2 from the exhaustive argmax", longest, far)
    assert longest + SFD_DECISION_CYCLES <= 2 * (CIR_TAPS // 8) + 16, \
        f"run of {longest} cycles does not fit one STS symbol and its gap"


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def pair_and_anchor(dut):
    """A weak path between two taps, also across a row boundary, an edge on a sidelobe, the STS factors."""
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    rng = np.random.default_rng(5)

    # each tap of the weak path alone stays under the threshold, their pair does not
    for delay in (51.5, 55.5, 63.5):
        h_i, h_q = channel_cir(rng, delay, [(0.0, 0.3), (4.5, 1.0)], 12000, 45)
        bench.bank[0] = (h_i, h_q)
        ref = Reference(h_i, h_q, cfg)
        assert ref.edge == int(delay) and max(ref.p[ref.edge], ref.p[ref.edge + 1]) <= ref.thr, \
            f"channel at {delay} does not need the pair test"
        compare(await bench.run(0), ref)

    # strong single paths, where the edge falls on the sidelobe ahead of the pulse
    moved = 0
    for delay in (40.3, 40.5, 40.7, 47.6, 47.5):
        h_i, h_q = channel_cir(rng, delay, [(0.0, 1.0)], 15000, 50)
        bench.bank[0] = (h_i, h_q)
        ref = Reference(h_i, h_q, cfg)
        moved += ref.tap != ref.edge
        compare(await bench.run(0), ref)
    assert moved, "no edge tap was moved to the pulse"

    # a strong run leaves the buffer slots that taps past the bank end would map to
    for delay, amplitude in ((CIR_TAPS - 64.0, 30000), (CIR_TAPS - 1.0, 5000)):
        h_i, h_q = channel_cir(rng, delay, [(0.0, 1.0)], amplitude, 40)
        bench.bank[0] = (h_i, h_q)
        compare(await bench.run(0), Reference(h_i, h_q, cfg))

    # a path 10 dB under the strongest, found by the joint search of both banks, and after an abort an STS
    # run without the preamble result of its frame, which reports the STS bank's own first path
    h_i, h_q = channel_cir(rng, 60.0, [(0.0, 10 ** (-10 / 20)), (6.0, 1.0)], 12000, 30)
    bench.bank[0] = bench.bank[1] = (h_i, h_q)
    pre = await bench.run(0)
    ref_pre = Reference(h_i, h_q, cfg)
    compare(pre, ref_pre)
    result = await bench.run(1)
    ref = JointReference((h_i, h_q), (h_i, h_q), cfg, ref_pre)
    compare_joint(result, ref)
    assert ref.joint and ref.tap == 60 and ref.present, f"joint first path {ref.tap}"
    await bench.abort()
    result = await bench.run(1)
    alone = JointReference((h_i, h_q), (h_i, h_q), cfg, None)
    assert (result["tap"], result["frac"]) == (alone.tap, alone.frac), \
        f"first path {result['tap']}, {result['frac']} expected {alone.tap}, {alone.frac}"
    assert result["joint"] == 0 and result["shift"] == 0


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def edge_cases(dut):
    """First path at tap 0 and 1, peak at the bank end, an empty bank, every tap equal."""
    word, cfg = config(WIN=64, NOISE_START=CIR_TAPS - 16, NOISE_LOG2=4)
    bench = FpBench(dut)
    await bench.start(word)
    rng = np.random.default_rng(3)
    cases = []
    for delay in (0.2, 1.0, CIR_TAPS - 3.4, CIR_TAPS - 1.6):
        cases.append(channel_cir(rng, delay, [(0.0, 1.0)], 9000, 25))
    cases.append((np.zeros(CIR_TAPS, dtype=int), np.zeros(CIR_TAPS, dtype=int)))
    cases.append((np.full(CIR_TAPS, 300), np.full(CIR_TAPS, -200)))
    for h_i, h_q in cases:
        bench.bank[0] = (h_i, h_q)
        result = await bench.run(0)
        compare(result, Reference(h_i, h_q, cfg))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def soft_reset_mid_run(dut):
    """A soft reset in mid-run drops it, and a run started in the first cycle after completes."""
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    rng = np.random.default_rng(4)
    h_i, h_q = channel_cir(rng, 60.3, [(0.0, 1.0)], 8000, 20)
    bench.bank[0] = (h_i, h_q)
    dut.sfd_fp_start.value = 1
    await cocotb.triggers.FallingEdge(dut.clk)
    dut.sfd_fp_start.value = 0
    await cocotb.triggers.ClockCycles(dut.clk, 40)
    await cocotb.triggers.FallingEdge(dut.clk)
    dut.srst.value = 1
    await cocotb.triggers.ClockCycles(dut.clk, 16)
    await cocotb.triggers.FallingEdge(dut.clk)
    dut.srst.value = 0
    assert int(dut.fp_busy.value) == 0
    await cocotb.triggers.ClockCycles(dut.clk, 4)
    await cocotb.triggers.FallingEdge(dut.clk)
    result = await bench.run(0)
    compare(result, Reference(h_i, h_q, cfg))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_mid_run(dut):
    """An abort stops a run at once, a run started in the next cycle completes on the next frame's bank."""
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    rng = np.random.default_rng(9)
    old_i, old_q = channel_cir(rng, 70.6, [(0.0, 1.0), (4.0, 0.8)], 9000, 20)
    new_i, new_q = channel_cir(rng, 52.2, [(0.0, 0.4), (6.5, 1.0)], 6000, 24)
    for stop_after in (3, 40, 100):
        bench.bank[0] = (old_i, old_q)
        dut.sfd_fp_start.value = 1
        await FallingEdge(dut.clk)
        dut.sfd_fp_start.value = 0
        for _ in range(stop_after):
            await FallingEdge(dut.clk)
            assert int(dut.fp_busy.value) == 1, f"run ended before the abort after {stop_after} cycles"
        dut.rrc_abort.value = 1
        await FallingEdge(dut.clk)
        dut.rrc_abort.value = 0
        assert int(dut.fp_busy.value) == 0, "still busy in the cycle after the abort"
        assert int(dut.fp_cir_rd.value) == 0, "CIR read in the cycle after the abort"
        assert int(dut.fp_rake_vld.value) == 0, "rake fingers of the aborted frame still offered"

        # the next search has already written the bank when the next frame's run starts
        bench.bank[0] = (new_i, new_q)
        result = await bench.run(0)
        compare(result, Reference(new_i, new_q, cfg))
        assert result["rake_vld"] == 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def abort_reads_stop(dut):
    """No CIR read and no result follow an abort, also one in the cycle of the start."""
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    rng = np.random.default_rng(10)
    bench.bank[0] = channel_cir(rng, 64.0, [(0.0, 1.0)], 8000, 20)
    for wait in (60, 0):
        dut.sfd_fp_start.value = 1
        if wait:
            await FallingEdge(dut.clk)
            dut.sfd_fp_start.value = 0
            await cocotb.triggers.ClockCycles(dut.clk, wait)
            await FallingEdge(dut.clk)
        # with no wait the abort meets the start in the same cycle and wins
        dut.rrc_abort.value = 1
        await FallingEdge(dut.clk)
        dut.rrc_abort.value = 0
        dut.sfd_fp_start.value = 0
        for cycle in range(300):
            assert int(dut.fp_busy.value) == 0, f"busy {cycle + 1} cycles after the abort"
            assert int(dut.fp_cir_rd.value) == 0, f"CIR read {cycle + 1} cycles after the abort"
            assert int(dut.fp_done.value) == 0, f"result {cycle + 1} cycles after the abort"
            await FallingEdge(dut.clk)


def compare_joint(result, ref):
    fields = {
        "tap": ref.tap, "frac": ref.frac, "shift": ref.shift, "joint": int(ref.joint), "sts_tap": ref.sts_tap,
        "sts_time": ref.sts_time, "present": int(ref.present), "fp_pow": ref.fp_pow, "peak_pow": ref.peak_pow,
        "sts_pow": ref.sts_pow, "sts_peak": ref.sts_peak_pow, "noise": ref.noise_pow, "nlos": int(ref.nlos),
        "joint_port": int(ref.joint), "weak": int(not ref.verifiable), "weak_stat": int(not ref.verifiable),
        "ref_pow": ref.ref_pow,
    }
    for name, expected in fields.items():
        assert result[name] == expected, f"{name} {result[name]} expected {expected}"
    assert result["bank"] == 1


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def sts_run_joint(dut):
    """STS runs after the preamble run of their frame against the integer reference of the joint search."""
    rng = np.random.default_rng(13)
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    joint = fallback = 0
    for trial in range(12):
        paths = [(0.0, 1.0)] if trial % 3 == 0 else [(0.0, 10 ** (-rng.uniform(0, 12) / 20)),
                                                    (rng.uniform(2, 12), 1.0)]
        delay = rng.uniform(40, 80)
        drift = rng.uniform(-0.6, 0.6)
        amplitude = rng.uniform(3000, 20000)
        pre = channel_cir(rng, delay, paths, amplitude, 20)
        sts = channel_cir(rng, delay + drift, paths, amplitude * rng.uniform(0.3, 1.0), rng.uniform(12, 22))
        bench.bank[0], bench.bank[1] = pre, sts
        first = await bench.run(0)
        ref_pre = Reference(*pre, cfg)
        compare(first, ref_pre)
        result = await bench.run(1)
        ref = JointReference(pre, sts, cfg, ref_pre)
        compare_joint(result, ref)
        joint += ref.joint
        fallback += not ref.joint
        dut._log.info("trial %d: joint %d shift %d tap %d sts tap %d present %d, %d cycles", trial, ref.joint,
                      ref.shift, ref.tap, ref.sts_tap, ref.present, result["cycles"])
    assert joint and fallback, f"{joint} joint and {fallback} fallback runs"


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def ratio_reference_half_chip(dut):
    """One path whose STS bank lies a little under half a chip late: the shift rounds to zero, the STS peak falls
    on the next tap, and the ratio reference is the preamble tap of the path, so the genuine frame passes."""
    rng = np.random.default_rng(21)
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    for trial in range(4):
        delay = rng.integers(40, 80) + 0.1
        amplitude = rng.uniform(8000, 20000)
        pre = channel_cir(rng, delay, [(0.0, 1.0)], amplitude, 30)
        sts = channel_cir(rng, delay + 0.45, [(0.0, 1.0)], amplitude, 30)
        bench.bank[0], bench.bank[1] = pre, sts
        first = await bench.run(0)
        ref_pre = Reference(*pre, cfg)
        compare(first, ref_pre)
        result = await bench.run(1)
        ref = JointReference(pre, sts, cfg, ref_pre)
        compare_joint(result, ref)
        assert ref.sts_peak_tap - ref.shift == ref.tap + 1, (trial, ref.sts_peak_tap, ref.shift, ref.tap)
        ratio_fail = result["sts_pow"] * result["ref_pow"] * 4 < result["fp_pow"] * result["sts_peak"]
        assert not ratio_fail, (trial, result)
        assert not ref.check(128 * ref_pre.tap + ref_pre.frac)["ratio"], trial
