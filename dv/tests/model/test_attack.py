import numpy as np
import pytest

from npl_model import attack, crypto, frame

TAPS = 1016
AMPLITUDE = 8000
PNR_DB = 20.0


def power(bank):
    return bank[0].astype(float) ** 2 + bank[1].astype(float) ** 2


def test_forged_frame_differs_only_in_sts():
    keys = crypto.kdf(bytes(range(16)), 0, 1)
    config = frame.FrameConfig(sts_key=keys.sts_key, upper96=keys.upper96, sts_counter=7, payload=b"abc")
    genuine = frame.build_chips(config)
    forged = frame.build_chips(attack.forged_config(config))
    start, length = genuine.sections["sts"]
    assert forged.sections == genuine.sections
    assert np.array_equal(np.delete(genuine.chips, np.s_[start:start + length]),
                          np.delete(forged.chips, np.s_[start:start + length]))
    agreement = np.mean(genuine.chips[start:start + length:8] == forged.chips[start:start + length:8])
    assert 0.35 < agreement < 0.65


def test_pulse_train_lies_in_the_sts_field_at_one_phase():
    built = frame.build_chips(frame.FrameConfig(n_sts=2, payload=b"x"))
    start, length = built.sections["sts"]
    train = attack.sts_pulse_train(built, np.random.default_rng(1), 0.5, -3)
    positions = np.flatnonzero(train)
    assert len(positions) == length // 8
    assert positions[0] == start - 3 and positions[-1] < start + length
    assert np.all(np.diff(positions) == 8) and np.all(np.abs(train[positions]) == 0.5)
    assert attack.pulse_amplitude(20.0, 20.0) == pytest.approx(1.0)
    assert attack.pulse_amplitude(10.0, 20.0, path_energy=1.1) == pytest.approx(np.sqrt(0.11))


def test_clear_banks_hold_the_genuine_path_at_the_stated_noise():
    case = attack.bank_case(np.random.default_rng(2), "clear", taps=TAPS, amplitude=AMPLITUDE, pnr_db=PNR_DB)
    for bank in (case.pre, case.sts):
        p = power(bank)
        assert abs(int(np.argmax(p)) - case.delay) <= 1
        noise = np.mean(p[256:384])
        assert 10 * np.log10(AMPLITUDE ** 2 / noise) == pytest.approx(PNR_DB, abs=2.0)
    assert case.first_path_ticks == pytest.approx(128 * case.delay)


def test_copy_with_wrong_sts_reaches_the_preamble_bank_only():
    rng = np.random.default_rng(3)
    case = attack.bank_case(rng, "copy", 0.0, taps=TAPS, amplitude=AMPLITUDE, pnr_db=PNR_DB)
    early = int(round(case.delay - attack.EARLY_COPY_CHIPS))
    genuine = int(round(case.delay))
    p_pre, p_sts = power(case.pre), power(case.sts)
    assert max(p_pre[early - 1:early + 2]) > 0.3 * AMPLITUDE ** 2
    assert max(p_sts[early - 1:early + 2]) < 0.05 * AMPLITUDE ** 2
    assert max(p_sts[genuine - 1:genuine + 2]) > 0.3 * AMPLITUDE ** 2


def test_preamble_energy_and_pulse_levels():
    rng = np.random.default_rng(4)
    case = attack.bank_case(rng, "preamble", -6.0, taps=TAPS, amplitude=AMPLITUDE, pnr_db=PNR_DB)
    early = int(round(case.delay - attack.EARLY_COPY_CHIPS))
    assert max(power(case.pre)[early - 1:early + 2]) > 0.1 * AMPLITUDE ** 2
    assert max(power(case.sts)[early - 1:early + 2]) < 0.02 * AMPLITUDE ** 2

    case = attack.bank_case(rng, "spread", 10 * np.log10(7.5), taps=TAPS, amplitude=AMPLITUDE, pnr_db=PNR_DB)
    ahead = power(case.pre)[int(case.delay) - 32:int(case.delay) - 1]
    noise = AMPLITUDE ** 2 / 10 ** (PNR_DB / 10)
    assert np.mean(ahead) / noise == pytest.approx(8.5, rel=0.3)
    assert max(power(case.sts)[int(case.delay) - 32:int(case.delay) - 1]) < 20 * noise

    # pulse energy on the lags of its chip phase next to the zero lag, over the noise of a tap
    levels = []
    for _ in range(40):
        case = attack.bank_case(rng, "pulses", 20.0, taps=TAPS, amplitude=AMPLITUDE, pnr_db=PNR_DB)
        p = power(case.sts)
        for k in range(1, 17):
            at = int(np.floor(case.delay + case.attack["offset"])) + 8 * k
            levels.append((np.sum(p[at - 2:at + 4]) - 6 * noise) / noise)
    assert 10 * np.log10(np.mean(levels)) == pytest.approx(20.0, abs=1.0)
