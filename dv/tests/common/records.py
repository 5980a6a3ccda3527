from dataclasses import dataclass, field

from npl_model.headers import DEFS

TYPE_NAMES = {DEFS.RTYPE_RX: "RX", DEFS.RTYPE_TX: "TX", DEFS.RTYPE_RANGE: "RANGE", DEFS.RTYPE_SKIP: "SKIP",
              DEFS.RTYPE_ERR: "ERR"}
STATUS_NAMES = {getattr(DEFS, name): name[len("NPL_ST_"):] for name in DEFS._values if name.startswith("NPL_ST_")}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def field_of(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


@dataclass
class Record:
    header: int
    words: list = field(default_factory=list)

    @property
    def type(self):
        return field_of(self.header, DEFS.REC_TYPE_LSB, DEFS.RTYPE_W)

    @property
    def type_name(self):
        return TYPE_NAMES.get(self.type, f"type{self.type}")

    @property
    def status(self):
        return field_of(self.header, DEFS.REC_STATUS_LSB, DEFS.STAT_W)

    @property
    def status_name(self):
        return STATUS_NAMES.get(self.status, f"status{self.status}")

    @property
    def session(self):
        return field_of(self.header, DEFS.REC_SESS_LSB, 8)

    @property
    def sequence(self):
        return field_of(self.header, DEFS.REC_SEQ_LSB, DEFS.REC_SEQ_W)

    @property
    def length(self):
        return field_of(self.header, DEFS.REC_LEN_LSB, DEFS.REC_LEN_W)

    def __str__(self):
        return f"{self.type_name}/{self.status_name} seq {self.sequence} " + " ".join(f"{w:08x}" for w in self.words)


@dataclass
class RxRecord:
    record: Record

    def word(self, index):
        return self.record.words[index]

    @property
    def timestamp(self):
        return self.word(DEFS.RX_W_TS_LO) | (field_of(self.word(DEFS.RX_W_TS_HI), DEFS.RX_TSHI_LSB, 8) << 32)

    def flag(self, bit):
        return bool((self.word(DEFS.RX_W_TS_HI) >> bit) & 1)

    @property
    def sts_fail(self):
        return self.flag(DEFS.RX_FLAG_STS_FAIL)

    @property
    def crc_error(self):
        return self.flag(DEFS.RX_FLAG_CRC_ERR)

    @property
    def phr_error(self):
        return self.flag(DEFS.RX_FLAG_PHR_ERR)

    @property
    def fit_full(self):
        return self.flag(DEFS.RX_FLAG_FIT_FULL)

    @property
    def ppm_raw(self):
        return signed(self.word(DEFS.RX_W_TS_HI) >> DEFS.RX_PPM_LSB, DEFS.PPM_W)

    @property
    def fp_tap(self):
        return field_of(self.word(DEFS.RX_W_FP), DEFS.RX_FP_TAP_LSB, DEFS.TAP_W)

    @property
    def fp_fraction(self):
        return signed(self.word(DEFS.RX_W_FP) >> DEFS.RX_FP_FRAC_LSB, DEFS.FRAC_W)

    @property
    def peak_tap(self):
        return field_of(self.word(DEFS.RX_W_FP), DEFS.RX_FP_PEAK_LSB, DEFS.TAP_W)

    @property
    def fp_joint(self):
        return bool((self.word(DEFS.RX_W_FP) >> DEFS.RX_FP_JOINT) & 1)

    @property
    def sts_chk(self):
        return field_of(self.word(DEFS.RX_W_FP), DEFS.RX_STS_CHK_LSB, DEFS.STS_CHK_W)

    @property
    def ppm_src(self):
        return field_of(self.word(DEFS.RX_W_FP), DEFS.RX_PPM_SRC_LSB, DEFS.PPM_SRC_W)

    @property
    def fp_power(self):
        return field_of(self.word(DEFS.RX_W_POW), DEFS.RX_POW_FP_LSB, DEFS.POW_W)

    @property
    def peak_power(self):
        return field_of(self.word(DEFS.RX_W_POW), DEFS.RX_POW_PEAK_LSB, DEFS.POW_W)

    @property
    def noise(self):
        return field_of(self.word(DEFS.RX_W_STS), DEFS.RX_STS_NOISE_LSB, 16)

    @property
    def sts_delta(self):
        return signed(self.word(DEFS.RX_W_STS) >> DEFS.RX_STS_DELTA_LSB, 16)

    @property
    def phr(self):
        return field_of(self.word(DEFS.RX_W_PHR), DEFS.RX_PHR_LSB, 16)

    @property
    def payload_length(self):
        return field_of(self.word(DEFS.RX_W_PHR), DEFS.RX_PHR_LEN_LSB, 7)

    @property
    def payload(self):
        data = bytearray()
        for w in self.record.words[DEFS.RX_FIXED_WORDS:]:
            data += w.to_bytes(4, "little")
        return bytes(data[: self.payload_length])


def tx_timestamp(record):
    return record.words[DEFS.TX_W_TS_LO] | ((record.words[DEFS.TX_W_TS_HI] & 0xFF) << 32)


def parse_stream(words):
    """Split popped FIFO words into records. Returns (records, leftover words)."""
    records = []
    index = 0
    while index < len(words):
        header = words[index]
        length = field_of(header, DEFS.REC_LEN_LSB, DEFS.REC_LEN_W)
        if index + 1 + length > len(words):
            break
        records.append(Record(header, list(words[index + 1:index + 1 + length])))
        index += 1 + length
    return records, list(words[index:])
