import cocotb
from cocotb.triggers import ClockCycles

from common.device import session_word, unit_config
from common.review import FAR_AHEAD_CYCLES, KEYLESS_SESSION, new_records, receive_phase
from common.scenarios import FIELDS, SESSION, Bench
from npl_model import ranging, timing
from npl_model.headers import DEFS

FINE_D8 = 1 << FIELDS.TRK_FINE_D8 % 32
ZK_WIN_LSB = FIELDS.SFD_ZK_WIN_LSB % 32
ZK_WIN_MASK = ((1 << FIELDS.SFD_ZK_WIN_W) - 1) << ZK_WIN_LSB
STATUS_LOCK = 1 << DEFS.STATUS_LOCK
STATUS_BUSY = 1 << DEFS.STATUS_BUSY

LOCKED = ([("code table", DEFS.CODE_TBL_BASE + 4 * w) for w in (0, 7)] + [("SFD table", DEFS.SFD_TBL_BASE)]
          + [("STS map", DEFS.STS_MAP_BASE + 4 * w) for w in (0, 27)]
          + [(f"frame format {w}", unit_config(DEFS.UNIT_FRM, w)) for w in (0, 1, 2)]
          + [(f"tracker {w}", unit_config(DEFS.UNIT_TRK, w)) for w in (0, 1)]
          + [("SFD word 0", unit_config(DEFS.UNIT_SFD, 0))])
UNLOCKED = [("trim", unit_config(DEFS.UNIT_TRK, 2)), ("receive antenna delay", unit_config(DEFS.UNIT_SFD, 3)),
            ("transmit antenna delay", unit_config(DEFS.UNIT_TX, 0)), ("fp word 2", unit_config(DEFS.UNIT_FP, 2))]


def flip(address):
    """A bit of a field of the word, so that a write that changes it can be read back."""
    if address == unit_config(DEFS.UNIT_SFD, 0):
        return 1 << FIELDS.SFD_ACC_SKIP_LSB % 32
    return 1


def sfd_entry(table, index, value):
    return table & ~(3 << 2 * index) | (value & 3) << 2 * index


async def status(device):
    return await device.apb.read(DEFS.REG_STATUS)


async def check_locked(device, originals, what):
    for name, address in LOCKED:
        _, error = await device.apb.transfer(address, originals[address] ^ flip(address))
        assert error is True, f"{name} written while {what}"
        value = await device.apb.read(address)
        assert value == originals[address], f"{name} changed to {value:#x} by a refused write while {what}"
    for name, address in UNLOCKED:
        _, error = await device.apb.transfer(address, originals[address] ^ flip(address))
        assert error is False, f"{name} refused while {what}"
        await device.apb.write(address, originals[address])


