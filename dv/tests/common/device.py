import random

from cocotb.triggers import ClockCycles, RisingEdge, Timer

from npl_model import frame as frame_model
from npl_model.headers import DEFS, Defs

from .apb import ApbMaster
from .records import parse_stream

KEY = Defs(("npl_defs.vh", "npl_key_regs.vh"))
RRC = Defs(("npl_defs.vh", "npl_rrc_regs.vh"))
PAY = Defs(("npl_defs.vh", "npl_pay_regs.vh"))


def unit_config(unit, word):
    return DEFS.UNIT_BASE + unit * DEFS.UNIT_STRIDE + 4 * word


def unit_status(unit, word):
    return DEFS.UNIT_BASE + unit * DEFS.UNIT_STRIDE + DEFS.UNIT_STS_OFS + 4 * word


def session_word(session, word):
    return DEFS.SESS_BASE + session * DEFS.SESS_STRIDE + 4 * word


class Device:
    """One npl_top instance of the wrapper, driven through its APB port."""

    def __init__(self, dut, side, watchdog_cycles=200000):
        self.dut = dut
        self.side = side
        self.clock = getattr(dut, f"clk_{side}")
        self.reset_n = getattr(dut, f"rst_{side}_n")
        self.apb = ApbMaster(dut, side, self.clock)
        self.instance = getattr(dut, f"u_{side}")
        self.watchdog_cycles = watchdog_cycles
        self.pending_words = []
        self.records = []

    @property
    def systime(self):
        return int(self.instance.sfd_systime.value)

    async def hardware_reset(self, cycles=4):
        self.reset_n.value = 0
        self.apb.idle()
        await ClockCycles(self.clock, cycles)
        await Timer(random.randint(1, 9000), unit="ps")
        self.reset_n.value = 1
        # release is synchronized on the second rising edge
        await RisingEdge(self.clock)
        await RisingEdge(self.clock)

    async def command(self, *bits):
        value = 0
        for bit in bits:
            value |= 1 << bit
        await self.apb.write(DEFS.REG_CTRL, value)

    async def write_unit(self, unit, word, value):
        await self.apb.write(unit_config(unit, word), value)

    async def read_status(self, unit, word):
        return await self.apb.read(unit_status(unit, word))

    # frame format and tables

    async def program_frame(self, config):
        for w, value in enumerate(config.frm_words()):
            await self.write_unit(DEFS.UNIT_FRM, w, value)
        for w, value in enumerate(frame_model.table_words(config.code[:config.k], 2, 8)):
            await self.apb.write(DEFS.CODE_TBL_BASE + 4 * w, value)
        sfd = list(config.sfd[:config.n_sfd]) + [0] * (16 - config.n_sfd)
        await self.apb.write(DEFS.SFD_TBL_BASE, frame_model.table_words(sfd, 2, 1)[0])
        for w, value in enumerate(frame_model.table_words(config.sts_map, 7, 28)):
            await self.apb.write(DEFS.STS_MAP_BASE + 4 * w, value)

    # keys

    async def load_root_key(self, key):
        for i in range(4):
            await self.apb.write(DEFS.ROOT_KEY_BASE + 4 * i, int.from_bytes(key[4 * i:4 * i + 4], "big"))

    async def derive(self, session, epoch, timeout_cycles=2000):
        await self.apb.write(session_word(session, 0), session << RRC.SESS_ID_LSB)
        await self.write_unit(DEFS.UNIT_KEY, 0, (session << KEY.KEY_CFG_SESS_LSB)
                              | (KEY.KEY_OP_DERIVE << KEY.KEY_CFG_OP_LSB))
        await self.write_unit(DEFS.UNIT_KEY, 1, epoch)
        await self.command(DEFS.CMD_KDF)
        for _ in range(timeout_cycles // 8):
            status = await self.read_status(DEFS.UNIT_KEY, 0)
            if status >> KEY.KEY_ST_ERR & 1:
                raise AssertionError(f"{self.side}: derivation refused, key status 0x{status:08x}")
            if status >> KEY.KEY_ST_DONE & 1 and not status >> KEY.KEY_ST_BUSY & 1:
                return status
            await ClockCycles(self.clock, 4)
        raise AssertionError(f"{self.side}: derivation did not finish in {timeout_cycles} cycles")

    # radio operations

    async def load_payload(self, payload):
        padded = bytes(payload) + bytes((-len(payload)) % 4)
        for w in range(len(padded) // 4):
            await self.apb.write(DEFS.TXBUF_BASE + 4 * w, int.from_bytes(padded[4 * w:4 * w + 4], "little"))
        await self.write_unit(DEFS.UNIT_PAY, PAY.PAY_CFG_TXLEN_LSB // 32,
                              len(payload) << (PAY.PAY_CFG_TXLEN_LSB % 32))

    async def arm_tx(self, session, counter, at_time=None):
        op = session << RRC.RRC_OP_SESS_LSB
        if at_time is None:
            op |= 1 << RRC.RRC_OP_TX_IMM
        else:
            await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_TX_TIME_LO, at_time & 0xFFFFFFFF)
            await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_TX_TIME_HI, (at_time >> 32) & 0xFF)
        await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_OP, op)
        await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_STS_CTR, counter)
        await self.command(DEFS.CMD_TX_ARM)

    async def arm_rx(self, session, counter, timeout_cycles, at_time=None):
        op = session << RRC.RRC_OP_SESS_LSB
        if at_time is None:
            op |= 1 << RRC.RRC_OP_RX_IMM
        else:
            await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_RX_TIME_LO, at_time & 0xFFFFFFFF)
            await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_RX_TIME_HI, (at_time >> 32) & 0xFF)
        await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_OP, op)
        await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_RX_TIMEOUT, timeout_cycles)
        await self.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_STS_CTR, counter)
        await self.command(DEFS.CMD_RX_ARM)

    # result fifo

    async def drain(self):
        level = await self.apb.read(DEFS.REG_FIFO_LEVEL)
        used = (level >> DEFS.FIFO_USED_LSB) & ((1 << DEFS.FIFO_LEVEL_W) - 1)
        for _ in range(used):
            self.pending_words.append(await self.apb.read(DEFS.REG_FIFO_DATA))
        records, self.pending_words = parse_stream(self.pending_words)
        self.records.extend(records)
        return records

    async def wait_record(self, record_type, max_cycles=None, poll_cycles=64):
        """Poll the FIFO until a record of the given type arrives; the cycle watchdog bounds it."""
        max_cycles = max_cycles or self.watchdog_cycles
        waited = 0
        while waited < max_cycles:
            for record in await self.drain():
                if record.type == record_type:
                    return record
            await ClockCycles(self.clock, poll_cycles)
            waited += poll_cycles
        rrc_state = await self.read_status(DEFS.UNIT_RRC, 0)
        rx_phase = await self.read_status(DEFS.UNIT_SFD, 0)
        raise AssertionError(f"{self.side}: no record of type {record_type} within {max_cycles} cycles "
                             f"(rrc status {rrc_state:#010x}, sfd status {rx_phase:#010x})")
