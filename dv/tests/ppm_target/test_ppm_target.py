import os
import random

import cocotb
import numpy as np
from scipy import stats
from cocotb.triggers import ClockCycles, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from common.device import Device
from common.records import RxRecord
from npl_model import channel, crypto, frame, timing
from npl_model import rx as receiver
from npl_model.headers import DEFS, Defs

CIR_TAPS = int(os.environ.get("NPL_CIR_TAPS", "1016"))
ADC_WIDTH = int(os.environ.get("NPL_ADC_WIDTH", "6"))
FULL = os.environ.get("NPL_PPM_TARGET_FULL", "") == "1"
SEED = int(os.environ.get("NPL_PPM_TARGET_SEED", "0"))
TRACE = os.environ.get("NPL_PPM_TARGET_TRACE", "") == "1"

LANES = 8
SNR_DB = -10.0
AMPLITUDE = 4.0
PPM_MAX = 40.0
TARGET_PPM = 0.1
PPM_LSB = 2.0**-8
PREAMBLE_SYMBOLS = 64
PAYLOAD = b"\x5a\xc3"
LEAD_CHIPS = (256, 1024)
TAIL_CHIPS = 2048
ROOT_KEY = bytes.fromhex("3c4fcf098815f7aba6d2ae2816157e2b")
SESSION = 0
EPOCH = 0x00000101
RX_TIMEOUT_CYCLES = 12000
# a PHR decoded in error can announce 127 bytes, which keep the receiver in DATA this long
LONGEST_DATA_CYCLES = 16 * (44 + 2 * (8 * 127 + 16 + 6))
DEPTH = 16384

FIELDS = Defs(("npl_defs.vh", "npl_regs.vh", "npl_sfd_regs.vh", "npl_trk_regs.vh"))

# At -10 dB per pulse the noise in an empty SFD symbol reaches a quarter of the mean symbol
# energy on about one symbol in five, so two SFD symbols may differ from the pattern.
RX_SETTINGS = [
    (DEFS.UNIT_SFD, FIELDS.SFD_MAX_ERR_LSB, FIELDS.SFD_MAX_ERR_W, 2),
]

# The suite runs a reduced count. Its bound on the rms error over n frames is
# 0.1 x sqrt(q / n) ppm, with q the 99.9 % point of chi-square with n degrees of freedom,
# so a receiver whose errors are normal at exactly 0.1 ppm rms fails it one time in 1000
# (0.181 ppm for 8 frames). The full count is held to 0.1 ppm itself.
TRIALS = int(os.environ.get("NPL_PPM_TARGET_TRIALS", "200" if FULL else "8"))
CONFIDENCE = 0.999

# NPL_PPM_TARGET_FRAMES=FIRST:END plays only those trials, each with the stimulus that it has in a
# run of every trial, and writes one line a trial to frames.txt. scripts/ppm_merge.py judges the
# lines of several such runs together.
FRAMES = os.environ.get("NPL_PPM_TARGET_FRAMES", "")
FIRST, END = (int(v) for v in FRAMES.split(":")) if FRAMES else (0, TRIALS)


def reduced_bound(frames):
    return TARGET_PPM * float(np.sqrt(stats.chi2.ppf(CONFIDENCE, frames) / frames))


