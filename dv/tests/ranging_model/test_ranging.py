from dataclasses import replace

import pytest
from cryptography.hazmat.primitives import cmac
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from npl_model import crypto, ranging
from npl_model.frame import FrameConfig

ROOT = bytes.fromhex("3c4fcf098815f7aba6d2ae2816157e2b")


def aes(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def cmac_of(key, data):
    mac = cmac.CMAC(algorithms.AES(key))
    mac.update(data)
    return mac.finalize()


def short_frame():
    return FrameConfig(k=127, l_log2=2, n_pre=16, n_sfd=8, n_sts=1, cir_taps=1016)


# time of flight

def test_tof_exact_quotient():
    assert ranging.tof_sixteenths(1000, 1000, 500, 500) == 4000


def test_tof_hundred_ticks_from_unequal_replies():
    # T = 100, Db = 50000, Da = 60000, so Ra = 50200 and Rb = 60200
    assert ranging.tof_sixteenths(50200, 60200, 60000, 50000) == 1600


def test_tof_rounds_toward_zero_both_signs():
    # -13 x 16 / 19 = -10.95
    assert ranging.tof_sixteenths(3, 5, 4, 7) == -10
    # 2 x 16 / 3 = 10.67
    assert ranging.tof_sixteenths(1, 2, 0, 0) == 10


def test_tof_largest_intervals_stay_exact():
    full = (1 << 32) - 1
    value = ranging.tof_sixteenths(full, full, full - 1, full - 1)
    numerator = 16 * (full * full - (full - 1) ** 2)
    assert value == numerator // (4 * full - 2)


def test_interval_wraps_modulo_2_40_and_keeps_32_bits():
    assert ranging.interval(5, (1 << 40) - 3) == 8
    assert ranging.interval(0x12_0000_0010, 0x11_0000_0000) == 0x10


def test_intervals_from_six_timestamps():
    ra, rb, da, db = ranging.intervals(1000, 50_000, 90_000, 41_200, 101_200, 150_200)
    assert (ra, rb, da, db) == (40_200, 60_200, 60_000, 40_000)


def test_tof_weights_of_a_symmetric_exchange():
    weights = ranging.tof_weights(50200, 50200, 50000, 50000)
    assert weights["resp_rx"] == pytest.approx(0.5, abs=1e-3)
    assert weights["poll_rx"] == pytest.approx(0.25, abs=1e-3)
    assert weights["final_rx"] == pytest.approx(0.25, abs=1e-3)


# counters and draws

def test_counter_fields():
    assert ranging.sts_counter(2, 3, 4) == 0x21A00
    assert ranging.sts_counter(0, 31, 15, 127) == 0xFFFF
    with pytest.raises(ValueError):
        ranging.sts_counter(1 << 16, 0, 0)


def test_hop_input_layout():
    assert ranging.hop_input(0x01020304).hex() == "01" + "00" * 11 + "01020304"


def test_contention_input_layout():
    block = ranging.contention_input(0xA1B2C3D4, 7, 2, 1)
    assert block.hex() == "02000000" + "a1b2c3d4" + "00000007" + "0002" + "0001"


def test_multiply_high():
    assert ranging.multiply_high(bytes.fromhex("80000000"), 5) == 2
    assert ranging.multiply_high(bytes.fromhex("ffffffff"), 31) == 30
    assert ranging.multiply_high(bytes.fromhex("00000000"), 31) == 0


def test_hop_round_against_the_cipher():
    keys = crypto.kdf(ROOT, 3, 0x101)
    for block in range(1, 20):
        y = aes(keys.hop_key, bytes([1]) + bytes(11) + block.to_bytes(4, "big"))
        assert ranging.hop_round(keys.hop_key, block, 7) == (int.from_bytes(y[:4], "big") * 7) >> 32


def test_contention_slot_against_the_cipher():
    keys = crypto.kdf(ROOT, 3, 0x101)
    y = aes(keys.cont_key, bytes([2, 0, 0, 0]) + (55).to_bytes(4, "big") + (9).to_bytes(4, "big")
            + (1).to_bytes(2, "big") + (0).to_bytes(2, "big"))
    assert ranging.contention_slot(keys.cont_key, 55, 9, 1, 4) == (int.from_bytes(y[:4], "big") * 4) >> 32


def test_draws_differ_between_responder_identifiers():
    keys = crypto.kdf(ROOT, 3, 0x101)
    first = [ranging.contention_slot(keys.cont_key, 1, b, 0, 8) for b in range(32)]
    second = [ranging.contention_slot(keys.cont_key, 2, b, 0, 8) for b in range(32)]
    assert first != second


# messages and tags

def test_message_key_is_kdf_output_5():
    message = bytes([5]) + b"NPL-KDF" + bytes([0, 3]) + (0x101).to_bytes(4, "big") + (512).to_bytes(2, "big")
    assert crypto.kdf(ROOT, 3, 0x101).msg_key == cmac_of(ROOT, message)


def test_poll_and_resp_bytes():
    assert ranging.poll_bytes(0x42, 0x1234, 5) == bytes([1, 0x42, 0x34, 5])
    assert ranging.resp_bytes(0x42, 0x1234, 5, 0x01020304) == bytes([2, 0x42, 0x34, 5, 4, 3, 2, 1])
    assert ranging.parse_message(ranging.resp_bytes(1, 2, 3, 0xCAFE)).resp_id == 0xCAFE


def test_final_bytes_and_tag():
    key = crypto.kdf(ROOT, 3, 0x101).msg_key
    data = ranging.final_bytes(key, 0x00021A00, 3, 2, 3, 0x11223344, 0x55667788, 0xA1B2C3D4)
    fields = bytes([0x44, 0x33, 0x22, 0x11, 0x88, 0x77, 0x66, 0x55, 0xD4, 0xC3, 0xB2, 0xA1])
    assert len(data) == 24 and data[:16] == bytes([3, 3, 2, 3]) + fields
    # C || m is exactly one block
    assert data[16:] == cmac_of(key, bytes.fromhex("00021a00") + fields)[:8]
    parsed = ranging.parse_message(data, key, 0x00021A00)
    assert (parsed.ra, parsed.da, parsed.resp_id, parsed.tag_ok) == (0x11223344, 0x55667788, 0xA1B2C3D4, True)
    assert ranging.accepts(parsed, ranging.FINAL, 3, 2, 3, 0xA1B2C3D4)
    assert not ranging.accepts(parsed, ranging.FINAL, 3, 2, 3, 0xA1B2C3D5)


def test_final_with_changed_ra_fails_its_tag():
    key = crypto.kdf(ROOT, 3, 0x101).msg_key
    data = bytearray(ranging.final_bytes(key, 0x100, 3, 0, 0, 40_000, 50_000, 7))
    data[4] ^= 0x01
    parsed = ranging.parse_message(bytes(data), key, 0x100)
    assert parsed.tag_ok is False
    assert not ranging.accepts(parsed, ranging.FINAL, 3, 0, 0)


def test_tag_binds_the_counter():
    key = crypto.kdf(ROOT, 3, 0x101).msg_key
    data = ranging.final_bytes(key, 0x100, 3, 0, 0, 1, 2, 7)
    assert ranging.parse_message(data, key, 0x180).tag_ok is False


def test_header_is_outside_the_tag():
    key = crypto.kdf(ROOT, 3, 0x101).msg_key
    first = ranging.final_bytes(key, 0x100, 3, 0, 0, 1, 2, 7)
    second = ranging.final_bytes(key, 0x100, 9, 4, 1, 1, 2, 7)
    assert first[16:] == second[16:]


def test_report_carries_signed_tof():
    key = crypto.kdf(ROOT, 3, 0x101).msg_key
    data = ranging.report_bytes(key, 0x300, 3, 1, 0, -37)
    assert len(data) == 16 and data[4:8] == (2**32 - 37).to_bytes(4, "little")
    assert data[8:] == cmac_of(key, (0x300).to_bytes(4, "big") + data[4:8])[:8]
    assert ranging.parse_message(data, key, 0x300).tof == -37


def test_header_mismatch_is_not_accepted():
    parsed = ranging.parse_message(ranging.poll_bytes(3, 0x105, 2))
    assert ranging.accepts(parsed, ranging.POLL, 3, 0x205, 2)
    assert not ranging.accepts(parsed, ranging.POLL, 3, 0x106, 2)
    assert not ranging.accepts(parsed, ranging.POLL, 4, 0x105, 2)
    assert not ranging.accepts(parsed, ranging.RESP, 3, 0x105, 2)


# schedule and slot plan

def test_schedule_times():
    session = ranging.Session(blk_start=(1 << 40) - 1024, blk_len=100_000, slot_len=9000, slots=4, rounds=3,
                              reply=2_000_000)
    assert ranging.block_start(session, 1) == 100_000 * 1024 - 1024
    assert ranging.round_start(session, 0, 2) == (2 * 4 * 9000 * 1024 - 1024)
    assert ranging.slot_start(session, 1, 1, 3) == (100_000 + 4 * 9000 + 3 * 9000) * 1024 - 1024
    assert ranging.rmarker_time(session, 0, 0, 0) == 2_000_000 - 1024
    indexed = replace(session, blk_index=5)
    assert ranging.block_start(indexed, 5) == session.blk_start
    assert ranging.block_start(indexed, 6) == ranging.block_start(session, 1)


def test_receive_windows():
    config = short_frame()
    session = ranging.Session(win_margin=16, drift=13, slots=3, slot_len=9000)
    lead = 24 * 508 * 128
    expected = 10_000_000
    # nominal opening 8,423,040, widened by 8,423,040 >> 13 = 1,028
    assert lead == 1_560_576
    window = ranging.receive_window(session, config, ranging.POLL, expected, 9_999_000, 0)
    assert window == (8_422_012, 10_017_412)
    assert ranging.receive_window(replace(session, drift=0), config, ranging.POLL, expected, 0, 0) == (
        8_423_040, 10_016_384)
    slot_begin = 9_000_000
    opening, closing = ranging.receive_window(session, config, ranging.RESP, expected, slot_begin, 0)
    assert opening == slot_begin
    assert closing == min(10_017_412, slot_begin + 9000 * 1024 - ranging.tail_ticks(config, 8))
    # widening is held to one round
    anchor = (8_423_040 - (1 << 36)) & ranging.TS_MASK
    capped = ranging.receive_window(replace(session, drift=1), config, ranging.POLL, expected, 0, anchor)
    assert capped == ((8_423_040 - 27_648_000) & ranging.TS_MASK, expected + 16 * 1024 + 27_648_000)

def test_slot_plan_without_and_with_contention():
    plain = ranging.Session(report=True)
    assert [ranging.message_slot(plain, m) for m in (1, 3, 4)] == [0, 2, 3]
    assert ranging.message_slot(plain, ranging.RESP, 5) == 1
    contention = ranging.Session(cont=True, cslots=4, report=True)
    assert ranging.message_slot(contention, ranging.RESP, 2) == 3
    assert ranging.message_slot(contention, ranging.FINAL) == 5
    assert ranging.message_slot(contention, ranging.REPORT) == 6
    assert ranging.slots_needed(contention) == 7


def test_frame_lead_and_tail():
    config = short_frame()
    assert ranging.lead_chips(config) == 24 * 508
    assert ranging.tail_chips(config, 24) == 2 * 1016 + (44 + 2 * (192 + 22)) * 128
    assert ranging.tail_chips(config, 4) == 2 * 1016 + (44 + 2 * (32 + 22)) * 128


def test_config_checks():
    config = short_frame()
    reply, slot = ranging.minimum_slot(config, 16)
    good = ranging.Session(rounds=2, slots=3, slot_len=slot, blk_len=6 * slot, reply=reply, win_margin=16)
    assert not ranging.config_error(good, config)
    assert ranging.config_error(replace(good, rounds=0), config)
    assert ranging.config_error(replace(good, slots=2), config)
    assert ranging.config_error(replace(good, report=True), config)
    assert ranging.config_error(replace(good, blk_len=6 * slot - 1), config)
    # REPLY holds the arm lead and the end of a receive in the slot before
    end_bound = ranging.lead_ticks(config) + (64 + ranging.RX_END_CYCLES) * 1024
    assert ranging.config_error(replace(good, reply=end_bound - 1), config)
    assert not ranging.config_error(replace(good, reply=end_bound), config)
    wide_reply, wide_slot = ranging.minimum_slot(config, 700)
    wide = replace(good, slot_len=wide_slot, blk_len=6 * wide_slot, reply=wide_reply, win_margin=700)
    margin_bound = ranging.lead_ticks(config) + (64 + 700) * 1024
    assert ranging.config_error(replace(wide, reply=margin_bound - 1), config)
    assert not ranging.config_error(replace(wide, reply=margin_bound), config)
    tail = ranging.tail_ticks(config, 24) + 16 * 1024
    assert not ranging.config_error(replace(good, slot_len=-(-(reply + tail) // 1024)), config)
    assert ranging.config_error(replace(good, slot_len=(reply + tail) // 1024 - 1), config)
    assert ranging.config_error(replace(good, blk_len=1 << 28), config)
    assert not ranging.config_error(good, config, ahead_ticks=(1 << 39) - 1)
    assert ranging.config_error(good, config, ahead_ticks=1 << 39)


def test_session_table_words():
    session = ranging.Session(index=2, ident=0x5A, role=1, hop=True, cont=True, report=True, retry=3, drift=13,
                              blk_start=0x12_3456_7890, rounds=5, slots=7, cslots=3, blk_len=400_000,
                              slot_len=9000, reply=1_700_000, resp_id=0xDEADBEEF, win_margin=24, blk_index=0x1234)
    words = session.table_words()
    assert words[0] == 0x5A0D031F
    assert words[1] == 0x34567890 and words[2] == 0x03070512
    assert words[3:] == [400_000, 9000, 1_700_000, 0xDEADBEEF, 0x12340018]


# exchange sequences

def kinds(records):
    return [(r.type, r.status, ranging.MESSAGE_NAMES.get(r.message, "")) for r in records]


def keys_for(session):
    return ranging.KeyEpochs([(0, crypto.kdf(ROOT, session.ident, 0x101))])


def test_nominal_exchange_records():
    session = ranging.Session(rounds=1, slots=3)
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (3, 0, "")]
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, "")]
    assert [r.counter for r in initiator[:3]] == [0x000, 0x080, 0x100]


def test_exchange_with_report():
    session = ranging.Session(rounds=1, slots=4, report=True)
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 2)
    assert kinds(initiator)[:5] == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (1, 0, "REPORT"), (3, 0, "")]
    assert kinds(responder)[:5] == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, ""), (2, 0, "REPORT")]
    assert initiator[5].counter == 1 << 16


