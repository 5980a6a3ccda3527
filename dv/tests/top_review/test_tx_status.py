import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.device import KEY, RRC, unit_config
from common.review import REGS, field, wait_until_cycle
from common.scenarios import SESSION, Bench
from npl_model import frame, timing
from npl_model.headers import DEFS

TIMEOUT_MS = 8
CYCLE_MASK = (1 << 30) - 1


class ArmWatch:
    """Cycles of instance a in which the round controller arms the transmitter."""

    def __init__(self, device):
        self.device = device
        self.cycles = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.device.clock)
            await ReadOnly()
            if int(self.device.instance.rrc_tx_arm.value):
                self.cycles.append(self.device.systime // timing.TICKS_PER_CYCLE)


def first_chip_cycles(bench):
    return [f["systime"] // timing.TICKS_PER_CYCLE for f in bench.radio.transmissions("a")]


async def delayed_arm(device, programmed, counter, command_cycle):
    for word, value in ((RRC.RRC_W_TX_TIME_LO, programmed & 0xFFFFFFFF), (RRC.RRC_W_TX_TIME_HI, programmed >> 32),
                        (RRC.RRC_W_OP, SESSION << RRC.RRC_OP_SESS_LSB), (RRC.RRC_W_STS_CTR, counter)):
        await device.write_unit(DEFS.UNIT_RRC, word, value)
    await wait_until_cycle(device, command_cycle - 2)
    await device.command(DEFS.CMD_TX_ARM)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def tx_late_boundary_exact(dut):
    """TX_LATE exactly when the first chip is due less than MARGIN cycles after the arm cycle, immediate without it."""
    bench = Bench(dut)
    config = bench.frame_config(payload=b"boundary", counter=0x100)
    await bench.start(config)
    a = bench.a
    watch = ArmWatch(a)
    built = frame.build_chips(config)
    await a.load_payload(config.payload)
    margin = field(await a.apb.read(unit_config(DEFS.UNIT_TX, 1)), REGS.TX_MARGIN_LSB, REGS.TX_MARGIN_W)

    # immediate: first chip once the STS blocks are in, at least 10 cycles after the arm
    await a.arm_tx(SESSION, config.sts_counter)
    record = await a.wait_record(DEFS.RTYPE_TX)
    assert record.status == DEFS.ST_OK, f"immediate: {record}"
    immediate_lead = first_chip_cycles(bench)[-1] - watch.cycles[-1]
    assert 10 <= immediate_lead < margin, f"immediate: first chip {immediate_lead} cycles after the arm"

    # calibrate the arm cycle against the command, then both sides of the boundary
    counter = 0x110
    offset = None
    results = {}
    for ahead in (margin + 40, margin, margin - 1, margin + 1, margin - 2):
        command_cycle = a.systime // timing.TICKS_PER_CYCLE + 80
        predicted_arm = command_cycle + (offset if offset is not None else 3)
        first_cycle = predicted_arm + ahead
        programmed = ((first_cycle * 8 + built.rmarker) * timing.TICKS_PER_CHIP + 0x45) & timing.TS_MASK
        sent = len(first_chip_cycles(bench))
        await delayed_arm(a, programmed, counter, command_cycle)
        counter += 0x10
        record = await a.wait_record(DEFS.RTYPE_TX)
        arm_cycle = watch.cycles[-1]
        if offset is None:
            offset = arm_cycle - command_cycle
        slack = first_cycle - arm_cycle
        late = slack < margin
        if late:
            assert record.status == DEFS.ST_TX_LATE and record.length == 0, f"first chip {slack} after the arm: {record}"
            await ClockCycles(a.clock, built.rmarker // 8 + 100)
            assert len(first_chip_cycles(bench)) == sent, f"first chip {slack} after the arm: a late frame was sent"
        else:
            assert record.status == DEFS.ST_OK, f"first chip {slack} after the arm, margin {margin}: {record}"
            assert first_chip_cycles(bench)[-1] == first_cycle, "first chip not in the programmed cycle"
        results[slack] = record.status
    dut._log.info("margin %d, immediate first chip %d cycles after the arm, outcome by first chip after the arm: %s",
                  margin, immediate_lead, results)
    assert results.get(margin) == DEFS.ST_OK and results.get(margin - 1) == DEFS.ST_TX_LATE, results


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def tx_record_status(dut):
    """CFG_ERR, TX_LATE for a past time and KEY_NOT_READY on air reach the TX record with LEN 0."""
    bench = Bench(dut)
    config = bench.frame_config(payload=bytes(range(12)), counter=0x100, n_sts=3)
    await bench.start(config)
    a = bench.a
    await a.program_frame(config)
    await a.load_payload(config.payload)
    frm = config.frm_words()
    counter = 0x100

    async def expect(status, name):
        record = await a.wait_record(DEFS.RTYPE_TX)
        assert record.status == status and record.length == 0, f"{name}: {record}"

    # frame-format block out of range
    bad_sfd = (frm[0] & ~(0x1F << DEFS.FRM_NSFD_LSB)) | (17 << DEFS.FRM_NSFD_LSB)
    bad_spacing = (frm[0] & ~(0x7 << DEFS.FRM_LLOG2_LSB)) | (6 << DEFS.FRM_LLOG2_LSB)
    for name, word in (("NSFD 17", bad_sfd), ("LLOG2 6", bad_spacing)):
        await a.write_unit(DEFS.UNIT_FRM, 0, word)
        sent = len(bench.radio.transmissions("a"))
        await a.arm_tx(SESSION, counter)
        counter += 0x10
        await expect(DEFS.ST_CFG_ERR, name)
        assert len(bench.radio.transmissions("a")) == sent
    await a.write_unit(DEFS.UNIT_FRM, 0, frm[0])

    # programmed time against the horizon and the past, with room for the writes before the arm
    now = a.systime // timing.TICKS_PER_CYCLE
    for name, cycles_ahead, status in (("just over 2^29 ahead", (1 << 29) + 200, DEFS.ST_CFG_ERR),
                                       ("1000 cycles past", (1 << 30) - 1000, DEFS.ST_TX_LATE)):
        programmed = (((now + cycles_ahead) & CYCLE_MASK) * timing.TICKS_PER_CYCLE) & timing.TS_MASK
        await a.arm_tx(SESSION, counter, at_time=programmed)
        counter += 0x10
        await expect(status, name)

    # key error on air: the counter floor rises above the third block of the STS
    sent = len(bench.radio.transmissions("a"))
    await a.arm_tx(SESSION, counter)
    while len(bench.radio.transmissions("a")) == sent:
        await RisingEdge(a.clock)
    await a.write_unit(DEFS.UNIT_KEY, 0, (SESSION << KEY.KEY_CFG_SESS_LSB) | (KEY.KEY_OP_FLOOR << KEY.KEY_CFG_OP_LSB))
    await a.write_unit(DEFS.UNIT_KEY, 2, counter + 0x100)
    await a.command(DEFS.CMD_KDF)
    counter += 0x200
    await expect(DEFS.ST_KEY_NOT_READY, "key error on air")
    frames = bench.radio.transmissions("a")
    assert len(frames) == sent + 1