class PlaybackBench:
    def __init__(self, dut, preamble=PREAMBLE_SYMBOLS, settings=RX_SETTINGS, snr_db=SNR_DB, amplitude=AMPLITUDE,
                 gen_seed=None):
        self.dut = dut
        seed = random.getrandbits(32) + SEED if gen_seed is None else gen_seed
        dut._log.info("frame generator seed %d", seed)
        self.gen = np.random.default_rng(seed)
        self.device = Device(dut, "b")
        self.keys = crypto.kdf(ROOT_KEY, SESSION, EPOCH)
        self.counter = 0x100
        self.preamble = preamble
        self.settings = settings
        self.snr_db = snr_db
        self.amplitude = amplitude
        self.l_log2 = 2

    def frame_config(self):
        return frame.FrameConfig(k=127, l_log2=self.l_log2, n_pre=self.preamble, n_sfd=8, n_sts=1, cir_taps=CIR_TAPS,
                                 sts_key=self.keys.sts_key, upper96=self.keys.upper96,
                                 sts_counter=self.counter, payload=PAYLOAD)

    async def start(self):
        dut = self.dut
        dut.load.value = 0
        dut.start.value = 0
        dut.length.value = 0
        dut.rst_b_n.value = 1
        await Timer(4, unit="ns")
        await self.device.hardware_reset()
        device = self.device
        assert await device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
        await device.program_frame(self.frame_config())
        for unit, lsb, width, value in self.settings:
            address = DEFS.UNIT_BASE + unit * DEFS.UNIT_STRIDE + 4 * (lsb // 32)
            mask = ((1 << width) - 1) << (lsb % 32)
            word = await device.apb.read(address)
            await device.apb.write(address, (word & ~mask) | (value << (lsb % 32)))
        await device.load_root_key(ROOT_KEY)
        await device.derive(SESSION, EPOCH)
        await device.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_RX_DONE)

    def draw(self):
        """Lead-in, sampling phase, carrier phase and noise seed of the next frame."""
        lead = int(self.gen.integers(*LEAD_CHIPS))
        fraction = float(self.gen.uniform(0, 1))
        phase = float(self.gen.uniform(0, 2 * np.pi))
        seed = int(self.gen.integers(1 << 30))
        return lead, fraction, phase, seed

    def skip(self):
        """Draw a frame without playing it, so the frames after it keep their stimulus."""
        self.draw()
        self.counter += 4

    def samples(self, chips, ppm, rx_ppm=0.0):
        """Received samples of one frame after a noise lead-in, and where the frame starts."""
        lead, fraction, phase, seed = self.draw()
        self.lead = lead
        config = channel.ChannelConfig(amplitude=self.amplitude, snr_db=self.snr_db, tx_ppm=ppm, rx_ppm=rx_ppm,
                                       carrier_phase=phase, adc_width=ADC_WIDTH, seed=seed)
        tail = TAIL_CHIPS + (-(lead + len(chips) + TAIL_CHIPS)) % LANES
        i, q, _, _ = channel.transmit(chips, config, lead_in_chips=lead, tail_chips=tail,
                                      start_s=(lead + fraction) * timing.CHIP_S)
        return i, q

    def write_samples(self, i, q):
        cycles = len(i) // LANES
        assert cycles <= DEPTH, f"{cycles} cycles do not fit the sample memory"
        mask = (1 << ADC_WIDTH) - 1
        rail = LANES * ADC_WIDTH
        digits = (2 * rail + 3) // 4
        weights = np.array([1 << (ADC_WIDTH * j) for j in range(LANES)], dtype=object)
        i_words = (np.asarray(i).reshape(cycles, LANES) & mask).astype(object) @ weights
        q_words = (np.asarray(q).reshape(cycles, LANES) & mask).astype(object) @ weights
        with open("samples.hex", "w") as handle:
            for i_word, q_word in zip(i_words, q_words):
                handle.write(f"{(q_word << rail) | i_word:0{digits}x}\n")
        return cycles

    async def receive(self, i, q):
        """Play one frame into an armed receive. Returns its RX record, and the status words of a
        receive that had to be aborted."""
        dut = self.dut
        device = self.device
        cycles = self.write_samples(i, q)
        dut.load.value = 1
        await RisingEdge(dut.clk_b)
        dut.load.value = 0
        dut.length.value = cycles - 1

        await device.arm_rx(SESSION, self.counter, RX_TIMEOUT_CYCLES)
        dut.start.value = 1
        await RisingEdge(dut.clk_b)
        dut.start.value = 0
        self.start_ns = get_sim_time("ns")

        # wait on the interrupt alone, so no Python runs while the samples play
        hung = None
        if not int(dut.irq_b.value):
            window = cycles + RX_TIMEOUT_CYCLES + LONGEST_DATA_CYCLES
            await First(RisingEdge(dut.irq_b), Timer(16 * window, unit="ns"))
        if not int(dut.irq_b.value):
            hung = [await device.read_status(unit, 0) for unit in (DEFS.UNIT_RRC, DEFS.UNIT_SFD, DEFS.UNIT_TRK)]
            await device.command(DEFS.CMD_ABORT)
            await First(RisingEdge(dut.irq_b), Timer(16 * 1000, unit="ns"))
            assert int(dut.irq_b.value), "no RX_DONE interrupt after an abort"
        await device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_RX_DONE)
        record = None
        for _ in range(8):
            found = [r for r in await device.drain() if r.type == DEFS.RTYPE_RX]
            if found:
                record = found[0]
                break
            await ClockCycles(dut.clk_b, 16)
        assert record is not None, "RX_DONE without an RX record"
        if int(dut.running.value):
            await RisingEdge(dut.done)
        self.counter += 4
        return record, hung