def test_retry_after_a_lost_poll():
    session = ranging.Session(rounds=2, slots=3, retry=1)
    air = {(0, 0): ranging.Air(poll_lost=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 1, "RESP"), (2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"),
                                (3, 0, "")]
    assert kinds(responder) == [(1, 1, "POLL"), (1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, "")]
    assert initiator[2].counter == 1 << 11
    assert initiator[-1].attempt == 1


def test_retry_limit():
    session = ranging.Session(rounds=3, slots=3, retry=1)
    air = {(0, 0): ranging.Air(poll_lost=True), (0, 1): ranging.Air(poll_lost=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 1, "RESP"), (2, 0, "POLL"), (1, 1, "RESP"), (3, 14, "")]
    assert kinds(responder) == [(1, 1, "POLL"), (1, 1, "POLL"), (3, 14, "")]
    assert [r.attempt for r in initiator] == [0, 0, 1, 1, 1]


def test_lost_resp_without_report_retries_at_both_ends():
    session = ranging.Session(rounds=3, slots=3, retry=2)
    air = {(0, 0): ranging.Air(resp_lost=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 1, "FINAL"), (1, 0, "POLL"), (2, 0, "RESP"),
                                (1, 0, "FINAL"), (3, 0, "")]
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 1, "RESP"), (2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"),
                                (3, 0, "")]


