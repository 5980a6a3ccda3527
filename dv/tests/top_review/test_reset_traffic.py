import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from common.device import unit_config
from common.records import parse_stream
from common.review import REGS, fifo_level, field, low_outputs
from common.scenarios import ROOT_KEY, SESSION, SHORT_PREAMBLE, Bench, check_rx_record, set_fields
from npl_model.headers import DEFS

TIMEOUT_MS = 8
SRST_CYCLES = 16
NO_FRAME_TIMEOUT = 100


async def access(device, address, data=None):
    """One APB transfer from the next edge: (read data, pslverr, wait cycles, soft reset seen in the access)."""
    apb = device.apb
    await RisingEdge(apb.clock)
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = int(data is not None)
    apb.paddr.value = address
    apb.pwdata.value = 0 if data is None else data & 0xFFFFFFFF
    await RisingEdge(apb.clock)
    apb.penable.value = 1
    for waits in range(apb.timeout_cycles):
        await ReadOnly()
        if int(apb.pready.value):
            result = (int(apb.prdata.value), bool(int(apb.pslverr.value)), waits,
                      bool(int(device.instance.hif_srst.value)))
            await RisingEdge(apb.clock)
            apb.idle()
            return result
        await RisingEdge(apb.clock)
    raise AssertionError(f"no pready at 0x{address:04x}")


async def wait_tx_cycles(bench, count):
    """Wait until instance a has sent `count` more cycles of chips."""
    start = len(bench.radio.a.tx_cycles)
    for _ in range(200000):
        await RisingEdge(bench.a.clock)
        if len(bench.radio.a.tx_cycles) >= start + count:
            return
    raise AssertionError("instance a is not sending")


async def watch_soft_reset(dut, device, side, gain_init):
    """Ports of one instance in every cycle of its soft reset, counted from the first with hif_srst high."""
    seen = {"cycles": 0}
    trim = int(getattr(dut, f"xtal_trim_{side}").value)
    while True:
        await RisingEdge(device.clock)
        await ReadOnly()
        if int(device.instance.hif_srst.value):
            break
    # cycle 1 is the first with the soft reset in progress, the cycle after the CTRL write
    cycle = 1
    while int(device.instance.hif_srst.value):
        if cycle >= 2:
            assert not int(getattr(dut, f"rx_en_{side}").value), f"{side}: rx_en high in soft-reset cycle {cycle}"
            chip = int(getattr(dut, f"tx_chip_{side}").value)
            active = int(getattr(dut, f"tx_active_{side}").value)
            assert not active and not chip, f"{side}: transmitting in soft-reset cycle {cycle}"
            gain = int(getattr(dut, f"rx_gain_{side}").value)
            assert gain == gain_init, f"{side}: rx_gain {gain} in soft-reset cycle {cycle}, GAIN_INIT {gain_init}"
        assert int(getattr(dut, f"xtal_trim_{side}").value) == trim, f"{side}: xtal_trim changed"
        await RisingEdge(device.clock)
        await ReadOnly()
        cycle += 1
    seen["cycles"] = cycle - 1
    return seen


async def gain_init_of(device):
    word = await device.apb.read(unit_config(DEFS.UNIT_FE, 4))
    return field(word, 128, 6)


async def soft_reset_with_traffic(dut, bench, device, side):
    """SRST on one instance with transfers of every kind in its 16 cycles; returns the FIFO word popped."""
    gain_init = await gain_init_of(device)
    watcher = cocotb.start_soon(watch_soft_reset(dut, device, side, gain_init))
    await device.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_SRST_DONE)
    _, error, _, _ = await access(device, DEFS.REG_CTRL, 1 << DEFS.CMD_SRST)
    assert not error
    transfers = [
        ("ID", DEFS.REG_ID, None, False),
        ("tx config", unit_config(DEFS.UNIT_TX, 1), None, True),
        ("FIFO_DATA", DEFS.REG_FIFO_DATA, None, False),
        ("transmit buffer", DEFS.TXBUF_BASE, 0x12345678, True),
        ("CIR", DEFS.CIR_PRE_BASE, None, True),
    ]
    popped = None
    for name, address, data, refused in transfers:
        rdata, error, waits, in_reset = await access(device, address, data)
        assert in_reset, f"{side}: {name} access after the soft reset ended"
        assert error == refused, f"{side}: {name} during the soft reset: pslverr {error}"
        assert waits == 0, f"{side}: {name} took {waits} wait cycles during the soft reset"
        if refused and data is None:
            assert rdata == 0, f"{side}: {name} read {rdata:#x} with PSLVERR"
        if name == "ID":
            assert rdata == DEFS.ID_VALUE
        if name == "FIFO_DATA":
            popped = rdata
    seen = await watcher
    assert seen["cycles"] == SRST_CYCLES, f"{side}: soft reset lasted {seen['cycles']} cycles"

    # first cycle after the soft reset
    await FallingEdge(device.clock)
    _, error = await device.apb.transfer(DEFS.TXBUF_BASE, 0x5A5A5A5A, aligned=False)
    assert error is False, f"{side}: transmit buffer write refused in the first cycle after the soft reset"
    assert await device.apb.read(DEFS.TXBUF_BASE) == 0x5A5A5A5A
    assert int(getattr(dut, f"irq_{side}").value), f"{side}: irq low after the soft reset"
    irq_status = await device.apb.read(DEFS.REG_IRQ_STATUS)
    assert irq_status >> DEFS.IRQ_SRST_DONE & 1, f"{side}: SRST_DONE not set"
    await device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_SRST_DONE)
    return popped


