import cocotb
import numpy as np

from clean import FULL, FrameSpec, lead_faults, seeds_from_env
from common.scenarios import FIELDS
from npl_model.headers import DEFS

# The code table holds the length-31 m-sequence in entries 0 to 30 and zeros above, and the
# tracker runs the short-preamble settings. A cell is one range of preamble lengths with one set
# of offsets, and draws its frames from seeds first to first + 999. The suite plays the listed
# seeds of each cell, the full run these and CELL_FRAMES seeds from each cell's first. A test runs
# the seeds of its cells in rising order without a reset, and its seed list is judged as a whole.
CELL_FRAMES = 16

SHORT_PREAMBLE = [(DEFS.UNIT_TRK, FIELDS.TRK_FINE_PAIRS_LSB, FIELDS.TRK_FINE_PAIRS_W, 0),
                  (DEFS.UNIT_TRK, FIELDS.TRK_ZK_SKIP_LSB, FIELDS.TRK_ZK_SKIP_W, 0)]

NEAR_OFFSETS_PPM = (0.0, 20.0, -20.0)
FAR_OFFSETS_PPM = (20.0, -20.0, 40.0, -40.0)

# (first seed, preamble symbols, offsets, suite seeds) by log2 L
CELLS = {
    # 20011: NPRE 23, NSTS 1 at 0 ppm, 20021: NPRE 16
    2: [(20000, (16, 31), NEAR_OFFSETS_PPM, (20001, 20011, 20021)),
        (21000, (32, 47), (0.0,), (21001, 21012)),
        (22000, (32, 47), FAR_OFFSETS_PPM, (22004, 22011))],
    # 23006: NPRE 16
    3: [(23000, (16, 31), NEAR_OFFSETS_PPM, (23000, 23006, 23013)),
        (24000, (32, 47), (0.0,), (24000,)),
        (25000, (32, 47), FAR_OFFSETS_PPM, (25000,))],
}


def short_frame(seed, l_log2, preambles, offsets):
    gen = np.random.default_rng(seed)
    return FrameSpec(seed=seed, k=31, l_log2=l_log2, n_pre=int(gen.integers(preambles[0], preambles[1] + 1)),
                     n_sts=int(gen.integers(1, 5)), length=int(gen.integers(0, 21)),
                     offset_ppm=float(gen.choice(offsets)), fraction=float(gen.uniform(0, 1)))


def cell_frame(seed):
    """The frame of a seed, drawn in the cell that the seed lies in."""
    for l_log2, cells in CELLS.items():
        for first, preambles, offsets, _ in cells:
            if first <= seed < first + 1000:
                return short_frame(seed, l_log2, preambles, offsets)
    raise ValueError(f"seed {seed} lies in no cell")


async def cells_run(dut, l_log2):
    default = []
    for first, _, _, chosen in CELLS[l_log2]:
        default += sorted(set(range(first, first + CELL_FRAMES)) | set(chosen)) if FULL else chosen
    seeds = seeds_from_env(default)
    specs = [cell_frame(seed) for seed in seeds]
    faults = await lead_faults(dut, specs, SHORT_PREAMBLE)
    for first, preambles, offsets, _ in CELLS[l_log2]:
        cell = [seed for seed in seeds if first <= seed < first + 1000]
        if cell:
            dut._log.info("NPRE %d to %d at %s ppm: %d of %d frames wrong", preambles[0], preambles[1],
                          ", ".join(f"{offset:+.0f}" for offset in offsets),
                          sum(seed in faults for seed in cell), len(cell))
    assert not faults, f"{len(faults)} of {len(specs)} frames wrong: " + " | ".join(faults.values())


@cocotb.test(timeout_time=1000 if FULL else 100, timeout_unit="ms")
async def short_k31_p124(dut):
    """K = 31, L = 4, NSTS 1 to 4, 0 to 20 bytes, 16 to 31 preamble symbols at 0 and +-20 ppm, 32 to 47
    at 0 ppm and at +-20 and +-40 ppm."""
    await cells_run(dut, 2)


@cocotb.test(timeout_time=1000 if FULL else 100, timeout_unit="ms")
async def short_k31_p248(dut):
    """K = 31, L = 8, NSTS 1 to 4, 0 to 20 bytes, 16 to 31 preamble symbols at 0 and +-20 ppm, 32 to 47
    at 0 ppm and at +-20 and +-40 ppm."""
    await cells_run(dut, 3)
