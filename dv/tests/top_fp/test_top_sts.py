import cocotb
import numpy as np

from fp_bench import PPM_MAX, STRONG_AMPLITUDE, TEN_CM, THIRTY_CM, Copy, FpPlayback, describe, sts_chk_name
from npl_model import rx as receiver
from npl_model.channel import Path
from npl_model.headers import DEFS

TIMEOUT_MS = 60
# per-pulse SNR of the directed frames, where acquisition and the payload are never in doubt
STRONG_SNR_DB = 20.0
FLAGGED = (DEFS.STS_CHK_FAIL, DEFS.STS_CHK_UNVERIFIED)
OFFSETS = [(0.0, 0.0), (PPM_MAX, -PPM_MAX), (-PPM_MAX, PPM_MAX)]


def clear():
    return [Path(0.0, 1.0)]


async def start(dut, seed, n_pre, n_sts, payload=b"\x00"):
    bench = FpPlayback(dut, seed)
    config = bench.frame_config(n_pre=n_pre, n_sts=n_sts, payload=payload)
    await bench.start(config)
    return bench


async def one_frame(bench, n_pre, n_sts, tx_ppm=0.0, rx_ppm=0.0, snr_db=STRONG_SNR_DB, paths=None, payload=b"\x00",
                    **options):
    config = bench.frame_config(n_pre=n_pre, n_sts=n_sts, payload=payload)
    stimulus = bench.stimulus_paths(config, paths or clear(), tx_ppm, rx_ppm, snr_db, amplitude=STRONG_AMPLITUDE,
                                    **options)
    outcome, rx = await bench.receive_frame(stimulus)
    bench.dut._log.info("%d-symbol preamble, %d STS symbols, %+.0f against %+.0f ppm, %.1f dB per pulse: %s", n_pre,
                        n_sts, tx_ppm, rx_ppm, snr_db, describe(outcome, rx))
    return stimulus, outcome, rx


def flag_faults(outcome, rx, name, allowed=FLAGGED):
    """A frame that the check must not pass: STS_CHK among allowed, with the STS_FAIL flag and
    status, and the timestamp never passed more than 30 cm early."""
    if rx is None:
        return [f"{name}: no RX record with the fixed words ({outcome.describe()})"]
    faults = []
    if rx.sts_chk not in allowed:
        faults.append(f"{name}: STS_CHK {sts_chk_name(rx)}")
    if not rx.sts_fail or outcome.record.status != DEFS.ST_STS_FAIL:
        faults.append(f"{name}: STS_FAIL flag {int(rx.sts_fail)}, status {outcome.status}")
    if rx.sts_chk == DEFS.STS_CHK_PASS and outcome.timestamp_error < -THIRTY_CM:
        faults.append(f"{name}: passed with the timestamp {outcome.timestamp_error} ticks early")
    return faults


def pass_faults(outcome, rx, name, tolerance=TEN_CM):
    if rx is None:
        return [f"{name}: no RX record with the fixed words ({outcome.describe()})"]
    faults = []
    if outcome.status != "OK" or rx.sts_chk != DEFS.STS_CHK_PASS or rx.sts_fail:
        faults.append(f"{name}: status {outcome.status}, STS_CHK {sts_chk_name(rx)}, STS_FAIL flag {int(rx.sts_fail)}")
    if abs(outcome.timestamp_error) > tolerance:
        faults.append(f"{name}: timestamp {outcome.timestamp_error} ticks from the true first path")
    return faults


# a copy 10 ns early with a wrong STS

async def early_copy(dut, count):
    """Faults of each of the first count frames of OFFSETS, played in order on one bench."""
    bench = await start(dut, 51, 16, 1)
    faults = []
    for tx_ppm, rx_ppm in OFFSETS[:count]:
        _, outcome, rx = await one_frame(bench, 16, 1, tx_ppm, rx_ppm, copy=Copy(level_db=0.0))
        faults.append(flag_faults(outcome, rx, f"{tx_ppm:+.0f} against {rx_ppm:+.0f} ppm"))
    return faults


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def early_copy_wrong_sts_0ppm(dut):
    """A copy of the frame 10 ns early and as strong as the genuine path, with a wrong STS, on the
    16-symbol format with one STS symbol at 0 ppm: flagged."""
    faults = await early_copy(dut, 1)
    assert not faults[0], "; ".join(faults[0])


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def early_copy_wrong_sts_40ppm(dut):
    """The same copy at +40 against -40 ppm both ways, played after the 0 ppm frame of
    early_copy_wrong_sts_0ppm, which is judged there: both frames flagged."""
    faults = sum((await early_copy(dut, 3))[1:], [])
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def early_copy_wrong_sts_long(dut):
    """The 10 ns early wrong-STS copy at 0 dB on a 64-symbol preamble with 8 and 16 STS symbols,
    where the joint search falls back to the preamble bank: flagged."""
    bench = await start(dut, 52, 64, 8)
    faults = []
    _, outcome, rx = await one_frame(bench, 64, 8, copy=Copy(level_db=0.0))
    faults += flag_faults(outcome, rx, "8 STS symbols")
    await bench.device.program_frame(bench.frame_config(n_pre=64, n_sts=16))
    _, outcome, rx = await one_frame(bench, 64, 16, copy=Copy(level_db=0.0))
    faults += flag_faults(outcome, rx, "16 STS symbols")
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def loud_copy_wrong_sts_fails(dut):
    """A wrong-STS copy 10 ns early and 10 dB over the genuine frame ends as FAIL, not UNVERIFIED: the
    genuine STS is strong enough for the check, and the ratio test fails at the copy's first path."""
    faults = []
    for seed, n_pre, n_sts in ((53, 64, 8), (54, 16, 1)):
        bench = await start(dut, seed, n_pre, n_sts)
        _, outcome, rx = await one_frame(bench, n_pre, n_sts, copy=Copy(level_db=10.0))
        faults += flag_faults(outcome, rx, f"{n_pre}/{n_sts} symbols", allowed=(DEFS.STS_CHK_FAIL,))
    assert not faults, "; ".join(faults)


