import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import aes_ref

CMD_ZEROIZE = 2
CMD_KDF = 5
KIND_STS, KIND_HOP, KIND_CONT = 0, 1, 2
OP_DRAW, OP_TAG = 0, 1
KIND_NAMES = {KIND_HOP: "hop", KIND_CONT: "cont"}
SESSIONS = int(os.environ.get("NPL_SESSIONS", "8"))
WAIT_LIMIT = 200


class Result:
    def __init__(self, cycle, error, draw, tag):
        self.cycle = cycle
        self.error = error
        self.draw = draw
        self.tag = tag


class AesBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.results = []
        self.grants = []
        self.responses = []
        self.key_done = 0
        self.key_err = 0
        self.idents = random.sample(range(256), SESSIONS)
        self.sts_load = 0.0
        self.sts_counter = 1
        self.owed = 0
        self.flushes = []

    async def start(self):
        dut = self.dut
        assert len(dut.key_ready) == SESSIONS, "build and test disagree on SESSIONS"
        # reset is low before the first clock edge, so that no checker samples the
        # random start state
        dut.rst_n.value = 0
        dut.cfg.value = 0
        dut.hif_sess_cfg.value = sum(ident << (256 * s + 24) for s, ident in enumerate(self.idents))
        dut.hif_cmd.value = 0
        dut.hif_key_wr.value = 0
        dut.hif_key_widx.value = 0
        dut.hif_key_wdata.value = 0
        dut.rrc_blk_bound.value = 0
        dut.sts_key_req.value = 0
        dut.sts_key_sess.value = 0
        dut.sts_key_ctr.value = 0
        dut.aes_start.value = 0
        dut.aes_op.value = 0
        dut.aes_sess.value = 0
        dut.aes_kind.value = 0
        dut.aes_count.value = 0
        dut.aes_block.value = 0
        dut.aes_len.value = 0
        dut.aes_flush.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())
        await RisingEdge(dut.clk)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            # STS traffic that competes for the engine ahead of this client
            if random.random() < self.sts_load:
                dut.sts_key_req.value = 1
                dut.sts_key_sess.value = random.randrange(SESSIONS)
                dut.sts_key_ctr.value = self.sts_counter
            else:
                dut.sts_key_req.value = 0
            await ReadOnly()
            if int(dut.key_sts_gnt.value):
                self.sts_counter += 1
            response = int(dut.key_rrc_vld.value) or int(dut.key_rrc_err.value)
            if int(dut.aes_flush.value):
                self.flushes.append(self.owed and not response)
            if int(dut.key_rrc_gnt.value):
                self.grants.append(self.cycle)
            if response:
                self.responses.append((self.cycle, int(dut.key_rrc_err.value)))
            self.owed += int(dut.key_rrc_gnt.value) - int(response)
            if int(dut.aes_done.value):
                assert not int(dut.aes_busy.value)
                self.results.append(Result(self.cycle, int(dut.aes_error.value),
                                           int(dut.aes_draw.value), int(dut.aes_tag.value)))
            else:
                assert not int(dut.aes_error.value), "error without done"
            self.key_done += int(dut.key_evt_done.value)
            self.key_err += int(dut.key_evt_err.value)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def load_root(self, root):
        dut = self.dut
        for index in random.sample(range(4), 4):
            dut.hif_key_wr.value = 1
            dut.hif_key_widx.value = index
            dut.hif_key_wdata.value = int.from_bytes(root[4 * index:4 * index + 4], "big")
            await RisingEdge(dut.clk)
        dut.hif_key_wr.value = 0
        await self.cycles(2)

    async def derive(self, session, epoch):
        dut = self.dut
        dut.cfg.value = session | (epoch << 32)
        done, err = self.key_done, self.key_err
        dut.hif_cmd.value = 1 << CMD_KDF
        await RisingEdge(dut.clk)
        dut.hif_cmd.value = 0
        for _ in range(WAIT_LIMIT):
            if self.key_done > done or self.key_err > err:
                break
            await RisingEdge(dut.clk)
        assert self.key_done > done, f"derivation of session {session} failed"

    async def activate(self, session):
        self.dut.rrc_blk_bound.value = 1 << session
        await RisingEdge(self.dut.clk)
        self.dut.rrc_blk_bound.value = 0
        await RisingEdge(self.dut.clk)

    async def command(self, bit):
        self.dut.hif_cmd.value = 1 << bit
        await RisingEdge(self.dut.clk)
        self.dut.hif_cmd.value = 0

    def issue(self, op, session, block=0, kind=KIND_HOP, count=1, length=16):
        dut = self.dut
        dut.aes_start.value = 1
        dut.aes_op.value = op
        dut.aes_sess.value = session
        dut.aes_kind.value = kind
        dut.aes_count.value = count
        dut.aes_block.value = block
        dut.aes_len.value = length

    def scramble(self):
        dut = self.dut
        dut.aes_start.value = 0
        dut.aes_op.value = random.getrandbits(1)
        dut.aes_sess.value = random.getrandbits(3)
        dut.aes_kind.value = random.getrandbits(2)
        dut.aes_count.value = random.getrandbits(5)
        dut.aes_block.value = random.getrandbits(128)
        dut.aes_len.value = random.getrandbits(5)

    async def request(self, op, session, **fields):
        """One request, returned with its latency from the start cycle to done."""
        count = len(self.results)
        self.issue(op, session, **fields)
        await RisingEdge(self.dut.clk)
        started = self.cycle
        self.scramble()
        for _ in range(WAIT_LIMIT):
            await RisingEdge(self.dut.clk)
            if len(self.results) > count:
                assert len(self.results) == count + 1
                result = self.results[count]
                return result, result.cycle - started
        raise AssertionError("no done")


