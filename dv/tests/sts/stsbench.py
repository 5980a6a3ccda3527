"""Drivers around npl_sts_tb: a modelled key unit, transmitter pops and matched-filter takes."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import sts_ref

PERIOD_NS = 16
WATCHDOG_CYCLES = 100_000
PH_STS = 4
CMD_ZEROIZE = 2
ST_BUSY, ST_KEY_ERR, ST_COEF_LATE, ST_STALE = 0, 2, 3, 8


class StsBench:
    def __init__(self, dut):
        self.dut = dut
        self.sts_pulses = int(os.environ.get("NPL_CIR_TAPS", "1016")) // 8
        self.key = bytes(random.getrandbits(8) for _ in range(16))
        self.upper96 = bytes(random.getrandbits(8) for _ in range(12))
        self.bit_map = random.sample(range(128), 128)
        self.gnt_probability = 0.7
        self.latency = (12, 30)
        self.error_counters = set()
        self.requests = []
        self.responses = []
        self.extra = collections.deque()
        self.cycle = 0
        self.pop_enable = False
        self.popped = []
        self.pop_probability = 1.0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        for name in ("srst", "hif_cmd", "rrc_sts_arm", "rrc_sts_tx", "rrc_sts_sess", "rrc_sts_ctr",
                     "rrc_abort", "sfd_phase", "tx_sts_rd", "acq_coef_take", "key_sts_gnt",
                     "key_sts_vld", "key_sts_blk", "key_sts_tag", "key_sts_err", "fp_done",
                     "fp_bank", "fp_tap", "fp_frac", "fp_fp_pow", "fp_ref_pow", "fp_sts_time", "fp_sts_pow",
                     "fp_sts_peak", "fp_present", "fp_sts_weak", "fp_joint"):
            getattr(dut, name).value = 0
        self.set_cfg()
        self.set_map(self.bit_map)
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.run())

    def set_cfg(self, delta_max=256, ratio_log2=2, n_sts=2):
        self.delta_max = delta_max
        self.ratio_log2 = ratio_log2
        self.n_sts = n_sts
        self.dut.cfg.value = delta_max | (ratio_log2 << 16)
        self.dut.cfg_frm.value = 0x0840_027F | (n_sts << 32) | (5041 << 64)

    def set_map(self, bit_map):
        self.bit_map = list(bit_map)
        word = 0
        for n, value in enumerate(self.bit_map):
            word |= value << (7 * n)
        self.dut.hif_sts_map.value = word

    def status(self, bit):
        return (int(self.dut.sts_stat.value) >> bit) & 1

    async def run(self):
        """Falling-edge loop: key unit and transmitter pops."""
        dut = self.dut
        while True:
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog"
            dut.key_sts_vld.value = 0
            dut.key_sts_err.value = 0
            due = [r for r in self.responses if r[0] <= self.cycle]
            if self.extra:
                self.answer(*self.extra.popleft())
            elif due:
                self.responses.remove(due[0])
                self.answer(*due[0][1:])
            dut.tx_sts_rd.value = 0
            await Timer(1, unit="ns")
            # like the key unit, a flush drops every request held and grants none in its cycle
            flush = int(dut.srst.value) or int(dut.rrc_abort.value) or (int(dut.hif_cmd.value) >> CMD_ZEROIZE & 1)
            if flush:
                self.responses.clear()
            gnt = not flush and random.random() < self.gnt_probability
            dut.key_sts_gnt.value = int(gnt)
            await Timer(1, unit="ns")
            if self.pop_enable and int(dut.sts_tx_rdy.value) and random.random() < self.pop_probability:
                dut.tx_sts_rd.value = 1
                self.popped.append(int(dut.sts_tx_pol.value))
            if gnt and int(dut.sts_key_req.value):
                ctr = int(dut.sts_key_ctr.value)
                tag = int(dut.sts_key_tag.value)
                self.requests.append((self.cycle, ctr, tag))
                due = self.cycle + random.randint(*self.latency)
                if self.responses:
                    due = max(due, self.responses[-1][0] + 1)
                self.responses.append((due, ctr, tag))
            await FallingEdge(dut.clk)

    def answer(self, ctr, tag, error=None):
        dut = self.dut
        if error is None:
            error = ctr in self.error_counters
        dut.key_sts_tag.value = tag
        if error:
            dut.key_sts_err.value = 1
        else:
            dut.key_sts_vld.value = 1
            dut.key_sts_blk.value = int.from_bytes(sts_ref.aes_block(self.key, self.upper96, ctr), "big")

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def arm(self, counter, transmit, release=None):
        dut = self.dut
        if release:
            getattr(dut, release[0]).value = release[1]
        dut.rrc_sts_ctr.value = counter
        dut.rrc_sts_sess.value = random.randrange(8)
        dut.rrc_sts_tx.value = int(transmit)
        dut.rrc_sts_arm.value = 1
        await FallingEdge(dut.clk)
        dut.rrc_sts_arm.value = 0

    async def pulse(self, name, value=1):
        signal = getattr(self.dut, name)
        signal.value = value
        await FallingEdge(self.dut.clk)
        signal.value = 0

    def expected_bits(self, counter):
        return sts_ref.sts_bits(self.key, self.upper96, counter, self.n_sts * self.sts_pulses,
                                self.bit_map)

    async def receive(self, take_period=None, first_wait=2000):
        """Take every STS symbol at the matched filter's pace; returns the symbols and timing."""
        dut = self.dut
        period = take_period or self.sts_pulses
        symbols = []
        refill = []
        for _ in range(first_wait):
            if int(dut.sts_coef_vld.value):
                break
            await FallingEdge(dut.clk)
        first_valid = self.cycle
        for index in range(self.n_sts):
            assert int(dut.sts_coef_vld.value), f"symbol {index} not valid at its take"
            word = int(dut.sts_coef.value)
            symbols.append([(word >> j) & 1 for j in range(self.sts_pulses)])
            assert word >> self.sts_pulses == 0, "bits above S set"
            dut.acq_coef_take.value = 1
            await FallingEdge(dut.clk)
            dut.acq_coef_take.value = 0
            taken = self.cycle
            for _ in range(period - 1):
                await FallingEdge(dut.clk)
                if index + 1 < self.n_sts and int(dut.sts_coef_vld.value) and len(refill) == index:
                    refill.append(self.cycle - taken)
        return symbols, first_valid, refill
