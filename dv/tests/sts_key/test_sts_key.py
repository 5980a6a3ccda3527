import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import key_ref
import sts_ref

CMD_ZEROIZE = 2
CMD_KDF = 5
OP_DERIVE = 0
KIND_CONT = 2
CLIENT_STS = 0
WATCHDOG_CYCLES = 400_000
STS_SESSION = 0
LOAD_SESSION = 7


class StsKeyBench:
    """The STS unit on the real key unit, with KDF and round-controller traffic on the engine."""

    def __init__(self, dut):
        self.dut = dut
        self.sts_pulses = int(os.environ.get("NPL_CIR_TAPS", "1016")) // 8
        self.root = bytes(random.getrandbits(8) for _ in range(16))
        self.bit_map = random.sample(range(128), 128)
        self.n_sts = 2
        self.cycle = 0
        self.cmd = 0
        self.kdf_cfg = None
        self.key_writes = []
        self.rrc_load = False
        self.kdf_load = False
        self.pop_enable = False
        self.popped = []
        self.grants = {}
        self.latencies = []
        self.stale = 0
        self.done_events = 0
        self.err_events = 0
        self.flush_on = None
        self.flushed_at = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        for name in ("srst", "cfg_sts", "cfg_key", "hif_cmd", "hif_key_wr", "hif_key_widx", "hif_key_wdata",
                     "rrc_abort", "rrc_blk_bound", "rrc_sts_arm", "rrc_sts_tx", "rrc_sts_sess", "rrc_sts_ctr",
                     "rrc_key_req", "rrc_key_sess", "rrc_key_kind", "rrc_key_din", "tx_sts_rd"):
            getattr(dut, name).value = 0
        sessions = len(dut.hif_sess_cfg) // 256
        dut.hif_sess_cfg.value = sum(index << (256 * index + 24) for index in range(sessions))
        dut.cfg_frm.value = 0x0840_027F | (self.n_sts << 32) | (5041 << 64)
        word = 0
        for n, value in enumerate(self.bit_map):
            word |= value << (7 * n)
        dut.hif_sts_map.value = word
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        rrc_pending = False
        epoch = 2
        kdf_wait = 0
        while True:
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog"

            # host side of the key unit
            dut.hif_cmd.value = self.cmd
            self.cmd = 0
            if self.key_writes:
                index, value = self.key_writes.pop(0)
                dut.hif_key_wr.value = 1
                dut.hif_key_widx.value = index
                dut.hif_key_wdata.value = value
            else:
                dut.hif_key_wr.value = 0
            status = int(dut.key_stat.value) & 0xFFFFFFFF
            kdf_wait = max(kdf_wait - 1, 0)
            if self.kdf_load and not status & 1 and not self.kdf_cfg and not kdf_wait:
                self.kdf_cfg = (LOAD_SESSION, epoch)
                epoch += 1
            if self.kdf_cfg and not int(dut.hif_cmd.value) and not kdf_wait:
                session, kdf_epoch = self.kdf_cfg
                dut.cfg_key.value = session | (OP_DERIVE << 8) | (kdf_epoch << 32)
                dut.hif_cmd.value = 1 << CMD_KDF
                self.kdf_cfg = None
                kdf_wait = 4

            # round-controller requests, one at a time
            if not rrc_pending and self.rrc_load:
                dut.rrc_key_req.value = 1
                dut.rrc_key_sess.value = STS_SESSION
                dut.rrc_key_kind.value = KIND_CONT
                dut.rrc_key_din.value = random.getrandbits(128)
                rrc_pending = True

            dut.tx_sts_rd.value = 0
            dut.rrc_abort.value = 0
            await Timer(1, unit="ns")

            # an abort in the cycle of an STS request or of an answer, once armed to do so
            hit = (self.flush_on == "request" and int(dut.sts_key_req.value)) or (
                self.flush_on == "answer" and (int(dut.key_sts_vld.value) or int(dut.key_sts_err.value)))
            if hit:
                dut.rrc_abort.value = 1
                await Timer(1, unit="ns")
                self.flushed_at = (self.flush_on, self.cycle, int(dut.key_sts_gnt.value))
                self.flush_on = None
            if self.pop_enable and int(dut.sts_tx_rdy.value):
                dut.tx_sts_rd.value = 1
                self.popped.append(int(dut.sts_tx_pol.value))
            if int(dut.key_rrc_gnt.value):
                dut.rrc_key_req.value = 0
            if int(dut.key_rrc_vld.value) or int(dut.key_rrc_err.value):
                rrc_pending = False
            if int(dut.key_sts_gnt.value) and int(dut.sts_key_req.value):
                self.grants.setdefault(int(dut.sts_key_tag.value), []).append(self.cycle)
            if int(dut.key_sts_vld.value) or int(dut.key_sts_err.value):
                granted = self.grants.get(int(dut.key_sts_tag.value))
                if granted:
                    self.latencies.append(self.cycle - granted.pop(0))
            self.done_events += int(dut.key_evt_done.value)
            self.err_events += int(dut.key_evt_err.value)
            self.stale += int(dut.u_sts.u_gen.stale.value)
            if int(dut.srst.value) or int(dut.rrc_abort.value):
                self.grants.clear()
            await FallingEdge(dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def derive(self, session, epoch):
        done = self.done_events
        self.kdf_cfg = (session, epoch)
        for _ in range(400):
            await self.cycles(1)
            if self.done_events > done:
                return
        raise AssertionError(f"derivation of session {session} did not finish")

    async def setup(self):
        self.key_writes = list(enumerate(key_ref.root_words(self.root)))
        await self.cycles(8)
        await self.derive(STS_SESSION, 1)
        self.dut.rrc_blk_bound.value = 1 << STS_SESSION
        await self.cycles(1)
        self.dut.rrc_blk_bound.value = 0
        await self.cycles(2)
        assert int(self.dut.key_ready.value) >> STS_SESSION & 1, "session key not ready"
        self.keys = key_ref.derive(self.root, STS_SESSION, 1)

    async def arm(self, counter):
        dut = self.dut
        dut.rrc_sts_ctr.value = counter
        dut.rrc_sts_sess.value = STS_SESSION
        dut.rrc_sts_tx.value = 1
        dut.rrc_sts_arm.value = 1
        await FallingEdge(dut.clk)
        dut.rrc_sts_arm.value = 0

    async def flush(self, kind):
        dut = self.dut
        if kind == "abort":
            dut.rrc_abort.value = 1
            await FallingEdge(dut.clk)
            dut.rrc_abort.value = 0
        elif kind == "srst":
            dut.srst.value = 1
            await self.cycles(random.randint(1, 4))
            dut.srst.value = 0

    def expected(self, counter):
        return sts_ref.sts_bits(bytes(self.keys["sts"]), bytes(self.keys["upper"]), counter,
                                self.n_sts * self.sts_pulses, self.bit_map)

    async def transmit(self, counter, limit=20000):
        self.popped = []
        await self.arm(counter)
        await self.cycles(random.randint(40, 120))
        self.pop_enable = True
        total = self.n_sts * self.sts_pulses
        for _ in range(limit):
            if len(self.popped) >= total:
                break
            await self.cycles(1)
        self.pop_enable = False
        await self.cycles(4)
        return self.popped


@cocotb.test()
async def test_flush_under_load(dut):
    """Aborts, soft resets and re-arms while KDF and round-controller requests hold the AES engine."""
    tb = StsKeyBench(dut)
    await tb.start()
    await tb.setup()
    tb.kdf_load = True
    tb.rrc_load = True
    await tb.cycles(50)
    counter = random.randint(1, 1000)
    actions = ["abort", "srst", "restart", "restart twice"] * 4
    random.shuffle(actions)
    for action in actions:
        for _ in range(2 if action == "restart twice" else 1):
            await tb.arm(counter)
            counter += 8
            await tb.cycles(random.randint(0, 30))
        if action in ("abort", "srst"):
            await tb.flush(action)
            await tb.cycles(random.randint(0, 3))
        popped = await tb.transmit(counter)
        expected = tb.expected(counter)
        assert len(popped) == len(expected), f"after {action}: {len(popped)} of {len(expected)} pulses"
        wrong = [n for n, (a, b) in enumerate(zip(popped, expected)) if a != b]
        assert not wrong, f"after {action}: {len(wrong)} pulses differ, first {wrong[0]}"
        counter += 8
    tb.kdf_load = False
    tb.rrc_load = False
    dut._log.info("%d frames, %d stale answers dropped, %d derivations, grant to answer %d to %d cycles",
                  len(actions), tb.stale, tb.done_events, min(tb.latencies), max(tb.latencies))
    assert tb.done_events > 5, "no KDF load"
    assert max(tb.latencies) > 11, "the key unit was never slowed"


@cocotb.test()
async def test_flush_on_grant_and_answer(dut):
    """An abort in the cycle of an STS request or of a block: no grant, no block taken, next frame intact."""
    tb = StsKeyBench(dut)
    await tb.start()
    await tb.setup()
    counter = random.randint(1, 1000)
    for case in ("request", "answer") * 3:
        tb.kdf_load = random.random() < 0.5
        tb.rrc_load = random.random() < 0.5
        tb.flushed_at = None
        tb.flush_on = case
        await tb.arm(counter)
        counter += 8
        for _ in range(400):
            if tb.flushed_at:
                break
            await tb.cycles(1)
        assert tb.flushed_at, f"{case}: no abort"
        assert not tb.flushed_at[2], "STS grant in the abort cycle"
        tb.kdf_load = False
        tb.rrc_load = False
        await tb.cycles(random.randint(0, 3))
        popped = await tb.transmit(counter)
        assert popped == tb.expected(counter), f"frame after an abort on an STS {case} differs"
        counter += 8
    dut._log.info("aborts on a request and on an answer, %d stale answers dropped", tb.stale)
