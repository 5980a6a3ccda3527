import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from codec_ref import frame_bits
from npl_model import codec, rx
from test_pay import (KI_LSB, KP_LSB, LANES, MF_W, SHIFT, TRACK, TurningChannel, collect_soft, load_fingers, pack,
                      read_buffer, receive, start)

PH_IDLE = 0
PH_ACCUM = 3
PH_STS = 4
PH_GAP = 5
PREAMBLE_TAPS = 124
# cycles from the start of the STS phase to the fingers, as the preamble run of the default build takes
FINGERS_AT = 200


class StsChannel(TurningChannel):
    """Paths at whole taps of the STS symbol (the data sees them modulo 128), whose carrier turns at a
    fixed rate in chips from a start phase. An STS symbol carries the data's path amplitude times
    taps / 128, as S pulses against 16, at the phase of its centre."""

    def __init__(self, taps, fingers, noise, turn_per_sts, degrees, low=16, high=100, wrong=False, first_tap=None):
        super().__init__(fingers, noise, 0.0, degrees)
        self.taps = sorted(random.sample(range(low, high), fingers))
        if first_tap is not None:
            self.taps[0] = first_tap
        self.lags = [tap % 128 for tap in self.taps]
        self.length = taps
        self.turn_per_chip = turn_per_sts / taps
        self.start_phase = degrees / 360
        self.wrong = wrong
        self.sts_sent = []
        self.offset = 0

    def sts_symbol(self, index):
        phase = self.start_phase + self.turn_per_chip * (index + 0.5) * self.length
        if self.wrong:
            phase = self.rng.uniform()
        rotation = np.exp(2j * np.pi * phase)
        samples = self.noise * (self.rng.standard_normal(self.length) + 1j * self.rng.standard_normal(self.length))
        for tap, gain in zip(self.taps, self.gains):
            samples[(tap + self.offset) % self.length] += self.amplitude * self.length / 128 * gain * rotation
        real, imag = np.round(samples.real).astype(int), np.round(samples.imag).astype(int)
        self.sts_sent.append((index, real, imag))
        return real, imag

    def start_data(self, n_sts):
        """Phase and turn of the data, whose symbol d is centred (n_sts + 1) STS symbols and 128 d + 64
        chips after the RMARKER."""
        self.phase = self.start_phase + self.turn_per_chip * ((n_sts + 1) * self.length + 64)
        self.turn = self.turn_per_chip * 128
        self.sent = []

    def symbol(self, coded_bit):
        if not self.offset:
            return super().symbol(coded_bit)
        saved = self.lags
        self.lags = [(lag + self.offset) % 128 for lag in saved]
        values = super().symbol(coded_bit)
        self.lags = saved
        return values

    def model_start(self, first, last):
        """Start phase that the filter gives on the STS symbols first to last."""
        wi = [w[0] for w in self.weights]
        wq = [w[1] for w in self.weights]
        start = rx.StsStart()
        for index, real, imag in self.sts_sent:
            if first <= index <= last:
                start.step(rx.sts_angle(*rx.rake_sums_fixed(real, imag, self.taps, wi, wq, self.offset,
                                                             period=self.length, wrap=False)))
        return start

    def expected_soft(self, kp, ki, theta=0):
        loop = rx.PhaseLoop(kp, ki, SHIFT, theta)
        wi = [w[0] for w in self.weights]
        wq = [w[1] for w in self.weights]
        return [loop.step(*rx.rake_sums_fixed(real, imag, self.lags, wi, wq, self.offset))[0]
                for real, imag in self.sent]


async def drive_word(dut, phase, tap, real=None, imag=None, fingers=None):
    await FallingEdge(dut.clk)
    dut.sfd_phase.value = phase
    dut.acq_mf_vld.value = 1
    dut.acq_mf_tap.value = tap
    dut.sfd_data_sym.value = 0
    dut.acq_mf_i.value = 0 if real is None else pack(real[tap:tap + LANES], MF_W)
    dut.acq_mf_q.value = 0 if imag is None else pack(imag[tap:tap + LANES], MF_W)
    dut.fp_rake_vld.value = 0
    if fingers is not None:
        dut.fp_rake_n.value = len(fingers.taps)
        dut.fp_rake_tap.value = pack(fingers.taps, 10)
        dut.fp_rake_wi.value = pack([w[0] for w in fingers.weights], 8)
        dut.fp_rake_wq.value = pack([w[1] for w in fingers.weights], 8)
        dut.fp_rake_vld.value = 1


