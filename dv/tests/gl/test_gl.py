"""A transmit on one instance of the synthesized top, with its record read over APB. The driver
writes the APB commands into a file, the plain testbench plays them and logs every read and
every cycle in which chips go out, and the driver checks the logs against the model."""

import os
import subprocess
import sys
import time
from pathlib import Path
from xml.sax.saxutils import quoteattr

import numpy as np

from common.device import KEY, PAY, RRC, session_word, unit_config, unit_status
from common.radio import lane_chips
from common.records import parse_stream, tx_timestamp
from common.scenarios import CIR_TAPS, EPOCH, ROOT_KEY, SESSION, WATCHDOG_CYCLES
from npl_model import crypto, frame, timing
from npl_model.headers import DEFS

TEST_NAME = "transmit_with_record"
DERIVE_CYCLES = 2000
DERIVE_GAP = 4
RECORD_GAP = 64


class Commands:
    """APB steps of the test, one line each, as the testbench reads them."""

    def __init__(self):
        self.lines = []

    def add(self, op, address, data=0, lsb=0, width=0, value=0, tries=0, gap=0):
        self.lines.append(f"{op} {address:04x} {data & 0xFFFFFFFF:08x} {lsb} {width} {value} {tries} {gap}\n")

    def write(self, address, data):
        self.add("write", address, data)

    def read(self, address):
        self.add("read", address)

    def write_unit(self, unit, word, value):
        self.write(unit_config(unit, word), value)

    def command(self, bit):
        self.write(DEFS.REG_CTRL, 1 << bit)


