import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import key_ref
from keybench import (CMD_KDF, CMD_ZEROIZE, ERR_BUSY, ERR_EPOCH, ERR_NO_KEY, ERR_NO_ROOT,
                      ERR_ROOT_CHANGED, ERR_STS_COUNTER, ERR_ZEROIZED, KIND_CONT, KIND_HOP,
                      KIND_MSG, ZERO_CYCLES, KeyBench)

KIND_NAMES = {KIND_HOP: "hop", KIND_CONT: "cont", KIND_MSG: "msg"}


def random_key():
    return bytes(random.getrandbits(8) for _ in range(16))


async def bench_with_root(dut):
    tb = KeyBench(dut)
    await tb.start()
    root = random_key()
    await tb.load_root(root, order=random.sample(range(4), 4))
    assert tb.status(0) & (1 << 4), "root key not loaded"
    return tb, root


@cocotb.test()
async def test_kdf_outputs_and_aes(dut):
    """Derived keys, checked through AES under every kind and the STS blocks."""
    tb, root = await bench_with_root(dut)
    for _ in range(3):
        session = random.randrange(tb.sessions)
        epoch = random.getrandbits(32)
        keys = key_ref.derive(root, session, epoch)
        await tb.setup_session(root, session, epoch)
        assert int(dut.key_ready.value) >> session & 1
        for kind, name in KIND_NAMES.items():
            for _ in range(2):
                din = random_key()
                rsp = await tb.rrc_request(session, kind, key_ref.to_int(din))
                assert not rsp.error
                assert rsp.data == key_ref.to_int(key_ref.aes(keys[name], din)), name
        counter = random.getrandbits(31)
        grant = tb.sts_accepted[-1][0] if tb.sts_accepted else None
        for step in range(3):
            rsp = await tb.sts_request(session, counter + step, tag=step & 1)
            assert not rsp.error
            assert rsp.tag == step & 1
            assert rsp.data == key_ref.to_int(key_ref.sts_block(keys, counter + step))
            assert rsp.cycle - tb.sts_accepted[-1][0] == 12
    kdf_cycles = tb.done_events[-1] - tb.kdf_command_cycle
    dut._log.info("derivation from command to done event: %d cycles", kdf_cycles)
    assert kdf_cycles <= 80


@cocotb.test()
async def test_cmac_subkey(dut):
    """The CMAC subkey of the root key, read inside the derivation sequencer."""
    tb, root = await bench_with_root(dut)
    tb.set_cfg(0, 0, 1)
    tb.cmd = 1 << CMD_KDF
    expected = key_ref.to_int(key_ref.subkey1(root))
    seen = False
    for _ in range(100):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_kdf.step_q.value) >= 1 and int(dut.u_kdf.busy_q.value):
            assert int(dut.u_kdf.subkey_q.value) == expected
            seen = True
            break
    assert seen
    tag = key_ref.cmac_tag(root, key_ref.kdf_message(1, 0, 1))
    one_block = key_ref.aes(root, bytes(a ^ b for a, b in zip(key_ref.kdf_message(1, 0, 1),
                                                              key_ref.subkey1(root))))
    assert tag == one_block


@cocotb.test()
async def test_repeated_epoch_refused(dut):
    tb, root = await bench_with_root(dut)
    session = random.randrange(tb.sessions)
    epoch = random.getrandbits(31) + 10
    await tb.setup_session(root, session, epoch)
    pending_before = tb.status(1) >> 8 & 0xFF
    await tb.derive(session, epoch, expect_ok=False)
    assert tb.cause() == ERR_EPOCH
    assert tb.status(0) >> 2 & 1
    await tb.derive(session, epoch - 3, expect_ok=False)
    assert tb.cause() == ERR_EPOCH
    assert (tb.status(1) >> 8 & 0xFF) == pending_before
    # a new root-key load clears the record
    await tb.load_root(root)
    await tb.derive(session, epoch)
    # the same epoch on another session is a new pair
    if tb.sessions > 1:
        await tb.derive((session + 1) % tb.sessions, epoch)


@cocotb.test()
async def test_command_refusals(dut):
    tb = KeyBench(dut)
    await tb.start()
    await tb.derive(0, 1, expect_ok=False)
    assert tb.cause() == ERR_NO_ROOT
    root = random_key()
    await tb.load_root(root)
    await tb.floor(0, 5)
    assert tb.cause() == ERR_NO_KEY
    tb.set_cfg(0, 0, 7)
    tb.cmd = 1 << CMD_KDF
    await tb.cycles(3)
    tb.set_cfg(0, 0, 8)
    await tb.command(CMD_KDF)
    assert tb.cause() == ERR_BUSY
    await tb.cycles(100)
    # a partial root-key write cuts the running derivation
    tb.set_cfg(0, 0, 9)
    tb.cmd = 1 << CMD_KDF
    await tb.cycles(10)
    tb.key_writes.append((2, 0x12345678))
    await tb.cycles(4)
    assert tb.cause() == ERR_ROOT_CHANGED
    assert not tb.status(0) & (1 << 4)
    await tb.derive(0, 10, expect_ok=False)
    assert tb.cause() == ERR_NO_ROOT


