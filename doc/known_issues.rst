Known issues
============

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - Round controller block, round and slot scheduling not built.
     - Only the radio sequencer for host-armed operations exists. The session
       table words are at their final addresses but nothing reads them.
   * - Round controller DS-TWR exchange, time of flight and the RANGE record
       not built.
     - Follows the scheduler. ``rrc_pay_raddr`` is used only to copy received
       payload into RX records.
   * - Round controller contention, hopping draws and retries not built.
     - Follows the scheduler. ``rrc_key_req`` is held low and
       ``rrc_blk_bound`` is zero.
   * - Message tags of FINAL and REPORT, position-based counters, responder
       re-anchoring and window widening not built.
     - Part of the DS-TWR exchange.
   * - Crystal-trim changes are held only for the frame being received, not
       for a whole exchange.
     - The tracker defers TRIM_LOAD and the automatic update to the end of a
       frame and does not see ``rrc_sess_active``. No exchange exists yet,
       so no range is biased today.
   * - Acquisition target missed (test ``acq_target``): 92.8 % detection and
       2 % false alarms per window at -15 dB, against 99 % and 0.1 %.
     - Measured on the acquisition bench, cause not yet found. The test
       stays in and fails.
   * - First-path target with a weak first path missed (test ``fp_target``,
       ``first_path_weak``): 79.0 % of frames within 30 cm with the first
       path 10 dB under the strongest, against 90 %.
     - A path 10 dB above the noise is found on about 82 % of frames at the
       threshold that the clear-channel target needs. The test stays in and
       fails.
   * - The key unit derives with the session's table index, not the
       identifier field of the session table (test ``top_review``,
       ``kdf_identifier_at_other_index``).
     - Two ends that hold one session at different table indices derive
       different keys and fail every STS check. The test stays in and fails.
   * - The key unit refuses an unused epoch below a used one (test
       ``top_review``, ``kdf_lower_epoch_accepted``).
     - The specification refuses only a used (session, epoch) pair, so either
       the key unit or the specification changes. The test stays in and
       fails.
   * - A delayed transmit that starts 22 cycles after its arm with MARGIN 16
       ends as TX_LATE (test ``top_review``, ``tx_late_at_margin``).
     - The boundary lies about 8 cycles beyond MARGIN. Not yet traced.
   * - Receive at +40 against -40 ppm ends in SFD_TIMEOUT, PHR_ERROR or
       CRC_ERROR on 6 of 8 frames (test ``top_review``,
       ``rx_timestamp_slips_fast_tx`` and ``rx_timestamp_slips_slow_tx``).
     - The receive chain is still being brought up at the top level. Every
       timestamp that was reported lay within 5.2 cm of the true arrival.
   * - The acquisition checker finds STS coefficients taken while not valid
       in a 0 ppm receive of a 20-byte payload (test ``top_review``,
       ``fifo_nearly_full_receive``).
     - The receive chain is still being brought up at the top level.
   * - Clock-offset and transmit-timing targets not measured.
     - No measurement bench exists for them yet.
   * - Coverage and formal proofs not run.
     - They join once every unit runs at the top level.
