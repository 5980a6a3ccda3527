import cocotb

from clean import FULL, clean_run, draw_frame, long_k31_frames, seeds_from_env

# simulated time, with room for every frame of a run to end on its longest PHR
TIMEOUT_MS = 4000 if FULL else 100

# Every frame must end OK with its payload and its timestamp within 10 cm of the true arrival.
# The suite plays a few frames of each kind on fixed seeds, the full run 300 frames over every format.
FULL_FRAMES = 300


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def clean_frames(dut):
    """Frames drawn over every format, preamble length, STS length, payload length and offset."""
    seeds = range(1000, 1000 + (FULL_FRAMES if FULL else 3))
    await clean_run(dut, [draw_frame(seed) for seed in seeds_from_env(seeds)])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def clean_k31_long_preamble(dut):
    """Length-31 frames with 96 to 110 preamble symbols at L = 8 and 16."""
    await clean_run(dut, long_k31_frames(seeds_from_env(range(2000, 2005))))