@cocotb.test()
async def test_zeroize_mid_derivation(dut):
    tb, root = await bench_with_root(dut)
    session = random.randrange(tb.sessions)
    await tb.setup_session(root, session, 3)
    tb.set_cfg(session, 0, 4)
    tb.cmd = 1 << CMD_KDF
    await tb.cycles(random.randrange(5, 60))
    tb.cmd = 1 << CMD_ZEROIZE
    high = 0
    for _ in range(ZERO_CYCLES + 6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.key_zeroizing.value):
            high += 1
            assert int(dut.key_ready.value) == 0
            assert int(dut.u_store.act_valid_q.value) == 0
            assert int(dut.u_store.root_valid_q.value) == 0
            assert int(dut.u_aes.state_q.value) == 0
            assert int(dut.u_aes.round_key_q.value) == 0
            assert int(dut.u_kdf.subkey_q.value) == 0
    assert high == ZERO_CYCLES
    assert tb.cause() == ERR_ZEROIZED
    rsp = await tb.sts_request(session, 100)
    assert rsp.error
    rsp = await tb.rrc_request(session, KIND_HOP, 1)
    assert rsp.error
    await tb.derive(session, 5, expect_ok=False)
    assert tb.cause() == ERR_NO_ROOT


@cocotb.test()
async def test_requests_during_zeroization(dut):
    tb, root = await bench_with_root(dut)
    await tb.setup_session(root, 0, 1)
    tb.cmd = 1 << CMD_ZEROIZE
    await tb.cycles(2)
    tb.sts_queue.append((0, 1, 5))
    tb.rrc_queue.append((0, KIND_HOP, 1))
    await tb.cycles(4)
    assert [r.error for r in tb.sts_responses] == [1]
    assert tb.sts_responses[0].tag == 5
    assert [r.error for r in tb.rrc_responses] == [1]


@cocotb.test()
async def test_abort_flushes_sts(dut):
    tb, root = await bench_with_root(dut)
    keys = key_ref.derive(root, 0, 77)
    await tb.setup_session(root, 0, 77)
    for delay in (1, 4, 11):
        base = 100 * delay
        tb.sts_queue.append((0, base, 1))
        tb.sts_queue.append((0, base + 1, 1))
        while len(tb.sts_queue):
            await tb.cycles(1)
        await tb.cycles(delay)
        tb.abort = 1
        count = len(tb.sts_responses)
        await tb.cycles(40)
        assert len(tb.sts_responses) == count, "response after abort"
        # both counters stay consumed
        rsp = await tb.sts_request(0, base + 1, tag=0)
        assert rsp.error and rsp.tag == 0
        rsp = await tb.sts_request(0, base + 2, tag=0)
        assert not rsp.error
        assert rsp.data == key_ref.to_int(key_ref.sts_block(keys, base + 2))
    # soft reset flushes the same way
    tb.sts_queue.append((0, 5000, 1))
    await tb.cycles(3)
    dut.srst.value = 1
    count = len(tb.sts_responses)
    await tb.cycles(16)
    dut.srst.value = 0
    tb.sts_queue.append((0, 5001, 0))
    await tb.cycles(20)
    assert len(tb.sts_responses) == count + 1
    rsp = tb.sts_responses[-1]
    assert not rsp.error and rsp.tag == 0
    assert rsp.data == key_ref.to_int(key_ref.sts_block(keys, 5001))


@cocotb.test()
async def test_counter_monotonic_and_exhausted(dut):
    tb, root = await bench_with_root(dut)
    session = tb.sessions - 1
    keys = key_ref.derive(root, session, 9)
    await tb.setup_session(root, session, 9)
    assert not (await tb.sts_request(session, 10)).error
    assert (await tb.sts_request(session, 10)).error
    assert tb.cause() == ERR_STS_COUNTER
    assert (await tb.sts_request(session, 9)).error
    assert not (await tb.sts_request(session, 11)).error
    await tb.floor(session, 0xFFFFFFF0)
    await tb.floor(session, 20)
    assert (await tb.sts_request(session, 0xFFFFFFF0)).error
    rsp = await tb.sts_request(session, 0xFFFFFFFF)
    assert not rsp.error
    assert rsp.data == key_ref.to_int(key_ref.sts_block(keys, 0xFFFFFFFF))
    await tb.cycles(2)
    assert not int(dut.key_ready.value) >> session & 1
    assert tb.status(2) >> session & 1
    assert (await tb.sts_request(session, 0)).error
    # a new key set restarts the counters
    keys = key_ref.derive(root, session, 10)
    await tb.setup_session(root, session, 10)
    assert int(dut.key_ready.value) >> session & 1
    rsp = await tb.sts_request(session, 0)
    assert not rsp.error
    assert rsp.data == key_ref.to_int(key_ref.sts_block(keys, 0))


