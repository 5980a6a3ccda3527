"""Field bits of the unit config words, read from the interface manual's field tables."""

import re
from pathlib import Path

MANUAL = Path(__file__).resolve().parents[3] / "doc" / "interface.rst"
UNITS = 12
WORDS = 8
FRAME_FORMAT_UNIT = 11


def _rows(table):
    """Cells of every row of one list-table, the header first."""
    rows = []
    for first, rest in re.findall(r"^   \* - (.*)\n((?:     - .*\n|       .*\n)*)", table, re.M):
        rows.append([first.strip()] + [cell.strip() for cell in re.findall(r"     - (.*)", rest)])
    return rows


def _add_fields(masks, table):
    rows = _rows(table)
    if not rows or rows[0][:3] != ["Word", "Bits", "Field"]:
        return
    for cells in rows[1:]:
        words = [int(word) for word in cells[0].split(",")]
        ranges = re.findall(r"\[(\d+)(?::(\d+))?\]", cells[1])
        if len(words) == 1:
            words = words * len(ranges)
        assert len(words) == len(ranges), f"field {cells[2]}: words {cells[0]}, bits {cells[1]}"
        for word, (high, low) in zip(words, ranges):
            low = int(low) if low else int(high)
            masks[word] |= ((1 << (int(high) - low + 1)) - 1) << low


def config_masks():
    """masks[unit][word]: the bits of the word that some field holds."""
    text = MANUAL.read_text()
    masks = [[0] * WORDS for _ in range(UNITS)]

    frame = text[text.index("\nFrame-format block\n"):text.index("\nUnit register blocks\n")]
    for table in frame.split(".. list-table::")[1:]:
        _add_fields(masks[FRAME_FORMAT_UNIT], table)

    blocks = text[text.index("\nUnit register blocks\n"):]
    parts = re.split(r"\n[^\n]+ \(unit (\d+)\)\n\"+\n", blocks)
    for number, body in zip(parts[1::2], parts[2::2]):
        body = re.split(r"\n[^\n]+\n~~~+\n", body)[0]
        for table in body.split(".. list-table::")[1:]:
            _add_fields(masks[int(number)], table)
    return masks