async def trace(bench, name, signal):
    """Log each rising edge of an internal strobe, in preamble symbols from the start of the frame."""
    while True:
        await RisingEdge(signal)
        cycles = (get_sim_time("ns") - bench.start_ns) / 16.0 - bench.lead / LANES
        bench.dut._log.info("  %s at symbol %.1f", name, cycles / (127 * 4 / LANES))


# The full-fit flag of a record is expected from the lock time. A fit takes up to 8 fine-stage z_k and
# every committed symbol from the lock to the SFD, so a lock this many symbols or more before the end of a
# 64-symbol preamble must give a full fit, and one this many or fewer must not. Locks in between depend
# on how many symbols were classified 0 and are not checked.
FIT_SURE_MARGIN = 6


class LockWatch:
    """Time of the last lock of the receive in progress, in preamble symbols from the start of the frame."""

    def __init__(self, bench, signal):
        self.bench = bench
        self.signal = signal
        self.symbol = None
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.signal)
            cycles = (get_sim_time("ns") - self.bench.start_ns) / 16.0 - self.bench.lead / LANES
            self.symbol = cycles / (127 * 4 / LANES)


@cocotb.test(timeout_time=4000, timeout_unit="sec")
async def clock_offset_target(dut):
    """Clock-offset error over a 64-symbol preamble at -10 dB per pulse and random sampling phase. Even
    trials put the receiver at 0 ppm and the transmitter at a random offset in [-40, +40] ppm, odd trials
    one end at +40 ppm and the other at -40 ppm, in turn."""
    bench = PlaybackBench(dut)
    await bench.start()
    if TRACE:
        top = dut.u_b
        for name, signal in (("detection", top.acq_det), ("coarse", top.u_trk.u_est.lock_req),
                             ("lock", top.trk_lock), ("sfd", top.sfd_sfd_det),
                             ("timeout", top.u_sfd.timed_out), ("loss", top.u_sfd.lost),
                             ("evaluation", top.u_acq.u_eval.eval_done),
                             ("found", top.u_acq.u_eval.found)):
            cocotb.start_soon(trace(bench, name, signal))
    tracker = await bench.device.apb.read(DEFS.UNIT_BASE + DEFS.UNIT_TRK * DEFS.UNIT_STRIDE)
    assert tracker >> FIELDS.TRK_LS_EN & 1, "the least-squares fit is off"
    fit_min = (tracker >> FIELDS.TRK_FIT_MIN_LSB) & ((1 << FIELDS.TRK_FIT_MIN_W) - 1)
    watch = LockWatch(bench, dut.u_b.trk_lock)
    errors = []
    full_errors = []
    lost = []
    hung = []
    wrong_flags = []
    lines = open("frames.txt", "w")
    for trial in range(END):
        ppm = float(bench.gen.uniform(-PPM_MAX, PPM_MAX))
        if trial < FIRST:
            bench.skip()
            continue
        # the corner trials keep the draw, so every trial has the same stimulus in any split of the run
        tx_ppm, rx_ppm = ppm, 0.0
        if trial % 2:
            tx_ppm, rx_ppm = (PPM_MAX, -PPM_MAX) if trial // 2 % 2 == 0 else (-PPM_MAX, PPM_MAX)
            ppm = (tx_ppm - rx_ppm) / (1 + rx_ppm * 1e-6)
        config = bench.frame_config()
        i, q = bench.samples(frame.build_chips(config).chips, tx_ppm, rx_ppm)
        watch.symbol = None
        record, stuck = await bench.receive(i, q)
        if stuck is not None:
            hung.append((trial, ppm))
            print(trial, f"{ppm:+.6f}", "nan", "STUCK", 0, file=lines, flush=True)
            dut._log.info("trial %d at %+.3f ppm: no record by the end of the window, aborted (rrc status "
                          "%#010x, sfd status %#010x, trk status %#010x)", trial, ppm, *stuck)
            continue
        if record.length == 0:
            lost.append((trial, ppm, record.status_name))
            print(trial, f"{ppm:+.6f}", "nan", record.status_name, 0, file=lines, flush=True)
            tracker = await bench.device.read_status(DEFS.UNIT_TRK, 0)
            receiver = await bench.device.read_status(DEFS.UNIT_SFD, 0)
            dut._log.info("trial %d at %+.3f ppm: %s record without a ppm estimate (trk status %#010x, "
                          "sfd status %#010x)", trial, ppm, record.status_name, tracker, receiver)
            continue
        rx = RxRecord(record)
        estimate = rx.ppm_raw * PPM_LSB
        errors.append(estimate - ppm)
        print(trial, f"{ppm:+.6f}", f"{estimate:+.6f}", record.status_name, int(rx.fit_full), file=lines, flush=True)
        if rx.fit_full:
            full_errors.append(estimate - ppm)
        # symbols from the lock to the end of the preamble, less the fine stage that the fit also takes
        left = None if watch.symbol is None else PREAMBLE_SYMBOLS - watch.symbol
        if left is not None and (left >= fit_min + FIT_SURE_MARGIN and not rx.fit_full or
                                 left <= fit_min - 8 - FIT_SURE_MARGIN and rx.fit_full):
            wrong_flags.append((trial, round(left, 1), rx.fit_full))
        classes = await bench.device.read_status(DEFS.UNIT_SFD, 3)
        dut._log.info("trial %d: true %+.4f ppm, estimate %+.4f ppm, error %+.4f ppm, status %s, %s, lock %.1f "
                      "symbols before the SFD, symbols classified %d +1, %d -1, %d 0", trial, ppm, estimate,
                      estimate - ppm, record.status_name, "full fit" if rx.fit_full else "no full fit",
                      float("nan") if left is None else left, classes & 0xFF, (classes >> 8) & 0xFF,
                      (classes >> 16) & 0xFF)

    lines.close()
    errors = np.array(errors)
    rms = float(np.sqrt(np.mean(errors**2))) if len(errors) else float("nan")
    dut._log.info("clock offset error %.4f ppm rms over %d frames (mean %+.4f, standard deviation %.4f, "
                  "largest %.4f), %d frames without an estimate, %d receives without a record", rms, len(errors),
                  float(np.mean(errors)), float(np.std(errors)), float(np.max(np.abs(errors), initial=0.0)), len(lost), len(hung))
    full_rms = float(np.sqrt(np.mean(np.square(full_errors)))) if full_errors else float("nan")
    dut._log.info("%d of %d frames without the full-fit flag; over the %d flagged full, %.4f ppm rms", 
                  len(errors) - len(full_errors), len(errors), len(full_errors), full_rms)
    bound = TARGET_PPM if FULL else reduced_bound(max(len(errors), 1))
    assert not wrong_flags, f"full-fit flag against the lock time (trial, symbols left, flag): {wrong_flags}"
    assert not lost and not hung and rms < bound, (
        f"clock offset error {rms:.4f} ppm rms over {len(errors)} frames against a bound of {bound:.3f} ppm, "
        f"{len(lost)} of {END - FIRST} frames without an estimate, {len(hung)} receives without a record")


