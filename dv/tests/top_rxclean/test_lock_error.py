import cocotb
import numpy as np

from clean import FULL, OFFSETS_PPM, CleanBench, FrameSpec, phr_of, seeds_from_env
from common.records import RxRecord
from common.scenarios import FIELDS, set_fields
from npl_model.headers import DEFS
from rxfront import frame_faults

FULL_FRAMES = 200
SFD_TIMEOUT = 255

# The suite plays the few seeds of each test, the full run FULL_FRAMES seeds from its first. A
# frame can end differently after other frames, because the receiver is not reset between them,
# so a seed list is judged as a whole.
P124_FIRST = 6000
P124_SEEDS = (6026,)

LS_OFF_K31_FIRST = 7000
LS_OFF_K31_SEEDS = (7010, 7028, 7048)

LS_OFF_K127_FIRST = 8000
LS_OFF_K127_SEEDS = (8005, 8008, 8010)

FINE_PAIRS_0_FIRST = 9000
FINE_PAIRS_0_SEEDS = (9007, 9056, 9066)

LS_OFF = [(DEFS.UNIT_TRK, FIELDS.TRK_LS_EN, 1, 0)]
FINE_PAIRS_0 = [(DEFS.UNIT_TRK, FIELDS.TRK_FINE_PAIRS_LSB, FIELDS.TRK_FINE_PAIRS_W, 0)]
TIMEOUT_RAISED = [(DEFS.UNIT_SFD, FIELDS.SFD_TIMEOUT_LSB, FIELDS.SFD_TIMEOUT_W, SFD_TIMEOUT)]


def p124_frame(seed):
    gen = np.random.default_rng(seed)
    return FrameSpec(seed=seed, k=31, l_log2=2, n_pre=int(gen.integers(48, 71)), n_sts=int(gen.integers(1, 5)),
                     length=int(gen.integers(60, 128)), offset_ppm=float(gen.choice((0.0, 40.0, -40.0))),
                     fraction=float(gen.uniform(0, 1)))


def short_data_frame(seed, k, l_log2, preambles):
    gen = np.random.default_rng(seed)
    return FrameSpec(seed=seed, k=k, l_log2=l_log2, n_pre=int(gen.integers(preambles[0], preambles[1] + 1)),
                     n_sts=int(gen.integers(1, 4)), length=int(gen.integers(0, 4)),
                     offset_ppm=float(gen.choice(OFFSETS_PPM[:3])), fraction=float(gen.uniform(0, 1)))


def run_seeds(first, chosen):
    return seeds_from_env(range(first, first + FULL_FRAMES) if FULL else chosen)


async def lock_error_run(dut, specs, settings):
    """Each frame into its own host receive with the given fields written after reset. Every frame
    must end OK with the PHR and payload of the stimulus and its timestamp within 10 cm of the true
    arrival."""
    bench = CleanBench(dut)
    await bench.start(bench.spec_config(specs[0]))
    await set_fields(bench.device, settings)
    faults = []
    for spec in specs:
        outcome, stimulus = await bench.run_spec(spec)
        found = frame_faults(outcome, stimulus)
        if outcome.status == "OK":
            phr = RxRecord(outcome.record).phr
            if phr != phr_of(stimulus.config.payload):
                found.append(f"PHR {phr:#x}, expected {phr_of(stimulus.config.payload):#x}")
        if found:
            model = stimulus.model()
            dut._log.info("%s: %s (model receiver: payload %s, arrival %+.2f chips from the truth)",
                          spec.describe(), outcome.describe(),
                          "right" if model["payload"] == stimulus.config.payload else "wrong",
                          model["arrival_rx_chips"] - stimulus.arrival_chips)
            faults.append(f"{spec.describe()}: {'; '.join(found)}")
        else:
            dut._log.info("%s: %s", spec.describe(), outcome.describe())
    dut._log.info("%d of %d frames wrong", len(faults), len(specs))
    assert not faults, f"{len(faults)} of {len(specs)} frames wrong: " + " | ".join(faults)


# P = 124 with long payloads

# The code table holds the length-31 m-sequence in entries 0 to 30 and zeros above.
@cocotb.test(timeout_time=400 if FULL else 200, timeout_unit="ms")
async def p124_long_payload(dut):
    """K = 31, L = 4, 48 to 70 preamble symbols, NSTS 1 to 4, 60 to 127 payload bytes at 0 and +-40 ppm."""
    specs = [p124_frame(seed) for seed in run_seeds(P124_FIRST, P124_SEEDS)]
    await lock_error_run(dut, specs, [])


# lock error left on the data

@cocotb.test(timeout_time=4000 if FULL else 100, timeout_unit="ms")
async def ls_off_k31_l8(dut):
    """LS_EN 0, K = 31, L = 8, 32 to 149 preamble symbols, NSTS 1 to 3, 0 to 3 bytes at 0 and +-20 ppm."""
    specs = [short_data_frame(seed, 31, 3, (32, 149)) for seed in run_seeds(LS_OFF_K31_FIRST, LS_OFF_K31_SEEDS)]
    await lock_error_run(dut, specs, LS_OFF + TIMEOUT_RAISED)


@cocotb.test(timeout_time=4000 if FULL else 100, timeout_unit="ms")
async def ls_off_k127_l4(dut):
    """LS_EN 0, K = 127, L = 4, 32 to 47 preamble symbols, NSTS 1 to 3, 0 to 3 bytes at 0 and +-20 ppm."""
    specs = [short_data_frame(seed, 127, 2, (32, 47)) for seed in run_seeds(LS_OFF_K127_FIRST, LS_OFF_K127_SEEDS)]
    await lock_error_run(dut, specs, LS_OFF + TIMEOUT_RAISED)


@cocotb.test(timeout_time=4000 if FULL else 100, timeout_unit="ms")
async def fine_pairs_0_k31_l8(dut):
    """FINE_PAIRS 0, K = 31, L = 8, 90 to 149 preamble symbols, NSTS 1 to 3, 0 to 3 bytes at 0 and
    +-20 ppm."""
    specs = [short_data_frame(seed, 31, 3, (90, 149))
             for seed in run_seeds(FINE_PAIRS_0_FIRST, FINE_PAIRS_0_SEEDS)]
    await lock_error_run(dut, specs, FINE_PAIRS_0 + TIMEOUT_RAISED)
