from dataclasses import dataclass, field, replace

from . import crypto, timing
from .frame import DATA_CHIPS

TS_MASK = (1 << 40) - 1
U32 = (1 << 32) - 1
TICKS_PER_CYCLE = 1024
ARM_LEAD_CYCLES = 64
# last chip of a frame received in one slot to the hand-over of the next slot's operation
RX_END_CYCLES = 640
COUNTER_BLOCKS = 1 << 16

POLL, RESP, FINAL, REPORT = 1, 2, 3, 4
MESSAGE_NAMES = {POLL: "POLL", RESP: "RESP", FINAL: "FINAL", REPORT: "REPORT"}
MESSAGE_BYTES = {POLL: 4, RESP: 8, FINAL: 24, REPORT: 16}
HEADER_BYTES = 4
TAG_BYTES = 8

INITIATOR, RESPONDER = 0, 1

# record types and status codes of the interface manual
RX, TX, RANGE, SKIP, ERR = 1, 2, 3, 4, 5
OK, NO_FRAME, SFD_TIMEOUT, CRC_ERROR, STS_FAIL, ABORTED, TX_LATE, KEY_NOT_READY = range(8)
SKIPPED, PHR_ERROR, TX_UNDERRUN, CFG_ERR, AUTH_FAIL, SLOT_MISSED, RETRY_LIMIT = range(8, 15)

RX_RESERVE = 39
TX_RESERVE = 3
RANGE_WORDS = 7
RANGE_RESERVE = RANGE_WORDS + 1
TIME_LIMIT = 1 << 39
BLOCK_LIMIT = 1 << 38
RX_FIXED_WORDS = 6

HOP_DRAW = 0x01
CONTENTION_DRAW = 0x02


# session table

@dataclass
class Session:
    index: int = 0
    ident: int = 0
    role: int = INITIATOR
    hop: bool = False
    cont: bool = False
    report: bool = False
    retry: int = 0
    drift: int = 13
    blk_start: int = 0
    rounds: int = 1
    slots: int = 3
    cslots: int = 0
    blk_len: int = 0
    slot_len: int = 0
    reply: int = 0
    resp_id: int = 0
    win_margin: int = 16
    blk_index: int = 0
    enable: bool = True

    def table_words(self):
        ctrl = (int(self.enable) | self.role << 1 | int(self.hop) << 2 | int(self.cont) << 3
                | int(self.report) << 4 | (self.retry & 0xF) << 8 | (self.drift & 0x1F) << 16
                | (self.ident & 0xFF) << 24)
        start_hi = ((self.blk_start >> 32) & 0xFF | (self.rounds & 0x1F) << 8 | (self.slots & 0xF) << 16
                    | (self.cslots & 0xF) << 24)
        return [ctrl, self.blk_start & U32, start_hi, self.blk_len & U32, self.slot_len & 0xFFFFFF,
                self.reply & U32, self.resp_id & U32, (self.win_margin & 0xFFFF) | (self.blk_index & 0xFFFF) << 16]

    def peer(self, **changes):
        """The other end of the session: same schedule, the opposite role."""
        return replace(self, role=RESPONDER if self.role == INITIATOR else INITIATOR, **changes)

    @property
    def contention_slots(self):
        """C' of the slot plan: the number of RESP slots."""
        return max(self.cslots if self.cont else 0, 1)

    @property
    def slot_ticks(self):
        return self.slot_len * TICKS_PER_CYCLE

    @property
    def round_ticks(self):
        return self.slots * self.slot_ticks

    @property
    def block_ticks(self):
        return self.blk_len * TICKS_PER_CYCLE


def message_slot(session, message, contention_slot=0):
    """Slot index of a message within its round."""
    c_prime = session.contention_slots
    if message == POLL:
        return 0
    if message == RESP:
        return 1 + (contention_slot if session.cont and session.cslots else 0)
    if message == FINAL:
        return c_prime + 1
    if message == REPORT:
        return c_prime + 2
    raise ValueError(message)


def slots_needed(session):
    return session.contention_slots + (3 if session.report else 2)


# schedule times, ticks modulo 2^40