async def fill_fifo(device, count, counter):
    """Leave `count` NO_FRAME records in the FIFO of an instance that hears nothing."""
    for index in range(count):
        await device.arm_rx(SESSION, counter + 8 * index, NO_FRAME_TIMEOUT)
        for _ in range(100):
            await ClockCycles(device.clock, 32)
            used, _ = await fifo_level(device)
            if used > index:
                break
    used, _ = await fifo_level(device)
    assert used == count, f"{used} FIFO words, expected {count}"


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def soft_reset_alone_mid_traffic(dut):
    """Soft reset of the receiver, then of the transmitter, each in mid-frame with APB traffic and a FIFO read."""
    bench = Bench(dut)
    config = bench.frame_config(payload=bytes(range(24)), counter=0x200)
    await bench.start(config)
    a, b = bench.a, bench.b

    # receiver: two records waiting in its FIFO, a frame on the air
    await fill_fifo(b, 2, 0x100)
    await b.arm_rx(SESSION, config.sts_counter, 20000)
    await a.load_payload(config.payload)
    await a.arm_tx(SESSION, config.sts_counter)
    await wait_tx_cycles(bench, 600)
    assert int(dut.rx_en_b.value)
    popped = await soft_reset_with_traffic(dut, bench, b, "b")
    b.pending_words = [popped]
    records = await b.drain()
    kinds = [(r.type, r.status, r.length) for r in records]
    assert kinds == [(DEFS.RTYPE_RX, DEFS.ST_NO_FRAME, 0)] * 2 + [(DEFS.RTYPE_RX, DEFS.ST_ABORTED, 0)], (
        f"receiver FIFO after the soft reset: {[str(r) for r in records]}")
    record = await a.wait_record(DEFS.RTYPE_TX)
    assert record.status == DEFS.ST_OK, f"transmitter record {record}"

    # the receiver works again
    config2 = bench.frame_config(payload=b"after srst b", counter=0x300)
    await b.arm_rx(SESSION, config2.sts_counter, 20000)
    await a.load_payload(config2.payload)
    await a.arm_tx(SESSION, config2.sts_counter)
    check_rx_record(await b.wait_record(DEFS.RTYPE_RX), config2)
    assert (await a.wait_record(DEFS.RTYPE_TX)).status == DEFS.ST_OK

    # transmitter: one record waiting, a frame going out
    await fill_fifo(a, 1, 0x400)
    config3 = bench.frame_config(payload=bytes(range(24)), counter=0x500)
    await b.arm_rx(SESSION, config3.sts_counter, 20000)
    await a.load_payload(config3.payload)
    await a.arm_tx(SESSION, config3.sts_counter)
    await wait_tx_cycles(bench, 300)
    assert int(dut.tx_active_a.value)
    popped = await soft_reset_with_traffic(dut, bench, a, "a")
    a.pending_words = [popped]
    records = await a.drain()
    kinds = [(r.type, r.status, r.length) for r in records]
    assert kinds == [(DEFS.RTYPE_RX, DEFS.ST_NO_FRAME, 0), (DEFS.RTYPE_TX, DEFS.ST_ABORTED, 0)], (
        f"transmitter FIFO after the soft reset: {[str(r) for r in records]}")
    record = await b.wait_record(DEFS.RTYPE_RX)
    assert record.status != DEFS.ST_OK, f"receiver took a cut frame as {record}"

    # the transmitter works again
    config4 = bench.frame_config(payload=b"after srst a", counter=0x600)
    await b.arm_rx(SESSION, config4.sts_counter, 20000)
    await a.load_payload(config4.payload)
    await a.arm_tx(SESSION, config4.sts_counter)
    record = await a.wait_record(DEFS.RTYPE_TX)
    assert record.status == DEFS.ST_OK, f"transmitter record after its soft reset {record}"
    bench.check_tx_chips(bench.radio.transmissions("a")[-1], config4)
    check_rx_record(await b.wait_record(DEFS.RTYPE_RX), config4)


