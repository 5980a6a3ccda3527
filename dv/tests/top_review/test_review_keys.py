import cocotb

from common import review


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def kdf_shared_session_sts_pulses(dut):
    await review.key_agreement(dut, receive=False)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def kdf_shared_session_sts_check(dut):
    await review.key_agreement(dut, receive=True)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def kdf_identifier_at_other_index(dut):
    await review.key_agreement(dut, receive=True, shared_id=review.SHARED_ID, b_session=3,
                               other_id=review.OTHER_ID)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def kdf_repeated_epoch_refused(dut):
    await review.epoch_refusal(dut)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def kdf_lower_epoch_refused(dut):
    await review.lower_epoch(dut)
