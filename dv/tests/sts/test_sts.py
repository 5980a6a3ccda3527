import random

import cocotb
from cocotb.triggers import FallingEdge

import sts_ref
from stsbench import CMD_ZEROIZE, PH_STS, ST_BUSY, ST_COEF_LATE, ST_KEY_ERR, ST_STALE, StsBench

# sts_chk_res values
OUTCOMES = {0: "none", 1: "pass", 2: "fail", 3: "unverified"}

# pulses beyond two blocks, so that an STS needs a third
THREE_BLOCKS = 256


async def transmit(tb, counter, limit=20000, release=None):
    """Arm for transmit and pop every pulse; returns the popped polarity bits."""
    tb.popped = []
    await tb.arm(counter, transmit=True, release=release)
    await tb.cycles(random.randint(60, 200))
    tb.pop_enable = True
    total = tb.n_sts * tb.sts_pulses
    for _ in range(limit):
        if len(tb.popped) >= total and not int(tb.dut.sts_tx_rdy.value):
            break
        await FallingEdge(tb.dut.clk)
    tb.pop_enable = False
    await tb.cycles(4)
    return tb.popped


@cocotb.test()
async def test_tx_bits(dut):
    """Transmit pulses against AES-CTR and the bit map, random keys, maps and stalls."""
    tb = StsBench(dut)
    await tb.start()
    for n_sts in (1, 2, 3, 5):
        tb.key = bytes(random.getrandbits(8) for _ in range(16))
        tb.upper96 = bytes(random.getrandbits(8) for _ in range(12))
        tb.set_map(random.sample(range(128), 128))
        tb.set_cfg(n_sts=n_sts)
        tb.pop_probability = random.choice((1.0, 0.6))
        counter = random.getrandbits(31) if n_sts != 3 else 0xFFFF_FFFF - 3
        requests = len(tb.requests)
        popped = await transmit(tb, counter)
        assert popped == tb.expected_bits(counter), f"{n_sts} symbols: pulses differ"
        blocks = (n_sts * tb.sts_pulses + 127) // 128
        counters = [r[1] for r in tb.requests[requests:]]
        assert counters == [(counter + i) & 0xFFFFFFFF for i in range(blocks)], counters
        assert not tb.status(ST_BUSY)
        assert not int(dut.sts_key_req.value)


@cocotb.test()
async def test_prefetch_two_blocks(dut):
    """Two blocks are fetched ahead of the first pop, and never more."""
    tb = StsBench(dut)
    await tb.start()
    tb.set_cfg(n_sts=6)
    tb.gnt_probability = 1.0
    tb.latency = (12, 12)
    await tb.arm(random.getrandbits(31), transmit=True)
    await tb.cycles(80)
    assert len(tb.requests) == 2, f"{len(tb.requests)} blocks fetched before the STS"
    first = tb.requests[0][0]
    second_answer = tb.requests[1][0] + 12
    dut._log.info("arm to second block in hand: %d cycles", second_answer - first + 2)
    tb.pop_enable = True
    await tb.cycles(6 * tb.sts_pulses + 50)
    assert len(tb.requests) == (6 * tb.sts_pulses + 127) // 128


@cocotb.test()
async def test_rx_coefficients(dut):
    """Receive shadow register: bits per symbol, valid one symbol ahead of each take."""
    tb = StsBench(dut)
    await tb.start()
    for n_sts in (1, 4):
        tb.set_cfg(n_sts=n_sts)
        tb.set_map(random.sample(range(128), 128))
        counter = random.getrandbits(32)
        await tb.arm(counter, transmit=False)
        armed = tb.cycle
        symbols, first_valid, refill = await tb.receive()
        dut.sfd_phase.value = PH_STS
        bits = tb.expected_bits(counter)
        for index, symbol in enumerate(symbols):
            expected = bits[index * tb.sts_pulses:(index + 1) * tb.sts_pulses]
            assert symbol == expected, f"symbol {index} coefficients differ"
        dut._log.info("arm to first symbol valid %d cycles, refill after take %s cycles",
                      first_valid - armed, sorted(set(refill)))
        assert all(r < tb.sts_pulses for r in refill)
        await tb.cycles(10)
        assert not tb.status(ST_COEF_LATE)
        assert not tb.status(ST_BUSY)
        dut.sfd_phase.value = 0
        await tb.cycles(2)


@cocotb.test()
async def test_rx_coef_late(dut):
    """The STS phase starting before the first symbol is valid is flagged."""
    tb = StsBench(dut)
    await tb.start()
    tb.set_cfg(n_sts=1)
    tb.latency = (300, 300)
    await tb.arm(random.getrandbits(31), transmit=False)
    await tb.cycles(20)
    dut.sfd_phase.value = PH_STS
    await tb.cycles(3)
    assert tb.status(ST_COEF_LATE)
    assert not int(dut.sts_coef_vld.value)