def block_start(session, block):
    return (session.blk_start + (block - session.blk_index) * session.block_ticks) & TS_MASK


def round_start(session, block, round_index):
    return (block_start(session, block) + round_index * session.round_ticks) & TS_MASK


def slot_start(session, block, round_index, slot):
    return (round_start(session, block, round_index) + slot * session.slot_ticks) & TS_MASK


def rmarker_time(session, block, round_index, slot):
    return (slot_start(session, block, round_index, slot) + session.reply) & TS_MASK


# frame lengths in chips

def lead_chips(frame_config):
    return (frame_config.n_pre + frame_config.n_sfd) * frame_config.symbol_chips


def tail_chips(frame_config, payload_bytes):
    """RMARKER to the end of the last data symbol."""
    phr_bits = 2 * (16 + 6)
    body_bits = 2 * (8 * payload_bytes + 16 + 6)
    return (frame_config.n_sts + 1) * frame_config.sts_symbol_chips + (phr_bits + body_bits) * DATA_CHIPS


def lead_ticks(frame_config):
    return lead_chips(frame_config) * timing.TICKS_PER_CHIP


def tail_ticks(frame_config, payload_bytes):
    return tail_chips(frame_config, payload_bytes) * timing.TICKS_PER_CHIP


def config_error(session, frame_config, ahead_ticks=None):
    """The SESS_START checks of the slot plan; True when the session is refused with CFG_ERR.

    ahead_ticks is BLK_START less the system time of the command, modulo 2^40."""
    margin = session.win_margin * TICKS_PER_CYCLE
    if frame_config.n_sfd not in (8, 16) or frame_config.sfd[frame_config.n_sfd - 1] != -1:
        return True
    if session.rounds < 1 or session.slots < slots_needed(session):
        return True
    if session.blk_len < session.rounds * session.slots * session.slot_len:
        return True
    if session.block_ticks >= BLOCK_LIMIT:
        return True
    if ahead_ticks is not None and (ahead_ticks & TS_MASK) >= TIME_LIMIT:
        return True
    if session.reply < lead_ticks(frame_config) + ARM_LEAD_CYCLES * TICKS_PER_CYCLE + margin:
        return True
    if session.reply < lead_ticks(frame_config) + (ARM_LEAD_CYCLES + RX_END_CYCLES) * TICKS_PER_CYCLE:
        return True
    return session.reply + margin + tail_ticks(frame_config, MESSAGE_BYTES[FINAL]) > session.slot_ticks