def transmit_commands(config):
    steps = Commands()
    steps.read(DEFS.REG_ID)

    # frame format and tables
    for word, value in enumerate(config.frm_words()):
        steps.write_unit(DEFS.UNIT_FRM, word, value)
    for word, value in enumerate(frame.table_words(config.code[:config.k], 2, 8)):
        steps.write(DEFS.CODE_TBL_BASE + 4 * word, value)
    sfd = list(config.sfd[:config.n_sfd]) + [0] * (16 - config.n_sfd)
    steps.write(DEFS.SFD_TBL_BASE, frame.table_words(sfd, 2, 1)[0])
    for word, value in enumerate(frame.table_words(config.sts_map, 7, 28)):
        steps.write(DEFS.STS_MAP_BASE + 4 * word, value)

    # root key and derivation
    for word in range(4):
        steps.write(DEFS.ROOT_KEY_BASE + 4 * word, int.from_bytes(ROOT_KEY[4 * word:4 * word + 4], "big"))
    steps.write(session_word(SESSION, 0), SESSION << RRC.SESS_ID_LSB)
    steps.write_unit(DEFS.UNIT_KEY, 0, (SESSION << KEY.KEY_CFG_SESS_LSB) | (KEY.KEY_OP_DERIVE << KEY.KEY_CFG_OP_LSB))
    steps.write_unit(DEFS.UNIT_KEY, 1, EPOCH)
    steps.command(DEFS.CMD_KDF)
    # done and not busy, or a refusal
    assert KEY.KEY_ST_DONE == KEY.KEY_ST_BUSY + 1
    steps.add("poll_eq", unit_status(DEFS.UNIT_KEY, 0), 1 << KEY.KEY_ST_ERR, KEY.KEY_ST_BUSY, 2, 2,
              DERIVE_CYCLES // 8, DERIVE_GAP)

    # payload and immediate transmit
    padded = bytes(config.payload) + bytes((-len(config.payload)) % 4)
    for word in range(len(padded) // 4):
        steps.write(DEFS.TXBUF_BASE + 4 * word, int.from_bytes(padded[4 * word:4 * word + 4], "little"))
    steps.write_unit(DEFS.UNIT_PAY, PAY.PAY_CFG_TXLEN_LSB // 32, len(config.payload) << (PAY.PAY_CFG_TXLEN_LSB % 32))
    steps.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_OP, (SESSION << RRC.RRC_OP_SESS_LSB) | (1 << RRC.RRC_OP_TX_IMM))
    steps.write_unit(DEFS.UNIT_RRC, RRC.RRC_W_STS_CTR, config.sts_counter)
    steps.command(DEFS.CMD_TX_ARM)

    # result fifo
    steps.add("poll_ge", DEFS.REG_FIFO_LEVEL, 0, DEFS.FIFO_USED_LSB, DEFS.FIFO_LEVEL_W, 1 + DEFS.TX_WORDS,
              WATCHDOG_CYCLES // RECORD_GAP, RECORD_GAP)
    steps.add("drain", DEFS.REG_FIFO_LEVEL, DEFS.REG_FIFO_DATA, DEFS.FIFO_USED_LSB, DEFS.FIFO_LEVEL_W)
    return steps.lines


def read_log(path):
    if not path.exists():
        return []
    return [tuple(int(word, 16) for word in line.split()) for line in path.read_text().splitlines() if line.strip()]


def check(config, reads, sent):
    """The first failed check, or None."""
    if not reads or reads[0] != (DEFS.REG_ID, DEFS.ID_VALUE):
        return f"ID register read {reads[:1]}, expected 0x{DEFS.ID_VALUE:08x}"
    key_status = [data for address, data in reads if address == unit_status(DEFS.UNIT_KEY, 0)]
    if key_status[-1] >> KEY.KEY_ST_ERR & 1:
        return f"derivation refused, key status 0x{key_status[-1]:08x}"

    records, _ = parse_stream([data for address, data in reads if address == DEFS.REG_FIFO_DATA])
    transmitted = [record for record in records if record.type == DEFS.RTYPE_TX]
    if not transmitted:
        return f"no TX record among {[str(record) for record in records]}"
    record = transmitted[0]
    print(f"TX record {record}")
    if record.status != DEFS.ST_OK:
        return f"TX record {record}"

    expected = frame.build_chips(config)
    if not sent:
        return "no chip was sent"
    observed = np.concatenate([lane_chips(word)[0] for _, word in sent])
    start = int(np.flatnonzero(observed)[0]) - int(np.flatnonzero(expected.chips)[0])
    if start < 0:
        return f"frame starts {-start} chips before its first cycle"
    frame_chips = observed[start:start + len(expected.chips)]
    if len(frame_chips) != len(expected.chips):
        return f"frame cut short: {len(frame_chips)} chips"
    mismatch = np.flatnonzero(frame_chips != expected.chips)
    if len(mismatch):
        return f"{len(mismatch)} chips differ from the model, first at chip {mismatch[0]}"
    if observed[start + len(expected.chips):].any():
        return "chips after the end of the frame"
    print(f"{len(expected.chips)} chips equal to the model's frame, sent in {len(sent)} cycles")

    rmarker_systime = sent[0][0] + (start + expected.rmarker) * timing.TICKS_PER_CHIP
    if tx_timestamp(record) != timing.tx_timestamp(rmarker_systime):
        return f"TX timestamp {tx_timestamp(record):#x}, RMARKER sent at {rmarker_systime:#x}"
    return None


def write_junit(message):
    lines = ['<?xml version="1.0" encoding="UTF-8"?>', '<testsuites><testsuite name="gl">',
             f'<testcase classname="test_gl" name={quoteattr(TEST_NAME)}>']
    if message:
        lines.append(f"<failure message={quoteattr(message)}/>")
    lines += ["</testcase>", "</testsuite></testsuites>"]
    Path("results.xml").write_text("\n".join(lines) + "\n")


def main():
    keys = crypto.kdf(ROOT_KEY, SESSION, EPOCH)
    config = frame.FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=1, cir_taps=CIR_TAPS, sts_key=keys.sts_key,
                               upper96=keys.upper96, sts_counter=0x10, payload=b"gate level")
    Path("commands.txt").write_text("".join(transmit_commands(config)))

    start = time.time()
    rc = subprocess.run(os.environ["NPL_SIM"], shell=True).returncode
    log = Path("simulator.log").read_text(errors="replace") if Path("simulator.log").exists() else ""
    print(f"simulation exit {rc} after {time.time() - start:.0f} s")
    reads = read_log(Path("reads.txt"))
    if rc != 0 or "commands done" not in log:
        tail = " | ".join(log.strip().splitlines()[-3:])
        message = f"simulation failed (exit {rc}), last read {reads[-1:]}: {tail}"
    else:
        sent = read_log(Path("chips.txt"))
        message = check(config, reads, [(systime, word) for systime, _, word in sent])
    print(message or f"{TEST_NAME} passed")
    write_junit(message)
    return 0


if __name__ == "__main__":
    sys.exit(main())
