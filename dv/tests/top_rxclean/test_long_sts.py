import cocotb
import numpy as np

from clean import FULL, OFFSETS_PPM, FrameSpec, lead_run, seeds_from_env
from common.scenarios import FIELDS
from npl_model.headers import DEFS

# The code table holds the length-31 m-sequence in entries 0 to 30 and zeros above. Every frame
# is at P = 124 with a long STS. The suite plays the listed seeds, the full run these and a range
# of seeds from the first, and a seed list is judged as a whole.
LONG_STS_FIRST = 10000
LONG_STS_FRAMES = 96
# 18330: NPRE 49 with NSTS 127 at -40 ppm, 21049: NPRE 52 with NSTS 118 at 0 ppm
LONG_STS_SEEDS = (10003, 10026, 18330, 21049)

SHORT_PREAMBLE_FIRST = 11000
SHORT_PREAMBLE_FRAMES = 16
SHORT_PREAMBLE_SEEDS = (11001, 11010)

SHORT_PREAMBLE = [(DEFS.UNIT_TRK, FIELDS.TRK_FINE_PAIRS_LSB, FIELDS.TRK_FINE_PAIRS_W, 0),
                  (DEFS.UNIT_TRK, FIELDS.TRK_ZK_SKIP_LSB, FIELDS.TRK_ZK_SKIP_W, 0)]


def long_sts_frame(seed, preambles, sts):
    gen = np.random.default_rng(seed)
    return FrameSpec(seed=seed, k=31, l_log2=2, n_pre=int(gen.integers(preambles[0], preambles[1] + 1)),
                     n_sts=int(gen.integers(sts[0], sts[1] + 1)), length=int(gen.integers(0, 41)),
                     offset_ppm=float(gen.choice(OFFSETS_PPM)), fraction=float(gen.uniform(0, 1)))


def run_seeds(first, frames, chosen):
    return seeds_from_env(sorted(set(range(first, first + frames)) | set(chosen)) if FULL else chosen)


@cocotb.test(timeout_time=4000 if FULL else 100, timeout_unit="ms")
async def long_sts_p124(dut):
    """K = 31, L = 4, 48 to 64 preamble symbols, NSTS 96 to 127, 0 to 40 bytes at 0, +-20 and +-40 ppm,
    reset settings."""
    seeds = run_seeds(LONG_STS_FIRST, LONG_STS_FRAMES, LONG_STS_SEEDS)
    await lead_run(dut, [long_sts_frame(seed, (48, 64), (96, 127)) for seed in seeds], [])


@cocotb.test(timeout_time=1000 if FULL else 100, timeout_unit="ms")
async def long_sts_p124_short_preamble(dut):
    """K = 31, L = 4, 32 to 47 preamble symbols, NSTS 64 to 127, 0 to 40 bytes at 0, +-20 and +-40 ppm,
    FINE_PAIRS 0 and ZK_SKIP 0."""
    seeds = run_seeds(SHORT_PREAMBLE_FIRST, SHORT_PREAMBLE_FRAMES, SHORT_PREAMBLE_SEEDS)
    await lead_run(dut, [long_sts_frame(seed, (32, 47), (64, 127)) for seed in seeds], SHORT_PREAMBLE)
