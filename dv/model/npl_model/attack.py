from dataclasses import dataclass, field

import numpy as np

from . import crypto, frame, pulse, timing

EARLY_COPY_S = 10e-9
EARLY_COPY_CHIPS = EARLY_COPY_S / timing.CHIP_S
STS_PULSE_SPACING = frame.PULSE_SPACING


def db_gain(level_db):
    return 10 ** (level_db / 20)


def polarities(rng, count):
    return (1 - 2 * rng.integers(0, 2, count)).astype(np.int8)


# chip streams for the model's own transmitter

def forged_config(config):
    """The frame of config with an STS under a key that the receiver does not hold."""
    wrong = crypto.SessionKeys(bytes(16), bytes(16), bytes(16), config.upper96)
    return frame.FrameConfig(k=config.k, l_log2=config.l_log2, n_pre=config.n_pre, n_sfd=config.n_sfd,
                             n_sts=config.n_sts, cir_taps=config.cir_taps, code=config.code, sfd=config.sfd,
                             sts_map=config.sts_map, sts_key=wrong.sts_key, upper96=wrong.upper96,
                             sts_counter=config.sts_counter, payload=config.payload, chip_ratio=config.chip_ratio)


def sts_pulse_train(built, rng, amplitude, offset_chips):
    """Random-polarity pulses of the given amplitude, one every STS pulse spacing at one chip phase,
    over the STS field of a built frame and in its chip positions. offset_chips places them against
    the genuine STS pulses and may be negative."""
    start, length = built.sections["sts"]
    chips = np.zeros(len(built.chips))
    positions = np.arange(start + offset_chips, start + length + offset_chips, STS_PULSE_SPACING)
    positions = positions[(positions >= 0) & (positions < len(chips))]
    chips[positions] = amplitude * polarities(rng, len(positions))
    return chips


def pulse_amplitude(level_db, snr_db, path_energy=1.0):
    """Chip amplitude, on the scale of a genuine chip, of a pulse level_db over the noise when the
    genuine frame arrives at snr_db per pulse with the given sum of path powers."""
    return np.sqrt(path_energy * 10 ** ((level_db - snr_db) / 10))


# CIR banks as the receiver accumulates them

@dataclass
class BankPath:
    """One arrival in a bank: delay after the genuine first path in chips (negative is earlier),
    amplitude on the scale of the genuine strongest path, for the STS bank the received
    polarities (None for the expected sequence), and the carrier phase in turns (None for a
    random one)."""

    extra: float
    gain: float
    received: np.ndarray = None
    phase: float = None


@dataclass
class BankCase:
    """Both banks of one frame and the truth behind them."""

    delay: float
    pre_paths: list
    sts_paths: list
    expected: np.ndarray
    pre: tuple = None
    sts: tuple = None
    attack: dict = field(default_factory=dict)

    @property
    def first_path_ticks(self):
        return timing.TICKS_PER_CHIP * self.delay


def render_bank(rng, delay, paths, expected, amplitude, pnr_db, taps, sts):
    """Taps of one bank. An STS path adds the correlation of its received polarities with the
    expected ones, one lag every STS pulse spacing, and each path takes its own carrier phase."""
    t = np.arange(taps)
    h = np.zeros(taps, dtype=complex)
    count = len(expected)
    lags = np.arange(-(count - 1), count)
    for path in paths:
        phase = np.exp(2j * np.pi * (rng.uniform() if path.phase is None else path.phase))
        start = delay + path.extra
        if not sts:
            h += path.gain * phase * pulse.shape(t - start)
            continue
        received = expected if path.received is None else path.received
        at = start + STS_PULSE_SPACING * lags
        keep = (at > -pulse.SPAN_CHIPS) & (at < taps + pulse.SPAN_CHIPS)
        # correlation of the received with the expected polarities, only at the lags that land in the bank
        correlation = np.zeros(len(lags))
        for index in np.nonzero(keep)[0]:
            lag = lags[index]
            if lag >= 0:
                correlation[index] = np.dot(received[lag:].astype(float), expected[:count - lag]) / count
            else:
                correlation[index] = np.dot(received[:count + lag].astype(float), expected[-lag:]) / count
        keep &= correlation != 0
        h += path.gain * phase * (correlation[keep][:, None] * pulse.shape(t[None, :] - at[keep][:, None])).sum(axis=0)
    h *= amplitude
    sigma = amplitude / np.sqrt(2 * 10 ** (pnr_db / 10))
    h += sigma * (rng.standard_normal(taps) + 1j * rng.standard_normal(taps))
    return np.round(h.real).astype(int), np.round(h.imag).astype(int)