async def play_sts(dut, channel, n_sts, fingers_at=FINGERS_AT):
    """The STS phase as the SFD unit and the matched filter give it: preamble words still in flight,
    windows that began inside the SFD, then the STS symbols, the last one in GAP. The fingers come
    fingers_at cycles into the STS phase. Returns the index of the first STS symbol opened after the
    load."""
    cycle = 0
    loaded_before = None
    words = [((PREAMBLE_TAPS - 16 + 8 * k) % PREAMBLE_TAPS, None) for k in range(4)]
    words += [(channel.length - 8 * k, None) for k in range(6, 0, -1)]
    for index in range(n_sts):
        real, imag = channel.sts_symbol(index)
        words += [(8 * k, (index, real, imag)) for k in range(channel.length // LANES)]
    for tap, content in words:
        load = channel if cycle == fingers_at else None
        if content is None:
            await drive_word(dut, PH_STS, tap, fingers=load)
        else:
            index, real, imag = content
            phase = PH_GAP if index == n_sts - 1 else PH_STS
            if tap == 0 and loaded_before is None and cycle > fingers_at:
                loaded_before = index
            await drive_word(dut, phase, tap, real, imag, fingers=load)
        cycle += 1
    await FallingEdge(dut.clk)
    dut.fp_rake_vld.value = 0
    dut.acq_mf_vld.value = 0
    await ReadOnly()
    return loaded_before


async def receive_sts(dut, channel, n_sts, payload, kp=rx.LOOP_KP, ki=rx.LOOP_KI, track=False, fingers_at=FINGERS_AT):
    """One frame from the STS on. Returns the decode result, the rake's theta at the end of the STS,
    the model's filter and the model's soft bits, after checking the soft bits against the model."""
    dut.cfg.value = (SHIFT << 32) | (kp << KP_LSB) | (ki << KI_LSB) | (TRACK if track else 0)
    soft = []
    monitor = cocotb.start_soon(collect_soft(dut, soft))
    opened = await play_sts(dut, channel, n_sts, fingers_at)
    theta = int(dut.u_rake.theta_q.value)
    first = n_sts if opened is None else opened + 1
    model = channel.model_start(first, n_sts - 2)
    cocotb.log.info("STS start: rake theta %#x, model %#x (taken %s, %d symbols from %d)", theta, model.start(), model.taken, model.symbols, first)
    channel.start_data(n_sts)
    coded = frame_bits(payload)
    result = await receive(dut, coded, channel, lead=2)
    monitor.cancel()
    expected = channel.expected_soft(kp, ki, model.start() if kp else 0)
    mismatch = [n for n, (a, b) in enumerate(zip(soft, expected)) if a != b]
    assert len(soft) == len(coded) and not mismatch, (
        f"{len(soft)} soft bits for {len(coded)} symbols, first differences from the model at {mismatch[:8]}")
    return result, theta, model, expected


STS_START_BIT = 4


def check_frame(dut, result, payload, expected, sts_start):
    _, model_payload, model_crc = codec.decode_frame(np.array(expected, dtype=float))
    assert model_crc and model_payload == payload, "the model loses the frame"
    assert result["phr"] == (len(payload), 1, len(payload)), result
    assert result["done"] == 1, result
    flag = int(dut.pay_stat.value) >> STS_START_BIT & 1
    assert flag == int(sts_start), f"STS_START {flag}"


def turn_for(start_degrees, data_degrees, n_sts):
    """STS turn a symbol that takes the carrier from start_degrees at the RMARKER to data_degrees at the
    first data symbol."""
    return (data_degrees - start_degrees) / 360 / (n_sts + 1.06)


@cocotb.test()
async def test_sts_start_long_sts(dut):
    """A long STS after which the data start 150 degrees and more off the preamble cir, as a short
    preamble at P = 124 leaves them, decodes from the phase that the rake measured on the STS, on the
    STS symbols of both builds."""
    await start(dut)
    for taps, n_sts, data_degrees in ((1016, 40, 150.0), (512, 60, -160.0), (1016, 24, 200.0)):
        channel = StsChannel(taps, random.randint(2, 16), 200.0, turn_for(10.0, data_degrees, n_sts), 10.0,
                             low=16, high=200)
        payload = bytes(random.getrandbits(8) for _ in range(20))
        result, theta, model, expected = await receive_sts(dut, channel, n_sts, payload)
        assert model.taken and theta == model.start(), (
            f"theta {theta:#x} at the end of the STS, the model's start {model.start():#x}")
        check_frame(dut, result, payload, expected, True)
        assert (await read_buffer(dut))[:20] == payload


@cocotb.test()
async def test_sts_start_after_slip(dut):
    """With TRACK set, a slip before the STS moves the STS capture by the same chip as the data, and
    the finger at tap 0, whose lag then lies before the STS symbol, is left out of the STS sums, also
    when its capture registers still hold the data of the frame before."""
    await start(dut)
    for _ in range(2):
        await FallingEdge(dut.clk)
        dut.sfd_phase.value = PH_ACCUM
        for _ in range(4):
            dut.sfd_commit_vld.value = 1
            dut.sfd_commit.value = 1
            await FallingEdge(dut.clk)
            dut.sfd_commit_vld.value = 0
            for _ in range(15):
                await FallingEdge(dut.clk)
        dut.trk_slip.value = 1
        dut.trk_slip_dir.value = 1
        await FallingEdge(dut.clk)
        dut.trk_slip.value = 0
        dut.trk_slip_dir.value = 0
        channel = StsChannel(1016, 6, 200.0, turn_for(0.0, 170.0, 32), 0.0, low=20, high=60, first_tap=0)
        channel.offset = -1
        payload = bytes(random.getrandbits(8) for _ in range(8))
        result, theta, model, expected = await receive_sts(dut, channel, 32, payload, track=True)
        assert model.taken and theta == model.start(), f"theta {theta:#x}, the model's start {model.start():#x}"
        check_frame(dut, result, payload, expected, True)


@cocotb.test()
async def test_sts_start_late_fingers(dut):
    """Fingers that come in STS symbol 5 leave the STS symbols up to 6 out of the filter."""
    await start(dut)
    channel = StsChannel(512, 4, 200.0, turn_for(-20.0, 120.0, 40), -20.0)
    payload = bytes(random.getrandbits(8) for _ in range(4))
    result, theta, model, expected = await receive_sts(dut, channel, 40, payload, fingers_at=5 * 64 + 30 + 10)
    assert model.symbols == 40 - 2 - 7 + 1 and theta == model.start(), (
        f"{model.symbols} symbols in the model, theta {theta:#x} against {model.start():#x}")
    check_frame(dut, result, payload, expected, True)


@cocotb.test()
async def test_sts_short_or_wrong_keeps_cir_phase(dut):
    """An STS of 10 symbols, under the 8 that the filter needs, and an STS of random phase (a wrong
    key) leave the data loop to start at the preamble cir's phase."""
    await start(dut)
    for n_sts, wrong in ((10, False), (48, True)):
        channel = StsChannel(1016, 5, 200.0, turn_for(10.0, 50.0, n_sts), 10.0, wrong=wrong)
        payload = bytes(random.getrandbits(8) for _ in range(6))
        result, theta, model, expected = await receive_sts(dut, channel, n_sts, payload)
        assert not model.taken and theta == 0, f"theta {theta:#x} at the end of the STS"
        check_frame(dut, result, payload, expected, False)


@cocotb.test()
async def test_sts_loop_off_plain_rake(dut):
    """KP 0 gives the plain rake sums after an STS, bit for bit."""
    await start(dut)
    channel = StsChannel(1016, 8, 200.0, turn_for(0.0, 30.0, 20), 0.0)
    payload = bytes(random.getrandbits(8) for _ in range(6))
    result, theta, model, expected = await receive_sts(dut, channel, 20, payload, kp=0, ki=rx.LOOP_KI)
    assert model.taken and theta == 0, f"theta {theta:#x} with KP 0"
    check_frame(dut, result, payload, expected, False)


@cocotb.test()
async def test_sts_start_cleared(dut):
    """A frame whose STS start was taken, then a frame aborted inside its STS, then frames without STS
    (N_sts 0, and one that enters DATA from IDLE): the last two start at zero."""
    await start(dut)
    channel = StsChannel(1016, 4, 200.0, turn_for(0.0, 160.0, 30), 0.0)
    payload = bytes(random.getrandbits(8) for _ in range(5))
    result, theta, model, expected = await receive_sts(dut, channel, 30, payload)
    assert model.taken and theta == model.start()
    check_frame(dut, result, payload, expected, True)

    aborted = StsChannel(1016, 4, 200.0, turn_for(0.0, 90.0, 30), 0.0)
    cocotb.start_soon(abort_at(dut, FINGERS_AT + 14 * 127))
    await play_sts(dut, aborted, 30)
    await FallingEdge(dut.clk)
    dut.sfd_phase.value = PH_IDLE
    for _ in range(4):
        await FallingEdge(dut.clk)

    for n_sts in (0, None):
        channel = StsChannel(1016, 4, 200.0, 0.0, 40.0)
        payload = bytes(random.getrandbits(8) for _ in range(5))
        soft = []
        monitor = cocotb.start_soon(collect_soft(dut, soft))
        if n_sts is not None:
            await play_sts(dut, channel, n_sts, fingers_at=2)
        else:
            await load_fingers(dut, channel)
        await FallingEdge(dut.clk)
        await ReadOnly()
        theta = int(dut.u_rake.theta_q.value)
        channel.start_data(0)
        channel.phase = 40.0 / 360
        result = await receive(dut, frame_bits(payload), channel, lead=2)
        monitor.cancel()
        expected = channel.expected_soft(rx.LOOP_KP, rx.LOOP_KI)
        assert theta == 0 and soft == expected, f"theta {theta:#x}, soft bits {'equal' if soft == expected else 'differ'}"
        check_frame(dut, result, payload, expected, False)


async def abort_at(dut, cycles):
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rrc_abort.value = 1
    await FallingEdge(dut.clk)
    dut.rrc_abort.value = 0
