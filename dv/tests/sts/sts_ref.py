"""Independent STS sequence and consistency-check rule."""

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes


def aes_block(key, upper96, counter):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(upper96 + counter.to_bytes(4, "big")) + encryptor.finalize()


def sts_bits(key, upper96, counter, pulses, bit_map):
    """1 for a -1 pulse, 0 for a +1 pulse, for every STS pulse of a frame."""
    ctr = Cipher(algorithms.AES(key), modes.CTR(upper96 + counter.to_bytes(4, "big"))).encryptor()
    blocks = (pulses + 127) // 128
    stream = ctr.update(bytes(16 * blocks))
    bits = []
    for n in range(pulses):
        block = stream[16 * (n // 128):16 * (n // 128) + 16]
        b = bit_map[n % 128]
        bits.append((block[b // 8] >> (7 - b % 8)) & 1)
    return bits


def fp_time(tap, frac):
    return 128 * tap + frac


def check(pre, sts, delta_max, ratio_log2):
    """(fail, delta_saturated, fail_delta, fail_power, fail_presence) for the preamble run's first path
    (tap, frac) and the STS run's result: the preamble bank's power at the reported first path and its peak,
    the STS bank's own first-path time, its power at the presence tap and its peak, the presence flag, and the preamble
    bank's power on the path of the STS peak (ref_pow). With "joint" set to the STS run's (tap, frac), the
    timestamp's first path, the STS bank's own first path must also be no later than it by more than delta_max."""
    delta = sts["sts_time"] - fp_time(pre[0], pre[1])
    fail_delta = delta > delta_max
    if sts.get("joint") is not None:
        fail_delta = fail_delta or sts["sts_time"] - fp_time(*sts["joint"]) > delta_max
    # sts_pow / sts_peak < (fp_pow / ref_pow) * 2^-r, in exact rationals
    fail_power = sts["sts_pow"] * sts["ref_pow"] * 2**ratio_log2 < sts["fp_pow"] * sts["sts_peak"]
    fail_presence = not sts["present"]
    return (fail_delta or fail_power or fail_presence, max(-32768, min(32767, delta)), fail_delta, fail_power,
            fail_presence)


def outcome(pre, sts, delta_max, ratio_log2):
    """STS check outcome: "pass" when the three tests pass, else "unverified" when the STS bank was too weak
    for presence or the run had no preamble result, else "fail"."""
    if pre is None:
        return "unverified"
    if not check(pre, sts, delta_max, ratio_log2)[0]:
        return "pass"
    return "unverified" if sts.get("weak") else "fail"