@cocotb.test()
async def test_key_change_between_blocks(dut):
    tb, root = await bench_with_root(dut)
    old = key_ref.derive(root, 0, 1)
    new = key_ref.derive(root, 0, 2)
    await tb.setup_session(root, 0, 1)
    await tb.derive(0, 2)
    assert tb.status(1) >> 8 & 1
    rsp = await tb.sts_request(0, 50)
    assert rsp.data == key_ref.to_int(key_ref.sts_block(old, 50))
    rsp = await tb.rrc_request(0, KIND_HOP, 3)
    assert rsp.data == key_ref.to_int(key_ref.aes(old["hop"], (3).to_bytes(16, "big")))
    await tb.activate(0)
    assert not tb.status(1) >> 8 & 1
    rsp = await tb.sts_request(0, 1)
    assert rsp.data == key_ref.to_int(key_ref.sts_block(new, 1))
    rsp = await tb.rrc_request(0, KIND_MSG, 3)
    assert rsp.data == key_ref.to_int(key_ref.aes(new["msg"], (3).to_bytes(16, "big")))


@cocotb.test()
async def test_arbitration_under_load(dut):
    """KDF and rrc back to back, STS one block every 128 cycles with two held ahead."""
    tb, root = await bench_with_root(dut)
    sessions = list(range(tb.sessions))
    keys = {}
    for session in sessions:
        keys[session] = key_ref.derive(root, session, 1)
        await tb.setup_session(root, session, 1)
    sts_session = sessions[0]
    epoch = [2]

    async def kdf_load():
        while True:
            tb.set_cfg(sessions[-1], 0, epoch[0])
            epoch[0] += 1
            await tb.command(CMD_KDF)
            while tb.status(0) & 1:
                await tb.cycles(1)

    async def rrc_load():
        while True:
            if not tb.rrc_queue:
                tb.rrc_queue.append((sts_session, KIND_CONT, random.getrandbits(128)))
            await tb.cycles(1)

    cocotb.start_soon(kdf_load())
    cocotb.start_soon(rrc_load())
    await tb.cycles(50)
    held = 0
    counter = 1000
    requested = 0
    waits = []
    start = len(tb.sts_responses)
    for period in range(40):
        while held + (len(tb.sts_queue) + requested) < 2:
            tb.sts_queue.append((sts_session, counter, 0))
            counter += 1
            requested += 1
        await tb.cycles(128)
        got = len(tb.sts_responses) - start
        start += got
        held += got
        requested -= got
        assert held >= 1, f"sts block missing in period {period}"
        held -= 1
    latencies = []
    for (cycle, request), rsp in zip(tb.sts_accepted, tb.sts_responses):
        assert not rsp.error
        assert rsp.data == key_ref.to_int(key_ref.sts_block(keys[sts_session], request[1]))
        latencies.append(rsp.cycle - cycle)
    waits = [wait + latency for wait, latency in zip(tb.sts_waits, latencies)]
    dut._log.info("sts under load: worst wait for a grant %d cycles, worst grant to block %d, "
                  "worst request to block %d", max(tb.sts_waits), max(latencies), max(waits))
    assert max(waits) <= 40
    assert len(tb.rrc_responses) > 100
    assert epoch[0] > 10


@cocotb.test()
async def test_reset_mid_traffic(dut):
    tb, root = await bench_with_root(dut)
    await tb.setup_session(root, 0, 1)
    tb.set_cfg(0, 0, 2)
    tb.cmd = 1 << CMD_KDF
    tb.sts_queue.append((0, 1, 0))
    tb.rrc_queue.append((0, KIND_HOP, 1))
    await tb.cycles(6)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.key_ready.value) == 0
    assert int(dut.key_sts_gnt.value) == 0 and int(dut.key_rrc_gnt.value) == 0
    assert int(dut.u_store.root_valid_q.value) == 0
    assert int(dut.u_aes.busy_q.value) == 0
    await RisingEdge(dut.clk)
    tb.sts_queue.clear()
    tb.rrc_queue.clear()
    dut.rst_n.value = 1
    # a root-key write in the first cycle after reset is taken
    count = len(tb.rrc_responses)
    await tb.load_root(root)
    assert tb.status(0) & (1 << 4)
    await tb.setup_session(root, 0, 1)
    rsp = await tb.rrc_request(0, KIND_HOP, 1)
    keys = key_ref.derive(root, 0, 1)
    assert rsp.data == key_ref.to_int(key_ref.aes(keys["hop"], (1).to_bytes(16, "big")))
