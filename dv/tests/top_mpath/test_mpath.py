import os

import cocotb
import numpy as np

from common.device import unit_config
from common.records import RxRecord
from common.scenarios import ADC_WIDTH, FIELDS, set_fields
from npl_model import channel, frame, pulse, rx, timing
from npl_model.channel import ChannelConfig, Path
from npl_model.headers import DEFS
from rxfront import LANES, LEAD_CHIPS, TAIL_CHIPS, Playback, Stimulus

FULL = os.environ.get("NPL_TOP_MPATH_FULL", "") == "1"
REPEATS = 6 if FULL else 1
SEED = int(os.environ.get("NPL_TOP_MPATH_SEED", "71"))
TIMEOUT_MS = 240 if FULL else 40

SNR_DB = 20.0
AMPLITUDE = 6.0

# A frame is judged only when the rule gives the same flag with the multipath and the first-path
# thresholds each moved 0.5 dB either way, at every sampling phase of the noise-free channel. The
# preamble bank of a 16-symbol frame at 20 dB per pulse lies about 50 dB over its noise, so the
# noise moves a tap 6 dB under the peak by about 0.1 dB. The sampling phase and the other path's
# pulse tail move it by up to 2 dB, and the phase sweep covers them.
MARGIN_DB = 0.5
PHASES = 32
DRAWS = 40