def minimum_slot(frame_config, margin_cycles, drift_cycles=0, slack_cycles=64):
    """A REPLY and SLOT_LEN pair that passes the checks with a window of the given margin."""
    lead = -(-lead_ticks(frame_config) // TICKS_PER_CYCLE)
    reply_cycles = lead + ARM_LEAD_CYCLES + max(margin_cycles + drift_cycles + slack_cycles, RX_END_CYCLES)
    tail = -(-tail_ticks(frame_config, MESSAGE_BYTES[FINAL]) // TICKS_PER_CYCLE)
    slot_cycles = reply_cycles + tail + margin_cycles + drift_cycles + slack_cycles
    return reply_cycles * TICKS_PER_CYCLE, slot_cycles


def receive_window(session, frame_config, message, expected, slot_begin, anchor):
    """Opening and closing time of a receive window, ticks.

    expected is the RMARKER time E, slot_begin the start of the message's slot and
    anchor the last anchor time. The POLL window is not clipped at its opening."""
    lead = lead_ticks(frame_config)
    margin = session.win_margin * TICKS_PER_CYCLE
    nominal = (expected - lead - margin) & TS_MASK
    widening = 0
    if session.drift:
        elapsed = (nominal - anchor) & TS_MASK
        widening = 0 if elapsed >= TIME_LIMIT else min(elapsed >> session.drift, session.round_ticks)
    opening = (nominal - widening) & TS_MASK
    closing = (expected + margin + widening) & TS_MASK
    if message != POLL:
        if timing.ts_diff(opening, slot_begin) < 0:
            opening = slot_begin
        last = (slot_begin + session.slot_ticks - tail_ticks(frame_config, MESSAGE_BYTES[message])) & TS_MASK
        if timing.ts_diff(closing, last) > 0:
            closing = last
    return opening, closing


# draws

def multiply_high(y, count):
    return (int.from_bytes(bytes(y[:4]), "big") * count) >> 32


def hop_input(next_block):
    return bytes([HOP_DRAW]) + bytes(11) + (next_block & U32).to_bytes(4, "big")


def hop_round(hop_key, next_block, rounds):
    """Round used in block next_block, drawn in the block before it."""
    return multiply_high(crypto.aes_encrypt(hop_key, hop_input(next_block)), rounds)


def contention_input(resp_id, block, round_index, draw):
    return (bytes([CONTENTION_DRAW]) + bytes(3) + (resp_id & U32).to_bytes(4, "big")
            + (block & U32).to_bytes(4, "big") + (round_index & 0xFFFF).to_bytes(2, "big")
            + (draw & 0xFFFF).to_bytes(2, "big"))


def contention_slot(cont_key, resp_id, block, round_index, cslots, draw=0):
    """Contention slot c (0 to cslots - 1); RESP goes in slot 1 + c."""
    return multiply_high(crypto.aes_encrypt(cont_key, contention_input(resp_id, block, round_index, draw)), cslots)


# counters

def sts_counter(block_since_key, round_index, slot, aes_block=0):
    if not 0 <= block_since_key < COUNTER_BLOCKS:
        raise ValueError("block number outside the counter field")
    return (block_since_key << 16 | (round_index & 0x1F) << 11 | (slot & 0xF) << 7 | (aes_block & 0x7F)) & U32


# messages and tags

def header(message, ident, block, round_index):
    return bytes([message, ident & 0xFF, block & 0xFF, round_index & 0xFF])


def message_tag(msg_key, counter, fields):
    """8 most significant bytes of AES-CMAC(K_msg, C || m), C big-endian, m the bytes after the header."""
    return crypto.cmac_aes(msg_key, (counter & U32).to_bytes(4, "big") + bytes(fields))[:TAG_BYTES]


def word_bytes(value):
    return (value & U32).to_bytes(4, "little")


def poll_bytes(ident, block, round_index):
    return header(POLL, ident, block, round_index)


def resp_bytes(ident, block, round_index, resp_id):
    return header(RESP, ident, block, round_index) + word_bytes(resp_id)


def final_bytes(msg_key, counter, ident, block, round_index, ra, da, resp_id):
    fields = word_bytes(ra) + word_bytes(da) + word_bytes(resp_id)
    return header(FINAL, ident, block, round_index) + fields + message_tag(msg_key, counter, fields)


def report_bytes(msg_key, counter, ident, block, round_index, tof):
    fields = word_bytes(tof)
    return header(REPORT, ident, block, round_index) + fields + message_tag(msg_key, counter, fields)


@dataclass
class Message:
    kind: int
    ident: int
    block: int
    round_index: int
    ra: int = None
    da: int = None
    resp_id: int = None
    tof: int = None
    tag_ok: bool = None


def parse_message(data, msg_key=None, counter=None):
    data = bytes(data)
    if len(data) < 4:
        return None
    message = Message(data[0], data[1], data[2], data[3])
    expected_length = MESSAGE_BYTES.get(message.kind)
    if expected_length is None or len(data) != expected_length:
        return None
    if message.kind == RESP:
        message.resp_id = int.from_bytes(data[4:8], "little")
    if message.kind == FINAL:
        message.ra = int.from_bytes(data[4:8], "little")
        message.da = int.from_bytes(data[8:12], "little")
        message.resp_id = int.from_bytes(data[12:16], "little")
    if message.kind == REPORT:
        message.tof = signed32(int.from_bytes(data[4:8], "little"))
    if message.kind in (FINAL, REPORT) and msg_key is not None:
        fields = data[HEADER_BYTES:-TAG_BYTES]
        message.tag_ok = data[-TAG_BYTES:] == message_tag(msg_key, counter, fields)
    return message


def accepts(message, kind, ident, block, round_index, own_resp_id=None):
    """Header, tag and responder acceptance of the slot plan (the frame status is checked apart)."""
    if message is None or message.kind != kind or message.ident != ident & 0xFF:
        return False
    if message.block != block & 0xFF or message.round_index != round_index & 0xFF:
        return False
    if kind in (FINAL, REPORT) and not message.tag_ok:
        return False
    return not (kind == FINAL and own_resp_id is not None and message.resp_id != own_resp_id & U32)


# time of flight

def signed32(value):
    value &= U32
    return value - (1 << 32) if value >> 31 else value


def interval(later, earlier):
    """40-bit difference modulo 2^40, kept as a 32-bit unsigned tick count."""
    return ((later - earlier) & TS_MASK) & U32


def tof_sixteenths(ra, rb, da, db):
    """(Ra Rb - Da Db) / (Ra + Rb + Da + Db) in 1/16 tick, rounded toward zero."""
    numerator = 16 * (ra * rb - da * db)
    denominator = ra + rb + da + db
    if denominator == 0:
        raise ZeroDivisionError("all four intervals are zero")
    quotient = abs(numerator) // denominator
    return quotient if numerator >= 0 else -quotient


def intervals(poll_tx, poll_rx, resp_tx, resp_rx, final_tx, final_rx):
    """Ra, Rb, Da, Db from the six timestamps, each in its own end's time base."""
    ra = interval(resp_rx, poll_tx)
    db = interval(resp_tx, poll_rx)
    da = interval(final_tx, resp_rx)
    rb = interval(final_rx, resp_tx)
    return ra, rb, da, db


def tof_weights(ra, rb, da, db):
    """How one tick of error on each receive timestamp moves the ToF, in ticks.

    RX(RESP) at the initiator enters Ra with + and Da with -, RX(POLL) at the responder
    enters Db with -, RX(FINAL) enters Rb with +."""
    total = ra + rb + da + db
    numerator = ra * rb - da * db
    d_ra = (rb * total - numerator) / total**2
    d_rb = (ra * total - numerator) / total**2
    d_da = (-db * total - numerator) / total**2
    d_db = (-da * total - numerator) / total**2
    return {"resp_rx": d_ra - d_da, "poll_rx": -d_db, "final_rx": d_rb}


def tof_tolerance(ra, rb, da, db, timestamp_ticks, ppm_a=0.0, ppm_b=0.0, tof_ticks=0.0):
    """Largest ToF error, in ticks, when every receive timestamp is within timestamp_ticks."""
    weights = tof_weights(ra, rb, da, db)
    drift = abs(tof_ticks) * (abs(ppm_a) + abs(ppm_b)) * 1e-6
    return timestamp_ticks * sum(abs(w) for w in weights.values()) + drift + 1.0 / 16


def true_tof_ticks(delay_s):
    return timing.s_to_ticks(delay_s)


# records

def record_header(record_type, status, session, sequence, length):
    return (record_type << 28 | (status & 0xF) << 24 | (session & 0xFF) << 16 | (sequence & 0xFF) << 8
            | (length & 0xFF))


def range_info(block, round_index, role, attempt, nlos=False, mpath=False, clip=False):
    return ((block & 0xFFFF) | (round_index & 0x1F) << 16 | int(nlos) << 24 | int(mpath) << 25 | int(clip) << 26
            | (role & 1) << 27 | (attempt & 0xF) << 28)


def range_words(tof, ra, rb, da, db, info, peer_id):
    return [tof & U32, ra & U32, rb & U32, da & U32, db & U32, info & U32, peer_id & U32]


RANGE_INFO_FIXED = 0xF81FFFFF


def skip_info(block, round_index, slot):
    return (block & 0xFFFF) | (round_index & 0x1F) << 16 | (slot & 0xF) << 24


# the exchange at transaction level

@dataclass
class Expected:
    """One record that an end must write, with what the model knows of it."""

    type: int
    status: int
    session: int
    block: int = None
    round_index: int = None
    slot: int = None
    message: int = None
    counter: int = None
    payload: bytes = None
    attempt: int = None
    peer: int = None

    @property
    def length(self):
        if self.type == RX:
            if self.status in (OK, STS_FAIL, CRC_ERROR):
                size = len(self.payload) if self.payload is not None else MESSAGE_BYTES[self.message]
                return RX_FIXED_WORDS + (size + 3) // 4
            return RX_FIXED_WORDS if self.status == PHR_ERROR else 0
        if self.type == TX:
            return 2 if self.status == OK else 0
        if self.type == RANGE:
            return RANGE_WORDS
        return 1

    def describe(self):
        name = MESSAGE_NAMES.get(self.message, "")
        where = f" block {self.block} round {self.round_index} slot {self.slot}" if self.block is not None else ""
        return f"type {self.type} status {self.status} {name}{where}".strip()


@dataclass
class KeyEpochs:
    """Which key set each block uses, as (first block, SessionKeys) in order."""

    sets: list = field(default_factory=list)

    def at(self, block):
        chosen = None
        for first, keys in self.sets:
            if block >= first:
                chosen = (first, keys)
        if chosen is None:
            raise ValueError(f"no key set active in block {block}")
        return chosen

    def counter(self, block, round_index, slot):
        first, _ = self.at(block)
        return sts_counter(block - first, round_index, slot)

    def keys(self, block):
        return self.at(block)[1]


def block_rounds(session, keys, first_block, blocks):
    """The first round used in every block (hopping draws under the key of the block before)."""
    rounds = {}
    for block in range(first_block, first_block + blocks):
        if not session.hop or block == first_block:
            rounds[block] = 0
        else:
            rounds[block] = hop_round(keys.keys(block - 1).hop_key, block, session.rounds)
    return rounds


@dataclass
class Air:
    """Frames of one round that never arrive, a POLL receive that the responder could not arm,
    a RESP that collides with a second responder, and a round in which the key unit refuses
    every STS request of the session (KEY_NOT_READY at both ends).

    In a collision the initiator may capture one of the two RESPs: resp_captured is then the
    RESP_ID that its RX record carries, and resp_sts_fail tells that the captured frame failed
    the STS check. The second responder answers POLL only, so a FINAL addressed to it is
    followed by no REPORT.

    report_tx_status is the status of a REPORT transmission that fails at the responder
    before its first chip (SKIPPED gives a SKIP record). An abort during the tag check or
    time of flight of FINAL (final_check_aborted) or REPORT (report_check_aborted) leaves
    the RX record of that frame as the last record of its end, whose sessions stop. A soft
    reset during the REPORT receive (report_rx_reset) ends it as ABORTED."""

    poll_lost: bool = False
    poll_skipped: bool = False
    resp_lost: bool = False
    final_lost: bool = False
    report_lost: bool = False
    resp_collided: bool = False
    resp_captured: int = None
    resp_sts_fail: bool = False
    report_tx_status: int = None
    final_check_aborted: bool = False
    report_check_aborted: bool = False
    report_rx_reset: bool = False
    no_keys: bool = False


def exchange_records(session, keys, first_block, blocks, air=None):
    """Records of both ends of one session, in the order each end writes them.

    session is the initiator's entry (the responder's differs only in its role and shares
    its RESP_ID), keys the key sets of the session, air maps (block, round) to an Air. A
    lost frame gives NO_FRAME at its receiver, and a collided RESP that is not captured an
    RX record whose status is any failure (None). A captured RESP is accepted as any RESP
    of the session, and a FINAL that names another responder is received but not accepted.
    Records that name a responder carry its RESP_ID in peer. The initiator does not retry
    once FINAL has been sent: a
    failed REPORT receive ends the attempt with a RANGE record of that receive's status. The
    responder cannot tell a lost FINAL from one that was never sent, so a failed FINAL
    receive is retried like any failure before FINAL. Returns (initiator records, responder
    records)."""
    air = air or {}
    rounds = block_rounds(session, keys, first_block, blocks)
    ends = {INITIATOR: [], RESPONDER: []}
    s = session.index
    c_prime = session.contention_slots

    def add(role, record_type, status, block, round_index, slot, message=None, payload=None, attempt=None,
            peer=None):
        counter = keys.counter(block, round_index, slot) if message else None
        ends[role].append(Expected(record_type, status, s, block, round_index, slot, message, counter, payload,
                                   attempt, peer))

    stopped = {INITIATOR: False, RESPONDER: False}
    for block in range(first_block, first_block + blocks):
        active = {INITIATOR: not stopped[INITIATOR], RESPONDER: not stopped[RESPONDER]}
        attempts = {INITIATOR: 0, RESPONDER: 0}
        round_index = rounds[block]
        while round_index < session.rounds and (active[INITIATOR] or active[RESPONDER]):
            on_air = air.get((block, round_index), Air())
            ident = session.ident
            c = 0
            if session.cont and session.cslots:
                c = contention_slot(keys.keys(block).cont_key, session.resp_id, block, round_index, session.cslots)
            resp_slot = message_slot(session, RESP, c)
            final_slot = message_slot(session, FINAL)
            report_slot = message_slot(session, REPORT)
            failed = {INITIATOR: False, RESPONDER: False}

            # POLL
            poll_sent = active[INITIATOR] and not on_air.no_keys
            if poll_sent:
                add(INITIATOR, TX, OK, block, round_index, 0, POLL, attempt=attempts[INITIATOR])
            elif active[INITIATOR]:
                add(INITIATOR, TX, KEY_NOT_READY, block, round_index, 0, POLL, attempt=attempts[INITIATOR])
                failed[INITIATOR] = True
            poll_heard = False
            if active[RESPONDER]:
                if on_air.no_keys:
                    add(RESPONDER, RX, KEY_NOT_READY, block, round_index, 0, POLL, attempt=attempts[RESPONDER])
                    failed[RESPONDER] = True
                elif on_air.poll_skipped:
                    ends[RESPONDER].append(Expected(SKIP, SKIPPED, s, block, round_index, 0,
                                                    attempt=attempts[RESPONDER]))
                    failed[RESPONDER] = True
                elif poll_sent and not on_air.poll_lost:
                    poll_heard = True
                    add(RESPONDER, RX, OK, block, round_index, 0, POLL, poll_bytes(ident, block, round_index),
                        attempts[RESPONDER])
                else:
                    add(RESPONDER, RX, NO_FRAME, block, round_index, 0, POLL, attempt=attempts[RESPONDER])
                    failed[RESPONDER] = True

            # RESP, one receive a slot until one is accepted
            if poll_heard:
                add(RESPONDER, TX, OK, block, round_index, resp_slot, RESP, attempt=attempts[RESPONDER],
                    peer=session.resp_id)
            resp_accepted = False
            accepted_id = None
            if poll_sent:
                for slot in range(1, c_prime + 1):
                    collided = poll_heard and slot == resp_slot and on_air.resp_collided
                    if collided and on_air.resp_captured is not None:
                        accepted_id = on_air.resp_captured
                        payload = resp_bytes(ident, block, round_index, accepted_id)
                        status = STS_FAIL if on_air.resp_sts_fail else OK
                        add(INITIATOR, RX, status, block, round_index, slot, RESP, payload, attempts[INITIATOR],
                            accepted_id)
                        resp_accepted = not on_air.resp_sts_fail
                        break
                    if collided:
                        add(INITIATOR, RX, None, block, round_index, slot, RESP, attempt=attempts[INITIATOR])
                    elif poll_heard and slot == resp_slot and not on_air.resp_lost:
                        accepted_id = session.resp_id
                        add(INITIATOR, RX, OK, block, round_index, slot, RESP,
                            resp_bytes(ident, block, round_index, accepted_id), attempts[INITIATOR], accepted_id)
                        resp_accepted = True
                        break
                    else:
                        add(INITIATOR, RX, NO_FRAME, block, round_index, slot, RESP, attempt=attempts[INITIATOR])
                failed[INITIATOR] = accepted_id is None

            # a RESP with STS_FAIL ends the initiator's exchange in this block
            if accepted_id is not None and not resp_accepted:
                add(INITIATOR, RANGE, STS_FAIL, block, round_index, None, attempt=attempts[INITIATOR], peer=0)
                active[INITIATOR] = False

            # FINAL
            if resp_accepted:
                add(INITIATOR, TX, OK, block, round_index, final_slot, FINAL, attempt=attempts[INITIATOR],
                    peer=accepted_id)
            final_heard = False
            report_sent = False
            if poll_heard:
                if resp_accepted and not on_air.final_lost and accepted_id == session.resp_id:
                    final_heard = True
                    add(RESPONDER, RX, OK, block, round_index, final_slot, FINAL, attempt=attempts[RESPONDER],
                        peer=accepted_id)
                    if on_air.final_check_aborted:
                        stopped[RESPONDER] = True
                    else:
                        add(RESPONDER, RANGE, OK, block, round_index, None, attempt=attempts[RESPONDER],
                            peer=session.resp_id)
                    if session.report and not stopped[RESPONDER]:
                        status = OK if on_air.report_tx_status is None else on_air.report_tx_status
                        if status == SKIPPED:
                            ends[RESPONDER].append(Expected(SKIP, SKIPPED, s, block, round_index, report_slot,
                                                            attempt=attempts[RESPONDER]))
                        else:
                            add(RESPONDER, TX, status, block, round_index, report_slot, REPORT,
                                attempt=attempts[RESPONDER])
                        report_sent = status == OK
                    active[RESPONDER] = False
                elif resp_accepted and not on_air.final_lost:
                    add(RESPONDER, RX, OK, block, round_index, final_slot, FINAL, attempt=attempts[RESPONDER],
                        peer=accepted_id)
                    failed[RESPONDER] = True
                else:
                    add(RESPONDER, RX, NO_FRAME, block, round_index, final_slot, FINAL,
                        attempt=attempts[RESPONDER])
                    failed[RESPONDER] = True

            # REPORT, or the initiator's result after FINAL
            if resp_accepted:
                if not session.report:
                    add(INITIATOR, RANGE, OK, block, round_index, None, attempt=attempts[INITIATOR],
                        peer=accepted_id)
                elif on_air.report_rx_reset:
                    add(INITIATOR, RX, ABORTED, block, round_index, report_slot, REPORT,
                        attempt=attempts[INITIATOR])
                    add(INITIATOR, RANGE, ABORTED, block, round_index, None, attempt=attempts[INITIATOR],
                        peer=accepted_id)
                elif report_sent and not on_air.report_lost:
                    add(INITIATOR, RX, OK, block, round_index, report_slot, REPORT, attempt=attempts[INITIATOR])
                    if on_air.report_check_aborted:
                        stopped[INITIATOR] = True
                    else:
                        add(INITIATOR, RANGE, OK, block, round_index, None, attempt=attempts[INITIATOR],
                            peer=accepted_id)
                else:
                    add(INITIATOR, RX, NO_FRAME, block, round_index, report_slot, REPORT,
                        attempt=attempts[INITIATOR])
                    add(INITIATOR, RANGE, NO_FRAME, block, round_index, None, attempt=attempts[INITIATOR],
                        peer=accepted_id)
                active[INITIATOR] = False

            # retries in the following round while one is left
            for role in (INITIATOR, RESPONDER):
                if active[role] and failed[role]:
                    if attempts[role] >= session.retry or round_index + 1 >= session.rounds:
                        add(role, RANGE, RETRY_LIMIT, block, round_index, None, attempt=attempts[role])
                        active[role] = False
                    attempts[role] += 1
            round_index += 1

    return ends[INITIATOR], ends[RESPONDER]


def merge_by_time(session_records, sessions):
    """Records of several sessions of one end in the order of their slot times."""
    keyed = []
    for records, session in zip(session_records, sessions):
        for order, record in enumerate(records):
            slot = record.slot
            if slot is None:
                slot = records[order - 1].slot if order else 0
            when = slot_start(session, record.block, record.round_index, slot)
            keyed.append((when, session.index, order, record))
    keyed.sort(key=lambda item: item[:3])
    return [item[3] for item in keyed]