class Session:
    def __init__(self, root, ident, epoch):
        self.keys = {name: aes_ref.session_key(root, name, ident, epoch) for name in ("hop", "cont", "msg")}


def random_message(length):
    message = bytes(random.getrandbits(8) for _ in range(length))
    # bytes past the length carry junk that the tag must ignore
    junk = bytes(random.getrandbits(8) for _ in range(16 - length))
    return message, int.from_bytes(message + junk, "big")


async def keyed_bench(dut, count=2):
    bench = AesBench(dut)
    await bench.start()
    root = bytes(random.getrandbits(8) for _ in range(16))
    await bench.load_root(root)
    sessions = {}
    for session in random.sample(range(SESSIONS), min(count, SESSIONS)):
        epoch = random.getrandbits(32)
        await bench.derive(session, epoch)
        await bench.activate(session)
        sessions[session] = Session(root, bench.idents[session], epoch)
    return bench, root, sessions


async def check_draw(bench, session, keys, **extra):
    kind = random.choice([KIND_HOP, KIND_CONT])
    count = random.randint(1, 31)
    block = random.getrandbits(128)
    result, latency = await bench.request(OP_DRAW, session, block=block, kind=kind, count=count, **extra)
    want = aes_ref.draw(keys[KIND_NAMES[kind]], block.to_bytes(16, "big"), count)
    assert not result.error, f"draw on session {session} ended in an error"
    assert result.draw == want, f"draw {result.draw}, expected {want} (count {count})"
    return latency


async def check_tag(bench, session, keys, length=None):
    length = random.randint(1, 16) if length is None else length
    message, block = random_message(length)
    result, latency = await bench.request(OP_TAG, session, block=block, length=length)
    want = aes_ref.tag(keys["msg"], message)
    assert not result.error, f"tag on session {session} ended in an error"
    assert result.tag == want, f"tag {result.tag:#018x}, expected {want:#018x} ({length} bytes)"
    return latency


@cocotb.test()
async def draws_and_tags(dut):
    """Draws under both kinds and tags of 1 to 16 bytes against the cryptography package."""
    bench, _, sessions = await keyed_bench(dut, count=3)
    draw_latency = []
    tag_latency = []
    for session, state in sessions.items():
        for _ in range(20):
            draw_latency.append(await check_draw(bench, session, state.keys))
        for length in list(range(1, 17)) + [16, 16, 4, 12]:
            tag_latency.append(await check_tag(bench, session, state.keys, length))
    dut._log.info("draw latency %d to %d cycles, tag latency %d to %d cycles with an idle engine",
                  min(draw_latency), max(draw_latency), min(tag_latency), max(tag_latency))
    bench.sts_load = 0.5
    for session, state in sessions.items():
        for _ in range(10):
            await check_draw(bench, session, state.keys)
            await check_tag(bench, session, state.keys)


@cocotb.test()
async def back_to_back(dut):
    """A new request in the cycle of each done."""
    bench, _, sessions = await keyed_bench(dut, count=1)
    session, state = next(iter(sessions.items()))
    dut = bench.dut
    expected = []
    for number in range(12):
        if number % 2:
            message, block = random_message(random.randint(1, 16))
            expected.append(("tag", aes_ref.tag(state.keys["msg"], message)))
            bench.issue(OP_TAG, session, block=block, length=len(message))
        else:
            kind = random.choice([KIND_HOP, KIND_CONT])
            count = random.randint(1, 31)
            block = random.getrandbits(128)
            expected.append(("draw", aes_ref.draw(state.keys[KIND_NAMES[kind]], block.to_bytes(16, "big"), count)))
            bench.issue(OP_DRAW, session, block=block, kind=kind, count=count)
        await RisingEdge(dut.clk)
        bench.scramble()
        # the next start goes out in the done cycle itself
        for _ in range(WAIT_LIMIT):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.aes_done.value):
                break
        await RisingEdge(dut.clk)
    await bench.cycles(40)
    assert len(bench.results) == len(expected)
    for result, (what, want) in zip(bench.results, expected):
        assert not result.error
        assert (result.draw if what == "draw" else result.tag) == want, what


