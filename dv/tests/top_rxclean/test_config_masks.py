import cocotb
from cocotb.triggers import Timer

from common.device import Device, unit_config
from npl_model.headers import DEFS

# Fields of the config words as (unit, word): [(msb, lsb), ...], from the field tables of the
# interface manual's unit register blocks. A word that is not listed has no fields.
FIELDS = {
    (DEFS.UNIT_FE, 0): [(0, 0), (1, 1), (2, 2), (7, 4), (11, 8), (15, 12), (19, 16), (24, 20), (31, 26)],
    (DEFS.UNIT_FE, 1): [(19, 0)],
    (DEFS.UNIT_FE, 2): [(3, 0), (31, 16)],
    (DEFS.UNIT_FE, 3): [(15, 0), (31, 16)],
    (DEFS.UNIT_FE, 4): [(5, 0), (13, 8), (21, 16), (27, 24)],
    (DEFS.UNIT_TRK, 0): [(7, 0), (16, 16), (19, 18), (23, 20), (27, 24), (28, 28), (29, 29)],
    (DEFS.UNIT_TRK, 1): [(23, 0)],
    (DEFS.UNIT_TRK, 2): [(7, 0), (15, 8), (23, 16), (24, 24)],
    (DEFS.UNIT_TRK, 3): [(15, 0), (23, 16)],
    (DEFS.UNIT_ACQ, 0): [(2, 0), (7, 4), (12, 8), (25, 16)],
    (DEFS.UNIT_ACQ, 1): [(27, 0)],
    (DEFS.UNIT_CIR, 0): [(3, 0), (11, 8), (20, 16)],
    (DEFS.UNIT_SFD, 0): [(18, 16), (27, 24)],
    (DEFS.UNIT_SFD, 1): [(7, 0), (11, 8), (13, 12), (19, 16)],
    (DEFS.UNIT_SFD, 2): [(19, 0)],
    (DEFS.UNIT_SFD, 3): [(15, 0)],
    (DEFS.UNIT_FP, 0): [(9, 0), (15, 12), (23, 16), (31, 24)],
    (DEFS.UNIT_FP, 1): [(7, 0), (15, 8), (23, 16), (31, 24)],
    (DEFS.UNIT_FP, 2): [(7, 0), (12, 8), (20, 16), (31, 24)],
    (DEFS.UNIT_FP, 3): [(4, 0), (13, 8), (20, 16)],
    (DEFS.UNIT_STS, 0): [(15, 0), (19, 16)],
    (DEFS.UNIT_PAY, 0): [(6, 0)],
    (DEFS.UNIT_PAY, 1): [(4, 0), (8, 8), (16, 9), (24, 17)],
    (DEFS.UNIT_TX, 0): [(15, 0)],
    (DEFS.UNIT_TX, 1): [(9, 0)],
    (DEFS.UNIT_RRC, 0): [(2, 0), (8, 8), (9, 9)],
    (DEFS.UNIT_RRC, 1): [(31, 0)],
    (DEFS.UNIT_RRC, 2): [(7, 0)],
    (DEFS.UNIT_RRC, 3): [(31, 0)],
    (DEFS.UNIT_RRC, 4): [(7, 0)],
    (DEFS.UNIT_RRC, 5): [(31, 0)],
    (DEFS.UNIT_RRC, 6): [(31, 0)],
    (DEFS.UNIT_RRC, 7): [(2, 0), (8, 8)],
    (DEFS.UNIT_KEY, 0): [(2, 0), (8, 8)],
    (DEFS.UNIT_KEY, 1): [(31, 0)],
    (DEFS.UNIT_KEY, 2): [(31, 0)],
    (DEFS.UNIT_KEY, 3): [(31, 0)],
    (DEFS.UNIT_FRM, 0): [(6, 0), (10, 8), (23, 16), (28, 24)],
    (DEFS.UNIT_FRM, 1): [(6, 0)],
    (DEFS.UNIT_FRM, 2): [(15, 0)],
}

# Values refused whenever they are written (Configuration lock), as (unit, word): (msb, lsb, accepted)
REFUSED = {
    (DEFS.UNIT_TRK, 0): (16, 16, 0),
    (DEFS.UNIT_SFD, 0): (18, 16, 4),
}

UNITS = 12
WORDS = 8


def field_mask(unit, word):
    mask = 0
    for msb, lsb in FIELDS.get((unit, word), []):
        mask |= ((1 << (msb - lsb + 1)) - 1) << lsb
    return mask


def check_examples():
    assert field_mask(DEFS.UNIT_FE, 0) == 0xFDFFFFF7
    assert field_mask(DEFS.UNIT_FRM, 0) == 0x1FFF077F


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def config_words_read_masked(dut):
    """All ones written to every unit config word reads back as the word's fields alone."""
    check_examples()
    dut.load.value = 0
    dut.start.value = 0
    dut.length.value = 0
    dut.rst_b_n.value = 1
    await Timer(4, unit="ns")
    device = Device(dut, "b")
    await device.hardware_reset()
    faults = []
    for unit in range(UNITS):
        for word in range(WORDS):
            address = unit_config(unit, word)
            mask = field_mask(unit, word)
            value = 0xFFFFFFFF
            if (unit, word) in REFUSED:
                msb, lsb, accepted = REFUSED[(unit, word)]
                before = await device.apb.read(address)
                await device.apb.write(address, value, expect_error=True)
                after = await device.apb.read(address)
                if after != before:
                    faults.append(f"{address:#06x}: refused write changed {before:#010x} to {after:#010x}")
                value &= ~(((1 << (msb - lsb + 1)) - 1) << lsb)
                value |= accepted << lsb
            await device.apb.write(address, value)
            read = await device.apb.read(address)
            if read != value & mask:
                faults.append(f"unit {unit} word {word} ({address:#06x}): {value:#010x} written, {read:#010x} "
                              f"read, {value & mask:#010x} expected")
    await device.hardware_reset()
    for line in faults:
        dut._log.info(line)
    assert not faults, f"{len(faults)} of {UNITS * WORDS} config words wrong: " + "; ".join(faults)
