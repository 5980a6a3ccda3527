"""Straightforward payload codec: CRC-16, K = 7 rate 1/2 code, and an integer Viterbi decoder."""

import numpy as np

G0 = 0o133
G1 = 0o171
TAIL = 6
PHR_BITS = 16
SOFT_LIMIT = 7


def parity(value):
    return bin(value).count("1") & 1


def crc16(bits):
    crc = 0
    for bit in bits:
        feedback = bit ^ (crc >> 15)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def byte_bits(data):
    return [(byte >> k) & 1 for byte in data for k in range(8)]


def conv_encode(bits):
    register = 0
    out = []
    for bit in list(bits) + [0] * TAIL:
        register = (bit << 6) | (register >> 1)
        out.append(parity(register & G0))
        out.append(parity(register & G1))
    return out


def frame_bits(payload, phr=None, crc_flip=0):
    phr = len(payload) if phr is None else phr
    phr_bits = [(phr >> k) & 1 for k in range(PHR_BITS)]
    data = byte_bits(payload)
    crc = crc16(phr_bits + data) ^ crc_flip
    body = data + [(crc >> (15 - k)) & 1 for k in range(16)]
    return conv_encode(phr_bits) + conv_encode(body)


def viterbi(soft, steps):
    """Minimum distance, cost 7 - s for coded 0 and 7 + s for coded 1; ties keep the even predecessor."""
    metric = [0] + [None] * 63
    decisions = []
    for t in range(steps):
        s0 = max(int(soft[2 * t]), -SOFT_LIMIT)
        s1 = max(int(soft[2 * t + 1]), -SOFT_LIMIT)
        new = [None] * 64
        choice = [0] * 64
        for state in range(64):
            bit = state >> 5
            best = None
            for low in (0, 1):
                pred = ((state & 31) << 1) | low
                if metric[pred] is None:
                    continue
                register = (bit << 6) | pred
                cost = ((7 + s0) if parity(register & G0) else (7 - s0)) + \
                       ((7 + s1) if parity(register & G1) else (7 - s1))
                value = metric[pred] + cost
                if best is None or value < best:
                    best = value
                    choice[state] = low
            new[state] = best
        metric = new
        decisions.append(choice)
    state = 0
    bits = [0] * steps
    for t in range(steps - 1, -1, -1):
        bits[t] = state >> 5
        state = ((state & 31) << 1) | decisions[t][state]
    return bits


def quantize(values, scale):
    return np.clip(np.round(np.asarray(values) * scale), -SOFT_LIMIT, SOFT_LIMIT).astype(int)
