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
     - ``rrc`` responder_exchange_bad_tag, responder_exchange_tof (unit
       level), ``top_ranging`` full_round_0ppm (tags checked on a full round).
       The tampered FINAL at the top level has not run
   * - 17
     - A skipped operation put the two ends' STS counters out of step.
     - serious
     - Lower counter computed from block, round, slot and AES block position.
       Hopping and contention draws are numbered by position.
     - ``rrc`` initiator_slot_timing_and_retry, hopping_round_drawn (unit
       level, counters and draws against the model's rule). The skipped-round
       test at the top level has not run
   * - 18
     - The responder's schedule was never corrected to the initiator's clock.
     - serious
     - Re-anchor the block start to every POLL that passes the STS check and
       widen the next window by the worst drift since.
     - ``rrc`` responder_windows_and_retry, responder_window_widening (unit
       level). The drift test over many blocks has not run
   * - 19
     - Responders sharing a contention phase drew the same slot.
     - serious
     - Host-written responder identifier in the AES input of every contention
       draw.
     - ``rrc`` responder_contention_draw, initiator_contention_slots (unit
       level). The two-responder test at the top level has not run
   * - 20
     - A crystal-trim update during an exchange biased DS-TWR.
     - minor
     - Trim held while any session has an exchange in progress.
     - partly, ``trk`` trim_load_and_hold (held for a frame). The hold over
       an exchange is built but no test drives it
   * - 21
     - The release of ``rst_n`` was not synchronized.
     - serious
     - ``npl_rst_sync`` in the top, asynchronous assertion, release through
       two flip-flops, all units reset from its output.
     - ``top_review`` reset_release_offsets

The changes of the round controller, the transmitter's arm checks and STS tags,
the receive front and the first-path statistic were each reviewed in the same
way, from the requirements and the changed part of the design manual alone.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - Each end made a new key set active at the arm time of its own first
       operation of a block, so a derivation that completed between the two
       put the ends one block apart and every later STS failed.
     - serious
     - The host writes ACT_BLOCK with the derivation. The set becomes active
       at the first boundary whose block index is at least ACT_BLOCK, and a
       derivation still running then leaves the session without keys.
     - ``key`` test_activation_block, test_boundary_during_derivation
   * - 23
     - Clipping the responder's POLL window to its slot cancelled the drift
       allowance, so at +40 against -40 ppm with 200 ms blocks the session
       never recovered.
     - serious
     - The POLL window is not clipped at its opening, W is at most one round,
       and SESS_START checks that REPLY covers the lead, the arm lead and
       WIN_MARGIN.
     - ``rrc`` responder_window_widening, responder_windows_and_retry
   * - 24
     - FINAL did not name the responder, so under contention a responder whose
       RESP was not captured recorded the other responder's distance as OK.
     - serious
     - RESP carries RESP_ID and FINAL echoes it under the tag. A responder
       accepts FINAL only with its own RESP_ID.
     - ``rrc`` initiator_exchange_without_report, initiator_contention_slots,
       responder_exchange_tof
   * - 25
     - A SESS_START that went back to block indices already used could repeat
       STS counters under one key.
     - serious
     - No scheduler change. The key unit's counter floor refuses every counter
       not above the highest served under the active set.
     - ``key`` test_counter_monotonic_and_exhausted (the floor). No test of a
       restarted session
   * - 26
     - The two ends could disagree on the block index, and counting blocks
       from BLK_START needed a divide.
     - serious
     - BLK_INDEX is written by the host, and BLK_START must lie less than
       2^39 ticks ahead of SESS_START.
     - ``rrc`` initiator_slot_timing_and_retry, session_refused
   * - 27
     - Times compared without regard to the 40-bit wrap picked the wrong
       session at every wrap.
     - serious
     - Every comparison uses the sign of the difference modulo 2^40, and
       SESS_START refuses long blocks.
     - ``rrc_pick`` (times across the wrap). No scheduler test at the wrap
   * - 28
     - An ABORT in the cycle of a scheduled arm left an armed receive with no
       record.
     - serious
     - The arm takes effect first and the abort then ends that operation with
       ABORTED.
     - ``rrc`` abort_one_session (armed case only, the same-cycle case has no
       test), ``make formal`` one record per armed receive
   * - 29
     - A receive could run past its slot, so FINAL missed its slot and its
       record had no reservation.
     - minor
     - Windows close by the slot end less the message tail, SESS_START checks
       the slot fit, and SLOT_MISSED records follow the overrun rule.
     - ``rrc`` initiator_slot_timing_and_retry, session_refused
   * - 30
     - After a lost REPORT or FINAL one end had its RANGE record while the
       other spent its retries.
     - minor
     - Neither end retries after FINAL. A failed REPORT, or FINAL without
       REPORT, gives a RANGE record with that receive's status.
     - ``rrc`` initiator_exchange_report, responder_exchange_bad_tag. The lost
       message itself has no test
   * - 31
     - A soft reset on the last allowed attempt had two stated outcomes.
     - minor
     - A soft reset is an ordinary failed attempt. Only ABORT and ZEROIZE
       suppress the RANGE record.
     - ``rrc`` soft_reset_fails_the_attempt
   * - 32
     - A flush in the cycle of an STS grant or answer let the next frame take
       a block of the aborted one, or stalled a sequence bit.
     - serious
     - The key unit grants nothing in a flush cycle and drops what it holds.
       The STS flush overrides a same-cycle answer and its counts stop at
       zero.
     - ``sts_key`` test_flush_on_grant_and_answer, test_flush_under_load,
       ``sts`` test_abort_flush
   * - 33
     - The transmit slack taken modulo 2^30 sent a frame whose first chip was
       past about 17 s late.
     - serious
     - The slack is compared as a signed number, and a time up to 2^20 cycles
       in the past is late.
     - ``tx`` test_tx_late, ``top_review`` tx_late_boundary_exact
   * - 34
     - A grant in the cycle of an arm was counted against the new sequence
       bit, and later frames sent no request.
     - serious
     - A grant counts against the bit of its own tag.
     - ``sts`` test_grant_in_arm_cycle, test_restart_tags
   * - 35
     - A frame whose STS blocks were not ready was cut on its RMARKER chip.
     - serious
     - STS readiness is checked before the start. A delayed frame ends as
       TX_LATE with nothing sent. An immediate frame waits for the blocks, a
       departure from the review's fix, because it has no programmed time to
       miss.
     - ``tx`` test_sts_not_ready, test_immediate
   * - 36
     - An abort in the arm cycle let the transmitter send a frame for a closed
       operation.
     - serious
     - An abort, zeroization or soft reset cancels the transmitter with
       priority over the arm, and it reports neither done nor late.
     - ``tx`` test_abort_in_arm_cycle, test_soft_reset_and_busy_arm
   * - 37
     - An arm while the transmitter was busy had no defined end.
     - serious
     - It cannot come from the sequencer. The transmitter ignores it and the
       checker asserts that it never happens.
     - ``npl_tx_chk`` in every test with the transmitter
   * - 38
     - A time one cycle in the past was reported as a configuration error.
     - minor
     - 2^29 to 2^30 - 2^20 cycles ahead is CFG_ERR, later is TX_LATE.
     - ``tx`` test_cfg_error, ``top_review`` tx_record_status
   * - 39
     - A key error was reported as a transmit underrun after a partial frame.
     - minor
     - KEY_NOT_READY before the start, with nothing sent, and on air.
     - ``tx`` test_sts_not_ready, ``top_review`` tx_record_status
   * - 40
     - The coarse-branch range check cannot catch a wrong branch at 80 ppm
       relative with P = 508, because it lands at -72 ppm.
     - serious
     - Not fixed. The blind band of 64 to 88 ppm is stated in the design
       manual.
     - ``trk`` coarse_branch_at_80ppm_kept (the band is left alone)
   * - 41
     - The range check at P = 1016 was thought to use a 76 ppm turn.
     - serious
     - P = 1016 uses 508-sample half-code segments, so the turn is 152 ppm
       there too. A table per format is in the design manual.
     - none, no lock test at P = 1016
   * - 42
     - Loss of signal against the lock energy shifted right missed most losses
       at low SNR.
     - serious
     - Sums over 16-symbol blocks of the peak window against a noise window.
     - ``sfd`` loss_of_signal. No false-loss run at -15 dB
   * - 43
     - A loadable SFD pattern with a long empty run would read as loss of
       signal.
     - minor
     - Rule stated in the design manual. No check at table load.
     - none
   * - 44
     - After a strong detection the first z_k was formed at the old
       frequency.
     - serious
     - z_k within P/8 + 12 cycles of an oscillator change are dropped.
     - ``trk`` fit_and_ppm, fit_with_skipped_symbols
   * - 45
     - Stale ring entries could enter the fit.
     - serious
     - The ring count is cleared at every coarse lock and only counted
       entries enter, with N including them.
     - ``trk`` fit_and_ppm
   * - 46
     - Length-31 codes miss 0.1 ppm.
     - serious
     - The design manual states that the figure holds for the length-127
       codes. The length-31 error is modelled, not measured.
     - none
   * - 47
     - The rounding of the derived SLIP_DELAY was not stated.
     - minor
     - Not done, because the derivation is not built.
     - none
   * - 48
     - Preamble-only energy could pull a joint first path of both banks early
       on 28 % of frames with no flag.
     - serious
     - The joint search was not built. At a threshold that keeps this attack
       near 1 % it reaches 53 %. The rates are in the design manual.
     - ``fp_bound``
   * - 49
     - The early-copy time test failed about 16 % of genuine weak-path frames.
     - serious
     - The STS run measures the STS bank at the preamble first-path tap when a
       path is present there, with the ratio test at that tap.
     - ``fp_target`` sts_check_rates, ``fp`` first_path_rule, pair_and_anchor
   * - 50
     - The noise-floor mantissa could overflow.
     - serious
     - Not applicable, because no joint search is built.
     - none
   * - 51
     - The bound table contradicted its text.
     - serious
     - Recomputed with the half-peak rule, and an STS bank 3 dB short added.
     - ``fp_bound``
   * - 52
     - An abort in the cycle of a first-path start let the run go on.
     - serious
     - The abort wins over the start and drops reads in flight.
     - ``fp`` abort_reads_stop, abort_mid_run
   * - 53
     - Kept preamble values could carry over to another frame.
     - minor
     - Only the preamble tap is kept, and an abort, a soft reset, the end of
       the STS run and the next preamble start clear it.
     - ``fp`` first_path_rule, pair_and_anchor
   * - 54
     - The edge and joint reads missed taps that the statistic needs.
     - minor
     - The edge pass reads from W + 2 taps before the peak. No joint pass
       exists.
     - ``fp`` edge_cases
