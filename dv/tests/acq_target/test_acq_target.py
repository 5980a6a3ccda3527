import os
import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer

from npl_model import channel, frame, timing

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))
FULL = os.environ.get("NPL_ACQ_TARGET_FULL", "") == "1"
SEED = int(os.environ.get("NPL_ACQ_TARGET_SEED", "0"))

K = 127
LOG2L = 2
P = K << LOG2L
LANES = 8
TRK_W = 10
SNR_DB = -15.0
PPM = 40.0
PREAMBLE_SYMBOLS = 16
LEAD_MAX = 64
WINDOW_SYMBOLS = 64
TAP_TOLERANCE = 3

# search settings: two-tap window, 15 stored symbols, threshold 16 times the expected
# noise energy of a bin
ACQ_CFG = {"win": (0, 3, 2), "qshift": (4, 4, 10), "nmin": (8, 5, 8), "dthr": (16, 10, 256)}
CIR_CFG = {"leak": (0, 4, 3), "seg_shift": (8, 4, 2), "prod_shift": (16, 5, 6)}

# The suite runs reduced counts. Their pass bounds are set so that a search that meets
# the target fails with probability under 0.1 %: at 99 % detection, 3 or more misses in
# 20 trials has probability 0.10 %; at 1 false alarm in 1000 windows, 2 or more in 20
# windows has probability 0.02 %. The full counts can be changed for a measurement run.
TRIALS_PER_SIGN = int(os.environ.get("NPL_ACQ_TARGET_TRIALS", "500" if FULL else "10"))
FA_WINDOWS = int(os.environ.get("NPL_ACQ_TARGET_WINDOWS", "3000" if FULL else "20"))
MISS_BOUND = 3
FA_BOUND = 2
WATCHDOG_CYCLES = 40_000


def pack_fields(fields):
    word = 0
    for lsb, width, value in fields.values():
        word |= (value & ((1 << width) - 1)) << lsb
    return word


def ternary_word(chips):
    word = 0
    for index, chip in enumerate(chips):
        word |= {0: 0, 1: 1, -1: 3}[int(chip)] << (2 * index)
    return word


class TargetBench:
    def __init__(self, dut):
        self.dut = dut
        self.gen = np.random.default_rng(random.getrandbits(32) + SEED)
        self.code = np.array(frame.default_code(K))

    async def start(self):
        dut = self.dut
        dut.cfg_acq.value = pack_fields(ACQ_CFG)
        dut.cfg_cir.value = pack_fields(CIR_CFG)
        dut.cfg_frm.value = K | (LOG2L << 8) | (PREAMBLE_SYMBOLS << 16)
        dut.code_tbl.value = ternary_word(self.code)
        dut.load.value = 0
        dut.start.value = 0
        dut.length.value = 0
        # a falling edge on rst_n, whatever the random start value was
        dut.rst_n.value = 1
        await Timer(4, unit="ns")
        dut.rst_n.value = 0
        await Timer(40, unit="ns")
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)

    def samples(self, chips, fraction, tx_ppm, seed):
        config = channel.ChannelConfig(amplitude=2.0, snr_db=SNR_DB, tx_ppm=tx_ppm, rx_ppm=0.0,
                                       carrier_phase=float(self.gen.uniform(0, 2 * np.pi)),
                                       adc_width=ADC_WIDTH, seed=seed)
        if not np.any(chips):
            config.amplitude = 2.0
            link = channel.Link(config)
            i, q = link.sample(channel.clock_times(len(chips), 0.0))
        else:
            i, q, _, _ = channel.transmit(chips, config, lead_in_chips=0, tail_chips=0,
                                          start_s=fraction * timing.CHIP_S)
        scale = 1 << (TRK_W - ADC_WIDTH)
        return i * scale, q * scale

    async def play(self, i, q):
        """Play the samples from the start of a search; returns the detection or None."""
        dut = self.dut
        cycles = len(i) // LANES
        mask = (1 << TRK_W) - 1
        lines = []
        for c in range(cycles):
            word = 0
            for j in range(LANES):
                word |= (int(i[8 * c + j]) & mask) << (TRK_W * j)
                word |= (int(q[8 * c + j]) & mask) << (TRK_W * (LANES + j))
            lines.append(f"{word:040x}")
        with open("samples.hex", "w") as handle:
            handle.write("\n".join(lines) + "\n")
        dut.load.value = 1
        await RisingEdge(dut.clk)
        dut.load.value = 0
        dut.length.value = cycles - 1
        await ClockCycles(dut.clk, 8)
        dut.start.value = 1
        await RisingEdge(dut.clk)
        dut.start.value = 0
        await RisingEdge(dut.clk)
        await First(RisingEdge(dut.done), Timer(16 * WATCHDOG_CYCLES, unit="ns"))
        assert int(dut.done.value), "watchdog: playback did not end"
        await ClockCycles(dut.clk, 40)
        if int(dut.det_seen.value):
            return int(dut.det_cycle.value), int(dut.det_tap.value), int(dut.det_bin.value)
        return None