def bank_case(rng, kind, level_db=None, taps=1016, sts_symbols=1, amplitude=8000, pnr_db=20.0, delay=64.0,
              comb_taps=32):
    """One frame of the named kind with both banks rendered, the genuine strongest path at amplitude
    and pnr_db peak-to-noise in each bank.

    clear       one genuine path
    weak        genuine first path 10 dB under a stronger path 3 to 10 chips later
    preamble    one genuine path and preamble-code energy level_db from it, 10 ns early, without STS
    spread      one genuine path and preamble-code energy level_db over the noise floor on each of
                the 31 taps ahead of it, with alternate signs, without STS
    comb        one genuine path and preamble-code copies level_db over the noise floor, one on each
                whole tap of the comb_taps taps ahead of it, each with its own carrier phase, without STS
    copy        one genuine path and a copy level_db from it, 10 ns early, with a wrong STS
    pulses      one genuine path and random-polarity pulses at one chip phase during the STS,
                level_db over the noise a pulse
    """
    delay = delay + rng.uniform(-0.5, 0.5)
    count = taps // STS_PULSE_SPACING * sts_symbols
    expected = polarities(rng, count)
    genuine = [BankPath(0.0, 1.0)]
    pre_paths, sts_paths, attack = list(genuine), list(genuine), {"kind": kind}
    if kind == "weak":
        later = rng.uniform(3, 10)
        pre_paths = [BankPath(0.0, db_gain(-10)), BankPath(later, 1.0)]
        sts_paths = list(pre_paths)
        attack["later"] = later
    elif kind == "preamble":
        pre_paths = genuine + [BankPath(-EARLY_COPY_CHIPS, db_gain(level_db))]
    elif kind == "spread":
        gain = np.sqrt(10 ** ((level_db - pnr_db) / 10))
        phase = rng.uniform()
        pre_paths = list(genuine)
        for tap in range(int(delay) - 32, int(delay) - 1):
            pre_paths.append(BankPath(tap - delay, gain * (1 if tap % 2 else -1), phase=phase))
    elif kind == "comb":
        gain = np.sqrt(10 ** ((level_db - pnr_db) / 10))
        first = int(np.floor(delay))
        pre_paths = genuine + [BankPath(tap - delay, gain) for tap in range(first - comb_taps, first - 1)]
    elif kind == "copy":
        sts_paths = genuine + [BankPath(-EARLY_COPY_CHIPS, db_gain(level_db), polarities(rng, count))]
        pre_paths = genuine + [BankPath(-EARLY_COPY_CHIPS, db_gain(level_db))]
    elif kind == "pulses":
        # the bank's noise stands for count pulses, so one pulse level_db over the noise adds
        # level_db over the bank noise at every lag of its residue
        offset = float(rng.integers(-7, 8))
        amplitude_a_pulse = np.sqrt(count * 10 ** ((level_db - pnr_db) / 10))
        sts_paths = genuine + [BankPath(offset, amplitude_a_pulse, polarities(rng, count))]
        attack["offset"] = offset
    elif kind != "clear":
        raise ValueError(f"unknown frame kind {kind}")
    attack["level_db"] = level_db
    case = BankCase(delay, pre_paths, sts_paths, expected, attack=attack)
    case.pre = render_bank(rng, delay, pre_paths, expected, amplitude, pnr_db, taps, sts=False)
    case.sts = render_bank(rng, delay, sts_paths, expected, amplitude, pnr_db, taps, sts=True)
    return case