# Frames of clock_offset_target that were lost or far off, replayed alone. TARGET_SEED is the frame
# generator seed that clock_offset_target logs with NPL_PPM_TARGET_SEED at 0. Each replay checks the
# true offset of its frame against the one logged in the run where it failed, so that a change in
# the draws fails the test instead of replaying another frame.
TARGET_SEED = 1169721000


async def replay(dut, seed, trial, logged_ppm):
    bench = PlaybackBench(dut, gen_seed=TARGET_SEED + seed)
    await bench.start()
    if TRACE:
        top = dut.u_b
        for name, signal in (("detection", top.acq_det), ("coarse", top.u_trk.u_est.lock_req),
                             ("lock", top.trk_lock), ("sfd", top.sfd_sfd_det), ("timeout", top.u_sfd.timed_out),
                             ("loss", top.u_sfd.lost), ("correction", top.u_trk.u_est.adjust_vld),
                             ("slip", top.trk_slip)):
            cocotb.start_soon(trace(bench, name, signal))
    for _ in range(trial):
        bench.gen.uniform(-PPM_MAX, PPM_MAX)
        bench.skip()
    ppm = float(bench.gen.uniform(-PPM_MAX, PPM_MAX))
    assert abs(ppm - logged_ppm) < 1e-6, f"trial {trial} of seed {seed} is drawn at {ppm:+.6f} ppm"
    config = bench.frame_config()
    i, q = bench.samples(frame.build_chips(config).chips, ppm)
    model = receiver.receive(np.asarray(i) + 1j * np.asarray(q), config)
    record, stuck = await bench.receive(i, q)
    assert stuck is None, "no record by the end of the window"
    assert record.length != 0, f"{record.status_name} record without a ppm estimate"
    rx = RxRecord(record)
    error = rx.ppm_raw * PPM_LSB - ppm
    bound = reduced_bound(1)
    dut._log.info("true %+.4f ppm, error %+.4f ppm, status %s; model receiver error %+.4f ppm, payload %s", ppm,
                  error, record.status_name, model["ppm"] - ppm, "right" if model["crc_ok"] else "wrong")
    assert abs(error) < bound, f"clock offset error {error:+.4f} ppm against {bound:.3f} ppm"
    # The payload is judged only where the model receiver decodes it from the same samples. The STS
    # check of one STS symbol at -10 dB per pulse is the subject of the first-path benches, so its
    # flag is logged here and not judged.
    sts_check = (rx.word(2) >> DEFS.RX_STS_CHK_LSB) & 3
    dut._log.info("STS check outcome %d, estimate source %d", sts_check, (rx.word(2) >> DEFS.RX_PPM_SRC_LSB) & 3)
    if model["crc_ok"] and model["payload"] == PAYLOAD:
        assert record.status_name in ("OK", "STS_FAIL") and rx.payload == PAYLOAD, f"status {record.status_name}"


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def lost_after_lock_seed300_trial15(dut):
    """-22.5 ppm: locked normally, then ended NO_FRAME without matching the SFD."""
    await replay(dut, 300, 15, -22.488287)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def no_frame_seed0_trial85(dut):
    """-34.7 ppm: NO_FRAME in the full run of make ppm-target."""
    await replay(dut, 0, 85, -34.740487)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def phr_error_seed100_trial18(dut):
    """-29.9 ppm: SFD matched, then PHR_ERROR with the estimate 0.48 ppm off."""
    await replay(dut, 100, 18, -29.909218)


