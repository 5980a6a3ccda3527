import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))

import gen_regs_h  # noqa: E402

SESSIONS = int(os.environ.get("NPL_SESSIONS", "8"))
CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))


def read_constants():
    """Constants of the include files, as software sees them."""
    known = {}
    folder = ROOT / "rtl" / "include"
    names = gen_regs_h.FIRST_FILES + sorted(
        p.name for p in folder.glob("*.vh") if p.name not in gen_regs_h.FIRST_FILES
    )
    for name in names:
        gen_regs_h.read_file(folder / name, known)
    return {name: value.value for name, value in known.items()}


C = read_constants()

UNIT_NAMES = ["FE", "TRK", "ACQ", "CIR", "SFD", "FP", "STS", "PAY", "TX", "RRC", "KEY", "FRM"]
DATAPATH_UNITS = range(0, 9)
STAT_PORTS = ["fe", "trk", "acq", "cir", "sfd", "fp", "sts", "pay", "tx", "rrc", "key"]

REG = {name[len("NPL_REG_"):]: value for name, value in C.items() if name.startswith("NPL_REG_")}


def unit_cfg_addr(unit, word):
    return C["NPL_UNIT_BASE"] + unit * C["NPL_UNIT_STRIDE"] + 4 * word


def unit_stat_addr(unit, word):
    return unit_cfg_addr(unit, 0) + C["NPL_UNIT_STS_OFS"] + 4 * word


def sess_addr(session, word):
    return C["NPL_SESS_BASE"] + session * C["NPL_SESS_STRIDE"] + 4 * word


def cfg_reset(unit, word):
    return (C[f"NPL_{UNIT_NAMES[unit]}_CFG_RESET"] >> (32 * word)) & 0xFFFFFFFF


def default_code():
    """x^7 + x^6 + 1 from all ones, state[6] out, chip +1 for 0 and -1 for 1."""
    state = 0x7F
    vector = 0
    for chip in range(127):
        bit = (state >> 6) & 1
        state = ((state << 1) & 0x7F) | (((state >> 6) ^ (state >> 5)) & 1)
        vector |= (0b11 if bit else 0b01) << (2 * chip)
    return vector


def sfd_default():
    pattern = [0, 1, 0, -1, 1, 0, 0, -1]
    vector = 0
    for index, value in enumerate(pattern):
        vector |= {0: 0b00, 1: 0b01, -1: 0b11}[value] << (2 * index)
    return vector


def identity_map():
    vector = 0
    for index in range(128):
        vector |= index << (7 * index)
    return vector


def words_of(vector, count):
    return [(vector >> (32 * w)) & 0xFFFFFFFF for w in range(count)]


class ApbError(Exception):
    pass


class Apb:
    """APB requester; every call starts just after a rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.idle()

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0
        self.dut.paddr.value = 0
        self.dut.pwdata.value = 0

    async def transfer(self, address, data=None, limit=64):
        """Returns (read data, pslverr, wait cycles)."""
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(data is not None)
        dut.paddr.value = address
        dut.pwdata.value = 0 if data is None else data & 0xFFFFFFFF
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        for waits in range(limit):
            await ReadOnly()
            if dut.pready.value == 1:
                rdata = dut.prdata.value.to_unsigned()
                error = bool(dut.pslverr.value)
                await RisingEdge(dut.clk)
                self.idle()
                return rdata, error, waits
            await RisingEdge(dut.clk)
        raise ApbError(f"no pready at {address:#06x}")

    async def write(self, address, data, error=False):
        _, got, _ = await self.transfer(address, data)
        assert got == error, f"write {address:#06x}: pslverr {got}, expected {error}"

    async def read(self, address, error=False):
        value, got, _ = await self.transfer(address)
        assert got == error, f"read {address:#06x}: pslverr {got}, expected {error}"
        if error:
            assert value == 0, f"read {address:#06x} with pslverr returned {value:#x}"
        return value


class CirResponder:
    """Answers hif_cir_rd after a random latency with a word made from bank and tap."""

    def __init__(self, dut, latencies=(1, 7), silent=False):
        self.dut = dut
        self.latencies = latencies
        self.silent = silent
        self.requests = []
        cocotb.start_soon(self.run())

    @staticmethod
    def word(bank, tap):
        return ((bank << 31) | (tap * 0x9E3779B1)) & 0xFFFFFFFF

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.cir_hif_rvld.value = 0
            await ReadOnly()
            if dut.hif_cir_rd.value != 1:
                continue
            bank = int(dut.hif_cir_bank.value)
            tap = dut.hif_cir_tap.value.to_unsigned()
            self.requests.append((bank, tap))
            if self.silent:
                continue
            await RisingEdge(dut.clk)
            latency = random.randint(*self.latencies)
            if latency > 1:
                await ClockCycles(dut.clk, latency - 1)
            dut.cir_hif_rvld.value = 1
            dut.cir_hif_rdata.value = self.word(bank, tap)


class Rrc:
    """Round controller side of the FIFO: pushes, reservations, releases, one cycle each."""

    def __init__(self, dut):
        self.dut = dut

    async def cycle(self, push=None, rsv=None, rel=None, overrun=False):
        dut = self.dut
        dut.rrc_rec_push.value = int(push is not None)
        dut.rrc_rec_data.value = push or 0
        dut.rrc_fifo_rsv.value = int(rsv is not None)
        dut.rrc_fifo_rsv_words.value = rsv or 0
        dut.rrc_fifo_rel.value = int(rel is not None)
        dut.rrc_fifo_rel_words.value = rel or 0
        dut.rrc_overrun.value = int(overrun)
        await RisingEdge(dut.clk)
        dut.rrc_rec_push.value = 0
        dut.rrc_fifo_rsv.value = 0
        dut.rrc_fifo_rel.value = 0
        dut.rrc_overrun.value = 0


async def sample(dut, signal):
    """Value in the middle of the next cycle; returns just after the following edge."""
    await FallingEdge(dut.clk)
    value = signal.value
    await RisingEdge(dut.clk)
    return value


def header(rtype, status, session, sequence, length):
    return (rtype << 28) | (status << 24) | (session << 16) | ((sequence & 0xFF) << 8) | length


async def start(dut, hold_reset=4):
    """Clock, quiet inputs, reset; returns just after the first edge out of reset."""
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
    for port in (
        "psel", "penable", "pwrite", "paddr", "pwdata", "sfd_systime", "fe_clip_evt",
        "rrc_evt_tx_done", "rrc_evt_rx_done", "key_evt_done", "key_evt_err", "key_zeroizing",
        "rrc_busy", "rrc_sess_active", "rrc_sess_run", "rrc_fifo_rsv", "rrc_fifo_rsv_words", "rrc_fifo_rel",
        "rrc_fifo_rel_words", "rrc_rec_push", "rrc_rec_data", "rrc_overrun", "pay_txbuf_addr",
        "cir_busy", "cir_hif_rvld", "cir_hif_rdata", "cir_exp_pre", "cir_exp_sts",
    ):
        getattr(dut, port).value = 0
    for name in STAT_PORTS:
        getattr(dut, f"{name}_stat").value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, hold_reset)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    return Apb(dut)
