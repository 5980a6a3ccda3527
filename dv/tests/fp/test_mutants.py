import cocotb
import numpy as np

from fp_bench import CIR_TAPS, FpBench, JointReference, Reference, channel_cir, config
from test_fp import compare, compare_joint


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def joint_anchor_stays_in_bank(dut):
    """Joint runs with the preamble path on the last tap and the STS bank one chip early, so the joint sum one
    tap past the bank holds the STS bank's last tap. The anchor step must not take that tap."""
    word, cfg = config()
    bench = FpBench(dut)
    await bench.start(word)
    rng = np.random.default_rng(53)
    last = 0
    for trial in range(6):
        pre = channel_cir(rng, CIR_TAPS - 1.0 + rng.uniform(-0.3, 0.3), [(0.0, 1.0)], rng.uniform(4000, 20000),
                          rng.uniform(10, 16))
        sts_i, sts_q = channel_cir(rng, CIR_TAPS - 3.0 + rng.uniform(-0.3, 0.3),
                                   [(0.0, 1.0), (2.0, rng.uniform(0.3, 0.9))], rng.uniform(4000, 20000),
                                   rng.uniform(20, 30))
        # Loud taps of one residue in the noise window raise the floors at the STS path but not at the last
        # tap, so the last STS tap normalizes above the joint sums of the taps the anchor step compares.
        level = int(max(np.abs(sts_i).max(), np.abs(sts_q).max()) * rng.uniform(0.15, 0.3))
        sts_i[cfg["NOISE_START"] + 4:cfg["NOISE_START"] + (1 << cfg["NOISE_LOG2"]):8] += level
        bench.bank[0], bench.bank[1] = pre, (sts_i, sts_q)
        ref_pre = Reference(*pre, cfg)
        compare(await bench.run(0), ref_pre)
        result = await bench.run(1)
        ref = JointReference(pre, (sts_i, sts_q), cfg, ref_pre)
        compare_joint(result, ref)
        dut._log.info("trial %d: joint %d shift %d tap %d", trial, ref.joint, ref.shift, ref.tap)
        last += ref.joint and ref.shift == -1 and ref.tap >= CIR_TAPS - 2
    assert last >= 3, f"{last} joint runs one chip early ended in the last two taps"