@cocotb.test()
async def test_consistency_check(dut):
    """STS_FAIL and the outcome at both sides of the time and power thresholds, on presence, with a weak STS bank,
    without a preamble result, and delta saturation."""
    tb = StsBench(dut)
    await tb.start()

    async def run_check(pre, sts, order=("pre", "sts")):
        for which in order:
            dut.fp_bank.value = 0 if which == "pre" else 1
            if which == "pre":
                dut.fp_tap.value = pre[0]
                dut.fp_frac.value = pre[1] & 0x7F
                dut.fp_fp_pow.value = random.getrandbits(16)
                dut.fp_ref_pow.value = random.getrandbits(16)
                dut.fp_sts_time.value = random.getrandbits(18)
                dut.fp_present.value = random.getrandbits(1)
            elif sts.get("joint") is not None:
                dut.fp_tap.value = sts["joint"][0]
                dut.fp_frac.value = sts["joint"][1] & 0x7F
                dut.fp_joint.value = 1
            else:
                dut.fp_tap.value = random.getrandbits(10)
                dut.fp_frac.value = random.getrandbits(7)
                dut.fp_joint.value = 0
            if which != "pre":
                dut.fp_fp_pow.value = sts["fp_pow"]
                dut.fp_ref_pow.value = sts["ref_pow"]
                dut.fp_sts_time.value = sts["sts_time"] & 0x3FFFF
                dut.fp_sts_pow.value = sts["sts_pow"]
                dut.fp_sts_peak.value = sts["sts_peak"]
                dut.fp_present.value = int(sts["present"])
                dut.fp_sts_weak.value = int(sts.get("weak", False))
            dut.fp_done.value = 1
            await FallingEdge(dut.clk)
            dut.fp_done.value = 0
            if which != order[-1]:
                await tb.cycles(random.randint(0, 20))
        for _ in range(10):
            if int(dut.sts_chk_done.value):
                fail, delta = bool(int(dut.sts_fail.value)), dut.sts_fp_delta.value.to_signed()
                res = OUTCOMES[int(dut.sts_chk_res.value)]
                # the sticky status takes the flags one cycle later
                await FallingEdge(dut.clk)
                stat = int(dut.sts_stat.value)
                assert (stat >> 12) & 1 == (res == "unverified"), "unverified status bit"
                return fail, delta, ((stat >> 6) & 1, (stat >> 7) & 1, (stat >> 11) & 1), res
            await FallingEdge(dut.clk)
        return None

    def expect(pre, sts, delta_max, ratio_log2):
        fail, delta, *flags = sts_ref.check(pre, sts, delta_max, ratio_log2)
        return fail, delta, tuple(int(flag) for flag in flags), sts_ref.outcome(pre, sts, delta_max, ratio_log2)

    cases = 0
    for _ in range(12):
        delta_max = random.randint(0, 2000)
        ratio_log2 = random.randint(0, 6)
        tb.set_cfg(delta_max=delta_max, ratio_log2=ratio_log2)
        pre = (random.randint(20, 900), random.randint(-64, 63))
        base = sts_ref.fp_time(*pre)
        power = random.randint(1000, 65535)
        for target in (delta_max, delta_max + 1):
            sts = {"sts_time": base + target, "fp_pow": power, "ref_pow": power, "sts_pow": power,
                   "sts_peak": power, "present": True}
            expected = expect(pre, sts, delta_max, ratio_log2)
            assert expected[2] == (int(target > delta_max), 0, 0)
            result = await run_check(pre, sts)
            assert result == expected, (target, result, expected)
            cases += 1
        # power ratio exactly at the bound, then one step under
        fp_pow = random.randint(100, 30000)
        peak_pow = random.randint(fp_pow, 65535)
        sts_peak = random.randint(1 << 10, 65535)
        for step in (0, 1):
            sts_pow = -(-fp_pow * sts_peak // (peak_pow << ratio_log2)) - step
            if sts_pow < 0 or sts_pow > 65535:
                continue
            sts = {"sts_time": base, "fp_pow": fp_pow, "ref_pow": peak_pow, "sts_pow": sts_pow,
                   "sts_peak": sts_peak, "present": True}
            expected = expect(pre, sts, delta_max, ratio_log2)
            assert expected[2][1] == step
            result = await run_check(pre, sts)
            assert result == expected, ("power", step, result, expected)
            cases += 1
        # presence alone
        sts = {"sts_time": base, "fp_pow": 1, "ref_pow": 1, "sts_pow": 1, "sts_peak": 1, "present": False}
        expected = expect(pre, sts, delta_max, ratio_log2)
        assert expected[0] and expected[2] == (0, 0, 1)
        assert await run_check(pre, sts) == expected
        cases += 1
        # a weak STS bank turns a failing frame into UNVERIFIED and leaves a passing one
        for present in (False, True):
            sts = {"sts_time": base, "fp_pow": 1, "ref_pow": 1, "sts_pow": 1, "sts_peak": 1, "present": present,
                   "weak": True}
            expected = expect(pre, sts, delta_max, ratio_log2)
            assert expected[3] == ("pass" if present else "unverified")
            assert await run_check(pre, sts) == expected
            cases += 1

    # a joint edge pulled ahead of the STS bank's own path by preamble-only energy, with the preamble run's
    # first path on the STS path, and the same edge when the search fell back
    for _ in range(6):
        delta_max = random.randint(0, 600)
        tb.set_cfg(delta_max=delta_max, ratio_log2=2)
        pre = (random.randint(40, 900), random.randint(-64, 63))
        base = sts_ref.fp_time(*pre)
        for early in (delta_max, delta_max + 1, 8 * 128):
            joint_time = base - early
            joint = ((joint_time + 64) // 128, (joint_time + 64) % 128 - 64)
            for fell_back in (False, True):
                sts = {"sts_time": base, "fp_pow": 1000, "ref_pow": 1000, "sts_pow": 1000, "sts_peak": 1000,
                       "present": True, "joint": None if fell_back else joint}
                expected = expect(pre, sts, delta_max, 2)
                assert expected[2] == (int(early > delta_max and not fell_back), 0, 0)
                result = await run_check(pre, sts)
                assert result == expected, ("joint", early, fell_back, result, expected)
                cases += 1

    # saturation both ways
    tb.set_cfg(delta_max=100, ratio_log2=0)
    for pre, time in (((0, -64), 1015 * 128 + 63), ((1015, 63), -64)):
        sts = {"sts_time": time, "fp_pow": 5, "ref_pow": 10, "sts_pow": 5, "sts_peak": 10, "present": True}
        expected = expect(pre, sts, 100, 0)
        result = await run_check(pre, sts)
        assert result == expected, (result, expected)
    dut._log.info("%d threshold cases checked", cases)

    # an STS result without a preamble result is UNVERIFIED with STS_FAIL and no failed test
    sts = {"sts_time": 5, "fp_pow": 1, "ref_pow": 1, "sts_pow": 1, "sts_peak": 1, "present": True}
    result = await run_check(None, sts, order=("sts",))
    assert result is not None and result[0] and result[2] == (0, 0, 0) and result[3] == "unverified", result


@cocotb.test()
async def test_abort_flush(dut):
    """An abort drops the requests in flight; the next frame asks at once and drops an old-tag answer."""
    tb = StsBench(dut)
    await tb.start()
    tb.set_cfg(n_sts=2)
    tb.gnt_probability = 1.0
    tb.latency = (40, 40)
    old_counter = random.getrandbits(31)
    await tb.arm(old_counter, transmit=True)
    for _ in range(200):
        if tb.requests:
            break
        await FallingEdge(dut.clk)
    await tb.cycles(3)
    old_tag = tb.requests[-1][2]
    await tb.pulse("rrc_abort")
    assert (int(dut.sts_key_tag.value) ^ old_tag) & 1, "sequence bit not flipped"
    requests = len(tb.requests)
    new_counter = old_counter + 10
    await tb.arm(new_counter, transmit=True)
    await tb.cycles(4)
    assert len(tb.requests) > requests, "no request right after a flush"
    # an answer with the old tag while the new frame has requests outstanding
    tb.extra.append((new_counter + 99, old_tag))
    await tb.cycles(2)
    assert tb.status(ST_STALE), "old-tag answer not flagged as stale"
    popped = await transmit_pending(tb, new_counter)
    assert popped == tb.expected_bits(new_counter), "stale block used by the new frame"


@cocotb.test()
async def test_restart_tags(dut):
    """Two re-arms bring a tag back while its answers are owed: the third frame waits for them by tag."""
    tb = StsBench(dut)
    await tb.start()
    tb.set_cfg(n_sts=THREE_BLOCKS // tb.sts_pulses + 1)
    tb.gnt_probability = 1.0
    latency = random.randint(200, 400)
    tb.latency = (latency, latency)
    counters = [random.getrandbits(30)]
    counters += [counters[0] + 10, counters[0] + 20]
    tags = []
    for index, counter in enumerate(counters):
        requests = len(tb.requests)
        await tb.arm(counter, transmit=True)
        if index < 2:
            for _ in range(50):
                if len(tb.requests) >= requests + 2:
                    break
                await FallingEdge(dut.clk)
            assert len(tb.requests) == requests + 2, f"frame {index}: {len(tb.requests) - requests} requests"
        tags.append(int(dut.sts_key_tag.value))
    assert tags[0] == tags[2] != tags[1], f"tags {tags}"

    # nothing goes out under the first frame's tag until its two answers are back
    requests = len(tb.requests)
    first_answer = tb.requests[requests - 4][0] + latency
    while tb.cycle < first_answer + 1:
        assert len(tb.requests) == requests, f"request {first_answer - tb.cycle} cycles before the old answers"
        await FallingEdge(dut.clk)
    for _ in range(20):
        if len(tb.requests) > requests:
            break
        await FallingEdge(dut.clk)
    assert len(tb.requests) > requests, "no request after the old answers came back"
    assert tb.status(ST_STALE), "old answers not flagged as stale"
    popped = await transmit_pending(tb, counters[2], limit=40000)
    assert popped == tb.expected_bits(counters[2]), "block of an earlier frame used"


async def transmit_pending(tb, counter, limit=20000):
    tb.popped = []
    tb.pop_enable = True
    total = tb.n_sts * tb.sts_pulses
    for _ in range(limit):
        if len(tb.popped) >= total and not int(tb.dut.sts_tx_rdy.value):
            break
        await FallingEdge(tb.dut.clk)
    tb.pop_enable = False
    return tb.popped


@cocotb.test()
async def test_key_error_and_resets(dut):
    """A key error ends the operation with status; zeroize and soft reset flush."""
    tb = StsBench(dut)
    await tb.start()
    tb.set_cfg(n_sts=3)
    counter = random.getrandbits(31)
    tb.error_counters = {counter + 1}
    await tb.arm(counter, transmit=False)
    await tb.cycles(200)
    assert tb.status(ST_KEY_ERR)
    assert not tb.status(ST_BUSY)
    assert not int(dut.sts_key_req.value)
    tb.error_counters = set()

    for flush in ("zeroize", "srst"):
        counter += 10
        requests = len(tb.requests)
        await tb.arm(counter, transmit=True)
        for _ in range(200):
            if len(tb.requests) > requests:
                break
            await FallingEdge(dut.clk)
        await tb.cycles(random.randint(0, 20))
        seq = int(dut.sts_key_tag.value) & 1
        if flush == "zeroize":
            await tb.pulse("hif_cmd", 1 << CMD_ZEROIZE)
        else:
            dut.srst.value = 1
            await tb.cycles(4)
            assert not tb.status(ST_BUSY)
            # arm in the first cycle after the soft reset ends
            counter += 10
            popped = await transmit(tb, counter, release=("srst", 0))
            assert popped == tb.expected_bits(counter), "frame armed as the soft reset ends"
            assert (int(dut.sts_key_tag.value) & 1) != seq
            continue
        assert (int(dut.sts_key_tag.value) & 1) != seq
        assert not tb.status(ST_BUSY)
        assert not int(dut.sts_tx_rdy.value)
        await tb.cycles(100)
        counter += 10
        popped = await transmit(tb, counter)
        assert popped == tb.expected_bits(counter), f"frame after {flush} differs"


@cocotb.test()
async def test_grant_in_arm_cycle(dut):
    """A re-arm in the cycle of a grant: the grant counts for the old frame, whose tag then waits."""
    tb = StsBench(dut)
    await tb.start()
    tb.set_cfg(n_sts=THREE_BLOCKS // tb.sts_pulses + 1)
    tb.gnt_probability = 1.0
    latency = random.randint(150, 250)
    tb.latency = (latency, latency)
    counters = [random.getrandbits(30)]
    counters += [counters[0] + 10, counters[0] + 20]
    tags = []
    for index, counter in enumerate(counters):
        if index:
            # arm while the second prefetch request of the frame before is being granted
            for _ in range(100):
                await FallingEdge(dut.clk)
                if int(dut.sts_key_req.value) and int(dut.sts_key_ctr.value) == counters[index - 1] + 1:
                    break
            else:
                raise AssertionError(f"frame {index - 1}: no second request")
        await tb.arm(counter, transmit=True)
        tags.append(int(dut.sts_key_tag.value))
    granted = [r[2] for r in tb.requests]
    assert granted.count(tags[0]) == 2 and granted.count(tags[1]) == 2, f"grants {granted}, frame tags {tags}"
    assert tags[0] == tags[2] != tags[1], f"tags {tags}"

    # the third frame asks only after both answers owed under its tag are back
    requests = len(tb.requests)
    last_old = max(r[0] for r in tb.requests if r[2] == tags[0]) + latency
    while tb.cycle <= last_old:
        assert len(tb.requests) == requests, f"request {last_old - tb.cycle} cycles before the owed answers"
        await FallingEdge(dut.clk)
    popped = await transmit_pending(tb, counters[2], limit=40000)
    assert popped == tb.expected_bits(counters[2]), "block of an earlier frame used"
