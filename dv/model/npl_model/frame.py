from dataclasses import dataclass, field

import numpy as np

from . import codec, crypto
from .headers import DEFS

DATA_PATTERN = DEFS.DATA_PATTERN
DATA_CHIPS = 128
DATA_PULSES = 16
PULSE_SPACING = 8


def lfsr_msequence(degree, taps, seed=None):
    """Fibonacci LFSR, output bit 0 maps to +1 and 1 to -1."""
    state = seed if seed is not None else (1 << degree) - 1
    out = []
    for _ in range((1 << degree) - 1):
        bit = state & 1
        out.append(1 - 2 * bit)
        feedback = 0
        for tap in taps:
            feedback ^= (state >> (degree - tap)) & 1
        state = (state >> 1) | (feedback << (degree - 1))
    return out


def default_code(k=127):
    if k == 127:
        return lfsr_msequence(7, (7, 6))
    if k == 31:
        return lfsr_msequence(5, (5, 2))
    raise ValueError("code length must be 31 or 127")


DEFAULT_SFD8 = [0, 1, 0, -1, 1, 0, 0, -1]


@dataclass
class FrameConfig:
    k: int = 127
    l_log2: int = 2
    n_pre: int = 16
    n_sfd: int = 8
    n_sts: int = 1
    cir_taps: int = 1016
    code: list = None
    sfd: list = None
    sts_map: list = None
    sts_key: bytes = bytes(16)
    upper96: bytes = bytes(12)
    sts_counter: int = 0
    payload: bytes = b""
    chip_ratio: int = 5041

    def __post_init__(self):
        if self.code is None:
            self.code = default_code(self.k)
        if self.sfd is None:
            self.sfd = (DEFAULT_SFD8 + [0] * 8)[: max(self.n_sfd, 8)] + [0] * 8
        if self.sts_map is None:
            self.sts_map = crypto.identity_sts_map()

    @property
    def spacing(self):
        return 1 << self.l_log2

    @property
    def symbol_chips(self):
        return self.k << self.l_log2

    @property
    def sts_pulses(self):
        return self.cir_taps // 8

    @property
    def sts_symbol_chips(self):
        return 8 * self.sts_pulses

    def frm_words(self):
        """The frame-format config words 0..2 as the receiver and transmitter see them."""
        word0 = (
            (self.k << DEFS.FRM_K_LSB)
            | (self.l_log2 << DEFS.FRM_LLOG2_LSB)
            | (self.n_pre << DEFS.FRM_NPRE_LSB)
            | (self.n_sfd << DEFS.FRM_NSFD_LSB)
        )
        word1 = self.n_sts << (DEFS.FRM_NSTS_LSB - 32)
        word2 = self.chip_ratio << (DEFS.FRM_RATIO_LSB - 64)
        return [word0, word1, word2]


@dataclass
class Frame:
    config: FrameConfig
    chips: np.ndarray
    sections: dict = field(default_factory=dict)
    coded: list = None
    sts: np.ndarray = None
    crc: int = 0

    @property
    def rmarker(self):
        return self.sections["sts"][0]

    def __len__(self):
        return len(self.chips)


def preamble_symbol(config):
    symbol = np.zeros(config.symbol_chips, dtype=np.int8)
    symbol[:: config.spacing] = np.asarray(config.code[: config.k], dtype=np.int8)
    return symbol


def sts_chips(config):
    pulses = crypto.sts_pulses(
        config.sts_key, config.upper96, config.sts_counter, config.n_sts * config.sts_pulses, config.sts_map
    )
    chips = np.zeros(config.n_sts * config.sts_symbol_chips, dtype=np.int8)
    chips[::PULSE_SPACING] = pulses
    return chips, pulses


def data_symbol(coded_bit):
    pattern = np.array([1 - 2 * ((DATA_PATTERN >> j) & 1) for j in range(DATA_PULSES)], dtype=np.int8)
    symbol = np.zeros(DATA_CHIPS, dtype=np.int8)
    symbol[::PULSE_SPACING] = pattern * (1 - 2 * int(coded_bit))
    return symbol


def data_pattern():
    return np.array([1 - 2 * ((DATA_PATTERN >> j) & 1) for j in range(DATA_PULSES)], dtype=np.int8)


def build_chips(config):
    """The whole frame as ternary chips (+1, -1, 0), first chip first."""
    parts = []
    sections = {}
    position = 0

    def place(name, chips):
        nonlocal position
        sections[name] = (position, len(chips))
        parts.append(chips)
        position += len(chips)

    symbol = preamble_symbol(config)
    place("preamble", np.tile(symbol, config.n_pre))
    place("sfd", np.concatenate([symbol * np.int8(config.sfd[i]) for i in range(config.n_sfd)]))

    sts, pulses = sts_chips(config)
    place("sts", sts)
    place("gap", np.zeros(config.sts_symbol_chips, dtype=np.int8))

    phr_coded, body_coded, crc = codec.encode_frame(config.payload)
    place("phr", np.concatenate([data_symbol(b) for b in phr_coded]))
    place("payload", np.concatenate([data_symbol(b) for b in body_coded]))

    return Frame(config, np.concatenate(parts), sections, phr_coded + body_coded, pulses, crc)


def to_codes(chips):
    """Ternary chip values to the 2-bit port encoding."""
    chips = np.asarray(chips)
    return np.where(chips > 0, DEFS.TERN_POS, np.where(chips < 0, DEFS.TERN_NEG, DEFS.TERN_ZERO)).astype(np.int64)


def from_codes(codes):
    codes = np.asarray(codes)
    return np.where(codes == DEFS.TERN_POS, 1, np.where(codes == DEFS.TERN_NEG, -1, 0)).astype(np.int8)


def pack_lanes(chips, width=2):
    """Group chips by 8 into one integer per cycle, lane j at [j*width +: width]."""
    codes = to_codes(chips)
    pad = (-len(codes)) % 8
    codes = np.concatenate([codes, np.zeros(pad, dtype=np.int64)]).reshape(-1, 8)
    return [sum(int(c) << (width * j) for j, c in enumerate(row)) for row in codes]


def unpack_lanes(word, width=2, lanes=8, signed=False):
    values = [(int(word) >> (width * j)) & ((1 << width) - 1) for j in range(lanes)]
    if signed:
        values = [v - (1 << width) if v >> (width - 1) else v for v in values]
    return values


def table_words(values, width, words):
    """Pack a table (ternary or integer entries) into 32-bit register words."""
    if width == 2:
        values = [int(v) for v in to_codes(values)]
    packed = 0
    for i, v in enumerate(values):
        packed |= (int(v) & ((1 << width) - 1)) << (width * i)
    return [(packed >> (32 * w)) & 0xFFFFFFFF for w in range(words)]