# Short preambles at the SNR of the top-level tests, with the reset settings. At least 99 % of
# such frames must reach their SFD and report a timestamp. The reduced count of 4 frames, one of
# each kind of offset pair, allows no loss, which a receiver that loses exactly 1 % of them fails
# with probability 3.9 %.
SHORT_FRAMES = int(os.environ.get("NPL_SHORT_FRAMES", "200" if FULL else "4"))
SHORT_SNR_DB = 20.0
SHORT_AMPLITUDE = 6.0


@cocotb.test(timeout_time=4000, timeout_unit="sec")
async def short_preamble_frames(dut):
    """16-symbol preambles at 20 dB per pulse with the reset settings, one end at up to +40 ppm and
    the other at up to -40 ppm: the share of frames that report a timestamp."""
    bench = PlaybackBench(dut, preamble=16, settings=[], snr_db=SHORT_SNR_DB, amplitude=SHORT_AMPLITUDE)
    await bench.start()
    if TRACE:
        top = dut.u_b
        for name, signal in (("detection", top.acq_det), ("coarse", top.u_trk.u_est.lock_req),
                             ("lock", top.trk_lock), ("sfd", top.sfd_sfd_det), ("timeout", top.u_sfd.timed_out)):
            cocotb.start_soon(trace(bench, name, signal))
    lost = []
    for trial in range(SHORT_FRAMES):
        tx_ppm = float(bench.gen.uniform(-PPM_MAX, PPM_MAX))
        rx_ppm = float(bench.gen.uniform(-PPM_MAX, PPM_MAX))
        if trial % 4 < 2:
            tx_ppm, rx_ppm = (PPM_MAX, -PPM_MAX) if trial % 2 == 0 else (-PPM_MAX, PPM_MAX)
        config = bench.frame_config()
        i, q = bench.samples(frame.build_chips(config).chips, tx_ppm, rx_ppm)
        record, stuck = await bench.receive(i, q)
        status = "no record" if stuck is not None else record.status_name
        if stuck is not None or record.length == 0:
            lost.append((trial, tx_ppm, rx_ppm, status))
        dut._log.info("frame %d at %+.1f against %+.1f ppm: %s", trial, tx_ppm, rx_ppm, status)
    dut._log.info("%d of %d frames without a timestamp", len(lost), SHORT_FRAMES)
    # the reduced count of the suite allows no loss, the full count 1 %
    allowed = SHORT_FRAMES // 100 if FULL else 0
    assert len(lost) <= allowed, f"{len(lost)} of {SHORT_FRAMES} frames without a timestamp: {lost}"


