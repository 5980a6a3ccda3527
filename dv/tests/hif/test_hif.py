import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.field_tables import config_masks

from hif_bench import (
    ADC_WIDTH,
    C,
    CIR_TAPS,
    DATAPATH_UNITS,
    REG,
    SESSIONS,
    STAT_PORTS,
    UNIT_NAMES,
    CirResponder,
    Rrc,
    cfg_reset,
    default_code,
    header,
    sample,
    identity_map,
    sess_addr,
    sfd_default,
    start,
    unit_cfg_addr,
    unit_stat_addr,
    words_of,
)

CODE_BASE = C["NPL_CODE_TBL_BASE"]
SFD_BASE = C["NPL_SFD_TBL_BASE"]
MAP_BASE = C["NPL_STS_MAP_BASE"]
TXBUF_BASE = C["NPL_TXBUF_BASE"]
KEY_BASE = C["NPL_ROOT_KEY_BASE"]
CIR_PRE = C["NPL_CIR_PRE_BASE"]
CIR_STS = C["NPL_CIR_STS_BASE"]
FRM = C["NPL_UNIT_FRM"]
DEPTH = C["NPL_FIFO_DEPTH"]
KEY_BUSY = 1 << C["NPL_KEY_ST_BUSY"]
SRST_BIT = 1 << C["NPL_CMD_SRST"]
TRK = C["NPL_UNIT_TRK"]
SFD = C["NPL_UNIT_SFD"]
FINE_D8 = 1 << C["NPL_TRK_FINE_D8"]
ZK_WIN_LSB = C["NPL_SFD_ZK_WIN_LSB"]
ZK_WIN_MASK = ((1 << C["NPL_SFD_ZK_WIN_W"]) - 1) << ZK_WIN_LSB
ZK_WIN_OK = (2, 3, 4)
STATUS_BUSY = 1 << C["NPL_STATUS_BUSY"]
STATUS_LOCK = 1 << C["NPL_STATUS_LOCK"]
FIELD_MASKS = config_masks()

# locations held while an operation is armed or a session runs
LOCKED = ([CODE_BASE + 4 * w for w in range(8)] + [SFD_BASE] + [MAP_BASE + 4 * w for w in range(28)]
          + [unit_cfg_addr(FRM, w) for w in range(8)] + [unit_cfg_addr(TRK, 0), unit_cfg_addr(TRK, 1),
                                                         unit_cfg_addr(SFD, 0)])
# neighbours that stay writable while sessions run
UNLOCKED = ([unit_cfg_addr(TRK, w) for w in range(2, 8)] + [unit_cfg_addr(SFD, w) for w in range(1, 8)]
            + [unit_cfg_addr(C["NPL_UNIT_TX"], 0), unit_cfg_addr(C["NPL_UNIT_RRC"], 0), sess_addr(0, 3)])


def level(used, free):
    return (used << C["NPL_FIFO_USED_LSB"]) | (free << C["NPL_FIFO_FREE_LSB"])


def rw_locations():
    """Every read/write word with the bits that hold a value."""
    words = []
    for unit in range(12):
        words += [(unit_cfg_addr(unit, w), FIELD_MASKS[unit][w]) for w in range(8)]
    for session in range(SESSIONS):
        words += [(sess_addr(session, w), 0xFFFFFFFF) for w in range(8)]
    words += [(TXBUF_BASE + 4 * w, 0xFFFFFFFF) for w in range(32)]
    words += [(CODE_BASE + 4 * w, 0xFFFFFFFF if w < 7 else 0x3FFFFFFF) for w in range(8)]
    words += [(SFD_BASE, 0xFFFFFFFF)]
    words += [(MAP_BASE + 4 * w, 0xFFFFFFFF) for w in range(28)]
    words += [(REG["IRQ_MASK"], 0xFF)]
    return words


def stored(address, value):
    """The value that a write leaves in a location, with the unused bits of a config word zero."""
    for unit in range(12):
        for word in range(8):
            if address == unit_cfg_addr(unit, word):
                return value & FIELD_MASKS[unit][word]
    return value


def writable(address, value):
    """The value with the fields that are refused when written set to accepted values."""
    if address == unit_cfg_addr(TRK, 0):
        return value & ~FINE_D8
    if address == unit_cfg_addr(SFD, 0):
        return value & ~ZK_WIN_MASK | random.choice(ZK_WIN_OK) << ZK_WIN_LSB
    return value


