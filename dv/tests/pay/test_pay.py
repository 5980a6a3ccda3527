import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from codec_ref import frame_bits
from npl_model import codec, pulse, rx, timing

PH_IDLE = 0
PH_DATA = 6
LANES = 8
MF_W = 18
SYMBOL_CYCLES = 16
SHIFT = 16


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns", impl="gpi").start())
    for name in ("srst", "rrc_abort", "tx_pay_start", "tx_pay_rd", "hif_txbuf_rdata", "sfd_data_sym",
                 "acq_mf_vld", "acq_mf_i", "acq_mf_q", "acq_mf_tap", "fp_rake_vld", "fp_rake_n",
                 "fp_rake_tap", "fp_rake_wi", "fp_rake_wq", "rrc_pay_raddr", "rrc_msg_sel", "rrc_msg_len", "rrc_msg_rdata", "sfd_commit_vld",
                 "sfd_commit", "trk_slip", "trk_slip_dir", "trk_drift_rate"):
        getattr(dut, name).value = 0
    dut.sfd_phase.value = PH_IDLE
    dut.cfg.value = SHIFT << 32
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def transmit(dut, payload, pop_chance=1.0, abort_after=None):
    """Run the encoder with the transmitter's pops; return the coded bits and the last flags."""
    words = [0] * 32
    for index, byte in enumerate(payload):
        words[index // 4] |= byte << (8 * (index % 4))
    dut.cfg.value = (SHIFT << 32) | len(payload)
    await FallingEdge(dut.clk)
    dut.tx_pay_start.value = 1
    await FallingEdge(dut.clk)
    dut.tx_pay_start.value = 0
    bits = []
    lasts = []
    for cycle in range(20000):
        await FallingEdge(dut.clk)
        if abort_after is not None and len(bits) == abort_after:
            dut.rrc_abort.value = 1
            dut.tx_pay_rd.value = 0
            await FallingEdge(dut.clk)
            dut.rrc_abort.value = 0
            return bits, lasts
        dut.hif_txbuf_rdata.value = words[int(dut.pay_txbuf_addr.value)]
        ready = int(dut.pay_tx_rdy.value)
        pop = ready and random.random() < pop_chance
        dut.tx_pay_rd.value = int(pop)
        await ReadOnly()
        if pop:
            bits.append(int(dut.pay_tx_bit.value))
            lasts.append(int(dut.pay_tx_last.value))
        if not ready and bits:
            break
    await FallingEdge(dut.clk)
    dut.tx_pay_rd.value = 0
    return bits, lasts


@cocotb.test()
async def test_encoder_exact(dut):
    await start(dut)
    for length in (0, 1, 5, 127, random.randrange(2, 127)):
        payload = bytes(random.getrandbits(8) for _ in range(length))
        bits, lasts = await transmit(dut, payload, pop_chance=random.choice((1.0, 0.3)))
        expected = frame_bits(payload)
        mismatch = [i for i, (a, b) in enumerate(zip(bits, expected)) if a != b]
        assert bits == expected, f"length {length}: {len(bits)} of {len(expected)} bits, first differences {mismatch[:8]}"
        assert lasts == [0] * (len(expected) - 1) + [1]
        assert int(dut.pay_tx_rdy.value) == 0


@cocotb.test()
async def test_encoder_abort(dut):
    await start(dut)
    payload = bytes(random.getrandbits(8) for _ in range(20))
    await transmit(dut, payload, abort_after=100)
    assert int(dut.pay_tx_rdy.value) == 0
    bits, _ = await transmit(dut, payload)
    assert bits == frame_bits(payload)


class Channel:
    def __init__(self, fingers=3, noise=0.0):
        self.lags = sorted(random.sample(range(128), fingers))
        self.gains = [complex(*np.random.default_rng(random.getrandbits(32)).normal(size=2))
                      for _ in range(fingers)]
        scale = 100 / max(abs(g) for g in self.gains)
        self.gains = [g * scale / 100 for g in self.gains]
        self.weights = [(int(round(100 * g.real)), int(round(-100 * g.imag))) for g in self.gains]
        self.amplitude = 1500
        self.noise = noise
        self.rng = np.random.default_rng(random.getrandbits(32))

    def symbol(self, coded_bit):
        sign = 1 - 2 * coded_bit
        samples = self.noise * (self.rng.standard_normal(128) + 1j * self.rng.standard_normal(128))
        for lag, gain in zip(self.lags, self.gains):
            samples[lag] += sign * self.amplitude * gain
        return np.round(samples.real).astype(int), np.round(samples.imag).astype(int)


async def load_fingers(dut, channel):
    await FallingEdge(dut.clk)
    dut.fp_rake_n.value = len(channel.lags)
    dut.fp_rake_tap.value = pack(channel.lags, 10)
    dut.fp_rake_wi.value = pack([w[0] for w in channel.weights], 8)
    dut.fp_rake_wq.value = pack([w[1] for w in channel.weights], 8)
    dut.fp_rake_vld.value = 1
    await FallingEdge(dut.clk)
    dut.fp_rake_vld.value = 0


async def receive(dut, coded, channel, limit=None, srst_at=None, lead=0, mark_all=False):
    """Play data symbols on the matched-filter stream; return the phr and done observations. The
    DATA phase may start lead words ahead of the first symbol, and mark_all keeps marking symbols
    after the coded ones as the SFD unit does."""
    result = {"phr": None, "done": None}
    await FallingEdge(dut.clk)
    dut.sfd_phase.value = PH_DATA
    for step in range(SYMBOL_CYCLES - lead, SYMBOL_CYCLES):
        dut.acq_mf_vld.value = 1
        dut.acq_mf_tap.value = 8 * step
        dut.sfd_data_sym.value = 0
        dut.acq_mf_i.value = 0
        dut.acq_mf_q.value = 0
        await FallingEdge(dut.clk)
    symbols = list(coded)
    limit = limit or SYMBOL_CYCLES * (len(symbols) + 120)
    cycle = 0
    index = 0
    while cycle < limit:
        if index < len(symbols):
            real, imag = channel.symbol(symbols[index])
        else:
            real = imag = np.zeros(128, dtype=int)
        if srst_at is not None and index == srst_at:
            await FallingEdge(dut.clk)
            dut.srst.value = 1
            dut.sfd_phase.value = PH_IDLE
            dut.acq_mf_vld.value = 0
            for _ in range(16):
                await FallingEdge(dut.clk)
            dut.srst.value = 0
            break
        for step in range(SYMBOL_CYCLES):
            await FallingEdge(dut.clk)
            lags = slice(8 * step, 8 * step + 8)
            dut.acq_mf_vld.value = 1
            dut.acq_mf_tap.value = 8 * step
            dut.sfd_data_sym.value = int(mark_all or index < len(symbols))
            dut.acq_mf_i.value = pack(real[lags], MF_W)
            dut.acq_mf_q.value = pack(imag[lags], MF_W)
            await ReadOnly()
            if step == SYMBOL_CYCLES - 1 and index in (43, len(symbols) - 1):
                result[f"end{index}"] = cycle
            if int(dut.pay_rx_phr_vld.value):
                result["phr"] = (int(dut.pay_rx_phr.value), int(dut.pay_rx_phr_ok.value),
                                 int(dut.pay_rx_len.value))
                result["phr_latency"] = cycle - result.get("end43", cycle)
            if int(dut.pay_rx_done.value):
                result["done"] = int(dut.pay_rx_crc_ok.value)
                last_end = result.get(f"end{len(symbols) - 1}")
                result["done_latency"] = None if last_end is None else cycle - last_end
            cycle += 1
            if result["done"] is not None:
                break
        if result["done"] is not None:
            break
        index += 1
    await FallingEdge(dut.clk)
    dut.sfd_phase.value = PH_IDLE
    dut.acq_mf_vld.value = 0
    dut.sfd_data_sym.value = 0
    await FallingEdge(dut.clk)
    return result


async def read_buffer(dut):
    words = []
    for address in range(32):
        await FallingEdge(dut.clk)
        dut.rrc_pay_raddr.value = address
        await ReadOnly()
        words.append(int(dut.pay_rx_rdata.value))
    await FallingEdge(dut.clk)
    return b"".join(w.to_bytes(4, "little") for w in words)


@cocotb.test()
async def test_receive_frames(dut):
    await start(dut)
    for length, noise in ((0, 0.0), (3, 0.0), (40, 300.0), (127, 0.0)):
        channel = Channel(fingers=random.randint(1, 16), noise=noise)
        await load_fingers(dut, channel)
        payload = bytes(random.getrandbits(8) for _ in range(length))
        coded = frame_bits(payload)
        result = await receive(dut, coded, channel, limit=16 * (len(coded) + 120))
        assert result["phr"] == (length, 1, length), result
        assert result["done"] == 1, result
        dut._log.info("length %d: header %d cycles after its last symbol, done %d cycles after the last",
                      length, result["phr_latency"], result["done_latency"])
        data = await read_buffer(dut)
        assert data[:length] == payload
        assert data[length:] == bytes(128 - length)


@cocotb.test()
async def test_receive_errors(dut):
    await start(dut)
    channel = Channel()
    await load_fingers(dut, channel)
    payload = bytes(random.getrandbits(8) for _ in range(12))
    result = await receive(dut, frame_bits(payload, crc_flip=0x0100), channel)
    assert result["phr"] == (12, 1, 12)
    assert result["done"] == 0
    assert (await read_buffer(dut))[:12] == payload
    result = await receive(dut, frame_bits(payload, phr=0x0200 | 12), channel)
    assert result["phr"] is not None and result["phr"][1] == 0
    assert result["done"] == 0
    status = int(dut.pay_stat.value)
    assert (status >> 48) & 0xFFFF == 1
    assert (status >> 64) & 0xFFFF == 1


@cocotb.test()
async def test_frame_after_open_symbol(dut):
    """A frame that ends inside a marked symbol, then one whose DATA phase starts mid-symbol."""
    await start(dut)
    channel = Channel()
    await load_fingers(dut, channel)
    for length in (5, 17):
        payload = bytes(random.getrandbits(8) for _ in range(length))
        result = await receive(dut, frame_bits(payload), channel, lead=random.randint(1, 15), mark_all=True)
        assert result["phr"] == (length, 1, length), result
        assert result["done"] == 1, result
        assert (await read_buffer(dut))[:length] == payload


@cocotb.test()
async def test_soft_reset_mid_frame(dut):
    await start(dut)
    channel = Channel()
    await load_fingers(dut, channel)
    payload = bytes(random.getrandbits(8) for _ in range(30))
    result = await receive(dut, frame_bits(payload), channel, srst_at=100)
    assert result["done"] is None
    assert int(dut.pay_stat.value) & 0b10 == 0
    result = await receive(dut, frame_bits(payload), channel)
    assert result["done"] == 1
    assert (await read_buffer(dut))[:30] == payload


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Hardware reset during an encode, a start in the first cycle after it, abort in mid-frame."""
    await start(dut)
    payload = bytes(random.getrandbits(8) for _ in range(9))
    dut.cfg.value = (SHIFT << 32) | len(payload)
    await FallingEdge(dut.clk)
    dut.tx_pay_start.value = 1
    await FallingEdge(dut.clk)
    dut.tx_pay_start.value = 0
    for _ in range(30):
        await FallingEdge(dut.clk)
        dut.tx_pay_rd.value = int(dut.pay_tx_rdy.value)
    dut.tx_pay_rd.value = 0
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.pay_tx_rdy.value) == 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bits, lasts = await transmit(dut, payload)
    assert bits == frame_bits(payload)
    assert lasts[-1] == 1

    channel = Channel()
    await load_fingers(dut, channel)
    coded = frame_bits(payload)
    result = {"done": None}
    await FallingEdge(dut.clk)
    dut.sfd_phase.value = PH_DATA
    for index in range(60):
        real, imag = channel.symbol(coded[index])
        for step in range(SYMBOL_CYCLES):
            await FallingEdge(dut.clk)
            dut.acq_mf_vld.value = 1
            dut.acq_mf_tap.value = 8 * step
            dut.sfd_data_sym.value = 1
            dut.acq_mf_i.value = pack(real[8 * step:8 * step + 8], MF_W)
            dut.acq_mf_q.value = pack(imag[8 * step:8 * step + 8], MF_W)
    await FallingEdge(dut.clk)
    dut.rrc_abort.value = 1
    dut.sfd_phase.value = PH_IDLE
    dut.acq_mf_vld.value = 0
    await FallingEdge(dut.clk)
    dut.rrc_abort.value = 0
    for _ in range(40):
        await FallingEdge(dut.clk)
        assert int(dut.pay_rx_done.value) == 0
    result = await receive(dut, coded, channel)
    assert result["done"] == 1
    assert (await read_buffer(dut))[:len(payload)] == payload


# rake position

PH_SEARCH = 1
PH_LOCK = 2
PH_ACCUM = 3
PH_STS = 4
PH_GAP = 5
TRACK = 1 << 40
HALF = 1 << 39
ONE = 1 << 40
PREAMBLE_CYCLES = 64


class Realigner:
    """The realigner's drift rule, cycle by cycle, with its slips one cycle late."""

    def __init__(self, rate):
        self.rate = rate
        self.drift = 0
        self.pending = None

    def step(self):
        slip = self.pending
        self.pending = None
        self.drift += self.rate
        if self.drift >= HALF:
            self.drift -= ONE
            self.pending = 0
        elif self.drift <= -HALF:
            self.drift += ONE
            self.pending = 1
        return slip

    def reported(self):
        """The drift as the slips seen so far give it."""
        late = {None: 0, 0: ONE, 1: -ONE}[self.pending]
        return self.drift + late


class PathChannel:
    """Paths at fractional lags through the reference pulse; the data sits p chips from the cir."""

    def __init__(self, rng, position, amplitude=3000.0):
        self.paths = [(position, 1.0 + 0.0j), (position + rng.uniform(2.0, 5.0),
                                                0.5 * np.exp(2j * np.pi * rng.uniform()))]
        self.amplitude = amplitude
        self.rng = rng
        first = int(np.floor(position)) - 2
        self.lags = list(range(first, first + 12))
        h = self.response(np.array(self.lags, dtype=float), 0.0)
        scale = 100 / np.max(np.abs(h))
        self.weights = [(int(round(scale * v.real)), int(round(-scale * v.imag))) for v in h]

    def response(self, lags, shift):
        total = np.zeros(len(lags), dtype=complex)
        for delay, gain in self.paths:
            total += gain * pulse.shape(lags - delay - shift)
        return total

    def symbol(self, coded_bit, shift, noise):
        values = (1 - 2 * coded_bit) * self.amplitude * self.response(np.arange(128, dtype=float), shift)
        values += noise * (self.rng.standard_normal(128) + 1j * self.rng.standard_normal(128))
        return np.round(values.real).astype(int), np.round(values.imag).astype(int)


async def drive_cycle(dut, realigner, phase, commit=None, word=None, mark=0):
    await FallingEdge(dut.clk)
    slip = realigner.step()
    dut.trk_drift_rate.value = realigner.rate & ((1 << 42) - 1)
    dut.trk_slip.value = int(slip is not None)
    dut.trk_slip_dir.value = int(slip or 0)
    dut.sfd_phase.value = phase
    dut.sfd_commit_vld.value = int(commit is not None)
    dut.sfd_commit.value = int(bool(commit))
    if word is None:
        dut.acq_mf_vld.value = 0
        dut.sfd_data_sym.value = 0
    else:
        step, real, imag = word
        dut.acq_mf_vld.value = 1
        dut.acq_mf_tap.value = 8 * step
        dut.sfd_data_sym.value = mark
        dut.acq_mf_i.value = pack(real[8 * step:8 * step + 8], MF_W)
        dut.acq_mf_q.value = pack(imag[8 * step:8 * step + 8], MF_W)
    return slip


async def receive_drifting(dut, payload, rate, track, noise, rng):
    """One frame whose data moves against the preamble cir as the realigner's drift says.

    Returns the decode result, the largest error of the rake position against the drift, and
    the number of symbols compared."""
    dut.cfg.value = (SHIFT << 32) | (TRACK if track else 0)
    realigner = Realigner(rate)
    realigner.drift = int(rng.integers(-HALF + 1, HALF))
    channel = PathChannel(rng, 40.0 + rng.uniform())
    await load_fingers(dut, channel)
    for _ in range(8):
        await drive_cycle(dut, realigner, PH_SEARCH)
    for _ in range(20):
        await drive_cycle(dut, realigner, PH_LOCK)

    # a preamble of committed and skipped symbols
    committed = []
    for symbol in range(24):
        for cycle in range(PREAMBLE_CYCLES):
            commit = None
            if cycle == PREAMBLE_CYCLES - 1:
                commit = symbol % 5 != 2
                if commit:
                    committed.append(realigner.reported())
            await drive_cycle(dut, realigner, PH_ACCUM, commit)
    centre = sum(committed) / len(committed)
    for _ in range(120):
        await drive_cycle(dut, realigner, PH_STS)
    for _ in range(40):
        await drive_cycle(dut, realigner, PH_GAP)

    coded = frame_bits(payload)
    result = {"phr": None, "done": None}
    worst = 0.0
    compared = 0
    slip_age = 99
    for index in range(len(coded) + 40):
        shift = (centre - realigner.drift) / ONE
        real, imag = channel.symbol(coded[index] if index < len(coded) else 0, shift, noise)
        for step in range(SYMBOL_CYCLES):
            slip = await drive_cycle(dut, realigner, PH_DATA, word=(step, real, imag), mark=int(index < len(coded)))
            slip_age = 0 if slip is not None else slip_age + 1
            await ReadOnly()
            if step == 0 and index < len(coded) and slip_age > 3:
                position = int(dut.rake_offset.value)
                position = (position - 128 if position >= 64 else position) + int(dut.rake_fraction.value) / 64
                expected = (centre - realigner.reported()) / ONE if track else 0.0
                worst = max(worst, abs(position - expected))
                compared += 1
            if int(dut.pay_rx_phr_vld.value):
                result["phr"] = (int(dut.pay_rx_phr.value), int(dut.pay_rx_phr_ok.value))
            if int(dut.pay_rx_done.value):
                result["done"] = int(dut.pay_rx_crc_ok.value)
        if result["done"] is not None:
            break
    await drive_cycle(dut, realigner, PH_IDLE)
    dut.trk_drift_rate.value = 0
    dut.trk_slip.value = 0
    await FallingEdge(dut.clk)
    return result, worst, compared


@cocotb.test()
async def test_rake_follows_drift(dut):
    """Data that moves two to three chips against the preamble cir over the frame, with the
    realigner's slips, at both signs of the drift."""
    await start(dut)
    rng = np.random.default_rng(random.getrandbits(32))
    payload = bytes(random.getrandbits(8) for _ in range(20))
    for sign in (1, -1):
        rate = sign * int(rng.integers(5 * 10**8, 7 * 10**8))
        result, worst, compared = await receive_drifting(dut, payload, rate, True, 400.0, rng)
        dut._log.info("rate %+d: position within %.4f chip of the drift on %d symbols, result %s",
                      rate, worst, compared, result)
        assert compared > 300
        assert worst <= 2 / 64, f"rake position {worst:.4f} chip from the drift"
        assert result["phr"] == (len(payload), 1), result
        assert result["done"] == 1, result
        assert (await read_buffer(dut))[:len(payload)] == payload


@cocotb.test()
async def test_rake_track_off(dut):
    """With TRACK low the rake keeps its lags, whatever the drift."""
    await start(dut)
    rng = np.random.default_rng(random.getrandbits(32))
    payload = bytes(random.getrandbits(8) for _ in range(6))
    result, worst, compared = await receive_drifting(dut, payload, 6 * 10**8, False, 0.0, rng)
    assert compared > 100
    assert worst == 0.0, f"rake moved by {worst:.4f} chip with TRACK low"


# carrier phase loop

KP_LSB = 41
KI_LSB = 49
TURN_PER_PPM = 1e-6 * timing.CARRIER_HZ * 128 * timing.CHIP_S


class TurningChannel(Channel):
    """Fingers whose carrier turns by a fixed step every symbol from a start phase. The amplitude
    gives clean soft values of soft_amplitude steps, and every symbol sent is kept."""

    def __init__(self, fingers, noise, ppm, degrees, soft_amplitude=5.0):
        super().__init__(fingers=fingers, noise=noise)
        gain = sum(wi * g.real - wq * g.imag for (wi, wq), g in zip(self.weights, self.gains))
        self.amplitude = soft_amplitude * 2**SHIFT / gain
        self.turn = TURN_PER_PPM * ppm
        self.phase = degrees / 360
        self.sent = []

    def symbol(self, coded_bit):
        rotation = np.exp(2j * np.pi * self.phase)
        self.phase += self.turn
        sign = 1 - 2 * coded_bit
        samples = self.noise * (self.rng.standard_normal(128) + 1j * self.rng.standard_normal(128))
        for lag, gain in zip(self.lags, self.gains):
            samples[lag] += sign * self.amplitude * gain * rotation
        real, imag = np.round(samples.real).astype(int), np.round(samples.imag).astype(int)
        self.sent.append((real, imag))
        return real, imag

    def expected_soft(self, kp, ki):
        loop = rx.PhaseLoop(kp, ki, SHIFT)
        wi = [w[0] for w in self.weights]
        wq = [w[1] for w in self.weights]
        return [loop.step(*rx.rake_sums_fixed(real, imag, self.lags, wi, wq))[0] for real, imag in self.sent]


async def collect_soft(dut, values):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.soft_vld.value):
            value = int(dut.soft_value.value)
            values.append(value - 16 if value >= 8 else value)