# Lock with the 1016-sample preamble symbol (K = 127, L = 8) and the reset preamble of 64 symbols at the
# corner of the offset range. The search takes half-code segments there, and the realigner slips twice
# as often a symbol as at P = 508. The suite takes one frame of each sign.
LONG_FRAMES = int(os.environ.get("NPL_LONG_FRAMES", "4" if FULL else "2"))
LONG_SNR_DB = 0.0


@cocotb.test(timeout_time=4000, timeout_unit="sec")
async def long_symbol_lock(dut):
    """P = 1016 frames at 0 dB per pulse, one end at +40 ppm and the other at -40 ppm: every frame locks,
    reaches its SFD and reports the clock offset within 0.5 ppm."""
    bench = PlaybackBench(dut, preamble=64, settings=[], snr_db=LONG_SNR_DB)
    bench.l_log2 = 3
    await bench.start()
    failures = []
    for trial in range(LONG_FRAMES):
        tx_ppm, rx_ppm = (PPM_MAX, -PPM_MAX) if trial % 2 == 0 else (-PPM_MAX, PPM_MAX)
        config = bench.frame_config()
        i, q = bench.samples(frame.build_chips(config).chips, tx_ppm, rx_ppm)
        record, stuck = await bench.receive(i, q)
        if stuck is not None or record.length == 0:
            failures.append(f"frame {trial}: {'no record' if stuck is not None else record.status_name}")
            continue
        true_ppm = (tx_ppm - rx_ppm) / (1 + rx_ppm * 1e-6)
        estimate = RxRecord(record).ppm_raw * PPM_LSB
        dut._log.info("frame %d at %+.0f against %+.0f ppm: %s, estimate %+.3f ppm, error %+.3f ppm", trial, tx_ppm,
                      rx_ppm, record.status_name, estimate, estimate - true_ppm)
        if abs(estimate - true_ppm) > 0.5:
            failures.append(f"frame {trial}: clock offset {estimate:+.3f} ppm against {true_ppm:+.3f} ppm")
    assert not failures, "; ".join(failures)