class Watch:
    """Records every cycle in which a condition of the outputs holds."""

    def __init__(self, dut, sample):
        self.dut = dut
        self.sample = sample
        self.seen = []
        self.cycle = 0
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.cycle += 1
            value = self.sample(self.dut)
            if value is not None:
                self.seen.append((self.cycle, value))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_values(dut):
    """Every register, table and buffer word after hardware reset."""
    apb = await start(dut)

    param = SESSIONS | (CIR_TAPS << 4) | (ADC_WIDTH << 16)
    expected = {
        REG["ID"]: C["NPL_ID_VALUE"],
        REG["PARAM"]: param,
        REG["CTRL"]: 0,
        REG["STATUS"]: 1 << C["NPL_STATUS_EMPTY"],
        REG["IRQ_STATUS"]: 0,
        REG["IRQ_MASK"]: 0,
        REG["TIME_LO"]: 0,
        REG["TIME_HI"]: 0,
        REG["FIFO_LEVEL"]: level(0, DEPTH),
        REG["OVERRUN"]: 0,
        REG["CIR_EXP"]: 0,
    }
    for unit in range(12):
        for word in range(8):
            expected[unit_cfg_addr(unit, word)] = cfg_reset(unit, word)
        for word in range(4):
            expected[unit_stat_addr(unit, word)] = 0
    for session in range(SESSIONS):
        for word in range(8):
            expected[sess_addr(session, word)] = 0
    for word in range(4):
        expected[KEY_BASE + 4 * word] = 0
    for word in range(32):
        expected[TXBUF_BASE + 4 * word] = 0
    for word, value in enumerate(words_of(default_code(), 8)):
        expected[CODE_BASE + 4 * word] = value
    expected[SFD_BASE] = sfd_default()
    for word, value in enumerate(words_of(identity_map(), 28)):
        expected[MAP_BASE + 4 * word] = value

    for address, value in expected.items():
        got = await apb.read(address)
        assert got == value, f"{address:#06x}: {got:#010x}, expected {value:#010x}"

    await apb.read(REG["FIFO_DATA"], error=True)

    assert dut.hif_code_tbl.value.to_unsigned() == default_code()
    assert dut.hif_sfd_tbl.value.to_unsigned() == sfd_default()
    assert dut.hif_sts_map.value.to_unsigned() == identity_map()
    assert dut.hif_fifo_free.value.to_unsigned() == DEPTH
    assert dut.hif_srst.value == 0 and dut.irq.value == 0
    for unit, name in enumerate(UNIT_NAMES):
        port = getattr(dut, f"hif_cfg_{name.lower()}")
        assert port.value.to_unsigned() == C[f"NPL_{name}_CFG_RESET"], name


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def read_write_every_field(dut):
    """Random values in every read/write word, all written before any is read back."""
    apb = await start(dut)
    values = {}
    for address, mask in rw_locations():
        value = writable(address, random.getrandbits(32))
        values[address] = value & mask
        await apb.write(address, value)

    order = list(values)
    random.shuffle(order)
    for address in order:
        got = await apb.read(address)
        assert got == values[address], f"{address:#06x}: {got:#010x}, expected {values[address]:#010x}"

    # the same values at the ports
    for unit, name in enumerate(UNIT_NAMES):
        port = getattr(dut, f"hif_cfg_{name.lower()}").value.to_unsigned()
        for word in range(8):
            assert (port >> (32 * word)) & 0xFFFFFFFF == values[unit_cfg_addr(unit, word)], (name, word)
    sessions = dut.hif_sess_cfg.value.to_unsigned()
    for session in range(SESSIONS):
        for word in range(8):
            got = (sessions >> (32 * (8 * session + word))) & 0xFFFFFFFF
            assert got == values[sess_addr(session, word)], (session, word)
    code = sum(values[CODE_BASE + 4 * w] << (32 * w) for w in range(8))
    assert dut.hif_code_tbl.value.to_unsigned() == code
    assert dut.hif_sfd_tbl.value.to_unsigned() == values[SFD_BASE]
    sts_map = sum(values[MAP_BASE + 4 * w] << (32 * w) for w in range(28))
    assert dut.hif_sts_map.value.to_unsigned() == sts_map

    # transmit buffer read port
    for word in random.sample(range(32), 32):
        dut.pay_txbuf_addr.value = word
        await ReadOnly()
        assert dut.hif_txbuf_rdata.value.to_unsigned() == values[TXBUF_BASE + 4 * word], word
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def config_words_read_fields(dut):
    """All ones written to each of the 96 unit config words reads back as the bits of the word's
    fields in the interface manual, zero for a word without fields, and the unit's port carries
    the same bits."""
    apb = await start(dut)
    for unit, name in enumerate(UNIT_NAMES):
        for word in range(8):
            address = unit_cfg_addr(unit, word)
            value = writable(address, 0xFFFFFFFF)
            want = value & FIELD_MASKS[unit][word]
            await apb.write(address, value)
            got = await apb.read(address)
            assert got == want, f"{name} word {word}: read {got:#010x}, fields {want:#010x}"
            port = getattr(dut, f"hif_cfg_{name.lower()}").value.to_unsigned()
            got = (port >> (32 * word)) & 0xFFFFFFFF
            assert got == want, f"{name} word {word}: port {got:#010x}, fields {want:#010x}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def unit_status_words(dut):
    """Status words follow the unit ports, the frame block reads zero, writes are refused."""
    apb = await start(dut)
    stat = {}
    for unit, name in enumerate(STAT_PORTS):
        value = random.getrandbits(128)
        stat[unit] = value
        getattr(dut, f"{name}_stat").value = value
    await RisingEdge(dut.clk)
    for unit in range(12):
        for word in range(4):
            expected = (stat.get(unit, 0) >> (32 * word)) & 0xFFFFFFFF
            got = await apb.read(unit_stat_addr(unit, word))
            assert got == expected, (unit, word)
            await apb.write(unit_stat_addr(unit, word), 0x5A5A5A5A, error=True)

    dut.cir_exp_pre.value = 0x9
    dut.cir_exp_sts.value = 0x3
    await RisingEdge(dut.clk)
    assert await apb.read(REG["CIR_EXP"]) == 0x39


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def root_key_write_only(dut):
    """Key words go out as one-cycle writes, read as zero, and are refused while a derivation runs."""
    apb = await start(dut)
    watch = Watch(
        dut,
        lambda d: (int(d.hif_key_widx.value), d.hif_key_wdata.value.to_unsigned())
        if d.hif_key_wr.value == 1
        else None,
    )
    key = [random.getrandbits(32) for _ in range(4)]
    for index, word in enumerate(key):
        await apb.write(KEY_BASE + 4 * index, word)
    await ClockCycles(dut.clk, 2)
    assert [value for _, value in watch.seen] == list(enumerate(key))
    cycles = [cycle for cycle, _ in watch.seen]
    assert all(later - earlier >= 2 for earlier, later in zip(cycles, cycles[1:]))

    for index in range(4):
        assert await apb.read(KEY_BASE + 4 * index) == 0
    await ReadOnly()
    assert dut.hif_key_wdata.value.to_unsigned() == 0, "key data left on the port"
    await RisingEdge(dut.clk)

    dut.key_stat.value = KEY_BUSY
    await apb.write(KEY_BASE, 0x12345678, error=True)
    await ClockCycles(dut.clk, 2)
    assert len(watch.seen) == 4, "refused key write reached the key unit"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def commands_and_soft_reset(dut):
    """CTRL bits give one-cycle hif_cmd pulses, SRST a 16-cycle hif_srst and SRST_DONE."""
    apb = await start(dut)
    cmd = Watch(dut, lambda d: d.hif_cmd.value.to_unsigned() or None)
    srst = Watch(dut, lambda d: 1 if d.hif_srst.value == 1 else None)

    for bit in range(1, 8):
        await apb.write(REG["CTRL"], 1 << bit)
    await apb.write(REG["CTRL"], 0xFE)
    await ClockCycles(dut.clk, 2)
    assert [value for _, value in cmd.seen] == [1 << b for b in range(1, 8)] + [0xFE]
    assert not srst.seen

    await apb.write(REG["IRQ_MASK"], 1 << C["NPL_IRQ_SRST_DONE"])
    await apb.write(REG["CTRL"], SRST_BIT)
    status = await apb.read(REG["STATUS"])
    assert status & (1 << C["NPL_STATUS_SRST"])
    await ClockCycles(dut.clk, 20)
    cycles = [cycle for cycle, _ in srst.seen]
    assert len(cycles) == 16 and cycles == list(range(cycles[0], cycles[0] + 16)), cycles
    assert await apb.read(REG["STATUS"]) & (1 << C["NPL_STATUS_SRST"]) == 0
    assert await apb.read(REG["IRQ_STATUS"]) == 1 << C["NPL_IRQ_SRST_DONE"]
    assert await sample(dut, dut.irq) == 1

    # a second SRST during the first restarts the count
    srst.seen.clear()
    await apb.write(REG["CTRL"], SRST_BIT)
    await ClockCycles(dut.clk, 5)
    await apb.write(REG["CTRL"], SRST_BIT)
    await ClockCycles(dut.clk, 24)
    cycles = [cycle for cycle, _ in srst.seen]
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))) and len(cycles) > 16


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def interrupts(dut):
    """Events set IRQ_STATUS, write 1 clears, irq is the registered OR of status and mask."""
    apb = await start(dut)
    rrc = Rrc(dut)
    events = {
        C["NPL_IRQ_OVERRUN"]: "rrc_overrun",
        C["NPL_IRQ_TX_DONE"]: "rrc_evt_tx_done",
        C["NPL_IRQ_RX_DONE"]: "rrc_evt_rx_done",
        C["NPL_IRQ_KEY_DONE"]: "key_evt_done",
        C["NPL_IRQ_KEY_ERR"]: "key_evt_err",
        C["NPL_IRQ_CLIP"]: "fe_clip_evt",
    }
    for bit, port in events.items():
        getattr(dut, port).value = 1
        await RisingEdge(dut.clk)
        getattr(dut, port).value = 0
        assert await apb.read(REG["IRQ_STATUS"]) == 1 << bit, port
        assert await sample(dut, dut.irq) == 0, "irq without mask"
        # the mask takes effect at the write, irq one cycle later
        await apb.write(REG["IRQ_MASK"], 1 << bit)
        assert await sample(dut, dut.irq) == 0, port
        assert await sample(dut, dut.irq) == 1, port
        await apb.write(REG["IRQ_MASK"], 0xFF ^ (1 << bit))
        assert await sample(dut, dut.irq) == 1, port
        assert await sample(dut, dut.irq) == 0, port
        await apb.write(REG["IRQ_STATUS"], 1 << bit)
        assert await apb.read(REG["IRQ_STATUS"]) == 0, port
        await apb.write(REG["IRQ_MASK"], 0)

    # record completion: a header of length 0, then a record of two words
    await apb.write(REG["IRQ_MASK"], 1 << C["NPL_IRQ_RECORD"])
    await rrc.cycle(push=header(4, 8, 0, 0, 0))
    await ClockCycles(dut.clk, 2)
    assert await apb.read(REG["IRQ_STATUS"]) == 1 << C["NPL_IRQ_RECORD"]
    await apb.write(REG["IRQ_STATUS"], 0xFF)
    await rrc.cycle(push=header(2, 0, 1, 1, 2))
    await rrc.cycle(push=0x11111111)
    await ClockCycles(dut.clk, 2)
    assert await apb.read(REG["IRQ_STATUS"]) == 0, "record flagged before its last word"
    await rrc.cycle(push=0x22222222)
    await ClockCycles(dut.clk, 2)
    assert await apb.read(REG["IRQ_STATUS"]) == 1 << C["NPL_IRQ_RECORD"]

    # an event in the cycle of the clearing write survives
    await apb.write(REG["IRQ_STATUS"], 0xFF)
    clip = 1 << C["NPL_IRQ_CLIP"]
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = REG["IRQ_STATUS"]
    dut.pwdata.value = clip
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.fe_clip_evt.value = 1
    await RisingEdge(dut.clk)
    dut.fe_clip_evt.value = 0
    apb.idle()
    await RisingEdge(dut.clk)
    assert await apb.read(REG["IRQ_STATUS"]) == clip


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_records(dut):
    """Reserved records in, read back word by word with the level and free count."""
    apb = await start(dut)
    rrc = Rrc(dut)
    expected = deque()
    reserved = 0
    sequence = 0
    for length in [0, 1, 2, 5, 6, 38, 3, 7]:
        await rrc.cycle(rsv=length + 1)
        reserved += length + 1
        free = (await sample(dut, dut.hif_fifo_free)).to_unsigned()
        assert free == DEPTH - len(expected) - reserved
        words = [header(1, 0, 2, sequence, length)] + [random.getrandbits(32) for _ in range(length)]
        sequence += 1
        for word in words:
            await rrc.cycle(push=word)
            expected.append(word)
            reserved -= 1
        got = await apb.read(REG["FIFO_LEVEL"])
        assert got == level(len(expected), DEPTH - len(expected) - reserved), hex(got)

    # unused reservation released
    await rrc.cycle(rsv=39)
    await rrc.cycle(push=header(1, 1, 0, sequence, 0))
    expected.append(header(1, 1, 0, sequence, 0))
    await rrc.cycle(rel=38)
    assert (await sample(dut, dut.hif_fifo_free)).to_unsigned() == DEPTH - len(expected)

    # the whole reservation released after a record of six words
    await rrc.cycle(rsv=39)
    for word in [header(2, 0, 0, sequence + 1, 5)] + [random.getrandbits(32) for _ in range(5)]:
        await rrc.cycle(push=word)
        expected.append(word)
    assert (await sample(dut, dut.hif_fifo_free)).to_unsigned() == DEPTH - len(expected) - 33
    await rrc.cycle(rel=39)
    assert (await sample(dut, dut.hif_fifo_free)).to_unsigned() == DEPTH - len(expected)

    status = await apb.read(REG["STATUS"])
    assert not status & (1 << C["NPL_STATUS_EMPTY"])
    while expected:
        assert await apb.read(REG["FIFO_DATA"]) == expected.popleft()
    assert await apb.read(REG["FIFO_LEVEL"]) == level(0, DEPTH)
    assert await apb.read(REG["STATUS"]) & (1 << C["NPL_STATUS_EMPTY"])
    await apb.read(REG["FIFO_DATA"], error=True)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_push_pop_same_cycle(dut):
    """A push in the access cycle of a pop: both succeed, and an empty FIFO does not see it."""
    apb = await start(dut)
    rrc = Rrc(dut)

    async def pop_with_push(push_cycle, word):
        reader = cocotb.start_soon(apb.transfer(REG["FIFO_DATA"]))
        if push_cycle:
            await RisingEdge(dut.clk)
        await rrc.cycle(push=word)
        return await reader

    # empty, push in the access cycle: error, the word stays
    data, error, _ = await pop_with_push(1, 0xAAAA0001)
    assert error and data == 0
    # empty, push in the setup cycle: the word is returned
    await rrc.cycle(push=0xAAAA0002)
    data, error, _ = await pop_with_push(0, 0xAAAA0003)
    assert not error and data == 0xAAAA0001
    assert await apb.read(REG["FIFO_LEVEL"]) == level(2, DEPTH - 2)

    # full rows in the RAM, push and pop together many times
    expected = deque([0xAAAA0002, 0xAAAA0003])
    for index in range(40):
        word = 0xBBBB0000 + index
        await rrc.cycle(push=word)
        expected.append(word)
    for index in range(60):
        word = 0xCCCC0000 + index
        data, error, waits = await pop_with_push(1, word)
        expected.append(word)
        assert not error and waits == 0
        assert data == expected.popleft(), f"{data:#x}"
    while expected:
        assert await apb.read(REG["FIFO_DATA"]) == expected.popleft()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_full_and_wrap(dut):
    """Fill all 512 words, drain, and run the pointers round twice."""
    apb = await start(dut)
    rrc = Rrc(dut)
    total = 0
    for round_index in range(3):
        words = [random.getrandbits(32) for _ in range(DEPTH)]
        for word in words:
            await rrc.cycle(push=word)
        assert (await sample(dut, dut.hif_fifo_free)).to_unsigned() == 0
        assert await apb.read(REG["FIFO_LEVEL"]) == level(DEPTH, 0)
        for word in words[: DEPTH - 3]:
            assert await apb.read(REG["FIFO_DATA"]) == word
        # a few words pushed while the last ones are read
        tail = [random.getrandbits(32) for _ in range(round_index)]
        for word in tail:
            await rrc.cycle(push=word)
        for word in words[DEPTH - 3:] + tail:
            assert await apb.read(REG["FIFO_DATA"]) == word
        total += DEPTH + len(tail)
    assert total > 1024
    await apb.read(REG["FIFO_DATA"], error=True)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_random_traffic(dut):
    """Bursts of records against back-to-back pops, with reservations, checked against a model."""
    apb = await start(dut)
    rrc = Rrc(dut)
    model = deque()
    state = {"reserved": 0, "done": False}

    async def producer():
        sequence = 0
        for _ in range(60):
            length = random.choice([0, 1, 2, 5, 6, 20, 38])
            while dut.hif_fifo_free.value.to_unsigned() < 39:
                await rrc.cycle()
            await rrc.cycle(rsv=39)
            state["reserved"] += 39
            for word in [header(1, 0, 0, sequence, length)] + [random.getrandbits(32) for _ in range(length)]:
                await rrc.cycle(push=word)
                model.append(word)
                state["reserved"] -= 1
            await rrc.cycle(rel=state["reserved"])
            state["reserved"] = 0
            sequence += 1
            for _ in range(random.choice([0, 0, 1, 3, 20])):
                await rrc.cycle()
        state["done"] = True

    task = cocotb.start_soon(producer())
    popped = 0
    while not state["done"] or model:
        data, error, waits = await apb.transfer(REG["FIFO_DATA"])
        assert waits == 0
        if error:
            assert data == 0
            continue
        assert model, "word read that was never pushed"
        assert data == model.popleft(), f"word {popped}: {data:#x}"
        popped += 1
    await task
    assert await apb.read(REG["FIFO_LEVEL"]) == level(0, DEPTH)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def overrun_count(dut):
    """rrc_overrun counts, sets the sticky status and the interrupt; writes clear them."""
    apb = await start(dut)
    rrc = Rrc(dut)
    for _ in range(5):
        await rrc.cycle(overrun=True)
    assert await apb.read(REG["OVERRUN"]) == 5
    status_bit = 1 << C["NPL_STATUS_OVERRUN"]
    assert await apb.read(REG["STATUS"]) & status_bit
    assert await apb.read(REG["IRQ_STATUS"]) == 1 << C["NPL_IRQ_OVERRUN"]
    await apb.write(REG["OVERRUN"], 0x1234)
    assert await apb.read(REG["OVERRUN"]) == 0
    assert await apb.read(REG["STATUS"]) & status_bit, "count clear touched the sticky bit"
    await apb.write(REG["STATUS"], status_bit)
    assert not await apb.read(REG["STATUS"]) & status_bit


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def slave_error_rules(dut):
    """Every PSLVERR case, each leaving the target unchanged."""
    apb = await start(dut)

    # unmapped addresses
    unmapped = [0x0030, 0x00FC, 0x0130, 0x013C, 0x0500, 0x0610, 0x0880, 0x0C20, 0x0C44,
                0x0CF0, 0x1000, 0x3FFC, 0x6000, 0xFFFC]
    unmapped += [sess_addr(s, 0) for s in range(SESSIONS, 8)]
    unmapped += [CIR_PRE + 4 * CIR_TAPS, CIR_STS + 4 * 1023]
    for address in unmapped:
        await apb.read(address, error=True)
        await apb.write(address, 0xFFFFFFFF, error=True)

    # writes to read-only registers
    for name in ["ID", "PARAM", "TIME_LO", "TIME_HI", "FIFO_DATA", "FIFO_LEVEL", "CIR_EXP"]:
        before = await apb.read(REG[name], error=name == "FIFO_DATA")
        await apb.write(REG[name], 0xFFFFFFFF, error=True)
        if name != "FIFO_DATA":
            assert await apb.read(REG[name]) == before, name
    await apb.write(CIR_PRE, 1, error=True)

    # tables, transmit buffer and frame block while the radio is busy
    dut.rrc_busy.value = 1
    guarded = [CODE_BASE, CODE_BASE + 28, SFD_BASE, MAP_BASE, MAP_BASE + 4 * 27, TXBUF_BASE,
               TXBUF_BASE + 124] + [unit_cfg_addr(FRM, w) for w in range(8)]
    for address in guarded:
        before = await apb.read(address)
        await apb.write(address, before ^ 0xFFFF, error=True)
        assert await apb.read(address) == before, hex(address)
    # other unit blocks and sessions stay writable
    await apb.write(unit_cfg_addr(C["NPL_UNIT_RRC"], 1), 0x77)
    assert await apb.read(unit_cfg_addr(C["NPL_UNIT_RRC"], 1)) == 0x77
    dut.rrc_busy.value = 0
    for address in guarded:
        await apb.write(address, 0x0F0F0F0F)

    # session words while that session is active
    for active in range(SESSIONS):
        dut.rrc_sess_active.value = 1 << active
        for session in range(SESSIONS):
            address = sess_addr(session, random.randrange(8))
            before = await apb.read(address)
            await apb.write(address, before + 1, error=session == active)
            expected = before if session == active else before + 1
            assert await apb.read(address) == expected & 0xFFFFFFFF
    dut.rrc_sess_active.value = 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cir_window(dut):
    """CIR reads through the responder, refused while busy, in soft reset and past the taps."""
    apb = await start(dut)
    responder = CirResponder(dut)
    for bank, base in ((0, CIR_PRE), (1, CIR_STS)):
        for tap in [0, 1, 2, CIR_TAPS // 2, CIR_TAPS - 1] + random.sample(range(CIR_TAPS), 10):
            data, error, waits = await apb.transfer(base + 4 * tap)
            assert not error and data == CirResponder.word(bank, tap), (bank, tap)
            assert 1 <= waits <= C["NPL_HIF_CIR_WAIT_MAX"]
            assert responder.requests[-1] == (bank, tap)

    count = len(responder.requests)
    for busy in (1, 2):
        dut.cir_busy.value = busy
        bank = busy - 1
        await apb.read((CIR_STS if bank else CIR_PRE) + 8, error=True)
        data = await apb.read((CIR_PRE if bank else CIR_STS) + 8)
        assert data == CirResponder.word(1 - bank, 2)
    dut.cir_busy.value = 0
    assert len(responder.requests) == count + 2, "request sent for a refused read"

    await apb.write(REG["CTRL"], SRST_BIT)
    await apb.read(CIR_PRE, error=True)
    await ClockCycles(dut.clk, 16)
    assert await apb.read(CIR_PRE + 4) == CirResponder.word(0, 1)

    # no answer: the access ends with an error after the longest wait
    responder.silent = True
    data, error, waits = await apb.transfer(CIR_STS + 12)
    assert error and data == 0 and waits == C["NPL_HIF_CIR_WAIT_MAX"]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def time_registers(dut):
    """TIME_LO gives the low word and latches the high byte it was read with into TIME_HI."""
    apb = await start(dut)

    # the low word wraps between the setup and the access cycle of the read
    start_value = 0x05_FFFF_FC00
    dut.sfd_systime.value = start_value
    reader = cocotb.start_soon(apb.transfer(REG["TIME_LO"]))
    await RisingEdge(dut.clk)
    dut.sfd_systime.value = start_value + 1024
    low, error, _ = await reader
    assert not error and low == 0xFFFF_FC00
    assert await apb.read(REG["TIME_HI"]) == 0x05

    async def run_time():
        value = 0xFE_FFFF_F000
        while True:
            dut.sfd_systime.value = value & ((1 << 40) - 1)
            value += 1024
            await RisingEdge(dut.clk)

    cocotb.start_soon(run_time())
    for _ in range(40):
        low = await apb.read(REG["TIME_LO"])
        high = await apb.read(REG["TIME_HI"])
        now = dut.sfd_systime.value.to_unsigned()
        stamp = (high << 32) | low
        assert 0 < now - stamp < 20 * 1024, f"{stamp:#x} against {now:#x}"
        await ClockCycles(dut.clk, random.randint(0, 2000))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def access_after_hardware_reset(dut):
    """No pready in reset, and a transfer in the first cycle after reset ends normally."""
    apb = await start(dut)
    await apb.write(REG["IRQ_MASK"], 0x3C)

    # a transfer started in reset waits for it to end
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    reader = cocotb.start_soon(apb.transfer(REG["IRQ_MASK"]))
    for _ in range(4):
        await ReadOnly()
        assert dut.pready.value == 0
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    data, error, waits = await reader
    assert not error and data == 0 and waits >= 3

    # reset again, setup in the first cycle out of reset
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    data, error, waits = await apb.transfer(REG["ID"])
    assert not error and waits == 0 and data == C["NPL_ID_VALUE"]

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    await apb.write(unit_cfg_addr(0, 0), 0xCAFEF00D)
    assert await apb.read(unit_cfg_addr(0, 0)) == stored(unit_cfg_addr(0, 0), 0xCAFEF00D)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def soft_reset_mid_traffic(dut):
    """Datapath resources refuse access during the soft reset, the rest carries on."""
    apb = await start(dut)
    rrc = Rrc(dut)
    responder = CirResponder(dut, latencies=(1, 3))
    for word in range(6):
        await rrc.cycle(push=0x5000 + word)

    # every datapath unit block, each in a soft reset of its own
    for unit in DATAPATH_UNITS:
        await apb.write(REG["CTRL"], SRST_BIT)
        await apb.read(unit_cfg_addr(unit, random.randrange(8)), error=True)
        await apb.write(unit_cfg_addr(unit, random.choice([1, 7])), 1, error=True)
        await apb.read(unit_stat_addr(unit, random.randrange(4)), error=True)
        await apb.write(unit_stat_addr(unit, 0), 1, error=True)
        await ClockCycles(dut.clk, 16)

    await apb.write(REG["CTRL"], SRST_BIT)
    await apb.read(TXBUF_BASE, error=True)
    await apb.write(TXBUF_BASE, 1, error=True)
    await apb.read(CIR_STS, error=True)
    assert await apb.read(REG["STATUS"]) & (1 << C["NPL_STATUS_SRST"])

    # registers, sessions and the FIFO answer normally in the next one
    await apb.write(REG["CTRL"], SRST_BIT)
    assert await apb.read(REG["FIFO_DATA"]) == 0x5000
    await apb.write(unit_cfg_addr(C["NPL_UNIT_RRC"], 2), 0x42)
    await apb.write(sess_addr(0, 3), 0x99)
    assert await apb.read(sess_addr(0, 3)) == 0x99
    assert await apb.read(unit_cfg_addr(C["NPL_UNIT_RRC"], 2)) == 0x42
    assert await apb.read(REG["STATUS"]) & (1 << C["NPL_STATUS_SRST"])
    # first transfer whose setup follows the last soft-reset cycle
    while True:
        await ReadOnly()
        if dut.hif_srst.value == 0:
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await apb.write(unit_cfg_addr(0, 1), 0x600DF00D)
    assert await apb.read(unit_cfg_addr(0, 1)) == stored(unit_cfg_addr(0, 1), 0x600DF00D)
    assert await apb.read(CIR_PRE + 8) == CirResponder.word(0, 2)
    assert await apb.read(TXBUF_BASE) == 0
    assert responder.requests == [(0, 2)]
    for unit in DATAPATH_UNITS:
        for word in (1, 7):
            expected = stored(unit_cfg_addr(0, 1), 0x600DF00D) if (unit, word) == (0, 1) else cfg_reset(unit, word)
            assert await apb.read(unit_cfg_addr(unit, word)) == expected, "refused write landed"
    for word in range(1, 6):
        assert await apb.read(REG["FIFO_DATA"]) == 0x5000 + word


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def fifo_trickle(dut):
    """Pushes slower than pops keep the head in the row being filled or written."""
    apb = await start(dut)
    rrc = Rrc(dut)
    model = deque()
    state = {"done": False}

    async def producer():
        for index in range(1500):
            if random.random() < random.choice([0.3, 0.5, 0.7]):
                word = random.getrandbits(32)
                model.append(word)
                await rrc.cycle(push=word)
            else:
                await rrc.cycle()
        state["done"] = True

    task = cocotb.start_soon(producer())
    errors = 0
    while not state["done"] or model:
        data, error, _ = await apb.transfer(REG["FIFO_DATA"])
        if error:
            errors += 1
            assert data == 0
            continue
        assert data == model.popleft(), f"{data:#x}"
    await task
    assert errors > 0, "the FIFO never ran empty"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def configuration_lock(dut):
    """Locked locations refuse writes while rrc_busy or rrc_sess_run is high, read back unchanged,
    and take writes again once both are low. STATUS shows the lock."""
    apb = await start(dut)
    assert await apb.read(REG["STATUS"]) & STATUS_LOCK == 0
    originals = {address: await apb.read(address) for address in LOCKED + UNLOCKED}
    for busy, run in ((0, 1), (1, 0), (1, 1)):
        dut.rrc_busy.value = busy
        dut.rrc_sess_run.value = run
        status = await apb.read(REG["STATUS"])
        assert status & (STATUS_LOCK | STATUS_BUSY) == STATUS_LOCK | busy * STATUS_BUSY, f"STATUS {status:#x}"
        for address in LOCKED:
            await apb.write(address, originals[address] ^ 1, error=True)
            assert await apb.read(address) == originals[address], f"{address:#06x} changed while locked"
        for address in UNLOCKED:
            await apb.write(address, originals[address] ^ 1)
            assert await apb.read(address) == stored(address, originals[address] ^ 1), f"{address:#06x} refused while locked"
            await apb.write(address, originals[address])
        # the transmit buffer follows rrc_busy alone
        await apb.write(TXBUF_BASE + 8, 0x5A5A0000 | run, error=bool(busy))
    assert dut.hif_cfg_frm.value.to_unsigned() == sum(cfg_reset(FRM, w) << (32 * w) for w in range(8))

    dut.rrc_busy.value = 0
    dut.rrc_sess_run.value = 0
    assert await apb.read(REG["STATUS"]) & STATUS_LOCK == 0
    for address in LOCKED:
        await apb.write(address, originals[address] ^ 1)
        assert await apb.read(address) == stored(address, originals[address] ^ 1), f"{address:#06x} refused with no lock"


async def write_across_lock(dut, address, data, setup_lock, access_lock):
    """One write whose rrc_sess_run differs between its setup and access cycles."""
    dut.rrc_sess_run.value = setup_lock
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = address
    dut.pwdata.value = data
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.rrc_sess_run.value = access_lock
    await ReadOnly()
    assert dut.pready.value == 1, "write not ended in its access cycle"
    error = bool(dut.pslverr.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.rrc_sess_run.value = 0
    return error


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def lock_taken_in_access_cycle(dut):
    """A write is refused when the lock is high in its access cycle, whatever it was in setup."""
    apb = await start(dut)
    for address in (SFD_BASE, unit_cfg_addr(FRM, 1), unit_cfg_addr(TRK, 0)):
        before = await apb.read(address)
        assert await write_across_lock(dut, address, before ^ 2, 0, 1), f"{address:#06x} taken under the lock"
        assert await apb.read(address) == before
        assert not await write_across_lock(dut, address, before ^ 2, 1, 0), f"{address:#06x} refused after it"
        assert await apb.read(address) == before ^ 2


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def refused_values(dut):
    """FINE_D8 = 1 and ZK_WIN outside 2 to 4 are refused whenever written, and the word keeps
    every field; the other values are taken."""
    apb = await start(dut)
    trk_word = unit_cfg_addr(TRK, 0)
    sfd_word = unit_cfg_addr(SFD, 0)
    trk_before = await apb.read(trk_word)
    await apb.write(trk_word, (trk_before ^ 0xFF) | FINE_D8, error=True)
    assert await apb.read(trk_word) == trk_before
    await apb.write(trk_word, trk_before ^ 0xFF)
    assert await apb.read(trk_word) == trk_before ^ 0xFF
    assert dut.hif_cfg_trk.value.to_unsigned() & FINE_D8 == 0

    for zk_win in range(8):
        before = await apb.read(sfd_word)
        value = (before & ~ZK_WIN_MASK) ^ 0x1 | zk_win << ZK_WIN_LSB
        refused = zk_win not in ZK_WIN_OK
        await apb.write(sfd_word, value, error=refused)
        assert await apb.read(sfd_word) == (before if refused else stored(sfd_word, value)), f"ZK_WIN {zk_win}"

    # a refused value under the lock is refused all the same
    dut.rrc_sess_run.value = 1
    await apb.write(trk_word, FINE_D8, error=True)
    dut.rrc_sess_run.value = 0
