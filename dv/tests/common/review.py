import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, First, ReadOnly, RisingEdge, Timer

from npl_model import channel, crypto, frame, rx as rx_model, timing
from npl_model.channel import ChannelConfig, Path
from npl_model.headers import DEFS, Defs

from .device import session_word, unit_config, unit_status
from .records import RxRecord, field_of, signed, tx_timestamp
from .scenarios import (CIR_TAPS, ROOT_KEY, SESSION, SHORT_PREAMBLE, SRST_CYCLES, TS_TOLERANCE_TICKS, Bench,
                        check_rx_record, set_fields)

REGS = Defs(("npl_defs.vh", "npl_regs.vh", "npl_rec.vh", "npl_key_regs.vh", "npl_rrc_regs.vh", "npl_sfd_regs.vh",
             "npl_fp_regs.vh", "npl_cir_regs.vh", "npl_tx_regs.vh", "npl_hif_map.vh"))

SHARED_ID = 0x21
SHARED_EPOCH = 0x00000207
OTHER_ID = 0x11
OTHER_EPOCH = 0x00000105
KEYLESS_SESSION = 5
RX_NEED = REGS.RX_MAX_WORDS + 1
TX_NEED = REGS.TX_WORDS + 1
IRQ_KEY = (1 << DEFS.IRQ_KEY_DONE) | (1 << DEFS.IRQ_KEY_ERR)
FAR_AHEAD_CYCLES = 1 << 20


def field(word, lsb, width):
    return field_of(word, lsb % 32, width)


async def start_without_keys(bench, config):
    """Bench.start up to the root key, so that each test derives its own sessions."""
    await Timer(1, unit="ns")
    resets = [cocotb.start_soon(device.hardware_reset()) for device in (bench.a, bench.b)]
    for task in resets:
        await task
    cocotb.start_soon(bench.radio.run("a"))
    cocotb.start_soon(bench.radio.run("b"))
    for device in (bench.a, bench.b):
        assert await device.apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
        await device.program_frame(config)
        await set_fields(device, SHORT_PREAMBLE)
        await device.load_root_key(ROOT_KEY)


async def timed_transfer(apb, address, data=None):
    """One APB transfer that also counts the access cycles before pready."""
    await RisingEdge(apb.clock)
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = int(data is not None)
    apb.paddr.value = address
    apb.pwdata.value = 0 if data is None else data & 0xFFFFFFFF
    await RisingEdge(apb.clock)
    apb.penable.value = 1
    for waits in range(apb.timeout_cycles):
        await ReadOnly()
        if apb.pready.value.is_resolvable and int(apb.pready.value):
            rdata = int(apb.prdata.value) if apb.prdata.value.is_resolvable else None
            error = bool(int(apb.pslverr.value)) if apb.pslverr.value.is_resolvable else None
            await RisingEdge(apb.clock)
            apb.idle()
            return rdata, error, waits
        await RisingEdge(apb.clock)
    apb.idle()
    raise AssertionError(f"no pready within {apb.timeout_cycles} cycles at 0x{address:04x}")


async def fifo_level(device):
    level = await device.apb.read(DEFS.REG_FIFO_LEVEL)
    mask = (1 << DEFS.FIFO_LEVEL_W) - 1
    return level >> DEFS.FIFO_USED_LSB & mask, level >> DEFS.FIFO_FREE_LSB & mask


async def refused_counts(device):
    word = await device.read_status(DEFS.UNIT_RRC, REGS.RRC_S_REFUSED)
    mask = (1 << REGS.RRC_CNT_W) - 1
    return word >> REGS.RRC_RF_BUSY_LSB & mask, word >> REGS.RRC_RF_OVERRUN_LSB & mask


async def is_busy(device):
    return bool(await device.apb.read(DEFS.REG_STATUS) >> DEFS.STATUS_BUSY & 1)


async def receive_phase(device):
    status = await device.read_status(DEFS.UNIT_SFD, 0)
    return field(status, REGS.SFD_ST_PHASE_LSB, DEFS.PH_W)


