"""Time of flight of a DS-TWR exchange, on Python integers."""

IVL_MASK = (1 << 32) - 1
TOF_MAX = (1 << 31) - 1
TOF_MIN = -(1 << 31)
FRACTION = 16
TICK_S = 1.0 / (128 * 499.2e6)
LIGHT_M_S = 299792458.0


def tof(ra, rb, da, db):
    den = ra + rb + da + db
    if den == 0:
        return 0
    num = (ra * rb - da * db) * FRACTION
    quotient = abs(num) // den
    if num < 0:
        quotient = -quotient
    return max(TOF_MIN, min(TOF_MAX, quotient))


def exchange(distance_m, reply_a_s, reply_b_s, ppm_a, ppm_b):
    """Ra, Rb, Da and Db in ticks as each end counts them on its own clock."""
    flight = distance_m / LIGHT_M_S
    scale_a = 1 + ppm_a * 1e-6
    scale_b = 1 + ppm_b * 1e-6
    ra = round((2 * flight + reply_b_s) * scale_a / TICK_S)
    db = round(reply_b_s * scale_b / TICK_S)
    da = round(reply_a_s * scale_a / TICK_S)
    rb = round((2 * flight + reply_a_s) * scale_b / TICK_S)
    return ra, rb, da, db
