import numpy as np
from cocotb.utils import get_sim_time

from npl_model import timing
from npl_model.headers import DEFS

from .records import RxRecord, field_of
from .scenarios import FIELDS

TRIM_CODE_MAX = (1 << DEFS.TRIM_W) - 1
TRIM_STEP_RESET = 8
GAIN_FRACTION_BITS = 8
PPM_LSB = 2.0**-8


class Crystal:
    """Oscillator of one instance, pulled linearly by its xtal_trim code.

    The offset is offset_ppm at center_code and moves by pull_ppm per code. A new code
    takes effect at once on the clock period of the wrapper, on both links and on the bench's
    own record of the offset, and the carrier phase is kept continuous across the change."""

    def __init__(self, bench, side, offset_ppm, pull_ppm, center_code=128):
        self.bench = bench
        self.side = side
        self.offset_ppm = offset_ppm
        self.pull_ppm = pull_ppm
        self.center_code = center_code
        self.signal = getattr(bench.dut, f"xtal_trim_{side}")
        self.code = None
        self.history = []
        self.running = True

    def ppm_at(self, code):
        return self.offset_ppm + self.pull_ppm * (code - self.center_code)

    @property
    def ppm(self):
        return self.ppm_at(self.center_code if self.code is None else self.code)

    def links(self):
        """The link this side sends on and the one it receives on."""
        if self.side == "a":
            return self.bench.link_ab, self.bench.link_ba
        return self.bench.link_ba, self.bench.link_ab

    def apply(self, ppm):
        now_s = get_sim_time("fs") * 1e-15
        sending, receiving = self.links()
        for config, attribute in ((sending, "tx_ppm"), (receiving, "rx_ppm")):
            before = config.carrier_offset_hz
            setattr(config, attribute, ppm)
            config.carrier_phase -= 2 * np.pi * (config.carrier_offset_hz - before) * now_s
        getattr(self.bench.dut, f"period_{self.side}_as").value = round(1e18 * timing.CYCLE_S / (1 + ppm * 1e-6))
        self.bench.radio.side(self.side).period_s = 1.0 / (timing.CHIP_RATE_HZ / 8 * (1 + ppm * 1e-6))
        if hasattr(self.bench, "ppm"):
            self.bench.ppm[self.side] = ppm

    async def run(self):
        while self.running:
            value = self.signal.value
            code = int(value) if value.is_resolvable else None
            if code is not None and code != self.code:
                self.code = code
                self.apply(self.ppm_at(code))
                self.history.append((get_sim_time("ns"), code, self.ppm))
            await self.signal.value_change


# trim reference

def trim_step(ppm_raw, gain, step_limit):
    """Code step of one update: estimate times gain, rounded to the nearest code with halves
    upward, then limited."""
    half = 1 << (2 * GAIN_FRACTION_BITS - 1)
    step = (ppm_raw * gain + half) >> (2 * GAIN_FRACTION_BITS)
    return max(-step_limit, min(step_limit, step))


def trim_update(code, ppm_raw, gain, step_limit, low, high):
    return max(low, min(high, code + trim_step(ppm_raw, gain, step_limit)))


def gain_for(pull_ppm):
    """TRIM_GAIN that turns an estimate into the code change removing that offset.

    The estimate of the receiving end is the sender's offset less its own, so a positive
    estimate asks for a faster crystal."""
    return round((1 << GAIN_FRACTION_BITS) / pull_ppm)


def sts_chk(rx):
    return field_of(rx.word(DEFS.RX_W_FP), DEFS.RX_STS_CHK_LSB, DEFS.STS_CHK_W)


def ppm_src(rx):
    return field_of(rx.word(DEFS.RX_W_FP), DEFS.RX_PPM_SRC_LSB, DEFS.PPM_SRC_W)


def qualifies(record, scheduled):
    """The rule of rrc_trim_take, applied to one record."""
    if record.type != DEFS.RTYPE_RX or record.status != DEFS.ST_OK or not scheduled:
        return False
    rx = RxRecord(record)
    return sts_chk(rx) == DEFS.STS_CHK_PASS and ppm_src(rx) == DEFS.PPM_SRC_FIT and rx.fit_full


def allowed_codes(code, estimates, gain, step_limit, low, high):
    """Codes that a pending update may leave, given the qualifying estimates since the last change.

    An update held through an exchange may be the last estimate's step alone or the steps of
    a run of the latest estimates taken in turn; the manual does not say which."""
    allowed = set()
    for first in range(len(estimates)):
        alone = trim_update(code, estimates[first], gain, step_limit, low, high)
        allowed.add(alone)
        chained = code
        for estimate in estimates[first:]:
            chained = trim_update(chained, estimate, gain, step_limit, low, high)
        allowed.add(chained)
    return allowed


async def set_trim(device, gain, low=0, high=TRIM_CODE_MAX, auto=True, value=128, step=None):
    """Trim words of the tracker block and a TRIM_LOAD of value."""
    word2 = (value << (FIELDS.TRK_TRIM_VALUE_LSB % 32) | low << (FIELDS.TRK_TRIM_MIN_LSB % 32)
             | high << (FIELDS.TRK_TRIM_MAX_LSB % 32) | int(auto) << (FIELDS.TRK_TRIM_AUTO % 32))
    await device.write_unit(DEFS.UNIT_TRK, FIELDS.TRK_TRIM_VALUE_LSB // 32, word2)
    word3 = await device.apb.read(DEFS.UNIT_BASE + DEFS.UNIT_TRK * DEFS.UNIT_STRIDE
                                  + 4 * (FIELDS.TRK_TRIM_GAIN_LSB // 32))
    word3 = (word3 & ~0xFFFF) | (gain & 0xFFFF)
    if step is not None:
        word3 = (word3 & ~(0xFF << 16)) | step << 16
    await device.write_unit(DEFS.UNIT_TRK, FIELDS.TRK_TRIM_GAIN_LSB // 32, word3)
    await device.command(DEFS.CMD_TRIM_LOAD)