def test_lost_final_without_report_retries_at_the_responder_only():
    session = ranging.Session(rounds=2, slots=3, retry=1)
    air = {(0, 0): ranging.Air(final_lost=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (3, 0, "")]
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 1, "FINAL"), (1, 1, "POLL"), (3, 14, "")]


def test_collision_without_report_retries_at_both_ends():
    session = ranging.Session(rounds=2, slots=5, retry=1, cont=True, cslots=2, resp_id=5)
    air = {(0, 0): ranging.Air(resp_collided=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(responder)[:4] == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 1, "FINAL"), (1, 0, "POLL")]
    assert kinds(initiator)[-1] == (3, 0, "") and initiator[-1].attempt == 1
    assert kinds(responder)[-1] == (3, 0, "") and responder[-1].attempt == 1


def test_lost_final_with_report_retries_at_the_responder_only():
    session = ranging.Session(rounds=2, slots=4, retry=1, report=True)
    air = {(0, 0): ranging.Air(final_lost=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (1, 1, "REPORT"), (3, 1, "")]
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 1, "FINAL"), (1, 1, "POLL"), (3, 14, "")]


def test_lost_report():
    session = ranging.Session(rounds=2, slots=4, retry=1, report=True)
    air = {(0, 0): ranging.Air(report_lost=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (1, 1, "REPORT"), (3, 1, "")]
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, ""), (2, 0, "REPORT")]


