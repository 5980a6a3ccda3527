"""Cycle-level driver and monitor of npl_key."""

import collections
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from key_ref import root_words

CMD_ZEROIZE = 2
CMD_KDF = 5
CLIENT_STS = 0
CLIENT_RRC = 1
KIND_STS, KIND_HOP, KIND_CONT, KIND_MSG = 0, 1, 2, 3
OP_DERIVE, OP_FLOOR = 0, 1

ERR_EPOCH = 1
ERR_BUSY = 2
ERR_NO_ROOT = 3
ERR_ZEROIZED = 5
ERR_ROOT_CHANGED = 6
ERR_NO_KEY = 7
ERR_STS_COUNTER = 9

ZERO_CYCLES = 4
KDF_CYCLE_LIMIT = 200


class Response:
    def __init__(self, cycle, tag, data, error):
        self.cycle = cycle
        self.tag = tag
        self.data = data
        self.error = error


class KeyBench:
    def __init__(self, dut):
        self.dut = dut
        self.sessions = int(os.environ.get("NPL_SESSIONS", "8"))
        self.cycle = 0
        self.sts_queue = collections.deque()
        self.rrc_queue = collections.deque()
        self.sts_accepted = []
        self.rrc_accepted = []
        self.sts_responses = []
        self.rrc_responses = []
        self.cmd = 0
        self.abort = 0
        self.bound = 0
        self.key_writes = collections.deque()
        self.done_events = []
        self.err_events = []
        self.sts_waits = []
        self.kdf_command_cycle = None
        self._sts_head = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        dut.srst.value = 0
        dut.cfg.value = 0
        # session identifier equal to the table index, as the reference assumes
        sessions = len(dut.hif_sess_cfg) // 256
        dut.hif_sess_cfg.value = sum(index << (256 * index + 24) for index in range(sessions))
        dut.hif_cmd.value = 0
        dut.hif_key_wr.value = 0
        dut.hif_key_widx.value = 0
        dut.hif_key_wdata.value = 0
        dut.rrc_abort.value = 0
        dut.rrc_blk_bound.value = 0
        dut.rrc_blk_index.value = 0
        dut.rrc_blk_host.value = 1
        dut.sts_key_req.value = 0
        dut.sts_key_sess.value = 0
        dut.sts_key_ctr.value = 0
        dut.sts_key_tag.value = 0
        dut.rrc_key_req.value = 0
        dut.rrc_key_sess.value = 0
        dut.rrc_key_kind.value = 0
        dut.rrc_key_din.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            sts = self.sts_queue[0] if self.sts_queue else None
            if sts is not None and self._sts_head is None:
                self._sts_head = self.cycle
            dut.sts_key_req.value = 1 if sts else 0
            if sts:
                dut.sts_key_sess.value = sts[0]
                dut.sts_key_ctr.value = sts[1]
                dut.sts_key_tag.value = sts[2]
            rrc = self.rrc_queue[0] if self.rrc_queue else None
            dut.rrc_key_req.value = 1 if rrc else 0
            if rrc:
                dut.rrc_key_sess.value = rrc[0]
                dut.rrc_key_kind.value = rrc[1]
                dut.rrc_key_din.value = rrc[2]
            dut.hif_cmd.value = self.cmd
            if self.cmd >> CMD_KDF & 1:
                self.kdf_command_cycle = self.cycle
            self.cmd = 0
            dut.rrc_abort.value = self.abort
            self.abort = 0
            dut.rrc_blk_bound.value = self.bound
            self.bound = 0
            if self.key_writes:
                index, word = self.key_writes.popleft()
                dut.hif_key_wr.value = 1
                dut.hif_key_widx.value = index
                dut.hif_key_wdata.value = word
            else:
                dut.hif_key_wr.value = 0
            await ReadOnly()
            sts_gnt = int(dut.key_sts_gnt.value)
            rrc_gnt = int(dut.key_rrc_gnt.value)
            if sts_gnt:
                assert sts, "sts grant without a request"
                self.sts_accepted.append((self.cycle, self.sts_queue.popleft()))
                self.sts_waits.append(self.cycle - self._sts_head)
                self._sts_head = None
            if rrc_gnt:
                assert rrc, "rrc grant without a request"
                self.rrc_accepted.append((self.cycle, self.rrc_queue.popleft()))
            if int(dut.key_sts_vld.value) or int(dut.key_sts_err.value):
                assert not (int(dut.key_sts_vld.value) and int(dut.key_sts_err.value))
                self.sts_responses.append(Response(
                    self.cycle, int(dut.key_sts_tag.value), int(dut.key_sts_blk.value),
                    int(dut.key_sts_err.value)))
            if int(dut.key_rrc_vld.value) or int(dut.key_rrc_err.value):
                assert not (int(dut.key_rrc_vld.value) and int(dut.key_rrc_err.value))
                self.rrc_responses.append(Response(
                    self.cycle, 0, int(dut.key_rrc_dout.value), int(dut.key_rrc_err.value)))
            if int(dut.key_evt_done.value):
                self.done_events.append(self.cycle)
            if int(dut.key_evt_err.value):
                self.err_events.append(self.cycle)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def status(self, word):
        return (int(self.dut.key_stat.value) >> (32 * word)) & 0xFFFFFFFF

    def cause(self):
        return (self.status(0) >> 8) & 0xF

    def set_cfg(self, session=0, op=OP_DERIVE, epoch=0, floor=0):
        self.dut.cfg.value = session | (op << 8) | (epoch << 32) | (floor << 64)

    async def load_root(self, root, order=(0, 1, 2, 3)):
        for index in order:
            self.key_writes.append((index, root_words(root)[index]))
        while self.key_writes:
            await self.cycles(1)
        await self.cycles(2)

    async def command(self, bit):
        self.cmd = 1 << bit
        await self.cycles(2)

    async def derive(self, session, epoch, expect_ok=True):
        self.set_cfg(session, OP_DERIVE, epoch)
        done_before = len(self.done_events)
        err_before = len(self.err_events)
        await self.command(CMD_KDF)
        for _ in range(KDF_CYCLE_LIMIT):
            if len(self.done_events) > done_before or len(self.err_events) > err_before:
                break
            await self.cycles(1)
        ok = len(self.done_events) > done_before
        if expect_ok is not None:
            assert ok == expect_ok, f"derivation session {session} epoch {epoch}: ok {ok}, cause {self.cause()}"
        return ok

    async def activate(self, session):
        self.bound = 1 << session
        await self.cycles(2)

    async def setup_session(self, root, session, epoch):
        await self.derive(session, epoch)
        await self.activate(session)

    async def floor(self, session, value):
        self.set_cfg(session, OP_FLOOR, 0, value)
        await self.command(CMD_KDF)

    async def sts_request(self, session, counter, tag=0, limit=100):
        count = len(self.sts_responses)
        self.sts_queue.append((session, counter, tag))
        for _ in range(limit):
            await self.cycles(1)
            if len(self.sts_responses) > count:
                return self.sts_responses[count]
        raise AssertionError(f"no sts response to counter {counter:#x}")

    async def rrc_request(self, session, kind, din, limit=100):
        count = len(self.rrc_responses)
        self.rrc_queue.append((session, kind, din))
        for _ in range(limit):
            await self.cycles(1)
            if len(self.rrc_responses) > count:
                return self.rrc_responses[count]
        raise AssertionError("no rrc response")