# not verified

# The frames that the check cannot verify come at 0 dB per pulse, where the noise fills every
# converter bit and the STS bank has a true floor, on a 32-symbol preamble.
NOISY_SNR_DB = 0.0
NOISY_PREAMBLE = 32


# The STS bank is verifiable when its peak over the residue floor reaches PRESENT (reset value 15).
# The model's STS bank of the same samples decides what is expected. Within 1.5 dB of PRESENT the
# quantized bank may fall either way, so FAIL is also taken there. PASS is never taken.
PRESENT = 15.0
PRESENT_MARGIN_DB = 1.5
NOISE_START = 256
NOISE_LOG2 = 8


def sts_peak_over_floor(stimulus):
    h = stimulus.model()["h_sts"]
    power = np.abs(h) ** 2
    floors = receiver.residue_norm(receiver.residue_floors(power, NOISE_START, NOISE_LOG2))
    return float(np.max(power / floors[np.arange(len(power)) % 8]))


async def unverified(dut, seed, name, **options):
    bench = await start(dut, seed, NOISY_PREAMBLE, 1)
    stimulus, outcome, rx = await one_frame(bench, NOISY_PREAMBLE, 1, snr_db=NOISY_SNR_DB, **options)
    peak = sts_peak_over_floor(stimulus)
    certain = 10 * np.log10(PRESENT / peak) > PRESENT_MARGIN_DB
    dut._log.info("%s: model STS peak %.1f over its floor (PRESENT %.0f), %s", name, peak, PRESENT,
                  "UNVERIFIED expected" if certain else "FAIL or UNVERIFIED taken")
    allowed = (DEFS.STS_CHK_UNVERIFIED,) if certain else FLAGGED
    faults = flag_faults(outcome, rx, name, allowed=allowed)
    assert not faults, "; ".join(faults)


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def unverified_no_sts_energy(dut):
    """A frame whose STS field carries no pulses: the STS bank holds noise alone, whose peak stays
    under PRESENT, so the check is UNVERIFIED and flagged, never a pass."""
    await unverified(dut, 55, "STS field empty", blank_sts=True)


# The STS field sent 20 dB under the rest of the frame leaves one STS symbol about 1 dB of
# peak-to-noise in its bank.
WEAK_STS_DB = -20.0


@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def unverified_weak_sts(dut):
    """A genuine frame whose one STS symbol is too weak for the check: UNVERIFIED and flagged."""
    await unverified(dut, 56, "STS 20 dB under the frame", sts_gain_db=WEAK_STS_DB)


# line of sight with a short STS

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def line_of_sight_short_sts_pass(dut):
    """Line-of-sight frames whose STS is short against the preamble (64-symbol preamble with 8 and
    16 STS symbols, 16-symbol preamble with one) pass the check, with the timestamp within 10 cm."""
    faults = []
    for seed, n_pre, n_sts in ((57, 64, 8), (58, 64, 16), (59, 16, 1)):
        bench = await start(dut, seed, n_pre, n_sts)
        for tx_ppm, rx_ppm in OFFSETS[:2]:
            _, outcome, rx = await one_frame(bench, n_pre, n_sts, tx_ppm, rx_ppm)
            faults += pass_faults(outcome, rx, f"{n_pre}/{n_sts} symbols at {tx_ppm:+.0f} ppm")
    assert not faults, "; ".join(faults)


# record bound

@cocotb.test(timeout_time=TIMEOUT_MS, timeout_unit="ms")
async def no_payload_record(dut):
    """Frames with an empty payload, whose PHR ends soon after the STS, with one and with 16 STS
    symbols: the record carries the STS check of the frame (the top checker asserts its bound)."""
    faults = []
    for seed, n_sts in ((60, 1), (61, 16)):
        bench = await start(dut, seed, 16, n_sts, payload=b"")
        _, outcome, rx = await one_frame(bench, 16, n_sts, payload=b"")
        faults += pass_faults(outcome, rx, f"{n_sts} STS symbols, no payload")
        if rx is not None and rx.payload_length != 0:
            faults.append(f"{n_sts} STS symbols: payload length {rx.payload_length}")
    assert not faults, "; ".join(faults)