def test_refused_keys_fail_the_attempt_at_both_ends():
    session = ranging.Session(rounds=2, slots=3, retry=1)
    air = {(0, 0): ranging.Air(no_keys=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 7, "POLL"), (2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (3, 0, "")]
    assert kinds(responder) == [(1, 7, "POLL"), (1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, "")]
    assert [r.length for r in (initiator[0], responder[0])] == [0, 0]
    assert initiator[-1].attempt == responder[-1].attempt == 1


def test_refused_keys_on_the_last_attempt():
    session = ranging.Session(rounds=1, slots=3, retry=0)
    air = {(0, 0): ranging.Air(no_keys=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 7, "POLL"), (3, 14, "")]
    assert kinds(responder) == [(1, 7, "POLL"), (3, 14, "")]


def test_collision_with_report_retries_at_both_ends():
    session = ranging.Session(rounds=2, slots=6, retry=1, report=True, cont=True, cslots=2, resp_id=5)
    air = {(0, 0): ranging.Air(resp_collided=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert [r.status for r in initiator if r.message == ranging.RESP][:2].count(None) == 1
    assert kinds(responder)[:4] == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 1, "FINAL"), (1, 0, "POLL")]
    assert kinds(initiator)[-1] == (3, 0, "") and initiator[-1].attempt == 1


def collided_session(report=True):
    return ranging.Session(rounds=2, slots=6 if report else 5, retry=1, report=report, cont=True, cslots=2,
                           resp_id=5)


def test_collision_capture_of_own_resp_ends_in_round_0():
    session = collided_session()
    air = {(0, 0): ranging.Air(resp_collided=True, resp_captured=5)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator)[-3:] == [(2, 0, "FINAL"), (1, 0, "REPORT"), (3, 0, "")]
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, ""), (2, 0, "REPORT")]
    assert {r.round_index for r in initiator + responder} == {0}
    assert initiator[-1].peer == responder[3].peer == 5


