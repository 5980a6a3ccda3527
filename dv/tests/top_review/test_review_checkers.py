import dataclasses

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.device import unit_config
from common.scenarios import SESSION, Bench
from npl_model.headers import DEFS, Defs

STATUS = Defs(("npl_defs.vh", "npl_regs.vh", "npl_acq_regs.vh", "npl_sts_regs.vh", "npl_tx_regs.vh"))
STS_SYMBOL_CYCLES = 127


class Cycles:
    """Cycle count of one instance, with the cycles of the acquisition unit's STS takes."""

    def __init__(self, device):
        self.device = device
        self.now = 0
        self.takes = []
        self.zeroize = None
        self.config_change = None
        cocotb.start_soon(self.run())

    async def run(self):
        ctl = self.device.instance.u_acq.u_ctl
        cmd = self.device.instance.hif_cmd
        port = self.device.instance.hif_cfg_tx
        last = int(port.value)
        while True:
            await RisingEdge(self.device.clock)
            await ReadOnly()
            self.now += 1
            if int(ctl.take.value):
                self.takes.append((self.now, int(ctl.sts_coef_vld.value)))
            if self.zeroize is None and int(cmd.value) >> DEFS.CMD_ZEROIZE & 1:
                self.zeroize = self.now
            if int(port.value) != last and self.config_change is None:
                self.config_change = self.now
            last = int(port.value)

    async def until(self, cycle):
        while self.now < cycle:
            await RisingEdge(self.device.clock)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def zeroize_at_sts_symbol_edge(dut):
    """A host receive of a clean frame (40-symbol preamble, NSTS 4) with ZEROIZE taking effect in
    the cycle before an STS symbol edge: the STS unit clears its coefficients at once and the
    matched filter leaves STS mode two cycles later, so the acquisition unit takes coefficients
    that are not valid. The operation ends with its one ABORTED record, the bound checkers
    hold, and neither coefficients-late flag is set."""
    bench = Bench(dut)
    config = dataclasses.replace(bench.frame_config(payload=b"zeroized", counter=0x20, n_sts=4), n_pre=40)
    await bench.start(config)
    cycles = Cycles(bench.b)

    # cycles from the start of a CTRL write to its command cycle, as for a config word
    word = STATUS.TX_ANT_DELAY_LSB // 32
    value = await bench.b.apb.read(unit_config(DEFS.UNIT_TX, word))
    start = cycles.now
    await bench.b.write_unit(DEFS.UNIT_TX, word, value ^ 1)
    await ClockCycles(bench.b.clock, 2)
    assert cycles.config_change is not None, "config write not seen at the port"
    latency = cycles.config_change - start
    await bench.b.write_unit(DEFS.UNIT_TX, word, value)

    await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)
    while not cycles.takes:
        await RisingEdge(bench.b.clock)
    edge = cycles.takes[0][0] + STS_SYMBOL_CYCLES
    await cycles.until(edge - 1 - latency)
    await bench.b.command(DEFS.CMD_ZEROIZE)

    record = await bench.b.wait_record(DEFS.RTYPE_RX)
    assert record.status == DEFS.ST_ABORTED, f"record {record}"
    assert cycles.zeroize == edge - 1, f"ZEROIZE in cycle {cycles.zeroize}, the symbol edge in {edge}"
    assert (edge, 0) in cycles.takes, f"no take without coefficients at the edge: {cycles.takes}"
    acq = await bench.b.read_status(DEFS.UNIT_ACQ, STATUS.ACQ_ST_UNDERRUN_LSB // 32)
    sts = await bench.b.read_status(DEFS.UNIT_STS, 0)
    assert not acq >> (STATUS.ACQ_ST_UNDERRUN_LSB % 32) & 1, f"acquisition coefficients late, {acq:#010x}"
    assert not sts >> STATUS.STS_ST_COEF_LATE & 1, f"STS coefficients late, {sts:#010x}"
    assert not [r for r in await bench.b.drain() if r.type == DEFS.RTYPE_RX], "a second RX record"