def idle_session(config, systime):
    """A valid initiator session whose first block lies about 2^20 cycles ahead."""
    reply, slot_len = ranging.minimum_slot(config, 32, drift_cycles=16)
    session = ranging.Session(index=SESSION, ident=0x20, rounds=1, slot_len=slot_len, reply=reply, win_margin=32,
                              resp_id=0x5E55_0000)
    session.slots = ranging.slots_needed(session)
    session.blk_len = session.slots * slot_len
    session.blk_start = (systime + FAR_AHEAD_CYCLES * timing.TICKS_PER_CYCLE) & ~(timing.TICKS_PER_CYCLE - 1)
    session.blk_start &= timing.TS_MASK
    assert not ranging.config_error(session, config, FAR_AHEAD_CYCLES * timing.TICKS_PER_CYCLE)
    return session


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def configuration_lock(dut):
    """The frame format, tables, tracker words 0 and 1 and SFD word 0 refuse writes while a receive
    searches, while a transmission is armed and while a session runs with nothing armed, and take
    them again after ABORT. The first write after an accepted arm or SESS_START is refused, and the
    first write after the ABORT that stops the last idle session is taken."""
    bench = Bench(dut)
    config = bench.frame_config()
    await bench.start(config)
    device = bench.b
    addresses = [address for _, address in LOCKED + UNLOCKED]
    originals = {address: await device.apb.read(address) for address in addresses}
    assert await status(device) & STATUS_LOCK == 0, "locked after start"
    frame_word = unit_config(DEFS.UNIT_FRM, 1)

    # a receive in its preamble search, then a delayed transmission
    for arm in ("rx", "tx"):
        if arm == "rx":
            await device.arm_rx(SESSION, 0x400, FAR_AHEAD_CYCLES)
        else:
            await device.arm_tx(SESSION, 0x410, at_time=(device.systime + FAR_AHEAD_CYCLES * 1024) & timing.TS_MASK)
        _, error = await device.apb.transfer(frame_word, originals[frame_word] ^ 1)
        assert error is True, f"frame format written in the transfer after the {arm} arm"
        if arm == "rx":
            for _ in range(64):
                if await receive_phase(device) == DEFS.PH_SEARCH:
                    break
                await ClockCycles(device.clock, 16)
            else:
                raise AssertionError("receive never searching")
        assert await status(device) & (STATUS_LOCK | STATUS_BUSY) == STATUS_LOCK | STATUS_BUSY
        await check_locked(device, originals, f"a {arm} operation is armed")
        await device.command(DEFS.CMD_ABORT)
        record = await device.wait_record(DEFS.RTYPE_RX if arm == "rx" else DEFS.RTYPE_TX)
        assert record.status == DEFS.ST_ABORTED, f"{arm} record after ABORT: {record}"
        assert await status(device) & STATUS_LOCK == 0, f"lock held after the {arm} operation ended"

    # a running session with nothing armed
    session = idle_session(config, device.systime)
    for word, value in enumerate(session.table_words()):
        await device.apb.write(session_word(session.index, word), value)
    await device.command(DEFS.CMD_SESS_START)
    _, error = await device.apb.transfer(frame_word, originals[frame_word] ^ 1)
    assert error is True, "frame format written in the transfer after SESS_START"
    await ClockCycles(device.clock, 100)
    assert await status(device) & (STATUS_LOCK | STATUS_BUSY) == STATUS_LOCK, "STATUS with a session running"
    await check_locked(device, originals, "a session runs")
    await device.command(DEFS.CMD_ABORT)
    _, error = await device.apb.transfer(frame_word, originals[frame_word] ^ 1)
    assert error is False, "frame format refused in the transfer after the ABORT that stopped the session"
    assert await device.apb.read(frame_word) == originals[frame_word] ^ 1
    assert await new_records(device) == [], "the stopped session wrote a record"

    for name, address in LOCKED:
        await device.apb.write(address, originals[address] ^ flip(address))
        assert await device.apb.read(address) == originals[address] ^ flip(address), f"{name} write lost with no lock"
        await device.apb.write(address, originals[address])


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def configuration_refusals(dut):
    """FINE_D8 = 1 and ZK_WIN outside 2 to 4 are refused when written, and an arm whose SFD table
    does not end in -1 ends in a CFG_ERR record before its key is checked, with nothing sent."""
    bench = Bench(dut)
    config = bench.frame_config()
    await bench.start(config)
    device = bench.b

    tracker = unit_config(DEFS.UNIT_TRK, 0)
    before = await device.apb.read(tracker)
    _, error = await device.apb.transfer(tracker, before | FINE_D8)
    assert error is True and await device.apb.read(tracker) == before, "FINE_D8 = 1 taken"
    sfd_word = unit_config(DEFS.UNIT_SFD, 0)
    original = await device.apb.read(sfd_word)
    for zk_win in range(8):
        value = original & ~ZK_WIN_MASK | zk_win << ZK_WIN_LSB
        _, error = await device.apb.transfer(sfd_word, value)
        refused = zk_win not in (2, 3, 4)
        assert error is refused, f"ZK_WIN {zk_win}: pslverr {error}"
        assert await device.apb.read(sfd_word) == (original if refused else value), f"ZK_WIN {zk_win}"
        await device.apb.write(sfd_word, original)

    table = await device.apb.read(DEFS.SFD_TBL_BASE)
    last = config.n_sfd - 1
    sent = len(bench.radio.transmissions("b"))
    counter = 0x600
    for value in (1, 0):
        await device.apb.write(DEFS.SFD_TBL_BASE, sfd_entry(table, last, value))
        for sess, arm in ((SESSION, "rx"), (SESSION, "tx"), (KEYLESS_SESSION, "rx")):
            if arm == "rx":
                await device.arm_rx(sess, counter, 2000)
            else:
                await device.arm_tx(sess, counter)
            counter += 0x10
            record = await device.wait_record(DEFS.RTYPE_RX if arm == "rx" else DEFS.RTYPE_TX)
            assert (record.status, record.length) == (DEFS.ST_CFG_ERR, 0), (
                f"entry {last} = {value}, {arm} of session {sess}: {record}")
    await ClockCycles(device.clock, 64)
    assert len(bench.radio.transmissions("b")) == sent, "a transmission left with a refused SFD table"

    await device.apb.write(DEFS.SFD_TBL_BASE, table)
    await device.arm_rx(SESSION, counter, 300)
    record = await device.wait_record(DEFS.RTYPE_RX)
    assert record.status == DEFS.ST_NO_FRAME, f"receive with the table restored: {record}"