def test_collision_capture_of_second_responder():
    session = collided_session()
    air = {(0, 0): ranging.Air(resp_collided=True, resp_captured=9)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    resp = [r for r in initiator if r.message == ranging.RESP][-1]
    assert (resp.status, resp.peer, resp.payload[4:]) == (0, 9, (9).to_bytes(4, "little"))
    assert kinds(initiator)[-3:] == [(2, 0, "FINAL"), (1, 1, "REPORT"), (3, 1, "")]
    assert initiator[-1].peer == 9 and initiator[-1].attempt == 0
    # the FINAL for the second responder arrives whole and is not accepted
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (1, 1, "POLL"), (3, 14, "")]
    assert responder[2].peer == 9 and responder[-1].attempt == 1


def test_collision_capture_with_sts_fail_ends_the_initiator():
    session = collided_session()
    air = {(0, 0): ranging.Air(resp_collided=True, resp_captured=5, resp_sts_fail=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator)[-2:] == [(1, 4, "RESP"), (3, 4, "")]
    assert initiator[-2].length == ranging.RX_FIXED_WORDS + 2 and initiator[-1].peer == 0
    assert not any(r.message == ranging.FINAL for r in initiator)
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 1, "FINAL"), (1, 1, "POLL"), (3, 14, "")]


def test_collision_capture_without_report():
    session = collided_session(report=False)
    air = {(0, 0): ranging.Air(resp_collided=True, resp_captured=9)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator)[-2:] == [(2, 0, "FINAL"), (3, 0, "")] and initiator[-1].peer == 9
    assert kinds(responder)[2:] == [(1, 0, "FINAL"), (1, 1, "POLL"), (3, 14, "")]


@pytest.mark.parametrize("status", [ranging.TX_LATE, ranging.KEY_NOT_READY, ranging.SLOT_MISSED])
def test_failed_report_transmission(status):
    session = ranging.Session(rounds=2, slots=4, retry=1, report=True)
    air = {(0, 0): ranging.Air(report_tx_status=status)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, ""), (2, status, "REPORT")]
    assert responder[-1].length == 0
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (1, 1, "REPORT"), (3, 1, "")]


