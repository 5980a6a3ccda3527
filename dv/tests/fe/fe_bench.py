import os
import random

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))
LANES = 8
FE_W = 10
CFG_BITS = 256

# configuration fields: (bit position, width)
FIELDS = {
    "dc_en": (0, 1),
    "notch_en": (1, 1),
    "agc_en": (2, 1),
    "dc_block": (4, 4),
    "dc_leak": (8, 4),
    "notch_block": (12, 4),
    "notch_mu": (16, 4),
    "notch_kf": (20, 5),
    "notch_min": (26, 6),
    "notch_freq": (32, 20),
    "clip_win": (64, 4),
    "clip_thr": (80, 16),
    "pwr_high": (96, 16),
    "pwr_low": (112, 16),
    "gain_init": (128, 6),
    "gain_min": (136, 6),
    "gain_max": (144, 6),
    "agc_win": (152, 4),
}

DEFAULTS = {
    "dc_en": 1,
    "dc_block": 4,
    "dc_leak": 3,
    "notch_block": 4,
    "notch_mu": 1,
    "notch_kf": 7,
    "notch_min": 24,
    "clip_win": 8,
    "clip_thr": 8,
    "pwr_high": 0x400,
    "pwr_low": 0x100,
    "gain_init": 32,
    "gain_max": 63,
    "agc_win": 10,
}

WATCHDOG_CYCLES = 200_000


def pack_config(values):
    word = 0
    for name, value in values.items():
        lsb, width = FIELDS[name]
        word |= (value & ((1 << width) - 1)) << lsb
    return word


def pack_lanes(samples, width):
    word = 0
    mask = (1 << width) - 1
    for lane, sample in enumerate(samples):
        word |= (int(sample) & mask) << (lane * width)
    return word


def unpack_lanes(word, width):
    mask = (1 << width) - 1
    values = []
    for lane in range(LANES):
        value = (word >> (lane * width)) & mask
        if value >> (width - 1):
            value -= 1 << width
        values.append(value)
    return values


def adc_limits():
    return -(1 << (ADC_WIDTH - 1)), (1 << (ADC_WIDTH - 1)) - 1


def quantize(samples):
    """Round and clip floating samples on the 8-bit scale to the converter's codes."""
    low, high = adc_limits()
    scale = 2.0 ** (ADC_WIDTH - 8)
    return np.clip(np.round(samples * scale), low, high).astype(int)


class FeBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.config = dict(DEFAULTS)

    async def start(self, **overrides):
        dut = self.dut
        dut._log.info("ADC_WIDTH %d", ADC_WIDTH)
        self.config.update(overrides)
        dut.cfg.value = pack_config(self.config)
        dut.adc_i.value = random.getrandbits(8 * ADC_WIDTH)
        dut.adc_q.value = random.getrandbits(8 * ADC_WIDTH)
        dut.rrc_rx_on.value = 0
        dut.sfd_frame_active.value = 0
        dut.srst.value = 0
        dut.rst_n.value = 0
        clock = Clock(dut.clk, 16, unit="ns")
        clock.start()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def configure(self, **overrides):
        self.config.update(overrides)
        self.dut.cfg.value = pack_config(self.config)

    async def run(self, samples_i, samples_q, rx_on=None, frame_active=None, on_cycle=None):
        """Drive one row of eight codes per cycle and collect the outputs seen after each edge."""
        dut = self.dut
        cycles = samples_i.shape[0]
        out_i = np.zeros((cycles, LANES), dtype=int)
        out_q = np.zeros((cycles, LANES), dtype=int)
        valid = np.zeros(cycles, dtype=bool)
        clip_evt = np.zeros(cycles, dtype=bool)
        gain = np.zeros(cycles, dtype=int)
        for cycle in range(cycles):
            if on_cycle is not None:
                on_cycle(cycle)
            dut.adc_i.value = pack_lanes(samples_i[cycle], ADC_WIDTH)
            dut.adc_q.value = pack_lanes(samples_q[cycle], ADC_WIDTH)
            dut.rrc_rx_on.value = 1 if rx_on is None else int(rx_on[cycle])
            dut.sfd_frame_active.value = 0 if frame_active is None else int(frame_active[cycle])
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog"
            valid[cycle] = bool(dut.fe_vld.value)
            out_i[cycle] = unpack_lanes(dut.fe_i.value.to_unsigned(), FE_W)
            out_q[cycle] = unpack_lanes(dut.fe_q.value.to_unsigned(), FE_W)
            clip_evt[cycle] = bool(dut.fe_clip_evt.value)
            gain[cycle] = dut.fe_gain.value.to_unsigned()
        return {"i": out_i, "q": out_q, "vld": valid, "clip": clip_evt, "gain": gain}

    def status(self, word):
        return (self.dut.fe_stat.value.to_unsigned() >> (32 * word)) & 0xFFFFFFFF
