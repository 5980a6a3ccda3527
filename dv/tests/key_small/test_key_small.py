import os
import random
import sys

import cocotb

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "key"))

import key_ref  # noqa: E402
from keybench import CMD_KDF, ERR_NO_KEY, KIND_CONT, KeyBench  # noqa: E402

ERR_SESSION = 4


@cocotb.test()
async def test_single_session(dut):
    """One session: its keys and blocks are right, and session numbers past it are refused."""
    tb = KeyBench(dut)
    await tb.start()
    assert tb.sessions == 1
    root = bytes(random.getrandbits(8) for _ in range(16))
    await tb.load_root(root)
    await tb.derive(1, 5, expect_ok=False)
    assert tb.cause() == ERR_SESSION
    await tb.setup_session(root, 0, 5)
    keys = key_ref.derive(root, 0, 5)
    rsp = await tb.sts_request(0, 3)
    assert not rsp.error
    assert rsp.data == key_ref.to_int(key_ref.sts_block(keys, 3))
    rsp = await tb.rrc_request(0, KIND_CONT, 9)
    assert rsp.data == key_ref.to_int(key_ref.aes(keys["cont"], (9).to_bytes(16, "big")))
    for session in (1, 7):
        assert (await tb.sts_request(session, 100 + session)).error
        assert (await tb.rrc_request(session, KIND_CONT, 1)).error
    await tb.floor(3, 10)
    assert tb.cause() == ERR_SESSION
    assert int(dut.key_ready.value) == 1
    assert tb.status(1) & 0xFF == 1