@cocotb.test()
async def flush_with_response_in_flight(dut):
    """A flush at every cycle of a draw and a tag, with the next request right after it."""
    bench, _, sessions = await keyed_bench(dut, count=1)
    session, state = next(iter(sessions.items()))
    dut = bench.dut
    for op in (OP_DRAW, OP_TAG):
        for delay in range(0, 40):
            bench.sts_load = 0.3 if delay % 3 == 0 else 0.0
            before = len(bench.results)
            grants = len(bench.grants)
            bench.issue(op, session, block=random.getrandbits(128), kind=KIND_CONT,
                        count=random.randint(1, 31), length=random.randint(1, 16))
            await RisingEdge(dut.clk)
            bench.scramble()
            for _ in range(delay):
                await RisingEdge(dut.clk)
            dut.aes_flush.value = 1
            await RisingEdge(dut.clk)
            dut.aes_flush.value = 0
            flushed_done = len(bench.results) - before
            assert flushed_done <= 1
            if flushed_done == 0:
                await ReadOnly()
                assert not int(dut.aes_busy.value), "busy after a flush"
                await RisingEdge(dut.clk)
            before = len(bench.results)
            if random.getrandbits(1):
                await check_draw(bench, session, state.keys)
            else:
                await check_tag(bench, session, state.keys)
            assert len(bench.results) == before + 1, "a dropped response ended a request"
    bench.sts_load = 0.0
    stale = sum(bench.flushes)
    dut._log.info("%d flushes, %d with a key response still owed", len(bench.flushes), stale)
    assert stale >= 20

    # zeroization and flush together, as an abort of the round controller gives them
    before = len(bench.results)
    bench.issue(OP_TAG, session, block=random.getrandbits(128), length=8)
    await RisingEdge(dut.clk)
    bench.scramble()
    await bench.cycles(6)
    dut.aes_flush.value = 1
    await bench.command(CMD_ZEROIZE)
    dut.aes_flush.value = 0
    await bench.cycles(30)
    assert len(bench.results) == before, "the refused request was reported after its flush"
    result, latency = await bench.request(OP_DRAW, session, kind=KIND_HOP, count=3)
    assert result.error and latency == 1


@cocotb.test()
async def session_without_keys(dut):
    """Requests for a session with no active keys, invalid arguments and a zeroization."""
    bench, _, sessions = await keyed_bench(dut, count=1)
    session, state = next(iter(sessions.items()))
    dut = bench.dut
    others = [s for s in range(8) if s not in sessions]
    for other in others:
        grants = len(bench.grants)
        result, latency = await bench.request(OP_DRAW, other, block=random.getrandbits(128),
                                              kind=KIND_HOP, count=7)
        assert result.error and latency == 1, f"session {other}: error {result.error} after {latency}"
        result, _ = await bench.request(OP_TAG, other, block=random.getrandbits(128), length=5)
        assert result.error
        assert len(bench.grants) == grants, "key request for a session without keys"
    # pending keys are not active until the block boundary
    if others and others[0] < SESSIONS:
        await bench.derive(others[0], random.getrandbits(32))
        result, _ = await bench.request(OP_DRAW, others[0], kind=KIND_HOP, count=3)
        assert result.error, "draw under pending keys"
    result, _ = await bench.request(OP_DRAW, session, kind=KIND_STS, count=3)
    assert result.error, "draw under the STS key"
    result, _ = await bench.request(OP_TAG, session, length=17)
    assert result.error, "tag of 17 bytes"
    await check_draw(bench, session, state.keys)
    # zeroization with a request in flight: the key unit refuses it
    before = len(bench.results)
    bench.issue(OP_TAG, session, block=random.getrandbits(128), length=8)
    await RisingEdge(dut.clk)
    bench.scramble()
    await bench.cycles(6)
    await bench.command(CMD_ZEROIZE)
    for _ in range(WAIT_LIMIT):
        if len(bench.results) > before:
            break
        await RisingEdge(dut.clk)
    assert len(bench.results) == before + 1 and bench.results[-1].error, "zeroization not reported"
    result, latency = await bench.request(OP_DRAW, session, kind=KIND_HOP, count=3)
    assert result.error and latency == 1
