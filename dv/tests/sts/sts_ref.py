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
    """(fail, delta_saturated) for preamble and STS results (tap, frac, fp_pow, peak_pow)."""
    delta = fp_time(sts[0], sts[1]) - fp_time(pre[0], pre[1])
    fail_delta = delta > delta_max
    # fp_sts / peak_sts < (fp_pre / peak_pre) * 2^-r, in exact rationals
    fail_power = sts[2] * pre[3] * 2**ratio_log2 < pre[2] * sts[3]
    return fail_delta or fail_power, max(-32768, min(32767, delta)), fail_delta, fail_power