def test_skipped_report_transmission():
    session = ranging.Session(rounds=2, slots=4, retry=1, report=True)
    air = {(0, 0): ranging.Air(report_tx_status=ranging.SKIPPED)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(responder)[-1] == (4, 8, "") and responder[-1].slot == 3 and responder[-1].length == 1
    assert kinds(initiator)[-1] == (3, 1, "")


@pytest.mark.parametrize("report", [False, True])
def test_abort_in_the_final_check_stops_the_responder(report):
    session = ranging.Session(rounds=2, slots=4 if report else 3, retry=1, report=report)
    air = {(0, 0): ranging.Air(final_check_aborted=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 2, air)
    assert kinds(responder) == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL")]
    if report:
        assert kinds(initiator)[2:5] == [(2, 0, "FINAL"), (1, 1, "REPORT"), (3, 1, "")]
    else:
        assert kinds(initiator)[2:4] == [(2, 0, "FINAL"), (3, 0, "")]
    # the initiator goes on in the next block and finds no responder there
    assert [r.block for r in initiator][-1] == 1


def test_abort_in_the_report_check_stops_the_initiator():
    session = ranging.Session(rounds=1, slots=4, report=True)
    air = {(0, 0): ranging.Air(report_check_aborted=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 2, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (1, 0, "REPORT")]
    assert kinds(responder)[:5] == [(1, 0, "POLL"), (2, 0, "RESP"), (1, 0, "FINAL"), (3, 0, ""), (2, 0, "REPORT")]
    assert kinds(responder)[5:] == [(1, 1, "POLL"), (3, 14, "")]


def test_soft_reset_in_the_report_receive():
    session = ranging.Session(rounds=2, slots=4, retry=1, report=True)
    air = {(0, 0): ranging.Air(report_rx_reset=True)}
    initiator, responder = ranging.exchange_records(session, keys_for(session), 0, 1, air)
    assert kinds(initiator) == [(2, 0, "POLL"), (1, 0, "RESP"), (2, 0, "FINAL"), (1, 5, "REPORT"), (3, 5, "")]
    assert initiator[3].length == 0 and initiator[-1].peer == session.resp_id
    assert kinds(responder)[-1] == (2, 0, "REPORT")


def test_contention_receives_until_the_resp_slot():
    session = ranging.Session(rounds=1, slots=6, cont=True, cslots=4, resp_id=77)
    keys = keys_for(session)
    c = ranging.contention_slot(keys.keys(0).cont_key, 77, 0, 0, 4)
    initiator, responder = ranging.exchange_records(session, keys, 0, 1)
    receives = [r for r in initiator if r.message == ranging.RESP]
    assert [r.status for r in receives] == [1] * c + [0]
    assert receives[-1].slot == 1 + c
    assert responder[1].slot == 1 + c and responder[2].slot == 5


def test_hopping_rounds_follow_the_draw():
    session = ranging.Session(rounds=8, slots=3, hop=True)
    keys = keys_for(session)
    rounds = ranging.block_rounds(session, keys, 0, 6)
    assert rounds[0] == 0
    for block in range(1, 6):
        assert rounds[block] == ranging.hop_round(keys.keys(block - 1).hop_key, block, 8)
    initiator, _ = ranging.exchange_records(session, keys, 0, 6)
    assert [r.round_index for r in initiator if r.message == ranging.POLL] == [rounds[b] for b in range(6)]


def test_key_change_restarts_the_block_field():
    session = ranging.Session(rounds=1, slots=3)
    old = crypto.kdf(ROOT, 0, 0x101)
    new = crypto.kdf(ROOT, 0, 0x102)
    keys = ranging.KeyEpochs([(0, old), (2, new)])
    initiator, _ = ranging.exchange_records(session, keys, 0, 3)
    polls = [r.counter for r in initiator if r.message == ranging.POLL]
    assert polls == [0, 1 << 16, 0]
    assert keys.keys(1) is old and keys.keys(2) is new


def test_range_words():
    info = ranging.range_info(0x1234, 5, ranging.RESPONDER, 2, nlos=True, clip=True)
    assert info == 0x2D051234
    assert ranging.range_words(-16, 1, 2, 3, 4, info, 9) == [0xFFFFFFF0, 1, 2, 3, 4, 0x2D051234, 9]
    assert ranging.record_header(3, 0, 2, 0x81, 7) == 0x30028107



def test_sessions_merge_in_slot_order():
    first = ranging.Session(index=0, ident=1, rounds=1, slots=3, slot_len=1000, blk_len=8000)
    second = replace(first, index=1, ident=2, blk_start=3000 * 1024)
    records = [ranging.exchange_records(s, keys_for(s), 0, 2)[0] for s in (first, second)]
    merged = ranging.merge_by_time(records, [first, second])
    assert len(merged) == 16
    order = [(r.session, r.block) for r in merged]
    assert order == [(0, 0)] * 4 + [(1, 0)] * 4 + [(0, 1)] * 4 + [(1, 1)] * 4