def fp_field(words, lsb, width):
    return (words[lsb // 32] >> (lsb % 32)) & ((1 << width) - 1)


async def fp_settings(device):
    words = [await device.apb.read(unit_config(DEFS.UNIT_FP, w)) for w in range(3)]
    return {
        "noise_start": fp_field(words, FIELDS.FP_NOISE_START_LSB, FIELDS.FP_NOISE_START_W),
        "noise_log2": fp_field(words, FIELDS.FP_NOISE_LOG2_LSB, FIELDS.FP_NOISE_LOG2_W),
        "win": fp_field(words, FIELDS.FP_WIN_LSB, FIELDS.FP_WIN_W),
        "nf": fp_field(words, FIELDS.FP_NF_LSB, FIELDS.FP_NF_W) / 16,
        "pf": fp_field(words, FIELDS.FP_PF_LSB, FIELDS.FP_PF_W) / 256,
        "mp_frac": fp_field(words, FIELDS.FP_MP_FRAC_LSB, FIELDS.FP_MP_FRAC_W),
        "mp_win": fp_field(words, FIELDS.FP_MP_WIN_LSB, FIELDS.FP_MP_WIN_W),
    }


def multipath_rule(h, settings, mp_scale=1.0, pf_scale=1.0, noise_free=False):
    """The preamble run's first path and multipath flag by the rule of the specification, on a
    floating-point CIR. Returns (first-path tap, peak tap, flag)."""
    power = np.abs(np.asarray(h)) ** 2
    peak = int(np.argmax(power))
    noise = 0.0
    if not noise_free:
        taps = [(settings["noise_start"] + n) % len(power) for n in range(1 << settings["noise_log2"])]
        noise = float(np.mean(power[taps]))
    threshold = max(settings["nf"] * noise, settings["pf"] * pf_scale * power[peak])
    edge = rx.leading_edge(h, max(0, peak - settings["win"]), peak, threshold)
    tap = rx.anchor(power, edge)
    limit = settings["mp_frac"] / 256 * mp_scale * power[peak]
    last = min(tap + settings["mp_win"], len(power) - 1)
    return tap, peak, bool(np.any(power[tap + 2:last + 1] > limit))


def noise_free_cir(paths, phase, taps=160, origin=64):
    t = np.arange(taps, dtype=float)
    h = np.zeros(taps, dtype=complex)
    for path in paths:
        h += path.gain * pulse.shape(t - origin - path.delay_s / timing.CHIP_S - phase)
    return h


def robust_flag(paths, settings):
    """The flag of the noise-free channel when no sampling phase and no threshold within the margin
    changes it, else None."""
    scale = 10 ** (MARGIN_DB / 10)
    flags = set()
    for k in range(PHASES):
        h = noise_free_cir(paths, k / PHASES)
        for mp_scale in (1 / scale, 1.0, scale):
            for pf_scale in (1 / scale, 1.0, scale):
                flags.add(multipath_rule(h, settings, mp_scale, pf_scale, noise_free=True)[2])
    return flags.pop() if len(flags) == 1 else None


def draw_paths(gen, kind, ratio_db, delays, settings):
    """Two paths, the second `kind` of the strongest at ratio_db under it, redrawn until the flag is
    clear of the margin."""
    for _ in range(DRAWS):
        delay = int(gen.integers(delays[0], delays[1] + 1))
        strong, weak = np.exp(2j * np.pi * gen.uniform(size=2))
        weak *= 10 ** (ratio_db / 20)
        if kind == "later":
            paths = [Path(0.0, strong), Path(delay * timing.CHIP_S, weak)]
        else:
            paths = [Path(0.0, weak), Path(delay * timing.CHIP_S, strong)]
        flag = robust_flag(paths, settings)
        if flag is not None:
            return paths, delay, flag
    raise AssertionError(f"no {kind} path at {ratio_db} dB in {delays} chips clears the margin")


class MultipathPlayback(Playback):

    def stimulus_paths(self, config, paths):
        gen = self.gen
        built = frame.build_chips(config)
        lead = int(gen.integers(*LEAD_CHIPS))
        start_s = (lead + float(gen.uniform(0, 1))) * timing.CHIP_S
        extra = int(np.ceil(max(p.delay_s for p in paths) / timing.CHIP_S))
        tail = TAIL_CHIPS + extra
        tail += (-(lead + len(built.chips) + tail)) % LANES
        link = ChannelConfig(paths=paths, amplitude=AMPLITUDE, snr_db=SNR_DB,
                             carrier_phase=float(gen.uniform(0, 2 * np.pi)), adc_width=ADC_WIDTH,
                             seed=int(gen.integers(1 << 30)))
        i, q, _, _ = channel.transmit(built.chips, link, lead_in_chips=lead, tail_chips=tail, start_s=start_s)
        arrival = (start_s + built.rmarker * timing.CHIP_S) / timing.CHIP_S
        return Stimulus(config, i, q, arrival, 0.0, 0.0)


async def multipath_frames(dut, cases):
    """Each case (kind, MP_FRAC, MP_WIN, ratio in dB, delay range in chips) is one frame at 0 ppm.
    The flag of its record and of the fp status must be the rule's on the model receiver's CIR."""
    bench = MultipathPlayback(dut)
    bench.gen = np.random.default_rng(SEED)
    await bench.start(bench.frame_config())
    device = bench.device
    settings = await fp_settings(device)
    assert (settings["mp_frac"], settings["mp_win"]) == (64, 31), f"fp reset values {settings}"

    faults = []
    judged = 0
    for index, (kind, mp_frac, mp_win, ratio_db, delays) in enumerate(cases * REPEATS):
        bench.gen = np.random.default_rng([SEED, index])
        await set_fields(device, [(DEFS.UNIT_FP, FIELDS.FP_MP_FRAC_LSB, FIELDS.FP_MP_FRAC_W, mp_frac),
                                  (DEFS.UNIT_FP, FIELDS.FP_MP_WIN_LSB, FIELDS.FP_MP_WIN_W, mp_win)])
        settings = await fp_settings(device)
        paths, delay, expected = draw_paths(bench.gen, kind, ratio_db, delays, settings)
        config = bench.frame_config()
        stimulus = bench.stimulus_paths(config, paths)
        model = stimulus.model()
        model_tap, model_peak, model_flag = multipath_rule(model["h_pre"], settings)
        name = (f"frame {index}: {kind} path {delay} chips at {ratio_db:+.1f} dB, MP_FRAC {mp_frac} "
                f"({10 * np.log10(mp_frac / 256):+.2f} dB), MP_WIN {mp_win}")

        outcome = await bench.receive(stimulus)
        if outcome.status != "OK" or not outcome.payload_ok:
            faults.append(f"{name}: {outcome.describe()}")
            continue
        record = RxRecord(outcome.record)
        flag = record.flag(DEFS.RX_FLAG_MPATH)
        status_flag = bool(await device.read_status(DEFS.UNIT_FP, 0) >> FIELDS.FP_ST_MPATH_LSB & 1)
        dut._log.info("%s: MPATH %d (fp status %d), expected %d, model %d (first path %d, peak %d), record "
                      "first path %d, peak %d", name, flag, status_flag, expected, model_flag, model_tap,
                      model_peak, record.fp_tap, record.peak_tap)
        if model_flag != expected:
            dut._log.info("%s: the model receiver's CIR gives %d, not judged", name, model_flag)
            continue
        judged += 1
        if flag != expected or status_flag != expected:
            faults.append(f"{name}: MPATH {int(flag)} in the record, {int(status_flag)} in the fp status, "
                          f"expected {int(expected)}")
    count = len(cases) * REPEATS
    dut._log.info("%d of %d frames judged", judged, count)
    assert not faults, "; ".join(faults)
    assert judged >= count - REPEATS, f"only {judged} of {count} frames judged"


# the strongest path first and a later path around the programmed fraction

LATER_CASES = [("later", mp_frac, 31, 10 * np.log10(mp_frac / 256) + offset, (6, 20))
               for mp_frac in (64, 128) for offset in (-3.0, -1.5, 1.5, 2.0)]

# A path before the strongest that the leading-edge search takes as the first path puts the
# strongest in the multipath window, so the flag follows the first-path threshold (PF, reset
# 13/256 or -12.9 dB) and not MP_FRAC.
EARLIER_CASES = [
    ("earlier", 64, 31, -18.0, (6, 20)),
    ("earlier", 64, 31, -7.5, (6, 20)),
    ("earlier", 64, 31, -2.0, (6, 20)),
    ("earlier", 128, 31, -18.0, (6, 20)),
    ("earlier", 128, 31, -4.5, (6, 20)),
    ("earlier", 128, 31, -1.5, (6, 20)),
]

# MP_WIN ends the search: paths past its end leave the flag clear
WINDOW_CASES = [
    ("earlier", 64, 8, -3.0, (12, 20)),
    ("later", 64, 8, -1.0, (12, 20)),
    ("later", 128, 8, -1.0, (4, 6)),
    ("earlier", 128, 8, -3.0, (4, 6)),
]


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def multipath_later_path(dut):
    """A later path 3 and 1.5 dB under and 1.5 and 2 dB over MP_FRAC 64 and 128."""
    await multipath_frames(dut, LATER_CASES)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def multipath_earlier_path(dut):
    """An earlier path under and over the first-path threshold and under and over MP_FRAC."""
    await multipath_frames(dut, EARLIER_CASES)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def multipath_window_end(dut):
    """MP_WIN 8 with the second path inside and past the window."""
    await multipath_frames(dut, WINDOW_CASES)