async def detection_trials(bench, tx_ppm):
    found = 0
    wrong = 0
    late = []
    for _ in range(TRIALS_PER_SIGN):
        lead_symbols = int(bench.gen.integers(0, LEAD_MAX + 1))
        offset = int(bench.gen.integers(0, P))
        fraction = float(bench.gen.uniform(0, 1))
        lead = lead_symbols * P + offset
        symbol = np.zeros(P, dtype=int)
        symbol[:: 1 << LOG2L] = bench.code
        chips = np.concatenate([np.zeros(lead, dtype=int), np.tile(symbol, PREAMBLE_SYMBOLS),
                                np.zeros(4 * P, dtype=int)])
        chips = np.concatenate([chips, np.zeros((-len(chips)) % 8, dtype=int)])
        i, q = bench.samples(chips, fraction, tx_ppm, int(bench.gen.integers(1 << 30)))
        result = await bench.play(i, q)
        if result is None:
            late.append(lead_symbols)
            continue
        det_cycle, det_tap, _ = result
        drift = (8 * det_cycle - lead) * tx_ppm * 1e-6
        expect = (lead + fraction + drift) % P
        error = (det_tap - expect + P / 2) % P - P / 2
        if abs(error) <= TAP_TOLERANCE:
            found += 1
        else:
            wrong += 1
    return found, wrong, late


@cocotb.test()
async def acquisition_target(dut):
    """Detection within 16 preamble symbols at -15 dB per pulse, random sampling phase,
    +40 and -40 ppm, up to 64 noise symbols ahead; false alarms over 64-symbol noise windows."""
    bench = TargetBench(dut)
    await bench.start()
    total = 0
    missed = 0
    for sign in (1, -1):
        found, wrong, late = await detection_trials(bench, sign * PPM)
        total += TRIALS_PER_SIGN
        missed += TRIALS_PER_SIGN - found
        dut._log.info("%+.0f ppm: %d of %d detected at the code boundary, %d at another tap, %d missed",
                      sign * PPM, found, TRIALS_PER_SIGN, wrong, len(late))

    alarms = 0
    for _ in range(FA_WINDOWS):
        chips = np.zeros(WINDOW_SYMBOLS * P, dtype=int)
        i, q = bench.samples(chips, 0.0, 0.0, int(bench.gen.integers(1 << 30)))
        if await bench.play(i, q) is not None:
            alarms += 1
    rate = 1 - missed / total
    dut._log.info("detection %.4f over %d trials (%d missed), false alarms %d in %d windows", rate, total,
                  missed, alarms, FA_WINDOWS)
    if FULL:
        assert rate >= 0.99, f"detection {rate:.4f} under 0.99"
        assert alarms * 1000 < FA_WINDOWS, f"{alarms} false alarms in {FA_WINDOWS} windows"
    else:
        assert missed < MISS_BOUND, f"{missed} misses in {total} trials"
        assert alarms < FA_BOUND, f"{alarms} false alarms in {FA_WINDOWS} windows"