async def wait_idle(device, max_cycles=None):
    max_cycles = max_cycles or device.watchdog_cycles
    for _ in range(max_cycles // 64):
        if not await is_busy(device):
            return
        await ClockCycles(device.clock, 64)
    raise AssertionError(f"{device.side}: operation still armed after {max_cycles} cycles")


async def new_records(device, settle_cycles=64):
    await ClockCycles(device.clock, settle_cycles)
    return await device.drain()


# keys

async def request_derivation(device, session, identifier, epoch, timeout_cycles=3000):
    """KDF command for one session; returns (accepted, key status word 0)."""
    id_mask = ((1 << REGS.SESS_ID_W) - 1) << REGS.SESS_ID_LSB
    control = await device.apb.read(session_word(session, 0))
    await device.apb.write(session_word(session, 0), (control & ~id_mask) | identifier << REGS.SESS_ID_LSB)
    await device.write_unit(DEFS.UNIT_KEY, 0, session << REGS.KEY_CFG_SESS_LSB
                            | REGS.KEY_OP_DERIVE << REGS.KEY_CFG_OP_LSB)
    await device.write_unit(DEFS.UNIT_KEY, REGS.KEY_CFG_EPOCH_LSB // 32, epoch)
    await device.apb.write(DEFS.REG_IRQ_STATUS, IRQ_KEY)
    await device.command(DEFS.CMD_KDF)
    for _ in range(timeout_cycles // 3):
        events = await device.apb.read(DEFS.REG_IRQ_STATUS) & IRQ_KEY
        if events:
            status = await device.read_status(DEFS.UNIT_KEY, 0)
            return events == 1 << DEFS.IRQ_KEY_DONE, status
    raise AssertionError(f"{device.side}: no KEY_DONE or KEY_ERR within {timeout_cycles} cycles of the KDF command")


def key_cause(status):
    return field(status, REGS.KEY_ST_CAUSE_LSB, REGS.KEY_ST_CAUSE_W)


async def expect_derived(device, session, identifier, epoch):
    accepted, status = await request_derivation(device, session, identifier, epoch)
    assert accepted, (f"{device.side}: derivation of session {session} (identifier {identifier:#x}, epoch {epoch:#x}) "
                      f"refused with cause {key_cause(status)}, key status {status:#010x}")
    return status


async def expect_refused(device, session, identifier, epoch, cause):
    accepted, status = await request_derivation(device, session, identifier, epoch)
    assert not accepted, (f"{device.side}: derivation of session {session} (identifier {identifier:#x}, "
                          f"epoch {epoch:#x}) accepted, expected refusal with cause {cause}")
    assert status >> REGS.KEY_ST_ERR & 1, f"key status {status:#010x} without the failed bit"
    assert key_cause(status) == cause, f"refusal cause {key_cause(status)}, expected {cause} (status {status:#010x})"
    assert field(status, REGS.KEY_ST_SESS_LSB, DEFS.SESS_W) == session, f"key status {status:#010x} names another session"
    return status


def aligned_chips(tx_frame, built):
    """Sent chips and the index of the frame's first chip among them."""
    observed = np.array(tx_frame["chips"])
    start = int(np.flatnonzero(observed)[0]) - int(np.flatnonzero(built.chips)[0])
    return observed, start


async def key_agreement(dut, receive, shared_id=1, b_session=1, other_id=0):
    """a derives two sessions, b only the one they share, possibly at another table index."""
    bench = Bench(dut)
    shared = crypto.kdf(ROOT_KEY, shared_id, SHARED_EPOCH)
    config = bench.frame_config(payload=b"shared session", counter=0x200, n_sts=2, key=shared)
    await start_without_keys(bench, config)

    await expect_derived(bench.a, 0, other_id, OTHER_EPOCH)
    await expect_derived(bench.a, 1, shared_id, SHARED_EPOCH)
    await expect_derived(bench.b, b_session, shared_id, SHARED_EPOCH)

    if receive:
        await bench.b.arm_rx(b_session, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(1, config.sts_counter)
    record = await bench.a.wait_record(DEFS.RTYPE_TX)
    assert record.status == DEFS.ST_OK, f"TX record {record}"

    frames = bench.radio.transmissions("a")
    assert len(frames) == 1, f"{len(frames)} transmissions seen"
    built = frame.build_chips(config)
    observed, start = aligned_chips(frames[0], built)
    first, length = built.sections["sts"]
    sent = observed[start + first:start + first + length:frame.PULSE_SPACING]
    wrong = np.flatnonzero(sent != built.sts)
    assert len(sent) == len(built.sts), f"STS cut short: {len(sent)} of {len(built.sts)} pulses"
    assert len(wrong) == 0, (f"{len(wrong)} of {len(built.sts)} STS pulses differ from AES-CTR under the keys of "
                             f"identifier {shared_id:#x} and epoch {SHARED_EPOCH:#x}, first at pulse {wrong[0]}")
    bench.check_tx_chips(frames[0], config)

    if receive:
        rx = check_rx_record(await bench.b.wait_record(DEFS.RTYPE_RX), config)
        dut._log.info("b passed the STS check, STS minus preamble first path %d ticks", rx.sts_delta)


async def epoch_refusal(dut):
    bench = Bench(dut)
    await start_without_keys(bench, bench.frame_config())
    device = bench.a

    await expect_derived(device, 1, SHARED_ID, SHARED_EPOCH)
    sets = await device.read_status(DEFS.UNIT_KEY, 1)
    await expect_refused(device, 1, SHARED_ID, SHARED_EPOCH, REGS.KEY_ERR_EPOCH)
    assert await device.read_status(DEFS.UNIT_KEY, 1) == sets, "a refused derivation changed the key sets"

    # the pair is refused, not the epoch
    await expect_derived(device, 2, OTHER_ID, SHARED_EPOCH)
    await expect_derived(device, 1, SHARED_ID, SHARED_EPOCH + 1)
    await expect_refused(device, 1, SHARED_ID, SHARED_EPOCH, REGS.KEY_ERR_EPOCH)
    await expect_refused(device, 2, OTHER_ID, SHARED_EPOCH, REGS.KEY_ERR_EPOCH)

    # zeroization forgets the used pairs along with the root key
    await device.command(DEFS.CMD_ZEROIZE)
    await ClockCycles(device.clock, 2 * REGS.KEY_ZERO_CYCLES)
    status = await device.read_status(DEFS.UNIT_KEY, 0)
    assert not status >> REGS.KEY_ST_ROOT & 1, f"root key still loaded after ZEROIZE (status {status:#010x})"
    await expect_refused(device, 1, SHARED_ID, SHARED_EPOCH + 2, REGS.KEY_ERR_NO_ROOT)
    await device.load_root_key(ROOT_KEY)
    await expect_derived(device, 1, SHARED_ID, SHARED_EPOCH)


async def lower_epoch(dut):
    """An epoch not greater than the last accepted one is refused, also one never used."""
    bench = Bench(dut)
    await start_without_keys(bench, bench.frame_config())
    device = bench.a
    await expect_derived(device, 1, SHARED_ID, SHARED_EPOCH)
    await expect_refused(device, 1, SHARED_ID, SHARED_EPOCH - 1, REGS.KEY_ERR_EPOCH)


# timestamps

RX_CASES = [(16, 0.0), (24, 0.5), (40, 0.25), (64, 0.75)]


async def rx_timestamp_slips(dut, ppm_a, ppm_b):
    """Model-sent frames into b with the preamble length and the sub-chip start varied.

    Over 80 ppm a half-chip drift takes about 12 symbols, so these lengths put the
    realigner's slips ahead of, among and after the committed symbols.
    """
    bench = Bench(dut, ppm_a, ppm_b, snr_db=25.0)
    await bench.start(bench.frame_config())
    failures = []
    for index, (n_pre, fraction) in enumerate(RX_CASES):
        config = bench.frame_config(payload=bytes([index, 0x5A]), counter=0x100 + 0x10 * index)
        config.n_pre = n_pre
        built = frame.build_chips(config)
        await bench.b.write_unit(DEFS.UNIT_FRM, 0, config.frm_words()[0])
        await bench.b.arm_rx(SESSION, config.sts_counter, 20000)

        start = bench.now_s() + 100 * timing.CYCLE_S + fraction * timing.CHIP_S
        times = bench.inject("b", built.chips, start, ppm_a)
        record = await bench.b.wait_record(DEFS.RTYPE_RX)
        sfd_status = await bench.b.read_status(DEFS.UNIT_SFD, 0)
        expected = bench.expected_arrival_ticks("b", times[built.rmarker], bench.link_ab)
        case = f"n_pre {n_pre}, start +{fraction:.2f} chip"
        if record.length >= REGS.RX_FIXED_WORDS:
            error = timing.ts_diff(RxRecord(record).timestamp, int(round(expected)))
            dut._log.info("%s: %s, timestamp error %d ticks (%.1f cm), slip sum %d", case, record.status_name, error,
                          100 * timing.ticks_to_m(error), signed(field(sfd_status, REGS.SFD_ST_SLIPS_LSB, 8), 8))
            if abs(error) > TS_TOLERANCE_TICKS:
                failures.append(f"{case}: timestamp {error} ticks ({100 * timing.ticks_to_m(error):.1f} cm) "
                                f"from the true arrival")
        if record.status != DEFS.ST_OK:
            failures.append(f"{case}: record {record.type_name}/{record.status_name}")
        else:
            try:
                check_rx_record(record, config)
            except AssertionError as fault:
                failures.append(f"{case}: {fault}")

        end = times[-1] + 200 * timing.CYCLE_S
        while bench.now_s() < end:
            await ClockCycles(bench.b.clock, 64)
    assert not failures, "; ".join(failures)


async def rx_long_symbols(dut, ppm_a, ppm_b, n_pre=24):
    """Model-sent frames of the 1016-sample preamble symbol (K = 127, L = 8) into b, one end at +40 ppm
    and the other at -40 ppm: lock, SFD and a timestamp within the tolerance."""
    bench = Bench(dut, ppm_a, ppm_b, snr_db=25.0)
    config = bench.frame_config(payload=b"long symbols", counter=0x300)
    config.l_log2 = 3
    config.n_pre = n_pre
    await bench.start(config)
    failures = []
    for index, fraction in enumerate((0.0, 0.5)):
        config.sts_counter = 0x300 + 0x10 * index
        built = frame.build_chips(config)
        await bench.b.arm_rx(SESSION, config.sts_counter, 20000)
        start = bench.now_s() + 100 * timing.CYCLE_S + fraction * timing.CHIP_S
        times = bench.inject("b", built.chips, start, ppm_a)
        record = await bench.b.wait_record(DEFS.RTYPE_RX)
        expected = bench.expected_arrival_ticks("b", times[built.rmarker], bench.link_ab)
        case = f"P = 1016, start +{fraction:.2f} chip"
        if record.status != DEFS.ST_OK:
            failures.append(f"{case}: record {record.type_name}/{record.status_name}")
        else:
            error = timing.ts_diff(RxRecord(record).timestamp, int(round(expected)))
            dut._log.info("%s: timestamp error %d ticks (%.1f cm), ppm %.2f", case, error,
                          100 * timing.ticks_to_m(error), RxRecord(record).ppm_raw / 256)
            if abs(error) > TS_TOLERANCE_TICKS:
                failures.append(f"{case}: timestamp {error} ticks from the true arrival")
            try:
                check_rx_record(record, config)
            except AssertionError as fault:
                failures.append(f"{case}: {fault}")
        end = times[-1] + 200 * timing.CYCLE_S
        while bench.now_s() < end:
            await ClockCycles(bench.b.clock, 64)
    assert not failures, "; ".join(failures)


async def wait_until_cycle(device, cycle):
    while device.systime // timing.TICKS_PER_CYCLE < cycle:
        await RisingEdge(device.clock)


async def tx_timestamps(dut):
    bench = Bench(dut)
    config = bench.frame_config(payload=b"tx time", counter=0x80)
    await bench.start(config)
    device = bench.a
    built = frame.build_chips(config)
    antenna = 0x01A7
    await device.write_unit(DEFS.UNIT_TX, 0, antenna << REGS.TX_ANT_DELAY_LSB)
    await device.load_payload(config.payload)
    lead_cycles = built.rmarker // 8 + 200

    # one transmission per rmarker lane, each with nonzero sub-chip bits
    for lane in range(8):
        config.sts_counter = 0x80 + 0x10 * lane
        programmed = ((device.systime // timing.TICKS_PER_CYCLE + lead_cycles) * timing.TICKS_PER_CYCLE
                      + lane * timing.TICKS_PER_CHIP + bench.rng.randrange(1, timing.TICKS_PER_CHIP)) & timing.TS_MASK
        before = len(bench.radio.transmissions("a"))
        await device.arm_tx(SESSION, config.sts_counter, at_time=programmed)
        record = await device.wait_record(DEFS.RTYPE_TX)
        assert record.status == DEFS.ST_OK, f"lane {lane}: TX record {record}"
        expected = timing.tx_timestamp(programmed, antenna)
        assert tx_timestamp(record) == expected, (
            f"programmed {programmed:#x}: TX timestamp {tx_timestamp(record):#x}, expected {expected:#x}")
        status_ts = (await device.read_status(DEFS.UNIT_TX, 1)
                     | (await device.read_status(DEFS.UNIT_TX, 2) & 0xFF) << 32)
        assert status_ts == expected, f"tx status timestamp {status_ts:#x}, expected {expected:#x}"

        frames = bench.radio.transmissions("a")
        assert len(frames) == before + 1, f"lane {lane}: {len(frames) - before} transmissions seen"
        bench.check_tx_chips(frames[-1], config)
        _, start = aligned_chips(frames[-1], frame.build_chips(config))
        sent = (frames[-1]["systime"] + (start + built.rmarker) * timing.TICKS_PER_CHIP) & timing.TS_MASK
        assert sent == programmed & ~(timing.TICKS_PER_CHIP - 1), (
            f"RMARKER sent at {sent:#x}, programmed {programmed:#x}")


async def tx_margin(dut):
    """Delayed transmits whose start is a few cycles either side of the setup margin after the arm."""
    bench = Bench(dut)
    config = bench.frame_config(payload=b"tx time", counter=0x80)
    await bench.start(config)
    device = bench.a
    built = frame.build_chips(config)
    await device.load_payload(config.payload)
    margin_word = await device.apb.read(unit_config(DEFS.UNIT_TX, REGS.TX_MARGIN_LSB // 32))
    margin = field(margin_word, REGS.TX_MARGIN_LSB, REGS.TX_MARGIN_W)
    for ahead, sent_expected in ((margin + 6, True), (margin - 6, False)):
        config.sts_counter += 0x10
        command_cycle = device.systime // timing.TICKS_PER_CYCLE + 60
        start_cycle = command_cycle + 3 + ahead
        programmed = (start_cycle * 8 + built.rmarker) * timing.TICKS_PER_CHIP + 0x33
        for word, value in ((REGS.RRC_W_TX_TIME_LO, programmed & 0xFFFFFFFF), (REGS.RRC_W_TX_TIME_HI, programmed >> 32),
                            (REGS.RRC_W_OP, SESSION << REGS.RRC_OP_SESS_LSB), (REGS.RRC_W_STS_CTR, config.sts_counter)):
            await device.write_unit(DEFS.UNIT_RRC, word, value)
        before = len(bench.radio.transmissions("a"))
        await wait_until_cycle(device, command_cycle - 2)
        await device.command(DEFS.CMD_TX_ARM)
        record = await device.wait_record(DEFS.RTYPE_TX)
        if sent_expected:
            assert record.status == DEFS.ST_OK, f"start {ahead} cycles after the arm: {record}"
        else:
            assert record.status == DEFS.ST_TX_LATE and record.length == 0, (
                f"start {ahead} cycles after the arm, margin {margin}: {record}")
            await ClockCycles(device.clock, built.rmarker // 8 + 100)
            assert len(bench.radio.transmissions("a")) == before, "a late transmission was sent"


# strong frames on the wide build

def ideal_cir(config, fraction):
    """Noise-free matched-filter output of one preamble symbol sampled `fraction` chip after each chip."""
    unit = ChannelConfig(paths=[Path(0.0, 1.0)], amplitude=1.0)
    chips = np.tile(frame.preamble_symbol(config), 3)
    chip_times = np.flatnonzero(chips) * timing.CHIP_S
    samples = (np.arange(len(chips)) + fraction) * timing.CHIP_S
    received = channel.render(chip_times, chips[chips != 0], samples, unit)
    response = rx_model.matched_filter(received, config.code[:config.k], config.spacing)
    period = config.symbol_chips
    return response[period:2 * period]


def best_alignment(measured, model):
    """Circular shift, complex gain and normalized correlation of model against measured."""
    spectrum = np.fft.ifft(np.fft.fft(measured) * np.conj(np.fft.fft(model)))
    shift = int(np.argmax(np.abs(spectrum)))
    shifted = np.roll(model, shift)
    gain = np.vdot(shifted, measured) / np.vdot(shifted, shifted)
    score = abs(np.vdot(shifted, measured)) / (np.linalg.norm(shifted) * np.linalg.norm(measured))
    return shift, gain, shifted, score


def backward_search(taps, noise_start, noise_log2, noise_factor, peak_factor, window, margin=0.0):
    """First-path tap by the specification's rule; margin scales the threshold for near-ties."""
    power = np.abs(taps) ** 2
    peak = int(np.argmax(power))
    noise = np.mean(power[[(noise_start + n) % len(power) for n in range(1 << noise_log2)]])
    threshold = max(noise_factor * noise, peak_factor * power[peak]) * (1.0 + margin)
    for tap in range(max(0, peak - window), peak + 1):
        if power[tap] > threshold:
            return tap
    return peak


async def read_bank(device, base, count):
    words = []
    for tap in range(count):
        data, error, waits = await timed_transfer(device.apb, base + 4 * tap)
        assert error is False, f"CIR read of tap {tap} at {base:#x} ended with PSLVERR after the frame"
        assert waits <= REGS.HIF_CIR_WAIT_MAX, f"CIR read of tap {tap} took {waits} wait cycles"
        words.append(data)
    words = np.array(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = ((words >> 16 & 0xFFFF) ^ 0x8000) - 0x8000
    return real + 1j * imag


async def strong_frame_cir(dut, amplitude=64.0):
    bench = Bench(dut, snr_db=30.0)
    bench.link_ab.amplitude = amplitude
    config = bench.frame_config(payload=b"strong", counter=0x700)
    config.n_pre = 64
    await bench.start(config)
    device = bench.b

    await device.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)
    assert (await bench.a.wait_record(DEFS.RTYPE_TX)).status == DEFS.ST_OK
    frames = bench.radio.transmissions("a")
    send_s, _ = bench.rmarker_time_s(frames[0], config)
    arrival = bench.expected_arrival_ticks("b", send_s, bench.link_ab)
    rx = check_rx_record(await device.wait_record(DEFS.RTYPE_RX), config, arrival)

    # bank state after the frame
    cir_status = [await device.read_status(DEFS.UNIT_CIR, w) for w in range(2)]
    exponents = await device.apb.read(DEFS.REG_CIR_EXP)
    exp_pre, exp_sts = exponents & 0xF, exponents >> 4 & 0xF
    accumulated = field(cir_status[0], REGS.CIR_ST_PRE_SYMS_LSB, REGS.CIR_ST_SYMS_W)
    saturated = field(cir_status[1], REGS.CIR_ST_ACC_SAT_LSB, REGS.CIR_ST_SAT_W)
    dut._log.info("preamble bank: %d symbols, exponent %d; STS bank exponent %d; %d saturated taps",
                  accumulated, exp_pre, exp_sts, saturated)
    assert field(cir_status[0], REGS.CIR_ST_EXP_PRE_LSB, 4) == exp_pre, "CIR_EXP and the cir status disagree"
    assert saturated == 0, f"{saturated} accumulator taps saturated"
    assert exp_pre > 0, f"preamble bank exponent 0 after {accumulated} symbols of {amplitude:.0f}-LSB pulses"

    # preamble bank against the noise-free model
    period = config.symbol_chips
    bank = await read_bank(device, DEFS.CIR_PRE_BASE, period)
    peak_word = np.max(np.abs(np.concatenate([bank.real, bank.imag])))
    assert peak_word >= 1 << 12, f"largest word {peak_word:.0f} wastes the block-floating-point range"
    fraction = (arrival % timing.TICKS_PER_CHIP) / timing.TICKS_PER_CHIP
    model = ideal_cir(config, -fraction)
    shift, gain, shifted, score = best_alignment(bank, model)
    residual = np.max(np.abs(bank - gain * shifted))
    dut._log.info("model alignment: shift %d, correlation %.4f, worst residual %.1f of peak %.0f", shift, score,
                  residual, np.max(np.abs(bank)))
    assert score >= 0.98, f"preamble CIR correlates {score:.4f} with the model"
    assert residual <= 0.05 * np.max(np.abs(bank)) + 1, (
        f"preamble CIR differs from the model by {residual:.1f} words at a peak of {np.max(np.abs(bank)):.0f}")

    # first path by the backward search on the read taps
    fp_words = [await device.apb.read(unit_config(DEFS.UNIT_FP, w)) for w in range(2)]
    rule = dict(noise_start=field(fp_words[0], REGS.FP_NOISE_START_LSB, REGS.FP_NOISE_START_W),
                noise_log2=field(fp_words[0], REGS.FP_NOISE_LOG2_LSB, REGS.FP_NOISE_LOG2_W),
                window=field(fp_words[0], REGS.FP_WIN_LSB, REGS.FP_WIN_W),
                noise_factor=field(fp_words[1], REGS.FP_NF_LSB, REGS.FP_NF_W) / 16,
                peak_factor=field(fp_words[1], REGS.FP_PF_LSB, REGS.FP_PF_W) / 256)
    power = np.abs(bank) ** 2
    peaks = set(np.flatnonzero(power >= 0.999 * power.max()).tolist())
    allowed = range(backward_search(bank, margin=-0.02, **rule), backward_search(bank, margin=0.02, **rule) + 1)
    assert rx.peak_tap in peaks, f"peak tap {rx.peak_tap}, read bank peaks at {sorted(peaks)}"
    assert rx.fp_tap in allowed, f"first-path tap {rx.fp_tap}, backward search gives {list(allowed)}"
    fraction_model = rx_model.subchip_fraction(bank, rx.fp_tap)
    assert abs(rx.fp_fraction - fraction_model) <= 3, (
        f"fraction {rx.fp_fraction}, exhaustive search on the read taps gives {fraction_model}")

    # sts bank on the same tap grid
    sts_bank = await read_bank(device, DEFS.CIR_STS_BASE, CIR_TAPS)
    sts_peak = int(np.argmax(np.abs(sts_bank)))
    assert abs(sts_peak - rx.peak_tap) <= 1, f"STS bank peaks at tap {sts_peak}, preamble bank at {rx.peak_tap}"
    span = np.arange(rx.peak_tap - 8, rx.peak_tap + 9) % period
    local = abs(np.vdot(bank[span], sts_bank[span])) / (np.linalg.norm(bank[span]) * np.linalg.norm(sts_bank[span]))
    assert local >= 0.9, f"STS bank around the peak correlates {local:.3f} with the preamble bank"


# conflicts at the host port

async def wait_for_phase(device, phase, timeout_cycles=20000):
    for _ in range(timeout_cycles // 3):
        if await receive_phase(device) == phase:
            return
    raise AssertionError(f"{device.side}: receive phase {phase} not reached in {timeout_cycles} cycles "
                         f"(now {await receive_phase(device)})")


async def access_in_phase(device, phase, address, data=None):
    """A transfer bracketed by two reads of the receive phase, both in `phase`."""
    for _ in range(16):
        await wait_for_phase(device, phase)
        result = await timed_transfer(device.apb, address, data)
        if await receive_phase(device) == phase:
            return result
    raise AssertionError(f"{device.side}: could not place an access inside phase {phase}")


async def cir_read_conflict(dut):
    bench = Bench(dut)
    config = bench.frame_config(payload=b"cir conflict", counter=0x300, n_sts=4)
    await bench.start(config)
    device = bench.b
    await device.arm_rx(SESSION, config.sts_counter, 20000)
    await bench.a.load_payload(config.payload)
    await bench.a.arm_tx(SESSION, config.sts_counter)

    for phase, base, name in ((DEFS.PH_ACCUM, DEFS.CIR_PRE_BASE, "preamble"), (DEFS.PH_STS, DEFS.CIR_STS_BASE, "STS")):
        data, error, waits = await access_in_phase(device, phase, base + 4 * 64)
        assert error is True and data == 0, f"{name} bank read in phase {phase}: data {data}, pslverr {error}"
        assert waits <= REGS.HIF_CIR_WAIT_MAX, f"{name} bank read in phase {phase} took {waits} wait cycles"

    check_rx_record(await device.wait_record(DEFS.RTYPE_RX), config)
    for base in (DEFS.CIR_PRE_BASE, DEFS.CIR_STS_BASE):
        _, error, waits = await timed_transfer(device.apb, base + 4 * 64)
        assert error is False and waits <= REGS.HIF_CIR_WAIT_MAX, f"idle bank read: pslverr {error}, {waits} waits"


ARMED_TARGETS = [
    ("code table", DEFS.CODE_TBL_BASE, 0x0000000A),
    ("SFD table", DEFS.SFD_TBL_BASE, 0x00000088),
    ("STS map", DEFS.STS_MAP_BASE + 4 * 27, 0x00010001),
    ("frame format", unit_config(DEFS.UNIT_FRM, 1), 0x00000003),
    ("transmit buffer", DEFS.TXBUF_BASE + 4 * 31, 0xA5A5A5A5),
]


async def table_write_while_armed(dut):
    bench = Bench(dut)
    await bench.start(bench.frame_config())
    device = bench.b
    originals = {name: await device.apb.read(address) for name, address, _ in ARMED_TARGETS}

    for arm in ("rx", "tx"):
        if arm == "rx":
            await device.arm_rx(SESSION, 0x400, FAR_AHEAD_CYCLES)
        else:
            await device.arm_tx(SESSION, 0x410, at_time=(device.systime + FAR_AHEAD_CYCLES * 1024) & timing.TS_MASK)
        assert await is_busy(device), f"STATUS.BUSY low with a {arm} operation armed"
        for name, address, flip in ARMED_TARGETS:
            _, error = await device.apb.transfer(address, originals[name] ^ flip)
            assert error is True, f"{name} write while a {arm} operation is armed ended without PSLVERR"
            value = await device.apb.read(address)
            assert value == originals[name], f"{name} changed to {value:#x} by a refused write"

        # a unit config word may change under an operation
        address = unit_config(DEFS.UNIT_FP, 2)
        old = await device.apb.read(address)
        await device.apb.write(address, old ^ 0x100)
        assert await device.apb.read(address) == old ^ 0x100, "fp config write during an operation lost"
        await device.apb.write(address, old)

        await device.command(DEFS.CMD_ABORT)
        record = await device.wait_record(DEFS.RTYPE_RX if arm == "rx" else DEFS.RTYPE_TX)
        assert record.status == DEFS.ST_ABORTED, f"{arm} record after ABORT: {record}"
        assert not await is_busy(device), "STATUS.BUSY still set after the ABORTED record"

    for name, address, flip in ARMED_TARGETS:
        await device.apb.write(address, originals[name] ^ flip)
        assert await device.apb.read(address) == originals[name] ^ flip, f"{name} write lost with nothing armed"
        await device.apb.write(address, originals[name])


async def arm_conflicts(dut):
    bench = Bench(dut)
    await bench.start(bench.frame_config())
    device = bench.b
    far = (device.systime + FAR_AHEAD_CYCLES * 1024) & timing.TS_MASK
    refused, _ = await refused_counts(device)

    # second arm while one is armed
    await device.arm_rx(SESSION, 0x500, FAR_AHEAD_CYCLES)
    await device.command(DEFS.CMD_TX_ARM)
    assert (await refused_counts(device))[0] == refused + 1, "TX_ARM over an armed receive not counted as refused"
    await device.command(DEFS.CMD_ABORT)
    records = await new_records(device)
    assert [(r.type, r.status) for r in records] == [(DEFS.RTYPE_RX, DEFS.ST_ABORTED)], (
        f"records {[str(r) for r in records]}, expected one ABORTED RX record")

    # both arms in one write: the transmission wins
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_TX_TIME_LO, far & 0xFFFFFFFF)
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_TX_TIME_HI, far >> 32)
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_OP, SESSION << REGS.RRC_OP_SESS_LSB)
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_STS_CTR, 0x510)
    await device.command(DEFS.CMD_TX_ARM, DEFS.CMD_RX_ARM)
    await ClockCycles(device.clock, 8)
    state = await device.read_status(DEFS.UNIT_RRC, REGS.RRC_S_STATE)
    assert field(state, REGS.RRC_ST_STATE_LSB, REGS.RRC_ST_STATE_W) == 1, f"rrc state word {state:#x}, expected transmit"
    assert (await refused_counts(device))[0] == refused + 2, "RX_ARM beside TX_ARM not counted as refused"
    await device.command(DEFS.CMD_ABORT)
    records = await new_records(device)
    assert [(r.type, r.status) for r in records] == [(DEFS.RTYPE_TX, DEFS.ST_ABORTED)], (
        f"records {[str(r) for r in records]}, expected one ABORTED TX record")

    # a stop command in the same write refuses the arm; only the soft reset's refusal is a counted one
    for stop in (DEFS.CMD_SRST, DEFS.CMD_ABORT, DEFS.CMD_ZEROIZE):
        await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_OP, SESSION << REGS.RRC_OP_SESS_LSB
                                | 1 << REGS.RRC_OP_RX_IMM)
        before = (await refused_counts(device))[0]
        await device.command(stop, DEFS.CMD_RX_ARM)
        await ClockCycles(device.clock, 2 * SRST_CYCLES)
        assert not await is_busy(device), f"RX_ARM armed beside command bit {stop}"
        if stop == DEFS.CMD_SRST:
            assert (await refused_counts(device))[0] == before + 1, "RX_ARM beside SRST not counted as refused"
        records = await new_records(device)
        assert not records, f"records after command bit {stop} with RX_ARM: {[str(r) for r in records]}"

    # abort with nothing armed
    await device.command(DEFS.CMD_ABORT)
    records = await new_records(device)
    assert not records, f"records after an idle ABORT: {[str(r) for r in records]}"


SRST_DATAPATH = [
    ("preamble CIR", DEFS.CIR_PRE_BASE + 4 * 3, None),
    ("STS CIR", DEFS.CIR_STS_BASE + 4 * 9, None),
    ("transmit buffer", DEFS.TXBUF_BASE + 4 * 2, 0x1234ABCD),
    ("fe config", unit_config(DEFS.UNIT_FE, 2), 0x00100004),
    ("trk status", unit_status(DEFS.UNIT_TRK, 0), None),
    ("acq config", unit_config(DEFS.UNIT_ACQ, 7), 0x00000077),
    ("cir status", unit_status(DEFS.UNIT_CIR, 0), None),
    ("sfd config", unit_config(DEFS.UNIT_SFD, 3), 0x00000011),
    ("fp status", unit_status(DEFS.UNIT_FP, 2), None),
    ("sts config", unit_config(DEFS.UNIT_STS, 7), 0x00000099),
    ("pay config", unit_config(DEFS.UNIT_PAY, 0), 0x00000005),
    ("tx config", unit_config(DEFS.UNIT_TX, 0), 0x00000321),
]

SRST_NORMAL = [
    ("ID", DEFS.REG_ID, None),
    ("code table", DEFS.CODE_TBL_BASE + 4, "same"),
    ("SFD table", DEFS.SFD_TBL_BASE, "same"),
    ("STS map", DEFS.STS_MAP_BASE + 4 * 5, "same"),
    ("session table", session_word(3, 7), 0x5EED0003),
    ("rrc config", unit_config(DEFS.UNIT_RRC, 7), 0x0000ABCD),
    ("rrc status", unit_status(DEFS.UNIT_RRC, 2), None),
    ("key config", unit_config(DEFS.UNIT_KEY, 7), 0x00004321),
    ("key status", unit_status(DEFS.UNIT_KEY, 1), None),
    ("FIFO_LEVEL", DEFS.REG_FIFO_LEVEL, None),
    ("TIME_LO", DEFS.REG_TIME_LO, None),
    ("IRQ_MASK", DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_SRST_DONE),
]


async def soft_reset_access(dut):
    bench = Bench(dut)
    await bench.start(bench.frame_config())
    device = bench.b
    await device.apb.write(DEFS.REG_IRQ_MASK, 1 << DEFS.IRQ_SRST_DONE)
    targets = [(name, address, data, True) for name, address, data in SRST_DATAPATH]
    targets += [(name, address, data, False) for name, address, data in SRST_NORMAL]
    before = {address: await device.apb.read(address) for _, address, data, _ in targets if data is not None}

    # three accesses per soft reset, then STATUS.SRST proves they fell inside it
    for group in range(0, len(targets), 3):
        await device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_SRST_DONE)
        await device.command(DEFS.CMD_SRST)
        for name, address, data, refused in targets[group:group + 3]:
            value = before[address] if data == "same" else data
            rdata, error, _ = await timed_transfer(device.apb, address, value)
            assert error is refused, f"{name} access during a soft reset: pslverr {error}, expected {refused}"
            if refused and value is None:
                assert rdata == 0, f"{name} read during a soft reset returned {rdata:#x}"
        status = await device.apb.read(DEFS.REG_STATUS)
        assert status >> DEFS.STATUS_SRST & 1, "soft reset over before the accesses were done"
        await ClockCycles(device.clock, 2 * SRST_CYCLES)

    for name, address, data, refused in targets:
        if refused and data is not None:
            value = await device.apb.read(address)
            assert value == before[address], f"{name} changed to {value:#x} by a write refused in soft reset"

    # arms refused while the reset runs
    refused_before, _ = await refused_counts(device)
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_OP, SESSION << REGS.RRC_OP_SESS_LSB | 1 << REGS.RRC_OP_RX_IMM)
    await device.command(DEFS.CMD_SRST)
    await device.command(DEFS.CMD_RX_ARM)
    await device.command(DEFS.CMD_TX_ARM)
    assert (await refused_counts(device))[0] == refused_before + 2, "arms during a soft reset not counted as refused"
    assert not await new_records(device, 2 * SRST_CYCLES), "record from an arm during a soft reset"

    # datapath access in the first cycle after the reset ends
    for name, address in (("sfd config", unit_config(DEFS.UNIT_SFD, 3)), ("preamble CIR", DEFS.CIR_PRE_BASE)):
        await device.apb.write(DEFS.REG_IRQ_STATUS, 1 << DEFS.IRQ_SRST_DONE)
        await device.command(DEFS.CMD_SRST)
        if not int(dut.irq_b.value):
            await First(RisingEdge(dut.irq_b), ClockCycles(device.clock, 4 * SRST_CYCLES))
        assert int(dut.irq_b.value), "no SRST_DONE interrupt"
        _, error = await device.apb.transfer(address, aligned=False)
        assert error is False, f"{name} read in the first cycle after the soft reset ended with PSLVERR"


async def arm_keyless_rx(device, count, gap_cycles=12):
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_OP, KEYLESS_SESSION << REGS.RRC_OP_SESS_LSB
                            | 1 << REGS.RRC_OP_RX_IMM)
    await device.write_unit(DEFS.UNIT_RRC, REGS.RRC_W_RX_TIMEOUT, 1)
    for _ in range(count):
        await device.command(DEFS.CMD_RX_ARM)
        await ClockCycles(device.clock, gap_cycles)


async def pop_words(device, count):
    for _ in range(count):
        device.pending_words.append(await device.apb.read(DEFS.REG_FIFO_DATA))


async def fifo_overrun(dut, receive):
    """A host that leaves the FIFO nearly full; each receive needs RX_NEED words reserved."""
    bench = Bench(dut)
    # The aborted transmission below still consumes counter 0x610 at the key unit, whose counter
    # floor then refuses any lower STS counter of the session, so the receive takes a later one.
    config = bench.frame_config(payload=bytes(range(20)), counter=0x620)
    await bench.start(config)
    device = bench.b
    refused, _ = await refused_counts(device)

    # fill with one-word KEY_NOT_READY records until the free words equal a receive's need
    target = REGS.FIFO_DEPTH - RX_NEED
    while True:
        used, free = await fifo_level(device)
        assert used + free == REGS.FIFO_DEPTH, f"FIFO_LEVEL used {used} and free {free} with nothing reserved"
        if used >= target:
            break
        await arm_keyless_rx(device, min(64, target - used))
    assert (used, free) == (target, RX_NEED), f"filled to used {used}, free {free}"
    assert await refused_counts(device) == (refused, 0), "arms refused while filling"

    # exactly enough room, then one word short
    await arm_keyless_rx(device, 1)
    level = await fifo_level(device)
    assert level == (target + 1, RX_NEED - 1), f"arm with free equal to the need: used and free {level}"
    await device.apb.write(DEFS.REG_IRQ_STATUS, 0xFF)
    await arm_keyless_rx(device, 1)
    used, free = await fifo_level(device)
    assert (used, free) == (target + 1, RX_NEED - 1), f"an arm without room changed the FIFO to {used}/{free}"
    assert await device.apb.read(DEFS.REG_OVERRUN) == 1, "OVERRUN count did not move"
    assert await device.apb.read(DEFS.REG_STATUS) >> DEFS.STATUS_OVERRUN & 1, "STATUS.OVERRUN not set"
    assert await device.apb.read(DEFS.REG_IRQ_STATUS) >> DEFS.IRQ_OVERRUN & 1, "IRQ OVERRUN not set"
    assert await refused_counts(device) == (refused, 1), "NO_ROOM count did not move"
    assert not await is_busy(device), "an arm without room left the controller busy"

    # a transmission reserves only its own words
    far = (device.systime + FAR_AHEAD_CYCLES * 1024) & timing.TS_MASK
    await device.arm_tx(SESSION, 0x610, at_time=far)
    await ClockCycles(device.clock, 8)
    level = await fifo_level(device)
    assert level == (target + 1, RX_NEED - 1 - TX_NEED), (
        f"TX armed at free {RX_NEED - 1}: used and free {level}, expected {(target + 1, RX_NEED - 1 - TX_NEED)}")
    state = await device.read_status(DEFS.UNIT_RRC, REGS.RRC_S_STATE)
    assert field(state, REGS.RRC_ST_RSV_LSB, REGS.RRC_ST_RSV_W) == TX_NEED, f"rrc state word {state:#x}"
    await device.command(DEFS.CMD_ABORT)
    await ClockCycles(device.clock, 32)
    level = await fifo_level(device)
    assert level == (target + 2, RX_NEED - 2), f"after the ABORTED TX record: used and free {level}"

    # sticky status and counter clear
    await device.apb.write(DEFS.REG_STATUS, 1 << DEFS.STATUS_OVERRUN)
    assert not await device.apb.read(DEFS.REG_STATUS) >> DEFS.STATUS_OVERRUN & 1, "STATUS.OVERRUN not cleared"
    await device.apb.write(DEFS.REG_OVERRUN, 0)
    assert await device.apb.read(DEFS.REG_OVERRUN) == 0

    # the slow host pops two words, and a receive fits again
    await pop_words(device, 2)
    level = await fifo_level(device)
    assert level == (target, RX_NEED), f"after two pops: used and free {level}"
    if receive:
        await device.arm_rx(SESSION, config.sts_counter, 20000)
        await bench.a.load_payload(config.payload)
        await bench.a.arm_tx(SESSION, config.sts_counter)
        await wait_idle(device)
        await ClockCycles(device.clock, 8)
        used, free = await fifo_level(device)
        assert used + free == REGS.FIFO_DEPTH, f"unused reservation kept: used {used}, free {free}"
    else:
        await arm_keyless_rx(device, 1)
        level = await fifo_level(device)
        assert level == (target + 1, RX_NEED - 1), f"receive after the pops: used and free {level}"

    # every record arrived once and in sequence
    while (await fifo_level(device))[0]:
        await device.drain()
    records = device.records
    assert not device.pending_words, f"{len(device.pending_words)} words of a cut record"
    if receive:
        check_rx_record(records[-1], config)
    gaps = [i for i in range(1, len(records)) if records[i].sequence != (records[i - 1].sequence + 1) & 0xFF]
    assert not gaps, f"sequence breaks at records {gaps[:5]}"
    keyless = [r for r in records if r.status == DEFS.ST_KEY_NOT_READY and r.type == DEFS.RTYPE_RX]
    assert len(keyless) == target + 1 + (0 if receive else 1), f"{len(keyless)} KEY_NOT_READY records"


# hardware reset release

CONTROL_OUTPUTS = ("tx_active", "rx_en", "irq", "pready")


def low_outputs(dut, side, names=CONTROL_OUTPUTS):
    bad = []
    for name in names + ("tx_chip",):
        value = getattr(dut, f"{name}_{side}").value
        if not value.is_resolvable or int(value):
            bad.append(f"{name}={value}")
    return bad


async def reset_release(dut):
    bench = Bench(dut)
    device = bench.a
    apb = device.apb
    await Timer(1, unit="ns")
    period_fs = int(dut.period_a_as.value) / 1000
    period_ps = period_fs / 1000
    leads_ps = [2, 7, 40, 3000, round(period_ps / 2), round(period_ps) - 40, round(period_ps) - 7, round(period_ps) - 2]
    first_edges = {}
    first_times = {}

    for lead in leads_ps:
        # assertion at a random point of a cycle, with an access attempted under it
        await RisingEdge(device.clock)
        await Timer(bench.rng.randint(100, int(period_ps) - 100), unit="ps")
        device.reset_n.value = 0
        await Timer(2, unit="ps")
        bad = low_outputs(dut, "a")
        assert not bad, f"outputs not low 2 ps after rst_n fell: {bad}"
        await RisingEdge(device.clock)
        apb.psel.value = 1
        apb.paddr.value = DEFS.REG_ID
        await RisingEdge(device.clock)
        apb.penable.value = 1
        for _ in range(3):
            await RisingEdge(device.clock)
            bad = low_outputs(dut, "a")
            assert not bad, f"outputs during reset: {bad}"
        apb.idle()
        await RisingEdge(device.clock)

        # release `lead` ps before an edge
        await RisingEdge(device.clock)
        await Timer(round(period_fs - lead * 1000), unit="fs")
        device.reset_n.value = 1
        for edge in (1, 2):
            await RisingEdge(device.clock)
            bad = low_outputs(dut, "a", ("tx_active", "rx_en", "irq"))
            assert not bad, f"release {lead} ps before an edge: outputs before edge {edge}: {bad}"
            assert device.systime == 0, f"release {lead} ps before an edge: time base ran before edge {edge}"

        # first cycle out of reset
        monitor = cocotb.start_soon(first_count_edge(device, 3))
        data, error = await apb.transfer(DEFS.REG_TIME_LO, aligned=False)
        assert error is False and data is not None, f"release {lead} ps before an edge: TIME_LO read {data}, {error}"
        first_times[lead] = data
        assert await apb.read(DEFS.REG_ID) == DEFS.ID_VALUE
        await apb.write(unit_config(DEFS.UNIT_TX, 0), 0x55)
        assert await apb.read(unit_config(DEFS.UNIT_TX, 0)) == 0x55
        _, error, _ = await timed_transfer(apb, DEFS.CIR_PRE_BASE)
        assert error is False, "CIR read after reset ended with PSLVERR"
        first_edges[lead] = await monitor

    dut._log.info("first TIME_LO by lead (ps): %s; first edge with a running time base: %s", first_times, first_edges)
    assert len(set(first_edges.values())) == 1, f"reset left on different edges: {first_edges}"
    assert len(set(first_times.values())) == 1, f"first TIME_LO differs with the release offset: {first_times}"
    assert min(first_edges.values()) >= 3, f"time base ran before the second edge after release: {first_edges}"


async def first_count_edge(device, edge, limit=16):
    """Index, counted from the release, of the first edge after which the time base has moved."""
    while edge < limit:
        await RisingEdge(device.clock)
        await ReadOnly()
        if device.systime != 0:
            return edge
        edge += 1
    return limit
