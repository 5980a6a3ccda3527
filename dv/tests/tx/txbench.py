"""Drivers and monitors around npl_tx_tb: a modelled key unit and payload codec."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import tx_ref

PERIOD_NS = 16
TICKS_PER_CYCLE = 1024
WATCHDOG_CYCLES = 200_000
CLIENT_STS = 0


class TxBench:
    def __init__(self, dut):
        self.dut = dut
        self.sts_pulses = int(os.environ.get("NPL_CIR_TAPS", "1016")) // 8
        self.key = bytes(random.getrandbits(8) for _ in range(16))
        self.upper96 = bytes(random.getrandbits(8) for _ in range(12))
        self.bit_map = list(range(128))
        self.key_latency = 14
        self.gnt_probability = 1.0
        self.error_counters = set()
        self.pay_bits = collections.deque()
        self.pay_ready = True
        self.requests = []
        self.responses = collections.deque()
        self.chips = {}
        self.active_cycles = []
        self.done_cycles = []
        self.late_cycles = []
        self.end_status = []
        self.cycle = 0
        self.pay_pops = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        dut.time_init.value = random.getrandbits(20)
        for name in ("srst", "rrc_tx_arm", "rrc_tx_immediate", "rrc_abort", "rrc_sts_arm",
                     "key_sts_gnt", "key_sts_vld", "key_sts_err", "pay_tx_rdy",
                     "pay_tx_bit", "pay_tx_last"):
            getattr(dut, name).value = 0
        dut.rrc_tx_time.value = 0
        dut.rrc_sts_sess.value = 0
        dut.rrc_sts_ctr.value = 0
        dut.key_sts_blk.value = 0
        dut.key_sts_tag.value = 0
        dut.sts_map.value = tx_ref.pack_table(self.bit_map, 7)
        self.set_tx_cfg()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.run())

    def set_tx_cfg(self, ant_delay=0, margin=16):
        self.ant_delay = ant_delay
        self.margin = margin
        self.dut.cfg_tx.value = ant_delay | (margin << 32)
        self.dut.cfg_sts.value = 0x0002_0100

    def set_map(self, bit_map):
        self.bit_map = list(bit_map)
        self.dut.sts_map.value = tx_ref.pack_table(self.bit_map, 7)

    def set_frame(self, k, log2_spacing, n_pre, n_sfd, n_sts, code=None, sfd=None):
        self.k = k
        self.spacing = 1 << log2_spacing
        self.n_pre = n_pre
        self.n_sfd = n_sfd
        self.n_sts = n_sts
        self.code = code if code is not None else tx_ref.m_sequence(k)
        self.sfd = sfd if sfd is not None else [random.choice((1, -1, 0)) for _ in range(16)]
        words = k | (log2_spacing << 8) | (n_pre << 16) | (n_sfd << 24)
        words |= n_sts << 32
        words |= 5041 << 64
        self.dut.cfg_frm.value = words
        self.dut.code_tbl.value = tx_ref.pack_table(list(self.code)[:k] + [0] * (127 - k), 2)
        self.dut.sfd_tbl.value = tx_ref.pack_table(self.sfd, 2)

    def now_cycle(self):
        return int(self.dut.sfd_systime.value) // TICKS_PER_CYCLE

    async def run(self):
        """One pass per cycle at the falling edge: monitor, then drive the modelled units."""
        dut = self.dut
        pay_pop = False
        while True:
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog"
            systime = int(dut.sfd_systime.value)
            chip_word = int(dut.tx_chip.value)
            active = int(dut.tx_active.value)
            if active:
                self.active_cycles.append(systime // TICKS_PER_CYCLE)
            elif chip_word:
                raise AssertionError(f"chips {chip_word:#06x} with tx_active low")
            for lane in range(8):
                value = (chip_word >> (2 * lane)) & 3
                if value:
                    self.chips[systime // 128 + lane] = tx_ref.CODE_CHIP[value]
            if int(dut.tx_done.value):
                self.done_cycles.append(systime // TICKS_PER_CYCLE)
                self.end_status.append(("done", int(dut.tx_status.value)))
            if int(dut.tx_late.value):
                self.late_cycles.append(systime // TICKS_PER_CYCLE)
                self.end_status.append(("late", int(dut.tx_status.value)))

            # payload codec
            if pay_pop:
                self.pay_bits.popleft()
                self.pay_pops += 1
            ready = bool(self.pay_bits) and self.pay_ready
            dut.pay_tx_rdy.value = int(ready)
            dut.pay_tx_bit.value = self.pay_bits[0] if self.pay_bits else 0
            dut.pay_tx_last.value = int(len(self.pay_bits) == 1)

            # key unit: grant, then answer after a fixed latency; a flush drops what it holds
            dut.key_sts_vld.value = 0
            dut.key_sts_err.value = 0
            if self.responses and self.responses[0][0] <= self.cycle:
                _, ctr, tag = self.responses.popleft()
                dut.key_sts_tag.value = tag
                if ctr in self.error_counters:
                    dut.key_sts_err.value = 1
                else:
                    block = tx_ref.aes_block(self.key, self.upper96, ctr)
                    dut.key_sts_vld.value = 1
                    dut.key_sts_blk.value = int.from_bytes(block, "big")
            dut.key_sts_gnt.value = 0

            await Timer(1, unit="ns")
            flush = int(dut.srst.value) or int(dut.rrc_abort.value)
            if flush:
                self.responses.clear()
            gnt = not flush and random.random() < self.gnt_probability
            dut.key_sts_gnt.value = int(gnt)
            await Timer(1, unit="ns")
            pay_pop = bool(int(dut.tx_pay_rd.value))
            if gnt and int(dut.sts_key_req.value):
                ctr = int(dut.sts_key_ctr.value)
                tag = int(dut.sts_key_tag.value)
                self.requests.append((ctr, tag))
                self.responses.append((self.cycle + self.key_latency, ctr, tag))
            await FallingEdge(dut.clk)

    def forget_history(self):
        """After a hardware reset: the key unit owes nothing and the time base starts over."""
        self.responses.clear()
        self.chips.clear()
        self.active_cycles.clear()
        self.done_cycles.clear()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def pulse(self, name, value=1):
        """Drive a one-cycle input pulse, sampled by the next rising edge."""
        signal = getattr(self.dut, name)
        signal.value = value
        await FallingEdge(self.dut.clk)
        signal.value = 0

    def expected_frame(self, counter, coded_bits):
        pulses = self.n_sts * self.sts_pulses
        pol = tx_ref.sts_polarities(self.key, self.upper96, counter, pulses, self.bit_map)
        return tx_ref.build_frame(self.k, self.spacing, self.code, self.sfd, self.n_pre,
                                  self.n_sfd, self.n_sts, self.sts_pulses, pol, coded_bits)

    async def arm(self, rmarker_ticks=None, counter=0, immediate=False, release=None):
        """Arm the sts unit and the transmitter in the same cycle, optionally as a reset ends."""
        dut = self.dut
        if release:
            getattr(dut, release[0]).value = release[1]
        dut.rrc_sts_ctr.value = counter
        dut.rrc_sts_sess.value = random.randrange(8)
        dut.rrc_tx_immediate.value = int(immediate)
        dut.rrc_tx_time.value = rmarker_ticks or 0
        dut.rrc_tx_arm.value = 1
        dut.rrc_sts_arm.value = 1
        arm_cycle = self.now_cycle()
        await FallingEdge(dut.clk)
        dut.rrc_tx_arm.value = 0
        dut.rrc_sts_arm.value = 0
        return arm_cycle

    async def wait_idle(self, limit=100_000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not int(self.dut.tx_busy.value):
                return
        raise AssertionError("transmitter stays busy")

    def check_frame(self, first_chip, chips):
        """Compare the monitored chips and tx_active cycles with one expected frame."""
        last_chip = first_chip + len(chips) - 1
        expected = {first_chip + i: int(c) for i, c in enumerate(chips) if c}
        seen = {t: v for t, v in self.chips.items() if first_chip - 64 <= t <= last_chip + 64}
        wrong = sorted(set(expected.items()) ^ set(seen.items()))
        assert not wrong, f"{len(wrong)} chips differ, first at {wrong[0][0] - first_chip}"
        cycles = set(range(first_chip // 8, last_chip // 8 + 1))
        active = {c for c in self.active_cycles if first_chip // 8 - 8 <= c <= last_chip // 8 + 8}
        assert active == cycles, f"tx_active on {len(active)} cycles, frame spans {len(cycles)}"
        assert last_chip // 8 + 1 in self.done_cycles, "tx_done not in the cycle after the last chip"

    def measured_rmarker(self, chips, rmarker_index, guess_chip, reach=40):
        """Chip at which the expected frame matches the monitored chips best."""
        best = None
        for lag in range(-reach, reach + 1):
            first = guess_chip - rmarker_index + lag
            score = sum(1 for i, c in enumerate(chips) if c and self.chips.get(first + i) == c)
            if best is None or score > best[0]:
                best = (score, guess_chip + lag)
        return best[1]
