Design review
=============

The architecture was reviewed for faults in ordinary operation, at limits,
under errors and at mode changes, and against its budgets. Each row gives the
failing case, its severity, the fix now in the design, and the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The transmit timestamp kept the sub-chip bits that the transmitter
       ignores, so the ToF error was about -(f_POLL + 2 f_RESP + f_FINAL)/4,
       mean -22 cm and worst -45 cm.
     - serious
     - Transmit timestamp is the programmed time with 7 low bits cleared plus
       the antenna delay, and Ra, Rb, Da, Db use it.
     - ``top_review`` tx_timestamp_subchip (transmit timestamp only, the
       ToF waits for DS-TWR)
   * - 2
     - Receive timestamp added the slips since lock. At 40 ppm a slip after the
       CIR centre added 128 ticks (60 cm) on about 65% of frames.
     - serious
     - Start from the unslipped grid boundary, add the mean slip count over
       the committed symbols and the drift term.
     - ``top_review`` rx_timestamp_slips_fast_tx and
       rx_timestamp_slips_slow_tx (both fail, see the known issues),
       ``sfd`` timestamp tests with slips at +40 and -40 ppm
   * - 3
     - A running differential sum gave 90% detection at -15 dB and 40 ppm, 83%
       after a 64-symbol noise lead-in.
     - serious
     - Two-stage search, a leaky differential sum over a window of taps and
       then a coherent 32-bin DFT confirmation over a 16-symbol history.
     - ``acq_target`` acquisition_target (the reduced count passes, the full
       count is at its limit, see the known issues)
   * - 4
     - Search over whole symbols of P = 992 or 1016 lost the preamble at
       80 ppm relative (1.06 turns per symbol), and the half-code lag wrapped.
     - serious
     - Coherent segments of at most 508 chips, branch from quarter-code sums.
     - partly, ``acq`` search_k127_l8 (P = 1016 segments), not yet at 80
       ppm relative
   * - 5
     - The last STS symbol and the PHR needed the matched filter at once, and
       one STS symbol left the STS bank empty.
     - serious
     - Silent STS gap of 8 S chips after the last STS symbol.
     - ``top`` one_sts_symbol, ``top_small`` one_sts_symbol_small
   * - 6
     - The responder's FINAL receive reserved one record, the RX record filled
       the FIFO and the ranging result was lost or stalled the controller.
     - serious
     - Reserve at arm time the words of every record the operation can
       produce. A SKIPPED or KEY_NOT_READY record without room is an overrun.
     - ``rrc`` reservation_and_overrun and random_operations,
       ``top_review`` fifo_nearly_full_overrun and fifo_nearly_full_receive
       (the second fails, see the known issues; the DS-TWR round waits for
       the scheduler)
   * - 7
     - 16-bit CIR rails overflowed at the 17th symbol on the default build and
       the 5th on the 8-bit build, and D summed 27-bit products.
     - serious
     - Block floating point per CIR bank, saturating D with the coarse angle
       from unsaturated products.
     - ``cir`` block_floating_point_strong, ``top_review_wide``
       strong_frame_cir
   * - 8
     - An AES block in flight survived an abort or soft reset and was used by
       the next frame.
     - serious
     - Tagged requests, STS port flushed on abort, zeroization and soft reset,
       stale responses dropped, counter kept consumed.
     - ``key`` test_abort_flushes_sts, ``sts`` test_abort_flush, ``top``
       abort_during_sts (fails on the frame after the abort, see the known
       issues)
   * - 9
     - A hardware derivation counter in the KDF context broke key agreement
       between ends that derive different sessions, and repeated after reset.
     - serious
     - Context is session identifier and host-written epoch, a repeated pair
       is refused within one root-key load, fresh epoch required after reset.
     - ``model``
       test_peers_deriving_different_sessions_agree_on_shared_one, ``key``
       test_repeated_epoch_refused, ``top_review``
       kdf_shared_session_sts_check, kdf_identifier_at_other_index,
       kdf_repeated_epoch_refused and kdf_lower_epoch_refused
   * - 10
     - A CIR copy was read by the new symbol while the old symbol's last writes
       were still going in.
     - serious
     - The taps of the last cycles of every symbol, at least the read-to-write
       latency, are held in registers.
     - RAM wrapper assertion a_one_access in every test, ``cir`` tests
   * - 11
     - The half split of a CIR copy collided at grid offsets other than 0 or 4
       mod 8, and every slip moved the offset.
     - serious
     - The realigner starts every symbol on lane 0 (lanes 0 and 4 when P/4 is
       odd) and keeps it across slips.
     - RAM wrapper assertion a_one_access, ``cir`` accumulate_with_commits
       and stream_starts_at_any_block, ``trk`` slips_plus_40ppm and
       slips_minus_40ppm
   * - 12
     - The 32-bit lower STS counter could wrap under one key in about 19 hours.
     - minor
     - Allocation stops at the last value, operations end as KEY_NOT_READY
       until a new derivation.
     - ``key`` test_counter_monotonic_and_exhausted
   * - 13
     - With D = 8 the fine estimator wrapped on about 1% of frames at -15 dB.
     - minor
     - D is chosen so the coarse error stays inside the fine range.
     - not yet covered
   * - 14
     - The false-alarm target needs about 12 million cycles, too slow to drive
       from Python.
     - minor
     - Samples played from a testbench memory filled by the channel model.
     - ``acq_target`` bench, samples played from files by a plain testbench
       in eight simulations at once
   * - 15
     - The AES demand was stated as one block every S cycles.
     - minor
     - Corrected to one block every 128 cycles.
     - none needed (budget text)
   * - 16
     - FINAL's Ra and Da were not authenticated, so an attacker overpowering
       FINAL's PHR and payload after a genuine preamble and STS could shorten
       the range.
     - serious
     - Message key as KDF output 5, AES-CMAC tag over the payload bound to the
       frame's STS counter in FINAL and REPORT, no ToF before the tag checks.
     - not yet covered
   * - 17
     - A skipped operation put the two ends' STS counters out of step.
     - serious
     - Lower counter computed from block, round, slot and AES block position.
       Hopping and contention draws are numbered by position.
     - not yet covered
   * - 18
     - The responder's schedule was never corrected to the initiator's clock.
     - serious
     - Re-anchor the block start to every POLL that passes the STS check and
       widen the next window by the worst drift since.
     - not yet covered
   * - 19
     - Responders sharing a contention phase drew the same slot.
     - serious
     - Host-written responder identifier in the AES input of every contention
       draw.
     - not yet covered
   * - 20
     - A crystal-trim update during an exchange biased DS-TWR.
     - minor
     - Trim held while any session has an exchange in progress.
     - partly, ``trk`` trim_load_and_hold (held for a frame, not yet for an
       exchange)
   * - 21
     - The release of ``rst_n`` was not synchronized.
     - serious
     - ``npl_rst_sync`` in the top, asynchronous assertion, release through
       two flip-flops, all units reset from its output.
     - ``top_review`` reset_release_offsets