async def receive_turning(dut, channel, payload, kp, ki):
    dut.cfg.value = (SHIFT << 32) | (kp << KP_LSB) | (ki << KI_LSB)
    await load_fingers(dut, channel)
    coded = frame_bits(payload)
    soft = []
    monitor = cocotb.start_soon(collect_soft(dut, soft))
    result = await receive(dut, coded, channel)
    monitor.cancel()
    expected = channel.expected_soft(kp, ki)
    mismatch = [n for n, (a, b) in enumerate(zip(soft, expected)) if a != b]
    assert len(soft) == len(coded) and not mismatch, (
        f"{len(soft)} soft bits for {len(coded)} symbols, first differences from the model at {mismatch[:8]}")
    return result, expected


@cocotb.test()
async def test_loop_follows_carrier(dut):
    """Data turned by a residual carrier error over 127 bytes and started 60 degrees off the
    preamble cir decode with the loop at its reset gains."""
    await start(dut)
    for ppm, degrees in ((0.3, 60.0), (-0.3, -60.0)):
        channel = TurningChannel(random.randint(1, 16), 300.0, ppm, degrees)
        payload = bytes(random.getrandbits(8) for _ in range(127))
        result, expected = await receive_turning(dut, channel, payload, rx.LOOP_KP, rx.LOOP_KI)
        _, model_payload, model_crc = codec.decode_frame(np.array(expected, dtype=float))
        assert model_crc and model_payload == payload, "the model loses the frame"
        assert result["phr"] == (127, 1, 127), result
        assert result["done"] == 1, result
        assert (await read_buffer(dut))[:127] == payload


