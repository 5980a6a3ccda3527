from .headers import DEFS

CHIP_RATE_HZ = 499.2e6
CARRIER_HZ = 6489.6e6
TICKS_PER_CHIP = 1 << DEFS.TICK_CHIP_LOG2
TICKS_PER_CYCLE = DEFS.TICK_CYCLE
TICK_S = 1.0 / (TICKS_PER_CHIP * CHIP_RATE_HZ)
CHIP_S = 1.0 / CHIP_RATE_HZ
CYCLE_S = 8.0 * CHIP_S
LIGHT_M_S = 299792458.0
TS_MASK = (1 << DEFS.TS_W) - 1


def ticks_to_s(ticks):
    return ticks * TICK_S


def s_to_ticks(seconds):
    return seconds / TICK_S


def ticks_to_m(ticks):
    return ticks * TICK_S * LIGHT_M_S


def m_to_ticks(meters):
    return meters / LIGHT_M_S / TICK_S


def tx_timestamp(programmed, antenna_delay=0):
    """The RMARKER goes out on the chip, so the sub-chip bits are dropped."""
    return ((programmed & ~(TICKS_PER_CHIP - 1)) + antenna_delay) & TS_MASK


def rx_timestamp(arrival_ticks, antenna_delay=0):
    """First-path RMARKER arrival in receiver system time, less the antenna delay."""
    return (int(round(arrival_ticks)) - antenna_delay) & TS_MASK


def ts_diff(later, earlier):
    """Difference of two wrapping 40-bit timestamps, signed."""
    delta = (later - earlier) & TS_MASK
    return delta - (1 << DEFS.TS_W) if delta >> (DEFS.TS_W - 1) else delta


def ds_twr(ra, rb, da, db):
    """Time of flight in ticks, exact rational value as float."""
    return (ra * rb - da * db) / (ra + rb + da + db)


def ds_twr_int(ra, rb, da, db):
    """Integer quotient, truncated toward zero, as a non-restoring divider leaves it."""
    num = ra * rb - da * db
    den = ra + rb + da + db
    quotient = abs(num) // den
    return quotient if num >= 0 else -quotient


def ds_twr_round(t_poll_tx, t_poll_rx, t_resp_tx, t_resp_rx, t_final_tx, t_final_rx):
    """Ra, Rb, Da, Db from the six timestamps of one round (initiator A, responder B)."""
    ra = ts_diff(t_resp_rx, t_poll_tx)
    db = ts_diff(t_resp_tx, t_poll_rx)
    da = ts_diff(t_final_tx, t_resp_rx)
    rb = ts_diff(t_final_rx, t_resp_tx)
    return ra, rb, da, db


def ppm_to_period_fs(ppm, nominal_hz=CHIP_RATE_HZ / 8):
    """Clock period in femtoseconds for a clock running ppm fast."""
    return 1e15 / (nominal_hz * (1.0 + ppm * 1e-6))
