import cocotb
from cocotb.triggers import Timer

from common.device import unit_config
from common.field_tables import UNITS, WORDS, config_masks
from common.scenarios import FIELDS, Bench
from npl_model.headers import DEFS

# fields whose other values a write is refused for, held at accepted values
FINE_D8 = 1 << FIELDS.TRK_FINE_D8
ZK_WIN = ((1 << FIELDS.SFD_ZK_WIN_W) - 1) << FIELDS.SFD_ZK_WIN_LSB
ZK_WIN_ACCEPTED = 2 << FIELDS.SFD_ZK_WIN_LSB


def accepted(unit, word, value):
    if unit == DEFS.UNIT_TRK and word == FIELDS.TRK_FINE_D8 // 32:
        return value & ~FINE_D8
    if unit == DEFS.UNIT_SFD and word == FIELDS.SFD_ZK_WIN_LSB // 32:
        return value & ~ZK_WIN | ZK_WIN_ACCEPTED
    return value


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def config_words_read_fields(dut):
    """All ones written to every unit config word of an idle npl_top reads back as the bits of
    the word's fields in the interface manual, zero for a word without fields."""
    bench = Bench(dut)
    await Timer(1, unit="ns")
    await bench.a.hardware_reset()
    masks = config_masks()
    wrong = []
    for unit in range(UNITS):
        for word in range(WORDS):
            value = accepted(unit, word, 0xFFFFFFFF)
            await bench.a.apb.write(unit_config(unit, word), value)
            got = await bench.a.apb.read(unit_config(unit, word))
            if got != value & masks[unit][word]:
                wrong.append(f"unit {unit} word {word}: {got:#010x}, fields {value & masks[unit][word]:#010x}")
    assert not wrong, f"{len(wrong)} of {UNITS * WORDS} words: " + "; ".join(wrong)