async def hardware_reset_in_access(dut, device, side, address, data=None):
    """Assert rst_n in the access phase of a transfer and hold the transfer through the reset."""
    apb = device.apb
    await RisingEdge(device.clock)
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = int(data is not None)
    apb.paddr.value = address
    apb.pwdata.value = data or 0
    await RisingEdge(device.clock)
    apb.penable.value = 1
    await Timer(1, unit="ns")
    device.reset_n.value = 0
    await Timer(1, unit="ns")
    bad = low_outputs(dut, side)
    assert not bad, f"{side}: outputs 1 ns after rst_n fell in an access: {bad}"
    for _ in range(4):
        await RisingEdge(device.clock)
        await ReadOnly()
        bad = low_outputs(dut, side)
        assert not bad, f"{side}: outputs during the hardware reset: {bad}"
    await RisingEdge(device.clock)
    apb.idle()
    await Timer(3, unit="ns")
    device.reset_n.value = 1
    await RisingEdge(device.clock)
    await RisingEdge(device.clock)

    # first cycle out of reset
    rdata, error = await apb.transfer(DEFS.REG_ID, aligned=False)
    assert error is False and rdata == DEFS.ID_VALUE, f"{side}: ID read {rdata}, pslverr {error}"
    level = await apb.read(DEFS.REG_FIFO_LEVEL)
    assert level == 512 << DEFS.FIFO_FREE_LSB, f"{side}: FIFO_LEVEL {level:#x} after the hardware reset"
    assert await apb.read(unit_config(DEFS.UNIT_TX, 0)) == 0, f"{side}: write in the reset access took effect"


async def restore(device, config):
    await device.program_frame(config)
    await set_fields(device, SHORT_PREAMBLE)
    await device.load_root_key(ROOT_KEY)
    await device.derive(SESSION, 0x00000101)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def hardware_reset_alone_mid_traffic(dut):
    """rst_n of the receiver in a FIFO read, then of the transmitter in a register write, each in mid-frame."""
    bench = Bench(dut)
    config = bench.frame_config(payload=bytes(range(24)), counter=0x200)
    await bench.start(config)
    a, b = bench.a, bench.b

    await fill_fifo(b, 1, 0x100)
    await b.arm_rx(SESSION, config.sts_counter, 20000)
    await a.load_payload(config.payload)
    await a.arm_tx(SESSION, config.sts_counter)
    await wait_tx_cycles(bench, 600)
    assert int(dut.rx_en_b.value)
    await hardware_reset_in_access(dut, b, "b", DEFS.REG_FIFO_DATA)
    assert not int(dut.rx_en_b.value)
    record = await a.wait_record(DEFS.RTYPE_TX)
    assert record.status == DEFS.ST_OK, f"transmitter record {record}"
    await restore(b, config)

    config2 = bench.frame_config(payload=bytes(range(24)), counter=0x300)
    await b.arm_rx(SESSION, config2.sts_counter, 20000)
    await a.load_payload(config2.payload)
    await a.arm_tx(SESSION, config2.sts_counter)
    await wait_tx_cycles(bench, 300)
    assert int(dut.tx_active_a.value)
    await hardware_reset_in_access(dut, a, "a", unit_config(DEFS.UNIT_TX, 0), 0x1234)
    record = await b.wait_record(DEFS.RTYPE_RX)
    assert record.status != DEFS.ST_OK, f"receiver took a cut frame as {record}"
    await restore(a, config)

    config3 = bench.frame_config(payload=b"after rst_n", counter=0x400)
    await b.arm_rx(SESSION, config3.sts_counter, 20000)
    await a.load_payload(config3.payload)
    await a.arm_tx(SESSION, config3.sts_counter)
    check_rx_record(await b.wait_record(DEFS.RTYPE_RX), config3)