@cocotb.test()
async def test_loop_off_plain_rake(dut):
    """KP 0 leaves the rake sums unturned whatever KI holds, and each frame's loop starts from zero."""
    await start(dut)
    for kp, ki in ((0, rx.LOOP_KI), (rx.LOOP_KP, rx.LOOP_KI), (0, 0)):
        channel = TurningChannel(random.randint(1, 16), 300.0, 0.0, 20.0)
        payload = bytes(random.getrandbits(8) for _ in range(10))
        result, _ = await receive_turning(dut, channel, payload, kp, ki)
        assert result["done"] == 1, result
        assert (await read_buffer(dut))[:10] == payload


@cocotb.test()
async def test_loop_lock_error_short_frames(dut):
    """Short frames that keep the lock's frequency error and start far off the preamble cir, as a
    lock without the fit leaves them, decode from the PHR on."""
    await start(dut)
    for ppm, degrees, length in ((1.5, 75.0, 0), (-2.0, -75.0, 3), (2.0, 45.0, 2)):
        channel = TurningChannel(random.randint(1, 16), 300.0, ppm, degrees)
        payload = bytes(random.getrandbits(8) for _ in range(length))
        result, expected = await receive_turning(dut, channel, payload, rx.LOOP_KP, rx.LOOP_KI)
        _, model_payload, model_crc = codec.decode_frame(np.array(expected, dtype=float))
        assert model_crc and model_payload == payload, "the model loses the frame"
        assert result["phr"] == (length, 1, length), result
        assert result["done"] == 1, result
        assert (await read_buffer(dut))[:length] == payload
