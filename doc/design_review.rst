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

Rows 55 to 136 come from seven reviews of changed parts of the design manual,
each made by one reviewer who had only the requirements and the changed part.
The sample-timing correction of the tracker was reviewed twice, in rows 81 to
96 and again in rows 97 to 109, and its later target of a quarter sample before
the window centre was not reviewed again. The shift of the stored search values
per frame format (rows 65 to 74) was in the RTL before its review and was
revised after it. The rake change of rows 124 to 136 was replaced after its
findings by the method that those rows describe, and the replacement was not
reviewed again.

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
   * - 55
     - At -15 dB per pulse at most 15 stored symbols fit in a 16-symbol search,
       which detects 89% of K = 127 frames and 0.4% of K = 31 frames at the
       normal threshold, and 80 ppm relative offset leaves 3% for K = 127 with
       one segment. No detection or false-alarm budget was given.
     - serious
     - A detection budget is given from the model (99.18%) and the RTL
       (99.05%), and length-31 codes and 80 ppm are stated to be outside that
       figure. The two-segment 80 ppm corner is not addressed.
     - ``acq_bound``, ``acq_target`` (``make acq-target``)
   * - 56
     - With two segments a symbol n is at most 3, and NMIN was not given, so a
       larger NMIN left only the strong test. The least floor also equalled the
       noise of a half-length value.
     - minor
     - NMIN counts stored symbols, and the least floor is 2 n P.
     - ``acq`` search_k127_l8
   * - 57
     - The strong least floor was a constant 128 while the floor grows with n
       (P - W), so a lone value above about 13 in an otherwise empty history
       could pass the strong test at W = 2 and P = 508.
     - minor
     - The strong least floor is P/2, and the bound for a lone value is stated
       (DTHR of at least 200).
     - ``acq`` lone_symbol_not_declared
   * - 58
     - Multipath outside the window enters the floor and holds the strong test
       back. Where the two strongest taps carry under 40% of the channel
       energy, a 20 dB frame is declared strong only at the fourth to sixth
       stored symbol.
     - minor
     - None. The limit is stated in the design manual, because leaving a span
       out of the floor would need more reads per evaluation.
     - none
   * - 59
     - A window across the tap-grid boundary (taps P - 1 and 0) could read
       values of two stored symbols, the partial one included, and the values
       it left out of the floor were not given.
     - minor
     - The rule is stated.
     - ``acq`` boundary_on_last_tap
   * - 60
     - When the search started on a grid boundary it was undecided whether the
       first complete symbol counted as stored symbol 1, which moves every
       decision by one symbol.
     - minor
     - The rule is stated.
     - ``acq`` search_starts_on_tap_zero
   * - 61
     - An abort and re-arm while the DFT of a candidate from the old receive
       was running could let the new receive declare on the old frame. An abort
       or soft reset in the cycle of a declaration had no stated outcome.
     - minor
     - Stated. The existing clearing covers it.
     - ``top`` abort_during_sts and soft_reset_receiver
   * - 62
     - No width was given for the floor, the bin energy or the two sides of
       each test, so a wrap under a strong tone could shrink the floor and
       declare the tone.
     - minor
     - The widths are stated. The values are bounded, so nothing wraps.
     - none (no full-scale tone test)
   * - 63
     - The aborted-frame margins were modelled only at 20 dB per pulse with L =
       4. With K = 31 and L = 16 (P = 496) the data pulses fall on the same tap
       every symbol and the margins may halve, and 30 dB was not run.
     - minor
     - None. The runs at P = 496 and at 30 dB were not made.
     - none
   * - 64
     - Two figures in the text were wrong, the preamble's share of the floor
       (0.07 dB in place of about 0.02 dB) and the least floor per stored
       value.
     - minor
     - Corrected in the text.
     - none
   * - 65
     - The noise range was given as 1.4 to 2.8 steps a rail, but with K = 31
       and P = 992 the noise reaches 3.9 steps.
     - serious
     - The cut for that format is 2 in place of 3, so the range is 1.4 to 2.8
       steps.
     - ``acq`` search_k31_l16_window4
   * - 66
     - Length-31 codes miss the acquisition target. At -15 dB per pulse an
       ideal detector over 16 symbols finds about 8% of K = 31, P = 124 frames
       against 99.9% for K = 127, and the text did not say so.
     - serious
     - None. The shortfall is stated in the design manual, and no model run was
       made for K = 31.
     - none
   * - 67
     - One threshold factor gives a different false-alarm rate in each format,
       because stored noise runs from 1.4 to 3.9 steps and the number of cells
       a window changes. No format was shown to meet one false alarm in 1,000
       windows.
     - minor
     - None. The rate was not measured for each format.
     - none
   * - 68
     - At the top-level amplitude every format stored its peak near 9.7 steps
       and clipped at 7, so the peak energy changed by a factor of 2 with
       carrier phase. The 3.9-step noise of K = 31, P = 992 clipped on about 5%
       of values.
     - minor
     - Resolved by the cut of 2.
     - ``acq`` search_k31_l16_window4, ``top_rxfront`` format_only_k31_l32
   * - 69
     - A driver or test that wrote QSHIFT = 5 for K = 31, P = 992 got a shift
       of 2 and lost frames. A QSHIFT below 3 clipped that format's shift at 0,
       where the rounding was undefined.
     - minor
     - The register table says that the shift is clipped at 0 and taken at the
       search start. A shift of 0 takes no rounding.
     - none
   * - 70
     - A write to K, L or QSHIFT during a search left the history with values
       stored at two shifts.
     - minor
     - The shift is latched at the search start. A frame-format change during a
       search is not handled.
     - none
   * - 71
     - The noise and signal figures hold only if the correlator sees the sample
       scaled by 16, which was not stated. On a 5-bit or 8-bit converter build
       the noise would move to 7.9 or 0.35 steps.
     - minor
     - Alignment to the most significant bit is stated. The 5-bit and 8-bit
       builds were not run for this.
     - none
   * - 72
     - The pulse counts treated every chip as a pulse, but zero chips of the
       ternary preamble carry none (a length-31 code has 16 nonzero chips), and
       a loaded code of another weight moves every figure.
     - minor
     - The figures are stated for the default codes.
     - none
   * - 73
     - The rounding, the negative rail (-8 or -7) and the cut for other (K, L)
       pairs were not given, so the model could not match the stored history
       bit for bit.
     - minor
     - Stated.
     - none
   * - 74
     - The count n was undefined for half-code formats, and the least floor
       came to half the noise only with the rounding noise counted.
     - minor
     - The count n and the floor ratio are defined.
     - none
   * - 75
     - The instant that SLIP_DELAY counts from and the point where the SFD unit
       starts a symbol were not given. A slip up to peak_tap/8 cycles from the
       assumed middle, or exactly on it, could be counted in the wrong symbol
       and move its correlation by one sample.
     - minor
     - SLIP_DELAY counts from the realigner slip to the tap-0 beat at SFD stage
       1, a tie counts for the next symbol, and peak_tap/8 is added (43 at P =
       508).
     - ``sfd`` (8 tests), ``top_review`` rx_timestamp_slips_*
   * - 76
     - The frame-format fields accept pairs such as K = 127 with L = 16, for
       which the peak tap is held and SLIP_DELAY does not fit its field.
     - minor
     - None. The supported formats are listed, but the register refuses no
       pair, because the frame-format block is not part of the tracker.
     - none
   * - 77
     - A format write during an armed receive could leave the peak tap built
       from the new format and SLIP_DELAY from the old one.
     - minor
     - Both values are taken only in IDLE and held to the end of the receive.
     - none
   * - 78
     - A slip still in the delay line when a receive ended or was aborted could
       be counted in the next frame, and it was not said whether the relabel at
       lock raises ``trk_slip``.
     - minor
     - At the first accumulated beat the line drops slips older than 6 cycles,
       and the count starts there. The relabel raises no slip.
     - ``sfd`` slip_before_first_beat
   * - 79
     - If ``trk_slip_dir`` were sampled without the delay, a retard slip
       closely followed by an advance slip would be counted with the wrong
       sign.
     - minor
     - The two were already delayed together, and this is now stated.
     - ``sfd`` timestamp_with_slips
   * - 80
     - With the PEAK_TAP register removed, the room before the peak for the
       leading-edge search is fixed (16 taps at P = 124), so an earlier first
       path wraps to the far end of the symbol.
     - minor
     - The room for each format is given in a table.
     - none
   * - 81
     - The correction could start with the pulse up to 1.0 sample from the
       window centre, but G was given only within half a sample. Beyond that
       the single correction could leave 0.35 sample or overshoot to 1.12.
     - serious
     - The discriminator curve is given to 1.5 samples.
     - ``trk`` timing_loop_late_pulse
   * - 82
     - A slip inside the window of a measured z_k (about 16% of frames at 80
       ppm) made the latched d disagree with that z_k and put the correction
       about 0.11 sample off.
     - serious
     - Windows that took a slip are flagged and left out.
     - ``trk`` timing_loop_*
   * - 83
     - The noise energy in each window scaled the first term of the correction
       but not the mean of d, so at -15 dB per pulse the correction could take
       the wrong sign.
     - serious
     - The noise-window energy is subtracted, with the same weights on both
       terms.
     - ``trk`` timing_loop_weak_block
   * - 84
     - The correction was made once and the loop stayed open, so noise left
       about one frame in twenty 0.25 sample or more off for the rest of the
       frame. The accumulator rate after the correction was not given.
     - minor
     - The second block is applied at a gain of 1/4 and the first at 1 or 1/2
       by its SNR. The loop runs only in the fine stage.
     - ``trk`` timing_loop_*
   * - 85
     - The shift was taken from the first z_k, which can be the weakest, and no
       width or overflow rule was given for the products and sums, so a wrap
       could flip the sign of a product.
     - serious
     - The sums have 3 bits of headroom and saturate, and their widths are
       stated.
     - ``trk`` unit tests only
   * - 86
     - The latency, width and zero-denominator rule of the division were not
       given, nor the cycle and order of the add against a drift step or a
       slip.
     - minor
     - A 10-bit serial division runs beside the sequencer, weak blocks have a
       rule, and slips are half-open.
     - ``trk`` timing_loop_*
   * - 87
     - A lock abandoned part way through the fine stage could leave partial
       sums, latched d values or a division in flight for the next lock.
     - minor
     - The state is cleared at every coarse step and in IDLE and SEARCH.
     - ``trk`` soft_reset_after_lock
   * - 88
     - With a 16-symbol preamble only one to three fine z_k may come before the
       SFD, and it was undecided whether SFD symbols count or a correction may
       land during the SFD.
     - minor
     - The fine decision closes a block of 2 to 3 z_k.
     - ``top_review`` rx_timestamp_slips_* (16-symbol preambles)
   * - 89
     - A correction that moved the grid by one or two samples during the
       preamble CIR accumulation would spread the first path over two taps,
       unless its slips reached the CIR and the timestamp like drift slips.
     - minor
     - Corrections are made only before the lock, and the lock waits for them.
     - ``top_review`` rx_timestamp_slips_*
   * - 90
     - G was given only for ZK_WIN = 2, so other windows were corrected by the
       wrong slope and ZK_WIN = 1 made no correction.
     - minor
     - The slopes are stated. ZK_WIN = 1 leaves the +40/-40 ppm corner unmet.
     - none
   * - 91
     - The 3/4-turn test turned more correct branches than it saved, among them
       the +40/-40 ppm corner.
     - minor
     - The 3/4-turn rule is dropped, and only the 104 ppm limit remains.
     - ``trk`` coarse_branch_*
   * - 92
     - A bias of 7 to 11 ppm in the adjacent-period angle at 25 dB per pulse
       reached the fine stage, the NCO and the accumulator rate, and the range
       check only worked around it.
     - minor
     - The bias arises outside the tracker. PROD_SHIFT of the CIR unit now
       resets to 12, which removes it.
     - none
   * - 93
     - The range check was not defined for negative offsets or at its limits.
     - minor
     - The magnitude is compared, with strict limits, and the branch is turned
       toward zero.
     - ``trk`` coarse_branch_range_check_negative
   * - 94
     - The sentence on a wrong branch chosen by the quarter sums was wrong, and
       the ppm limits held for one carrier and one P only.
     - minor
     - The sentence is corrected, and a turn is RATIO/P.
     - none
   * - 95
     - G = 9/16 did not match the fitted slope of 1.82 and was 2.4% high.
     - minor
     - G is 35/64.
     - ``trk`` timing_loop_*
   * - 96
     - The latched d and the correction were missing from the stream table, and
       no field showed the correction or whether it was applied.
     - minor
     - Both streams are in the stream table. The status is in word 0 [23:20]
       and word 3 [31:24].
     - ``trk`` timing_loop_*
   * - 97
     - The window starts at the peak tap, so a pulse within half a sample of
       that tap lies 0 to 1 sample before the centre of a two-tap window, not
       within half a sample of it.
     - minor
     - The peak tap is the first tap of the WIN window.
     - ``trk`` timing_loop_*
   * - 98
     - The two terms of the correction carried different weights, so across a
       slip inside a block they did not cancel and the window moved 0.11 sample
       the wrong way. N was also undecided when a z_k was left out.
     - minor
     - S_w is weighted like S_p.
     - ``trk`` timing_loop_*
   * - 99
     - The 10-bit quotient holds -2 to +2 samples, but in noise the ratio can
       exceed 2, so the division could overflow and return the wrong sign.
     - minor
     - The ratio is saturated before the division, and S_z is in the table.
     - none
   * - 100
     - At -15 dB per pulse the first block at full gain moves about 40% of K =
       31 frames more than half a sample off, because the 0.12-sample figure
       left out the noise-times-noise term.
     - minor
     - The first-block gain is chosen by the SNR of the block. The model rms
       was not computed.
     - none
   * - 101
     - For a block in flight at the SFD match it was undecided whether its
       correction and slips are applied and whether they move the timestamp.
     - minor
     - None. The case cannot arise, because the corrections end before the
       lock.
     - ``top_review`` rx_timestamp_slips_*
   * - 102
     - A correction with d = +0.3 and c = +1.0 gives two slips on successive
       words, possibly with a drift slip in the same cycle, and the ends of the
       slip range at +0.5 and -0.5 were not given as inclusive or exclusive.
     - minor
     - The half-open rule is stated.
     - ``trk`` timing_loop_late_pulse (no test of two slips)
   * - 103
     - The range check allows 24 ppm of coarse error, but with FINE_D8 = 1 the
       fine stage takes only 9.5 ppm, less than the 11 ppm already measured, so
       a normal detection could leave the fine estimate one fine turn off.
     - serious
     - The bias is removed at its source (PROD_SHIFT of 12). FINE_D8 is not
       restricted, so with FINE_D8 = 1 the fine stage still takes only 9.5 ppm
       of coarse error.
     - none
   * - 104
     - The slopes for ZK_WIN of 3 and 4 could be read two ways, ZK_WIN = 1 was
       not said to leave the corner unmet, and a change of ZK_WIN during a
       receive was not covered.
     - minor
     - The slopes are stated. ZK_WIN is not latched at the arm.
     - none
   * - 105
     - The start of the first block was given two ways, and no budget showed
       that a 16-symbol preamble after a normal detection yields a block before
       the SFD.
     - minor
     - Stated for each fine mode.
     - ``ppm_target`` short_preamble_frames, ``top_rxfront``
       short_preamble_reset_defaults
   * - 106
     - With the 104 ppm limit a wrong branch is caught only below 47 ppm, so at
       the 80 ppm corner a wrong choice of the quarter sums is kept. No branch
       error rate was given.
     - minor
     - None. The branch error rate was not computed.
     - none
   * - 107
     - The status fields could clear before the host read them, and the
       rounding of the correction, withheld blocks and the clearing were
       undecided.
     - minor
     - Only applied corrections are counted, and the fields are held to the
       next coarse step and rounded down.
     - ``trk`` timing_loop_*
   * - 108
     - The path to the add of the correction takes 22 to 25 cycles against 31
       or 32 before the next latch of d, with little margin and no stated
       bound.
     - minor
     - Stated. The lock waits for the correction.
     - none
   * - 109
     - The ppm limits hold for channel 5 with P = 508 only. On channel 9 the
       104 ppm limit catches a wrong branch only below 19 ppm.
     - minor
     - The channel dependence is stated.
     - none
   * - 110
     - Two responders collide in a contention slot, and B's STS or tag check on
       the FINAL meant for A fails. The outcome table both ended B with
       STS_FAIL or AUTH_FAIL and gave it a retry.
     - serious
     - The checks run in the order status, header and RESP_ID, then STS, then
       tag. A FINAL for another responder counts as NO_FRAME.
     - ``rrc`` responder_final_sts_fail_other_responder and
       responder_retries_after_failed_final
   * - 111
     - In a session without REPORT or contention the initiator's FINAL transmit
       fails and the initiator retries, but the responder had ended at its
       failed FINAL receive, so the initiator polled until RETRY_LIMIT.
     - minor
     - The responder retries after every failed FINAL receive.
     - ``rrc`` responder_retries_after_failed_final, ``ranging_model`` tests
   * - 112
     - No rule covered a REPORT transmit at the responder that is skipped, late
       or refused its key after FINAL was accepted, so the two ends could
       report different outcomes.
     - minor
     - A new table row gives only a TX or SKIP record, because the RANGE record
       is already written.
     - none
   * - 113
     - A responder whose partner had ended could keep retrying past the end of
       a block and take a new POLL in the next block as a retry.
     - minor
     - The design manual states that an exchange never crosses a block, as the
       RTL already did.
     - ``rrc`` responder_windows_and_retry
   * - 114
     - Soft reset was listed as a failure that retries, yet a soft reset while
       waiting for REPORT gave a RANGE record with ABORTED, which the ABORT row
       rules out, and the host could not tell the two apart.
     - minor
     - A soft-reset paragraph is added. The state is kept, a REPORT receive
       gives RANGE with ABORTED, and no new status is added.
     - ``rrc`` soft_reset_fails_the_attempt (the REPORT case is untested)
   * - 115
     - An ABORT between the slots of an exchange, or an ABORT or ZEROIZE during
       the tag check of FINAL or REPORT, had no stated outcome.
     - minor
     - A row is added. The exchange ends, the tag and ToF are dropped and no
       RANGE record follows, as the RTL already did.
     - ``rrc`` abort_one_session (the tag case is untested)
   * - 116
     - An early copy with a wrong STS and a corrupted PHR or CRC is reported as
       PHR_ERROR or CRC_ERROR, so the exchange retries and the host sees no STS
       failure.
     - minor
     - None. The outcome is unchanged, because a garbled frame must not end
       the exchange, and the STS flag stays in the RX record.
     - ``rrc`` rx_record_per_status
   * - 117
     - An initiator record whose FINAL transmit failed kept Da, which ends at
       that transmit, while the responder's own Db was zeroed.
     - minor
     - Da is kept once FINAL was sent and Db once RESP was sent.
     - ``rrc`` initiator_final_late, responder_final_sts_fail_ends_exchange and
       initiator_report_bad_tag
   * - 118
     - It was not said whether frames that were not accepted add their flags to
       the exchange word of the RANGE record.
     - minor
     - Every RX record with fixed words in the ending attempt counts.
     - ``rrc`` responder_final_sts_fail_ends_exchange
   * - 119
     - With a key refusal seen in cycle s and ``rrc_abort`` in s+1, an
       ``sfd_rx_end`` or ABORT in s+1 could write two records for one armed
       receive.
     - minor
     - The races are decided in cycle s, the abort pulses in s+1, and one
       record is written.
     - ``rrc`` receive_key_refused_in_window, ``make formal`` proof
   * - 120
     - A refused STS request of the previous operation that arrived after the
       next ``rrc_sts_arm`` set ``sts_key_err`` and ended the new receive with
       KEY_NOT_READY.
     - minor
     - The STS unit takes a refusal in the arm cycle as belonging to the
       previous frame, and the text says so.
     - ``rrc`` receive_ignores_previous_key_error
   * - 121
     - A host write to or start of a session index at or above SESSIONS had no
       stated outcome.
     - minor
     - A sentence is added. The PSLVERR rule already existed.
     - none
   * - 122
     - With SESSIONS = 1 an index width of $clog2(SESSIONS) is 0, which would
       mis-size the session state.
     - minor
     - None. The width is already the larger of 1 and $clog2(SESSIONS).
     - lint of the small build, ``rrc_small``
   * - 123
     - The title underline of the review document was too short.
     - minor
     - None. The finding concerned the review document only.
     - none
   * - 124
     - A slip just before DATA, or one left pending at the end of a payload or
       at an abort, was applied after p was cleared and put p a chip off (1 to
       3% of frames at 80 ppm).
     - serious
     - No slip is held pending. The position p is the difference of a
       continuously rebuilt drift, centred on the committed symbols, and is
       cleared in IDLE and SEARCH, on abort and on soft reset.
     - ``pay`` rake_follows_drift, ``top_review`` rx_timestamp_slips_*
   * - 125
     - The tracking loop did not pull in an initial mismatch of up to a chip.
       With a 0.9 chip mismatch at 2 dB, 66% of frames were still more than
       half a chip off after symbol 24.
     - serious
     - The loop is removed, and p starts from the known mismatch.
     - ``pay`` rake_follows_drift (p within 2/64 chip on every symbol)
   * - 126
     - The sweep and the model covered 40 ppm, not the 80 ppm corner, and the
       loss of a soft bit taken just after a slip was not stated.
     - minor
     - The design manual gives 98 symbols per chip at 80 ppm and the 42-bit
       rate, and states that one soft bit per slip loses up to about half its
       size.
     - ``pay`` rake_follows_drift at about 65 to 80 ppm
   * - 127
     - For a slip in the last cycle of a symbol or in its boundary cycle, it
       was not defined which symbol uses the new position.
     - minor
     - The rule is stated. The position p is taken at the lag-0 mark, with
       slips counted up to that cycle.
     - ``pay`` rake_follows_drift (no directed test for each lane)
   * - 128
     - It was not given which symbol sees a loop step, nor the order of drift,
       slip and loop step on one boundary.
     - minor
     - Not applicable, because no loop remains. The position p is sampled once
       per symbol.
     - none
   * - 129
     - A BPM-BPSK symbol could give two loop steps, one for each coded bit, and
       the burst position supplying the step was not given.
     - minor
     - Not applicable, because a data symbol carries one coded bit and no loop
       remains.
     - none
   * - 130
     - Rounding p - o = 0.495 chip to 1/64 gives a = +32/64, which wraps to
       -1/2 in a 6-bit field and interpolates toward the wrong sample.
     - minor
     - The position p is rounded to 1/64 chip first and then split with a
       floor, so a lies in [0, 63]/64.
     - ``pay`` rake_follows_drift
   * - 131
     - A write to TRACK during a payload had no stated outcome.
     - minor
     - TRACK is sampled at the start of the STS and held for the frame, as the
       register table states.
     - ``pay`` rake_track_off
   * - 132
     - A finger at lag 127 takes its later capture at lag 129, which wraps into
       the same window 126 chips early, and p had no width to wrap with the
       lag.
     - minor
     - Stated that fingers are valid from lag 1 to 125 and that p wraps modulo
       128 chips like the lag. The RTL is not changed.
     - none
   * - 133
     - With SLIP_EN low and TRACK high only the loop followed the data, and it
       lost the data at 40 ppm after symbol 88.
     - minor
     - Stated. The rate and the slips are then zero, so p = 0 and the rake is
       fixed.
     - none
   * - 134
     - The relation between the sign of ``trk_drift_rate`` and the slip
       direction was not stated.
     - minor
     - Stated in the stream table.
     - ``pay`` rake_follows_drift
   * - 135
     - Two slips in quick succession after a frequency reload found the single
       pending slot full and left p a chip off.
     - minor
     - Every slip is counted, and there is no pending slot.
     - none
   * - 136
     - It was not said whether the sign test of the loop used y before or after
       SHIFT and clipping.
     - minor
     - Not applicable, because no loop remains.
     - none

Rows 137 to 223 come from four more reviews made the same way: the register
stages of the round controller (rows 137 to 160), the flag of a clock-offset
estimate without a full fit (rows 161 to 182), the SFD match by distance
(rows 183 to 202) and the derotation of the stored search values (rows 203 to
223). The SFD match was revised after its review to a phase-free distance kept
beside the count of class errors, and the revision was not reviewed again. The
derotation is measured in the model only and is not built.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 137
     - The planner writes a session's new arm time in cycle t-1, but the due
       flag registered at the end of t-1 was compared with the old arm time.
     - serious
     - The flags of a session whose plan was written in the cycle before are
       not used (plan_new_q). The compare tree could not offer such a session
       earlier anyway.
     - checker a_flags_current, ``rrc`` poll_armed_at_its_arm_time
   * - 138
     - In the cycle after an arm, the flag registered in the arm cycle still
       reports the operation due. In the cycle after a receive ends on its
       frame, the close flag can still report the window closed.
     - serious
     - No change. The choice reads the live plan bit, which the arm clears, and
       the pending outcome, and op_go blocks the next cycle. Stated in
       Operations.
     - one-RX-record checker, ``make formal`` prove
   * - 139
     - A host abort or soft reset of a session in cycle t-1 or t leaves a due
       flag registered from the session's old fields, so the pick can arm the
       aborted session in cycle t.
     - serious
     - No change. A stop clears the plan bit, and the choice reads the live
       bit.
     - ``rrc`` abort_around_the_arm, abort_one_session
   * - 140
     - In cycle t-1 the scheduler adds 1024 to ``sfd_systime`` and then
       compares the sum with each arm time, frame start and window close.
     - minor
     - A register holds the time two cycles ahead, so each comparison is one
       subtraction.
     - synthesis figures (``make synth-rrc_sched``)
   * - 141
     - In the last cycle before the 2^40 wrap (about every 17.2 s),
       ``sfd_systime`` + 1024 wraps to a small value. An unsigned comparison
       then reports an arm time near 2^40 as not due and one just past the wrap
       as long overdue, so an operation is skipped or armed early.
     - serious
     - Every comparison takes the sign of the 2^40 modular difference, and the
       formulas are given in Operations.
     - ``rrc`` time-wrap tests
   * - 142
     - If the SFD unit can be reset apart from the round controller,
       ``sfd_systime`` stops and then restarts from its reset value while
       sessions run.
     - serious
     - Not applicable. The system time has no reset of its own and the soft
       reset does not touch it, as Operations now states.
     - none
   * - 143
     - The change does not give the reset values of the new flags, the kept
       round lengths and FINAL offsets, or the planner's loaded fields.
     - minor
     - Every new register resets to zero (not due), and the kept products are
       written before they are read.
     - every test starts from a random state
   * - 144
     - The host rewrites ROUNDS, SLOTS or SLOT_LEN of a running session. The
       planner loads the new slot length at its next first step, but the round
       length and FINAL offset kept from the first plan still use the old
       values, so slots and FINAL are placed inconsistently and can overlap the
       next round or another session's slot.
     - serious
     - No change. The session words are copied at SESS_START, and a table write
       to a running session takes effect at the next SESS_START.
     - table-copy checker
   * - 145
     - The planner now takes slot length, reply offset, margin, anchor and
       drift shift once at its first step, and the exchange takes
       ``TX_ANT_DELAY`` in the cycle after the end.
     - minor
     - The cycle in which ANT_DELAY is sampled is stated in the interface
       manual. The planner's fields are fixed copies.
     - none, no directed ANT_DELAY write test
   * - 146
     - A new session's round length and FINAL offset are formed during its
       first plan, but that plan may itself need one of them (next round start,
       or the FINAL time of a one-round session).
     - minor
     - A step table was added to Slot plan.
     - checker a_check_before_done
   * - 147
     - For the 6 cycles between the copy and the refusal, a new session is
       running but not yet checked. If the first plan writes an arm time before
       its last step, or the slot still holds the previous session's times, the
       flags can go due and the pick can arm an operation of a session that is
       then refused, which may transmit outside any valid slot.
     - serious
     - The plan bit is set only at the last step, so a refused session is never
       armed.
     - ``rrc`` session_refused
   * - 148
     - "6 cycles later than the copy of its words plus one" can be read as copy
       + 7 or as copy + 6 + 1, and it assumes that the planner is free at the
       copy.
     - minor
     - The exact offset is stated: 7 cycles after the plan's first step, and 9
       cycles for each session ahead in the queue.
     - ``rrc`` session_refused
   * - 149
     - A refused session now holds the planner for a full plan instead of one
       cycle. When the host starts several invalid sessions while others run,
       the next plans of the running sessions wait for up to seven more plans,
       so a plan can end after its arm time and the operation is armed late or
       outside its slot.
     - minor
     - SESS_START restarts every session, so the extra delay is at most 42
       cycles and falls on first plans only.
     - none
   * - 150
     - An abort, a soft reset or a host rewrite of the session's words can land
       in the 6 cycles between the copy and the refusal.
     - minor
     - An abort before the ERR record gives no record, as a row of the
       interface manual states.
     - ``rrc`` abort_before_refusal
   * - 151
     - "One product a cycle" places a multiplication of up to three factors
       (ROUNDS x SLOTS x SLOT_LEN) in one cycle, which is far deeper than the
       single 40-bit addition the change allows per cycle.
     - minor
     - The shift-and-add structure and its cycle count are stated.
     - ``rrc`` session_refused
   * - 152
     - A responder's next plan can start at ``anchor_vld`` + 1 or + 2 (for
       example, triggered by the end of the same POLL).
     - serious
     - Re-anchoring is written before the next plan loads it.
     - checker a_anchor_before_load
   * - 153
     - The planner's advance of a session's round start (round start plus round
       length) and the second re-anchoring step can write the same register in
       one cycle, or one can read the value just before the other writes it.
     - serious
     - A round advance and a re-anchoring cannot fall in one cycle.
     - checkers a_anchor_before_load and a_anchor_sums
   * - 154
     - The second re-anchoring step is a 40-bit three-input sum. The same table
       gives the removal of a three-input sum as the reason for the new
       ``npl_rrc_xchg`` stage, and the stated rule allows one addition per
       cycle.
     - minor
     - The last re-anchoring step is now one two-input sum.
     - synthesis figures (``make synth-rrc_sched``)
   * - 155
     - A responder session is aborted or soft reset in the two cycles after
       ``anchor_vld`` and a new session is copied into the same slot.
     - minor
     - A SESS_START copy takes precedence over a pending re-anchoring write,
       and a stale anchor is dropped as before.
     - none
   * - 156
     - The exchange registers the current session's stamps in the cycle after
       the end and decides in the cycle after that.
     - serious
     - The stamps are loaded in the existing result step, so no cycle is added,
       and a flush returns the exchange to idle.
     - ``rrc`` abort and soft-reset tests, test_exchange_stops
   * - 157
     - If the two 16-bit halves of the key-block compare are taken in different
       cycles, a key change between blocks, or a carry of the block counter
       from its lower into its upper half, between those cycles gives a compare
       of mixed old and new values.
     - minor
     - Both 16-bit halves are compared in the same cycle, as now stated.
     - ``rrc`` key tests
   * - 158
     - The exchange differences and the ToF carry-select are not stated to be
       taken modulo 2^40. A round that straddles the wrap can then give a
       negative interval and a wrong ToF.
     - minor
     - The intervals take the low 32 bits of the modular difference.
     - ``rrc`` initiator_exchange_across_time_wrap
   * - 159
     - The change gives neither the relation of each registered comparison
       (reached or passed) nor the place where the frame start less the
       transmit setup margin and the window length are formed.
     - minor
     - The formulas are given. Arm times on a cycle and one tick to either side
       are tested. A window that closes exactly on a cycle is not tested.
     - ``rrc`` poll_armed_at_its_arm_time
   * - 160
     - The flag stage, the 6 refusal cycles and the re-anchoring steps add
       state between a cause and its effect, so the bounded SymbiYosys proofs
       of the first two invariants with two sessions may not reach the cases
       above at their present depth.
     - minor
     - The reach covers still hit at step 18. The extra covers were not added,
       and findings 1, 16 and 17 are asserted in simulation instead.
     - ``make formal``
   * - 161
     - The clock-offset bench computes the rms only over frames without
       FIT_SHORT. The requirement asks for under 0.1 ppm rms over a 64-symbol
       preamble at -10 dB and excludes no frames.
     - serious
     - The pass or fail rms is taken over every frame. The rms of full fits is
       reported beside it only as a second figure.
     - ``ppm_target`` clock_offset_target
   * - 162
     - The bench reports the number of flagged frames but sets no limit on it,
       and it does not say why those frames locked late.
     - serious
     - The late locks were traced to a sign fault in the tracker's timing loop,
       which is fixed. No limit on flagged frames is set, because the rms over
       every frame decides. The 1,000-frame run was not made.
     - ``ppm_target`` clock_offset_target, ``trk`` timing_loop_noisy_window
   * - 163
     - The bench takes the expected flag from the fitted count in tracker
       status word 3, which is the design's own value.
     - minor
     - The expected flag comes from the lock time against the known frame
       layout, with a margin band, and not from a status word.
     - ``ppm_target`` clock_offset_target
   * - 164
     - The derivation gives 0.1 ppm at N = 31 but does not state the symbol
       duration and carrier frequency that convert rad per symbol into ppm. 4.0
       mrad per symbol is 0.099 ppm at 6489.6 MHz with a 993.6 ns symbol, 0.080
       ppm at 7987.2 MHz, and about 0.16 ppm on a 4 GHz channel.
     - minor
     - FIT_MIN is a register. The manual lists the ppm per radian a symbol for
       P = 508 and 496 on channels 5 and 9.
     - none
   * - 165
     - The figure of 0.2 rad rms per z_k at -10 dB per pulse has no source. It
       depends on the number of nonzero pulses per symbol, which differs
       between codes of length 31 and 127.
     - minor
     - The phase error is now derived from the measured 0.062 ppm, about 0.25
       rad. It was not measured per code and converter width.
     - none
   * - 166
     - The requirement's fit separates offset from drift, so it has a quadratic
       term. The proposal reports "the value that the fit gives at SFD
       detection" but does not say where the slope is taken.
     - serious
     - The manual states a straight-line fit, with the offset from its slope
       alone. No Monte Carlo run was made.
     - ``trk`` fit tests against NumPy
   * - 167
     - At N = 32 on the channel above, the fit noise alone is 0.094 ppm. The
       claim that a fit of 32 symbols is within the figure therefore leaves
       about 6% for arctangent quantization, the ppm LSB, NCO phase error and
       residual drift.
     - minor
     - The error figure covers the whole chain, and FIT_MIN resets to 40, which
       gives 0.083 ppm.
     - ``trk`` fit_at_minimum (flag and trim only)
   * - 168
     - fit_count includes the fine-stage angles, but the derivation assumes N
       consecutive per-symbol phases with independent errors.
     - minor
     - One z_k stands for one symbol, the fine-stage angles included, and one
       unit is used throughout.
     - none
   * - 169
     - If SFD is detected one or two symbols after lock, the fit has zero or
       one z_k and its slope is undefined. The rule still places "the value
       that the fit gives at SFD detection" in [31:16], with the flag set.
     - minor
     - A fit of fewer than 3 z_k keeps the fine estimate with the flag low.
     - none
   * - 170
     - The proposal does not say what word 1 holds when an operation had no
       trk_ppm_vld, for example a receive that times out without detection or
       an abort before coarse lock.
     - serious
     - The round controller clears the estimate and the flag while idle. A
       timeout after a good fit is not tested.
     - none
   * - 171
     - Bit 14 was reserved and zero, and under this proposal zero means "good
       fit". Any path that writes a record without driving the bit reports a
       good fit by default.
     - minor
     - Inverted. The bit is FIT_FULL, so zero means no full fit.
     - ``rrc`` bench
   * - 172
     - The proposal does not say that trk_ppm_short is sampled in the same
       cycle as trk_ppm_vld. It does not say which pulses belong to an
       operation, or what happens when trk_ppm_vld falls in the cycle in which
       the record is written.
     - minor
     - The estimate and the flag share one strobe and one register.
     - none
   * - 173
     - Keeping the last pulse is correct only if no trk_ppm_vld follows the fit
       pulse in an operation. If the tracker keeps pulsing after SFD detection
       (fine updates during STS or payload, or re-acquisition after a false
       SFD), a flagged value replaces a good fit.
     - minor
     - No estimate may follow a full one in an operation.
     - tracker checker a_full_last
   * - 174
     - A host abort between SFD detection and the fit pulse writes a record
       with the flagged fine estimate. The fit pulse that follows can arrive
       after the next arm and be taken as the new operation's estimate with the
       flag clear.
     - minor
     - The tracker drops a pending fit when its phase goes idle, as before.
     - none
   * - 175
     - The proposal gives no reset values for the new signal or for the held
       flag. If a tracker soft reset during the preamble clears the fit sums
       but not fit_count, or clears fit_count but not the sums, a later fit can
       cover a few symbols and still go unflagged.
     - minor
     - The flag resets low on reset, soft reset and idle, and the count is
       cleared with the sums.
     - none
   * - 176
     - The rule flags every value while LS_EN is low but does not say when
       LS_EN is sampled. If LS_EN is written during a receive, the fit covers
       only part of the window, and whether the result is flagged depends on
       when LS_EN was sampled.
     - minor
     - The manual says that LS_EN must not be written during a receive, and the
       bench checks that it is set.
     - ``ppm_target``
   * - 177
     - The proposal says that records of LEN 0 have no word 1, but it does not
       say which outcomes produce LEN 0 or how the host should treat them.
     - minor
     - A record of LEN 0 counts as a frame without an estimate, which fails the
       bench.
     - ``ppm_target``
   * - 178
     - The tracker also drives the crystal-trim code, but the proposal does not
       say whether a trim update uses flagged estimates.
     - serious
     - The automatic trim uses only a full fit, and the manual says the host
       trims only from FIT_FULL records.
     - ``trk`` fit_below_minimum and fit_at_minimum
   * - 179
     - If the round controller or the host corrects reply times or time of
       flight with the estimate, a ranging result computed from a flagged
       estimate carries no flag.
     - minor
     - The manual says that no other record is computed from the estimate.
     - none
   * - 180
     - Top-level tests use 16-symbol preambles, so the fit never reaches 32 z_k
       and every top-level record is flagged.
     - minor
     - The clock-offset bench runs at the top level with 64-symbol preambles
       and checks bit 14. The trim at the top level is not checked.
     - ``ppm_target``
   * - 181
     - The threshold is written three times: as FIT_MIN = 32, as "at least 32
       symbols" and as "under 32". The statement "nothing else changes" leaves
       out the register header, the record format of the reference model, and
       existing tests that expect bit 14 to be zero.
     - minor
     - FIT_MIN is named once, as a register, and the register header was
       regenerated. The model has no word-1 flags.
     - ``regs_h``
   * - 182
     - Neither the requirement's figure nor the change states the carrier
       offset used in the measurement. At the corner with one end at +40 ppm
       and the other at -40 ppm, the coarse and fine stages can take longer,
       and more frames can be flagged.
     - minor
     - Offsets up to 80 ppm between the ends were not run with the flag.
     - none
   * - 183
     - As written, the projection uses m with its 6 low bits dropped and z with
       all 22 bits, so a preamble symbol gives q of about 64 Q instead of Q.
       After the shift every +1 or -1 symbol saturates at +-4095 against a
       target of at most 511, and D exceeds the threshold on every frame.
     - serious
     - The method was changed after the review to a phase-free distance kept
       beside the count of class errors. The projection was dropped, and its
       terms share one scale and are shifted together.
     - ``sfd`` bench
   * - 184
     - The shift rule has no case for Q under 256, which a weak signal, a 5-bit
       converter or a reference taken from a noise symbol gives.
     - serious
     - A distance match needs a nonzero reference, the pattern-sum floor and
       two nonzero classes just before the window.
     - ``sfd`` no_match_on_silence_or_weak_sfd
   * - 185
     - A window without preamble energy has D = W x Q^2 without noise (W
       nonzero entries), which is 4 Q^2 against 3 Q^2 for a pattern such as 0
       +1 0 -1 +1 0 0 -1.
     - serious
     - The guard of two nonzero classes before the window and the floor 4|c|^2
       >= K^2 A are required for a distance match.
     - ``sfd`` no_match_on_full_symbols and no_match_on_silence_or_weak_sfd
   * - 186
     - The threshold stays at 3 Q^2 while the noise part of D grows with N_sfd.
       Calibrated to the table's own 2.1 % and 0.35 % misses for 8 entries, a
       16-entry pattern misses about 32 % of SFDs at window SNR 4 and about 12
       % at 5.5, which is worse than the hard rule.
     - serious
     - The limit scales as SOFT_K N_sfd / 32. The miss rates per length were
       not measured.
     - ``sfd`` sixteen_symbol_sfd
   * - 187
     - The 9 Q^2 margin is shown only for the default pattern. The short table
       -1 -1 +1 -1 reaches D = 3 Q^2 three symbols late without noise and
       matches at the reset value, and it gives 4 Q^2 on preamble symbols when
       m is wrong in sign (set from a -1 SFD symbol on a 16-symbol preamble,
       and kept because only +1 classes are committed).
     - serious
     - The manual gives an acceptance rule for loaded tables. Hardware does not
       enforce it.
     - none
   * - 188
     - Q = Re(m m*) assumes that a preamble symbol has the magnitude of m,
       which the 1/8 average gives only when z neither rotates nor steps in
       gain.
     - minor
     - The phase is fitted per window, and the count rule is kept for strong
       rotation.
     - ``ppm_target`` seed runs
   * - 189
     - Each term is bounded only by the +-4095 saturation (8 to 16 Q). One SFD
       symbol whose projection is moved by 1.8 Q (an impulsive interferer, a
       clipping burst or the second responder in a contention slot) therefore
       adds more than 3 Q^2 alone, and the SFD is missed.
     - minor
     - No cap per term was added.
     - none
   * - 190
     - In a window without preamble energy, a residual tone (a second
       interferer, or the one the notch is still converging on) whose
       projection on m has an amplitude of about 0.8 Q and advances about 94
       degrees per symbol gives D of about 1.4 Q^2 against 0 +1 0 -1 +1 0 0 -1,
       so it matches.
     - minor
     - The guard and the floor apply. No bench has a residual tone in the SFD
       window.
     - none
   * - 191
     - The change does not say whether a slip, loss of signal, abort, timeout
       or re-arm sets the reference again and clears the 16 projections and the
       count.
     - minor
     - The count clears on idle and on search, and a slip keeps the history.
     - ``sfd`` loss_of_signal
   * - 192
     - A host abort, the SFD timeout or loss of signal can arrive in the 4
       cycles between the classification of the last SFD symbol and the
       decision, and the change does not say which wins.
     - minor
     - The pipeline clears outside ACCUM, and a match wins over a timeout. An
       abort inside the 4 cycles is not tested.
     - ``sfd`` sfd_timeout
   * - 193
     - The text says only that the boundary capture follows the decision. If
       the timer is read at the decision, the timestamp is late by the
       classification latency plus 4 cycles, and the 4 new cycles alone are
       64.1 ns, or 19.2 m of path.
     - serious
     - The symbol boundary is latched per symbol, so the decision latency does
       not enter the timestamp.
     - ``sfd`` timestamp_with_slips, ``top_review`` rx_timestamp_slips_fast_tx
       and _slow_tx
   * - 194
     - The STS starts at the boundary after the last SFD symbol, but the move
       to STS now comes the classification latency plus 4 cycles later.
     - minor
     - The STS start follows the 4 added cycles, and the top-level STS tests
       pass with them.
     - ``top`` first_frame_0ppm, first_frame_40ppm, abort_during_sts
   * - 195
     - "The index of the newest z_k less one" depends on what was committed. If
       z_k means committed symbols, the last committed symbol of 0 +1 0 -1 +1 0
       0 -1 is 3 places before the end, so the index is 4 symbols early.
     - serious
     - The tracker takes the index of its newest z_k as the last SFD symbol.
     - ``trk`` fit_without_last_sfd_symbol
   * - 196
     - The ban covers only tables that end in +1. A last entry of 0 or -1 is
       also committed whenever it is classified +1, and the change's own figure
       (an empty symbol passes the zero test one time in four) puts this near
       one frame in eight for a table that ends in 0.
     - minor
     - The tracker drops that symbol from the fit. It still enters the preamble
       CIR, and the manual says a table must end in -1.
     - ``trk`` fit_without_last_sfd_symbol
   * - 197
     - Every empty SFD entry that passes the zero test with a + sign (about one
       in eight) is committed into m and the ppm fit before the match is known.
     - minor
     - Only the last symbol is removed from the fit, as before the change.
     - none
   * - 198
     - In a window without preamble energy (silence, STS or data), the soft
       rule matches a weak SFD whose four nonzero symbols each have 0.134 Q.
       Each is 17.5 dB under a preamble symbol, and the total is 8.4 dB less
       energy than the two half-amplitude symbols that the hard rule needed
       with MAX_ERR 2.
     - minor
     - The guard and the floor apply.
     - ``sfd`` no_match_on_silence_or_weak_sfd
   * - 199
     - Bits [51:48] of sfd config word 1 do not exist in a 32-bit APB register.
       The change gives no address, access type or point at which a write takes
       effect during an armed receive, and it does not say what happens to the
       MAX_ERR bits.
     - minor
     - SOFT_K is in sfd config word 1 [19:16] with its range in the interface
       manual. It is not latched at arm and not clamped.
     - ``regs_h``
   * - 200
     - The change does not say how the shifted q and Q are rounded (an
       arithmetic shift rounds a negative q toward minus infinity), how Q^2 / 4
       is taken for odd Q, whether saturation comes before or after the shift,
       or whether q uses m before or after the commit of its own symbol.
     - minor
     - The shift and saturation order is stated.
     - none
   * - 201
     - The SFD bench keeps clean SFD symbols, so it does not exercise the rule
       being changed. It asks that a preamble followed by STS "never" match but
       gives no trial count and no bound, and with the rule as written this
       test fails (finding 3).
     - minor
     - Three directed tests were added. No statistical sweep over SNR was run.
     - ``sfd`` bench
   * - 202
     - The reason counts 4 misses in 63 frames of seeds 100, 200 and 300, but
       the rerun is "seeds 100 to 300 with 25 frames", and "the misses counted"
       has no pass criterion.
     - minor
     - Seed 300 with 25 frames and seed 200 with 22 frames were run, and seed
       100 for one frame.
     - design manual figures (``make test-ppm_target``)
   * - 203
     - Symbol 0 has no D, so it writes no sector, and symbol 1 then reads
       sectors that were never written in this search.
     - serious
     - The first two symbols store the plain sum, in the model and the manual.
     - ``make acq-bound`` test_derotated_search_in_model
   * - 204
     - At P = 508 the true turn passes half a turn at 75.7 ppm (77.5 ppm at P =
       496), and at 80 ppm D sees -0.47 turn, which is 0.16 turn from the -5/16
       edge but 0.22 turn from +5/16.
     - serious
     - A turn is applied only within a quarter turn and only when the symbol
       before gave the same one. Measured on the same trials at +-80 ppm: 55 of
       200 derotated against 55 and 57 as built. P = 496 was not measured.
     - ``make acq-bound`` test_derotated_search_in_model
   * - 205
     - In the model at 20 dB, +80 and -80 ppm frames were declared by pass 4
       with derotation and by pass 3 with plain sums, on unpaired sets of 24
       and 12 frames.
     - serious
     - Rerun on the same 24 frames at each sign, and no frame was declared
       later. The earlier delays came from the first symbols.
     - ``acq_bound`` test_derotation_at_80ppm_high_snr
   * - 206
     - The change deletes the paragraph that states both acquisition figures
       are met and puts in a table whose derotated row reads "full run in
       progress". The manual would then no longer state that the target is met,
       and it would describe a feature that is not built as part of the design.
     - serious
     - The paragraph stays, and the new text says that the method is not built.
     - none
   * - 207
     - The as-built row, with 33 misses in 4,000 trials, gives 99.18 %, but the
       one-sided 95 % upper bound on its miss rate is 1.10 %, so even the
       baseline does not show 99 % with confidence. "Margin" is not defined,
       and the row does not say how offsets are drawn.
     - minor
     - Counts per sign and Clopper-Pearson bounds are given for 2,000 trials a
       sign.
     - ``make acq-bound``
   * - 208
     - The 600-trial 1 % point rests on six tail trials. The as-built value is
       19.5 in that run and 18 in the 4,000-trial run, a spread larger than the
       0.4 between derotated (26.2) and perfect (26.6) and close to the gaps
       among the variants, so neither "1.3 dB of 1.35 dB" nor the ranking of
       the variants is shown.
     - minor
     - Paired counts of earlier and later declarations and the detection rates
       are given.
     - ``make acq-bound``
   * - 209
     - The figures of 0.53 turn and 47 ppm hold only for a 6.4896 GHz carrier
       at P = 508, and the requirements name no channel.
     - minor
     - The turn per P and channel 5 and 9 is tabled, and the loss of gain on
       channel 9 is stated.
     - none
   * - 210
     - The text defines neither the sign of D (current times the conjugate of
       the previous, or the reverse) nor whether "code order" means the order
       of sample arrival or the order of matched-filter coefficients.
     - minor
     - D = y(n) conj(y(n-1)) with quarter 0 received first, stated in the
       manual and the model.
     - none
   * - 211
     - At P = 124 and 508 a symbol lasts 15.5 and 63.5 cycles, so a tap moves
       four lanes from one symbol to the next and every other symbol boundary
       falls inside a cycle.
     - minor
     - Not built. The manual lists the sector memory addressed by tap that
       building needs.
     - none
   * - 212
     - For taps 0 to W-2 the text does not define the window that "ends at the
       tap". If the window wraps to taps P-W+1 to P-1 of the same accumulation,
       those values end after the correlation window of the next symbol's low
       tap has started.
     - minor
     - Not built. The manual lists the window rule at low taps.
     - none
   * - 213
     - The sector is written about seven cycles after the quarter sums, and the
       stored value now two cycles later than before.
     - minor
     - Not built. The manual lists the search tag on both write paths.
     - none
   * - 214
     - After a slip that moves the tap grid by k samples, the sector read for
       tap i holds the turn measured at tap i-k, and at the wrap tap 0 takes
       the sector of tap P-1.
     - minor
     - Not built. The manual lists the per-lane slip flags.
     - none
   * - 215
     - At P = 992 and 1016 a half-code carries 0.26 turn at 40 ppm and 0.53
       turn at 80 ppm, so these formats keep the as-built loss, and the bound
       table does not say at which P it was measured.
     - minor
     - P = 992 and 1016 keep the plain sums.
     - none
   * - 216
     - The Open points leave the RTL target open, but 4,000 trials and 10,000
       windows of 64 symbols at P = 508 come to about 4 and 41 million cycles.
     - minor
     - Not built. The bit-true integer reference is named as the carrier of the
       statistics.
     - none
   * - 217
     - The only cost given is 1,524 register bits, roughly 0.075 mm² of SG13G2
       flip-flops before write enables and read multiplexers.
     - minor
     - Not built. The cost of the rotations is listed.
     - none
   * - 218
     - With s = 0 the quarters pass at unit gain, while the other eight angles
       use quantized cosines and sines whose magnitude is not exactly one.
     - minor
     - Not built.
     - none
   * - 219
     - "Rounded to eighths" does not say how ties at 1/16, 3/16 and 5/16 turn
       resolve, whether negative angles round symmetrically (otherwise the
       limit differs by sign), or which s a zero window sum gets.
     - minor
     - Not built.
     - none
   * - 220
     - "About seven cycles" cannot be verified. At P = 124 the next read of a
       tap comes 15 or 16 cycles after its quarter sums, so the slack is about
       eight cycles less the decision and read stages, and an added CIR
       pipeline stage would use it up without notice.
     - minor
     - Not built. The timing of the sector write is listed as a requirement of
       the RTL.
     - none
   * - 221
     - Codes of 31 and 127 chips do not split into four equal quarters, so the
       quarter centres are not at (2q+1)/8 of the symbol.
     - minor
     - The split of 31, 32, 32 and 32 chips is stated, and unequal sizes are
       ignored.
     - none
   * - 222
     - The DFT sees the stored phase unchanged only because the turns are
       symmetric about the symbol centre, and the text does not state this
       condition.
     - minor
     - The symmetry is stated as a rule. The peak-to-neighbour ratio was not
       measured.
     - none
   * - 223
     - If the derotating NCO frequency or the crystal trim changes during a
       search, the sector measured before the change turns the symbol after it
       by the old turn.
     - minor
     - The oscillator changes only from LOCK on, after the search.
     - none
   * - 224
     - The refusal of FINE_D8 = 1 leaves the same reach of +-9.5 ppm at
       P = 1016 with D = 4, which is accepted, and D = 4 at P = 508 reaches
       only 18.9 ppm against the 24 ppm that the coarse branch check allows.
       A frame at +40 against -40 ppm whose coarse estimate is 11 ppm off
       would then be resolved a fine turn wrong.
     - serious
     - None in this change. A refusal of D = 4 at P = 1016 would leave the
       formats of 992 and 1016 samples without a fine spacing, and D derived
       from P is a tracker change. The limit is stated in the design manual
       (Configuration lock) and the coarse error since the bias fix has not
       been measured.
     - none
   * - 225
     - A bad SFD table at SESS_START is not checked, and the lock then holds
       it for the whole run, so every scheduled operation ends in CFG_ERR.
     - minor
     - The SFD check joins the SESS_START checks, which refuse every session
       started with one ERR record.
     - ``rrc`` sess_start_with_bad_sfd_table
   * - 226
     - A write after an ABORT that stops the last session is not always
       taken: a scheduled operation handed over in the cycle of the ABORT is
       armed first and holds the lock until its ABORTED record.
     - minor
     - The rule names that case, and a row of Where requests meet gives it.
     - ``rrc`` lock_after_abort_at_handover
   * - 227
     - The order of the FIFO room check, the SFD table check and the key
       check was given only by cycle numbers, so a test written from the
       errors table expects a CFG_ERR record where the arm ends as an
       overrun.
     - minor
     - The order (room, table, key) and the release of unused words are
       stated.
     - ``rrc`` sfd_table_refused_at_arm (overrun first, reservation and
       release)
   * - 228
     - The 4-bit index N_sfd - 1 wraps for N_sfd of 0 or 17, so such a
       frame format can pass the check.
     - minor
     - The check requires N_sfd of 8 or 16 and tests entry 7 or 15, for
       receive and transmit arms and at SESS_START.
     - ``rrc`` sess_start_with_bad_sfd_table (N_sfd 12)
   * - 229
     - The false-alarm rule of ``make acq-target`` (upper end of the two-sided
       95% interval under 0.1% on 10,000 windows) allows at most 3 alarms,
       and DTHR 360 lies near the 1-in-1,000 point, so the rule passes only on
       a run with few alarms. The derotation does not change the noise-only
       statistic.
     - serious
     - None in this change. Both seed sets raised 3 alarms and pass, and the
       design manual states that a run with other seeds can fail the rule at
       the reset DTHR. A higher DTHR or more windows was not tried.
     - ``make acq-target`` with ``NPL_ACQ_TARGET_SEEDS=1`` and ``2``
   * - 230
     - The derotated model figure (99.63%) comes from exact angles, not the
       sector rule and coefficients that are built, and the RTL figure was
       missing, while the plain RTL (38 misses) fails the new detection rule.
     - serious
     - The RTL was measured on two seed sets (99.55% and 99.68%, lower ends
       99.29% and 99.44%), judged over both signs together. The integer
       references of the unit and target benches follow the RTL rule bit for
       bit. The model keeps exact angles, which the manual states.
     - ``make acq-target``, ``acq`` derotated_values tests, reference
       decisions of ``acq_target``
   * - 231
     - The target is claimed for one format, but channel 9 at P = 508 (turn
       beyond 5/16), P = 992 and 1016 (plain sums) and the length-31 code keep
       the loss of the plain method.
     - serious
     - The budget names the format of the figures and the formats that keep
       the plain loss. The length-31 code was measured (2.82% detection, 1
       false alarm in 10,000 windows). Channel 9 and P = 992 and 1016 were not
       measured, and a third turn step for channel 9 was not built.
     - ``make acq-target-k31``
   * - 232
     - A turned rail can reach about 84,000, over the 17-bit range of a plain
       value, so a 17-bit path would wrap.
     - minor
     - The turned value is kept in 18 bits and the products in 28, stated in
       the design manual.
     - ``acq`` derotated_values tests
   * - 233
     - The cost counts only the 2,032 bits of entries, not the entry reads,
       the multiplies and the pipeline stages.
     - minor
     - The reads, multiplies and stage widths are listed, and synthesis of
       the unit meets the clock by the layout estimate.
     - ``make synth-acq``
   * - 234
     - The text named the first three symbols where four are plain counting
       the partial one, mixed "beyond 5/16" and "5/16 or more", and said the
       NCO takes no frequency before LOCK.
     - minor
     - Worded as the RTL does it: stored symbols 1 to 3 are plain, a turn
       beyond 5/16 gives none, and the NCO takes no frequency before the
       search ends.
     - none, a wording change
   * - 235
     - The time test compared the preamble run's first path with the STS bank's
       own first path, found with PF_STS at -9 dB. A genuine path 10 dB under
       the strongest then failed the check on about half of the frames.
     - serious
     - PF_STS lowered to PF (13/256) and NF_STS to 6, so the STS bank's own
       search reaches the weak path about as often as the preamble run does. The
       weak-path STS_FAIL rate is measured and stated.
     - ``fp_bound`` joint rows (genuine STS_FAIL), ``fp_target`` sts_check_rates
   * - 236
     - Random-polarity pulses sent in only the first STS pulse slots reach lags
       under 256 and none of the noise window, so the residue floors miss them
       and the reported first path can move early with every test passing.
     - serious
     - Not fixed. A floor window beside the search window has no room, because
       the grid places the peak at tap 64. Listed in the known issues.
     - none
   * - 237
     - On clean frames a joint noise crossing ahead of the path passes presence
       more often than e^-C, because q_s is conditioned on J crossing TJ.
     - serious
     - NF_JOINT raised to 13 and PRESENT to 5. Clean frames reported more than
       30 cm early without STS_FAIL are counted in the model (0.1 % against 0.2
       % for the design as built).
     - ``fp_bound`` joint rows
   * - 238
     - A frame with no STS passed the check on about 1 % of frames, because the
       ratio test measured noise against a noise peak.
     - serious
     - Presence also needs the STS peak at 16 floors (12 dB) or more, which
       noise over 1016 taps reaches on about one frame in 10,000.
     - ``fp_bound`` no-STS column, ``fp`` sts_run_joint
   * - 239
     - With a short STS the search falls back, and presence then fails most
       genuine weak-path frames.
     - serious
     - Not fixed in the method. The STS length the weak-path target needs and
       the genuine STS_FAIL rates at 3, 6 and 10 dB under are stated in the
       design manual and the known issues.
     - ``fp_bound`` rows at 3, 6 and 10 dB under
   * - 240
     - The reach table could not come from the rule as written, and the reset
       NF_JOINT was not in it.
     - serious
     - The table is regenerated by ``make fp-bound`` with the rule as built, the
       residue floors and the three-test check, and contains the reset values.
     - ``fp_bound``
   * - 241
     - The residue floors contain the bank's own autocorrelation sidelobes,
       which caps q_s near 21 dB for one 127-pulse STS symbol.
     - minor
     - Stated in the design manual. The one-symbol row of the bound shows its
       effect.
     - ``fp_bound`` one-symbol row
   * - 242
     - The run length was given as "about" and the rows needed by the fits
       could leave the eight-row buffer.
     - minor
     - The rows around each edge are latched in the stream. The run length is
       measured and stated for both CIR_TAPS values, and a checker bounds every
       run at 1,200 cycles.
     - ``fp`` sts_run_joint, ``npl_fp_chk`` a_run_bounded
   * - 243
     - Normalized powers of 24 bits overflow at 48 dB peak-to-noise.
     - minor
     - Widened to 30 bits, saturating, about 66 dB.
     - ``fp`` sts_run_joint (bit-true reference, saturation not reached)
   * - 244
     - The shift d is wrong when the two banks peak on different paths of
       near-equal power.
     - minor
     - d is taken from the strongest STS tap within two taps of the preamble
       peak.
     - ``fp`` sts_run_joint
   * - 245
     - A noise window of zero floor or too few taps had no defined outcome.
     - minor
     - A floor of zero is taken as 1, the window wraps modulo CIR_TAPS, and
       NOISE_LOG2 is widened to 4 bits with the legal range stated.
     - none
   * - 246
     - The preamble budget counted one symbol to settle after an oscillator
       change, where the settle window is P/8 + 12 cycles and the first fine
       z_k comes 1.2 to 2.2 symbols later at P = 508, so the lock of a
       16-symbol preamble can come 0.2 symbol before its limit.
     - minor
     - None this round. The drop of the z_k in the cycle of a load adds at
       most one dropped symbol to the cases the window already drops.
     - ``trk`` zk_in_the_cycle_of_the_coarse_load
   * - 247
     - The example that motivates the drop of the z_k in the cycle of the
       coarse load fits neither fine configuration, so the directed test has
       no stated pass bound beyond the fine decision.
     - minor
     - None this round. The test checks that the fine decision waits for
       five good z_k.
     - ``trk`` zk_in_the_cycle_of_the_coarse_load
   * - 248
     - The preamble paragraph gives two limits for the latest detection that
       disagree by about two symbols.
     - minor
     - None this round.
     - none
   * - 250
     - The presence threshold counted only the reported tap and its
       neighbours. The backward search can stop at any of the taps before the
       peak, so at C near 8 a comb of weak preamble-only copies on taps that
       the attacker chooses passed on 0.2 to 0.45 % of frames, with the
       timestamp up to 64 taps early.
     - serious
     - PRESENT is set from its false-alarm probability over every tap that
       the search can report, with the one-degree statistics of wrong-STS
       and single-symbol sidelobes counted (C = 15 at reset).
     - ``sts_bound`` and ``make fp-bound`` (presence bound, comb and copy
       rows), ``make sts-attacks`` (comb and copy rows, one and 64 STS
       symbols)
   * - 251
     - A fallback of the joint search was taken as not verified. A 64-symbol
       preamble with an 8- or 16-symbol STS always falls back, so every
       line-of-sight frame of that format was flagged and a +10 dB wrong-STS
       copy ended as not verified instead of FAIL.
     - serious
     - UNVERIFIED comes from the STS bank alone (its peak under PRESENT), and
       in a fallback the three tests run at the preamble first path.
     - ``make sts-attacks`` and ``sts_bound`` (clear frames with one STS
       symbol pass, +10 dB copy fails), ``sts`` test_consistency_check,
       ``top_review`` sts_copy_loud_wrong and sts_weak_first_path
   * - 252
     - A wrong-STS copy 5 to 20 dB over the genuine frame passed the ratio
       test, which compared the STS share at the reported tap with the
       preamble share against the preamble peak, the copy itself. Its
       cross-correlation has one degree of freedom and passed presence at
       C = 11 on 0.2 to 0.8 % of frames.
     - serious
     - The preamble share is taken against the preamble power on the path of
       the STS peak (``fp_ref_pow``), so a copy stronger than the frame fails
       the ratio test while the genuine STS stays the STS peak. At +20 dB the
       copy can hold the STS peak and still pass (known issues).
     - ``make sts-attacks`` (+10 dB copy), ``sts_bound`` (+10 and +20 dB
       copies), ``fp`` sts_run_joint (``fp_ref_pow`` bit for bit), ``sts``
       test_consistency_check (ratio at its bound)
   * - 253
     - With one STS symbol the genuine STS sidelobes, real under one carrier
       phase, fill the taps before the path, so a comb of preamble-only
       copies passed presence several times more often than the noise-only
       bound.
     - serious
     - C raised to 15, the largest whole factor of the field. The comb at
       8 dB passed on no frame of 200 a row on the RTL. Single real-valued
       lags still pass at 15 floors on about 1 % of frames with one STS
       symbol (known issues), and a full fix needs about 19.
     - ``make fp-bound`` and ``make sts-attacks`` (comb rows)
   * - 254
     - The weak flag looks at the STS peak tap while presence also takes the
       pair, so a genuine path between two taps could pass every test and
       still end as UNVERIFIED.
     - minor
     - A frame that passes the three tests is PASS. The weak flag only turns
       a failing frame into UNVERIFIED.
     - ``sts`` test_consistency_check (weak flag with and without presence)
   * - 255
     - An STS run without a preamble result gave no outcome, so its record
       could show STS_CHK NONE although the frame had an STS.
     - minor
     - Such a run ends as UNVERIFIED with STS_FAIL and no failed test.
     - ``sts`` test_consistency_check (STS result alone)
   * - 256
     - The manual said an attacker cannot turn FAIL into UNVERIFIED, but a
       wrong-STS copy more than about 12 dB over the frame holds the largest
       STS tap and sets the weak flag.
     - minor
     - The claim is withdrawn and the case stated. Both outcomes give
       STS_FAIL. Taking the STS peak from the normalized powers would remove
       it and was not built.
     - ``sts_bound`` (+20 dB copy row)
   * - 257
     - The reach paragraph still named the 16-floor peak that presence no
       longer needs.
     - minor
     - Restated as the weak flag's threshold, PRESENT.
     - none
   * - 270
     - The record bound assumed thousands of cycles after the STS. A frame
       with a short PHR and no payload ends about 960 cycles after its STS,
       while the STS run takes about 500 to 1,000 cycles, so the record of
       such a frame could be written before the timestamp that it carries.
     - minor
     - The end of reception waits in IDLE (``sfd_end_wait``) until the
       timestamp of the matched frame is out. The RX record header comes
       no later than max(E + 3, S + 1,212), with E the frame end and S the
       start of the STS run, and a guard of 1,024 cycles bounds the wait at
       E + 1,036 whatever the first-path unit does.
     - ``sfd`` end_waits_for_sts_run, end_wait_guard and
       stop_while_end_waits. The top-level assertion on a frame with no
       payload is the top checker's and was not run here.
   * - 271
     - The timestamp takes the joint first path f, while the time test of the
       STS check compares the STS bank's own first path with the preamble
       run's. A preamble-only copy 8 taps early, under the preamble run's
       threshold, can move the joint edge onto itself with 12 noise floors in
       the STS bank and pass all three tests, with the timestamp 4.8 m short.
     - serious
     - The time test also compares the STS bank's own first path with the
       first path that the timestamp takes (128 f + phi of the STS run when
       ``fp_joint`` is high) and fails the frame when the STS path lies more
       than DELTA_MAX ticks after it.
     - ``sts`` test_consistency_check (a joint edge DELTA_MAX, DELTA_MAX + 1
       and 8 taps ahead of the STS bank's own first path, with and without
       ``fp_joint``)
   * - 272
     - The END_WAIT guard gives a timestamp and a record without an STS check
       result, with no defined STS_CHK, and a late STS-bank result or check
       could reach the next receive.
     - minor
     - A frame with an STS whose timestamp came without a check result is
       recorded UNVERIFIED with STS_FAIL. The round controller takes STS-bank
       results and check results only after the preamble of its own receive
       was detected, and the SFD unit takes the STS run only after it has
       started it.
     - ``sfd`` end_wait_guard, ``rrc`` rx_record_per_status (RX words 1
       and 2 of every status)
   * - 273
     - A stop during the wait would record NO_FRAME for a frame that was
       received.
     - minor
     - The round controller counts the wait as part of the frame and gives
       no ``rrc_rx_stop`` during it, which the design manual now states. The
       SFD unit still clears the wait on a stop.
     - ``sfd`` stop_while_end_waits, and the record proof of ``make formal``
       with the wait in its assumptions
   * - 290
     - A 16-symbol preamble left no fine pair after the last timing
       correction. With D = 8 there was none and lock would never end, so
       every top-level frame would end in SFD_TIMEOUT.
     - serious
     - Fine pairs start after the last timing block and are discarded at a
       correction or a window slip. The lock exits on the coarse estimate
       after W = ZK_SKIP + B L + D + M + 3 z_k (21 with the reset settings,
       6 after a strong detection, whose pair is over consecutive symbols).
     - ``trk`` lock_exits_on_coarse_at_deadline,
       lock_exits_on_coarse_after_strong_detection and
       fine_pairs_after_last_correction, ``top`` first_frame_40ppm,
       ``top_rxfront`` short_preamble_reset_defaults, ``ppm_target``
       short_preamble_frames
   * - 291
     - The slip mean of the timestamp could take the fit's count as its
       divisor. With z_k left out of the fit the timestamp would be 12 to
       27 cm off at 80 ppm relative.
     - serious
     - The SFD unit keeps dividing the slip sum by the committed-symbol
       count. The tracker's fit count goes only to the fit and its status.
     - ``sfd`` timestamp_with_slips
   * - 292
     - The crystal trim followed frames that failed the STS check, so
       preamble-only frames from a third party at -10 ppm could walk the
       trim to its limit.
     - serious
     - The trim moves only on ``rrc_trim_take`` with the full-fit estimate
       of the frame just recorded, by at most TRIM_STEP codes (reset 8), and
       is clamped to [TRIM_MIN, TRIM_MAX]. The estimate is dropped when the
       next search starts.
     - ``trk`` fit_at_minimum, fit_below_minimum, trim_step_limit_register,
       trim_clamped_to_pull_range and trim_estimate_dropped_at_next_search,
       ``top_trim`` (the trim loop over 20 frames and the preamble-only
       frames that must leave the trim)
   * - 293
     - No top-level test exercised the trim, because 16-symbol frames have
       no fitted estimate.
     - minor
     - A trim test on 64-symbol frames at the top level.
     - ``top_trim``
   * - 294
     - One drift slip in the fine stage sent the lock to its deadline and out
       on the coarse estimate on about a quarter of the frames at +40 against
       -40 ppm, although pairs had been taken, and the coarse error then
       turns the accumulated symbols.
     - serious
     - At the deadline the lock takes the mean of the pairs taken so far
       (the sum times 1/n from a table), and the coarse estimate only with
       none. With the reset settings every single slip leaves a pair. In the
       single lock phase a slip on the first ring z_k still leaves none
       (known issues).
     - ``trk`` lock_at_deadline_on_pairs_taken, ``make ppm-target`` (odd
       trials at +40 against -40 ppm)
   * - 295
     - With a detection that is not strong, a 16-symbol preamble on the
       short-preamble settings could no longer reach its SFD, because the
       lock phase took two blocks of four and a pair over D = 4.
     - serious
     - FINE_PAIRS 0 takes the single lock phase (one block of two, D = 2,
       M = 1, W = 8) whatever the detection, and the latest detection
       (symbol 5.6, 4.6 when the pair is lost) is stated.
     - ``trk`` zk_in_the_cycle_of_the_coarse_load, ``top_rxfront``
       short_preamble_reset_defaults, ``top`` first_frame_40ppm
   * - 296
     - The trim step was rounded toward minus infinity, so the loop stopped
       with up to one code of one-sided error.
     - minor
     - The step is rounded to the nearest code.
     - ``trk`` fit_at_minimum, trim_step_limit_register and
       trim_clamped_to_pull_range (model with rounding)
   * - 297
     - Two sessions whose peers differ in frequency make the trim hunt
       between them, against the stated convergence.
     - minor
     - The manual states that convergence needs one reference frequency and
       that the host sets TRIM_AUTO for one session's peer. A per-session
       enable is not built (known issues).
     - none
   * - 298
     - The outcome of a second update while one is held was not given. Adding
       both would make the loop oscillate.
     - minor
     - A new step replaces the held one and is added to the code in force
       when applied. This is what the trim unit did, now stated.
     - ``trk`` fit_at_minimum (a second strobe moves nothing)
   * - 299
     - Preamble-only or wrong-STS frames of a third party can move the trim
       when their STS check passes falsely, against the claim that they
       cannot.
     - minor
     - The claim is restated as the false-pass rate of the STS check, each
       pass moving the trim by at most TRIM_STEP. Two passing frames before
       an update are not required (known issues).
     - ``top_trim`` (preamble-only frames that must leave the trim)
   * - 300
     - At P = 124 the last correction lands after the first fine z_k, so
       the ring is cleared on every frame and a spare symbol is used.
     - minor
     - W takes one more symbol when P is under 200 samples, and the reach of
       D at P = 124 and 248 is stated.
     - none (P = 124 is not simulated in the tracker bench)
   * - 310
     - The length-31 search at P = 496 lies 2.0 dB from the ideal search of
       16 symbols. It detects 71.03% at -11.3 dB per pulse, where the ideal
       search reaches 99%, and the ideal reaches 71% at -13.3 dB. Stage one
       and stage two each lose about 1 dB.
     - serious
     - None this round. A changed length-31 search (longer stage-one memory,
       four candidates a symbol, 16 stored symbols) is under review and not
       built, and by the model it would still lie more than 1 dB away.
     - ``make acq-target-k31 ACQ_LOG2L=4 ACQ_SNR=-11.3``, ``acq_bound``
       test_length31_within_1db_of_ideal (fails at the full count of
       ``make acq-bound``)
   * - 311
     - The acquisition model turned the stored values by exact angles,
       while the hardware takes the sector rule with tangent 53/128 and
       8-bit coefficients, so the model bound was not that of the search
       as built. It also derotated at P = 992 and 1016.
     - minor
     - The model takes the turns, coefficients and rounding of the
       hardware, and derotates only up to P = 508.
     - ``make test-acq_bound``, ``make acq-bound``
   * - 312
     - The acquisition target was measured for K = 127, P = 508 only, so
       the other formats that the frame-format block accepts had no figure.
     - minor
     - ``make acq-target`` and ``make acq-target-k31`` take the chip
       spacing (ACQ_LOG2L) and the SNR (ACQ_SNR), and every format was run
       at -15 dB.
     - ``make acq-target ACQ_LOG2L=2`` and ``3``, ``make acq-target-k31
       ACQ_LOG2L=2`` to ``5``
   * - 313
     - ``npl_cir.v`` held 916 lines, past the limit of about 600.
     - minor
     - The memories, tail registers and read ports moved to
       ``npl_cir_mem``, and stages 4 to 6 with the bank busy flags and the
       saturation counts to ``npl_cir_flight``, unchanged in function.
     - ``make test-cir`` (9 passed before and after), lint and elaboration
       of the unit
   * - 314
     - At K = 31, P = 124 the RTL detected 1 of 4,000 preambles at -15 dB
       per pulse, where the model of the search gave 4 of 100. The model
       tests every candidate, while the evaluator serves one at a time and a
       symbol lasts 15.5 cycles.
     - moderate
     - None this round. The cause was not traced.
     - ``make acq-target-k31 ACQ_LOG2L=2``
   * - 315
     - Review of the length-31 search: a DFT over 16 stored symbols at
       P = 496 or 508 reads symbol 1 while the next symbol overwrites it,
       because the history holds 16 symbols of 508 and at most 192 spare
       values at P = 496.
     - serious
     - The design text limits 16 stored symbols to formats where 17 fit
       (P = 124 and 248). The change is not built.
     - none, the change is not built
   * - 316
     - Review: four candidates a symbol at the reset DTHR would raise the
       false alarms of ``make acq-target-k31`` (1 and 2 in 10,000 windows
       as built) past the 3 that the rule allows.
     - serious
     - The design text raises DTHR by ln 4 bin-noise units for four
       candidates and carries the 0.2 dB in the budget. The change is not
       built and was not measured at that DTHR.
     - none, the change is not built
   * - 317
     - Review: on a 16-symbol preamble the pass with 16 preamble symbols
       locks after the last preamble symbol, and every earlier pass of 16
       symbols takes one noise symbol more (0.28 dB).
     - minor
     - The design text takes 16 stored symbols only when the preamble is
       longer than 16 symbols.
     - none, the change is not built
   * - 318
     - Review: the LEAK 4 gain depends on whether D starts cleared or full
       of noise, and the probe that gave 93.5% was not described.
     - minor
     - None this round. The probe ran the target's scenario, a noise
       lead-in of 2 to 66 symbols before the preamble, so D was full of
       noise on most trials. It was not kept as a test.
     - none
   * - 319
     - Review: the budget split the 2 dB equally between the stages, which
       its own figures do not support. Stage two alone lies about 2.1 dB
       from the ideal on the last pass, and its named parts add to at most
       1.55 dB.
     - minor
     - The budget text is restated from those figures, and the rest of the
       stage-two loss is listed as not traced.
     - none
   * - 320
     - The key checker's table of served counters kept the entries of the old
       key set on Verilator, which commits a nonblocking element write as a
       copy of the whole array and so undid the blocking delete of the key
       change, and a_ctr_never_repeats fired on the first counter under the
       new keys.
     - major
     - The checker tags each counter with its session's key set and never
       deletes. The design was not at fault.
     - ``top_ranging`` key_change_between_blocks on both simulators
   * - 321
     - ``npl_rrc_sched`` assigns ``cslots_q`` only in the else branch of its
       reset block, so the register keeps its value through reset.
     - minor
     - None on this branch, left to the round controller. The count is copied
       at every session start before it is read.
     - m44 proof (``dv/mutants/miter/m44.txt``)
   * - 322
     - The acquisition search tests compared only the evaluations, so a change
       of one unit in an outer derotation coefficient went unseen (m52).
     - minor
     - Every derotated value is compared with the reference.
     - ``acq`` derotated_values_each_tap
   * - 323
     - A reduced count held to the full-count target fails a design that meets
       the target, as first_path_weak did at 50 frames (88 % against 90 %,
       91.5 % at 200).
     - minor
     - The reduced counts of ``fp_target`` take the bound of
       ``dv/tests/common/counts.py``. The other target folders still hold the
       full-count bound.
     - ``fp_target`` first_path_clear_channel and first_path_weak
   * - 324
     - The anchor step of the joint search may take the slot one past the last
       tap (m53), and no test or proof shows whether that slot can hold
       energy.
     - minor
     - None this round.
     - none
   * - 330
     - The top of the default build holds about 1.3 million cells and 22 SRAM
       macros, and laid out whole it reached only global placement.
     - serious
     - Every unit is laid out alone with its own macros from one config and
       one unit SDC, which gives each port a separate minimum and maximum
       delay. The top is synthesized and timed whole, and that run times the
       reset synchronizer and the wiring left in the top.
     - ``make pnr``, ``make synth``
   * - 331
     - Under a parallel make the layout flow asked for the floorplan's SDC
       before the floorplan step had written it, so units laid out side by
       side stopped after the floorplan.
     - minor
     - The flow's own make runs serially, and units run side by side as
       separate flows.
     - ``make pnr``
   * - 332
     - The gate-level frame test on two instances of the synthesized top grew
       the simulator past 10 GB and never left time 0.
     - minor
     - One instance transmits a frame with its STS and payload. The chips are
       compared with the model's frame, and the TX record read over APB
       must carry the model's timestamp of the RMARKER as sent.
     - ``make gl-transmit``
   * - 333
     - The top of the default build misses the clock by 0.45 ns by the layout
       estimate on the sum of the SFD pattern (``u_sfd.slot_class`` to
       ``u_sfd.pattern_i_s6``), which the SFD unit alone meets with
       0.26 ns to spare.
     - serious
     - None in the layout flow. The sum is being split into register stages
       in the SFD unit this round.
     - ``make synth``, ``make synth-sfd``
   * - 334
     - The host interface alone (35,888 cells, one 256 x 64 macro and 8,053
       port bits) leaves the detailed router with over 3,000 violations after
       five passes, though global routing finds no overflow. Its tightest
       spot lies at the lower edge near the macro's pins.
     - serious
     - The unit's pins go on two layers a side with a free track between two
       pins of one layer, and its SRAM sits at the middle of the core
       (``npl_hif`` only). A core spread from 45 % to 15 % had left more
       violations, because the pins stayed on adjacent tracks.
     - ``make pnr-hif``
   * - 335
     - The layout flow draws no metal or active fill, so the PDK's density
       deck flags the minimum density of Metal1 to Metal5 and of active fill
       on a unit's GDS.
     - minor
     - None yet. A fill step must be added before the DRC can pass.
     - ``make layout-drc LAYOUT_UNIT=tx``
   * - 340
     - Frames at -10 dB per pulse on a 32-symbol preamble at +40 against -40
       ppm and the reverse end NO_FRAME after detection on 4 of 16 clear
       frames, with the tracker's estimate on the wrong side of zero, so the
       first-path target at clock offset cannot be met through the top.
     - serious
     - None yet. The coarse estimate at this level and offset is open.
     - ``top_fp`` first_path_clear_40ppm, ``make fp-target-full``
   * - 350
     - The responder applies the trim update of a POLL inside its exchange.
       In a DS-TWR round on 64-symbol preambles with the responder at +6.0
       ppm, the POLL (-6.004 ppm) moves the trim from 128 to 120 before the
       FINAL arrives, and the FINAL then reports -5.004 ppm. A change inside
       the exchange scales the responder's reply time.
     - serious
     - None yet. The update must be held while ``rrc_sess_active`` is not
       zero (design manual, Crystal trim).
     - ``top_trim`` trim_loop_64_symbols (fails, see the known issues)
   * - 351
     - The design manual does not say whether two qualifying frames of one
       exchange (POLL and FINAL at the responder), whose updates are both
       held until the exchange ends, give two steps or only the later one.
     - minor
     - None. The trim reference of the test accepts either.
     - ``top_trim`` trim_loop_64_symbols
   * - 352
     - On 16-symbol preambles at +40 against -40 ppm every RX record of a
       round reports PPM_SRC FIT without FIT_FULL, a fit of fewer than
       FIT_MIN z_k, where the test plan of the trim took such frames to have
       no fitted estimate.
     - minor
     - None. The manual gives FIT whenever the fit ran, and the trim also
       requires FIT_FULL, so a short fit never moves it.
     - ``top_trim`` ppm_source_16_symbols_40ppm
   * - 353
     - An estimate of -1 LSB (-0.004 ppm) with TRIM_GAIN 2048 leaves the trim
       unmoved, where the manual's rule (the product floored to whole codes)
       gives a step of -1 code. Under the floored rule an estimate bias of
       one LSB walks the trim by a code a frame, and the trim then dithers
       between two codes.
     - minor
     - None yet. Either the manual or the step must change, and the trim
       reference of the test follows the manual.
     - ``top_trim`` trim_loop_64_symbols, round 3 on the merge
   * - 354
     - With the three-way STS check merged, a genuine POLL on a 16-symbol
       preamble at +40 against -40 ppm ends STS_FAIL with STS_CHK FAIL under
       the seed 3575865581, so that round never completes. The
       ``top_ranging`` full_round_40ppm round, under its own seed, passed on
       the same merge.
     - serious
     - None yet. It is handed to the owners of the STS check.
     - ``top_trim`` ppm_source_16_symbols_40ppm on the merge

Rows 355 to 358 come from the review of the STS start at P = 124 (design
manual, Sample timing), made the same way. The manual text was revised after
it and not reviewed again. The rule was then confined to periods under 248,
because the acquisition unit's own bench changes the mode a few cycles after
a boundary at P = 508. Rows 359 to 363 come from the review of the consecutive
lock phase after a strong detection (design manual, Fine stage), made before
its RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 355
     - The delays of 128 to 176 chips given for the mode change do not agree
       with the latencies stated elsewhere in the section, which put the
       change at least 200 chips after the end of the SFD, where the rule
       would place the STS 124 chips late again.
     - serious
     - The manual no longer gives per-format delays. It states that the peak
       tap and the decision latency are fixed by the format and that the rule
       is right for any delay from 64 to P + 63 chips. The symbol-index rule
       that the review proposed needs the index of the matching symbol on a
       new stream from the SFD unit to the acquisition unit and was not
       taken.
     - ``top_rxfront`` p124_frames_0ppm, p124_frames_fast_tx,
       p124_frames_slow_tx and p248_frame
   * - 356
     - The delay grows with the peak lag, which the section does not pin, so
       a peak lag of 60 at P = 124 or 168 at P = 248 would defeat the rule.
     - serious
     - The manual says that the peak tap is fixed by the format (Peak tap and
       slip delay gives 16 at P = 124 and 32 at P = 248).
     - as row 355
   * - 357
     - The grid position that the rule reads is not named, and the
       realigner's grid and the lag counter on the matched-filter output
       differ by the filter latency.
     - minor
     - The rule reads ``trk_tap``, the realigner's output grid, in the cycle
       of the change.
     - ``acq`` mf_sts_data_lane0, mf_sts_data_lane3 and mf_sts_data_lane4,
       and the rows of row 355
   * - 358
     - "Taken as P chips later" can be read as placing STS symbol 0 one
       symbol later, the opposite of the intent.
     - minor
     - The manual says that the grid symbol in progress counts as STS symbol
       1 and STS symbol 0 starts one boundary earlier.
     - none, a wording change
   * - 359
     - The consecutive lock phase gave the loss of a turned CIR as a
       cancellation at N e = 2 pi. The CIR is 10 dB down from \|N e\| = 1.5 pi
       and inverted against the data from 2 pi to 4 pi, which is the PHR
       error of a frame whose committed symbols turned by 1.38 turns.
     - minor
     - The Fine stage gives the failure region and the error of one pair
       (sqrt(2) times the z_k phase noise).
     - ``top_rxfront`` traced_k127_93_symbols
   * - 360
     - A threshold of 48 symbols for every code kept one pair on length-31
       preambles of 32 to 47 symbols, whose pair has twice the error in
       radians, so \|N e\| reached 1.5 pi on 2 to 4 % of them.
     - serious
     - The preamble is long from NPRE 32 with the length-31 code and from
       48 with the length-127 code. The consecutive phase ends by symbol
       20.7, so both leave at least 11 symbols for accumulation.
     - ``trk`` lock_exits_on_coarse_after_strong_detection_long_preamble,
       strong_lock_takes_consecutive_pairs,
       strong_lock_takes_one_pair_on_short_preamble, ``top_rxfront``
       format_only_k31_l16 and format_only_k31_l32 (32 symbols)
   * - 361
     - A strong detection with FINE_PAIRS 0 on a long preamble kept one pair.
     - minor
     - After a strong detection the phase follows from NPRE and the code
       alone, and FINE_PAIRS applies to a detection that is not strong.
     - ``trk`` strong_lock_takes_consecutive_pairs_short_settings
   * - 362
     - The text did not say when NPRE is read, though M, W and ZK_SKIP
       depend on it from the detection to the lock.
     - minor
     - The frame-format block refuses writes while a receive is armed, so
       NPRE holds for the receive, and the Fine stage says so.
     - ``hif`` configuration_lock
   * - 363
     - The label of the single strong row could be read as a strong detection
       with FINE_PAIRS 0, or any detection with NPRE under 48.
     - minor
     - The rows read "a strong detection with a short preamble" and "with a
       long preamble", and the text defines a long preamble.
     - Not a behaviour
   * - 364
     - The loop starts at theta 0, but the phase at the first data symbol is
       the tracker's residual slope turned over the whole STS. The detector
       resolves half a turn, so a start past about 88 degrees can settle
       half a turn off and invert every coded bit. A long STS after a short
       P = 124 preamble reaches that on a few percent of frames.
     - serious
     - Not mended in the payload unit. The start phase is bounded by the
       tracker's residual at SFD detection, which the tracker mends. The
       design manual gives the start phase that the loop follows (85
       degrees) and says that a start past a quarter turn ends PHR_ERROR. A
       start through the STS would need the STS pulses in the rake.
     - ``pay_loop`` test_reach_table (start phase), no test of a long STS
   * - 365
     - The reach ignored the timing drift of the same error. The rake
       position does not follow the loop frequency, so f ppm moves the data
       by f x 128e-6 chip a symbol against the fingers, 0.27 chip at 1 ppm
       over a 127-byte frame.
     - moderate
     - The reach is computed with the data moving against the fingers and
       the rake sum falling as for a single path, and the design manual
       gives that reach. Feeding omega into the position would need the
       frame-format RATIO in the payload unit and is not done.
     - ``pay_loop`` test_reach_table, test_follows_frequency_and_start_phase
   * - 366
     - The loop gain follows the soft amplitude A, but the model ran its
       loop at A = 6. The data_fer bench gives A of 1 to 2, where the RTL
       loop is three to six times slower and can slip at errors that the
       model follows.
     - moderate
     - The model takes A from its fingers as the RTL's weights and SHIFT
       give it, within a factor of sqrt(2), and data_fer logs the RTL's
       soft magnitude beside the model's A. The reach table has rows at A
       = 2 up to 2 ppm at -10 dB. The RTL gain is not normalized to A.
     - ``data_fer``, ``pay_loop`` test_reach_table
   * - 367
     - The reach was quoted for 127-byte frames of 1,100 coded bits, but 127
       bytes take 2,120.
     - minor
     - The frames were 2,120 coded bits. The text gives that count and the
       slip bound per frame.
     - ``pay_loop``
   * - 368
     - "The quarter-wave table of the front end's canceller" could be read as
       the canceller's own table, which it reads every cycle in DATA.
     - minor
     - The rake has its own instance of the table module, and the text says
       so.
     - Not a behaviour
   * - 369
     - The bound on the CIR against the data held one symbol after the SFD
       only. The residual slope r of the last fit keeps turning the STS and
       the data, past 90 degrees on many clean frames at P = 124 with long
       STS runs or payloads.
     - serious
     - The tracker leaves r, and the carrier phase loop of the data
       demodulator follows it through the data. The manual now bounds r and
       gives the turn it leaves over 16 STS symbols and over a 127-byte
       payload for each format and NPRE, and names that loop.
     - ``trk`` accumulation_bound (r and the turns), the data phase loop in
       its own unit's tests
   * - 370
     - An accumulation step could still run at SFD detection, and the order
       of the two solves, the sums read and the two NCO loads was not given.
     - medium
     - The SFD solve waits for the step's load and reads the moved sums. The
       manual gives the cycles of the correction (about 46 after the
       decision, at most about 100 behind a running step) and where it lands
       in the STS on both builds.
     - ``trk`` fit_with_sfd_during_step (P = 508) and
       fit_with_sfd_during_step_long_symbols (P = 1016). P = 124 and 248 are
       not tested in the unit bench, whose z_k handling assumes at least 64
       cycles a symbol.
   * - 371
     - A step could load after the receive left ACCUM and add its slope to the
       start frequency.
     - medium
     - An abort, a soft reset or loss of signal clears the step's sequence and
       the fit count with the tracker's other state, so the load never comes
       and the NCO takes the start frequency.
     - ``trk`` abort_during_step
   * - 372
     - It was unclear whether the step at a fit count of 8 is made when the
       ring brings the count to 8 at the lock.
     - medium
     - It is made at once after the ring angles enter the sums, with the
       newest ring angle as the pivot, and the manual says so. The z_k that
       its load drops are those of every step.
     - ``trk`` fit_and_ppm and the other fit tests (emulated steps)
   * - 373
     - Some z_k fitted after a step could have been derotated before its load.
     - low
     - The held z_k is dropped at the load, a second one is lost, and those
       in the settle time after the load are dropped. The manual gives the
       count for each format (about 6 at P = 124 down to 1 at P = 1016), and
       the model keeps those symbols at the old frequency in the CIR and out
       of the fit. A window that starts up to 64 samples before the load is
       still taken, as after every oscillator change.
     - ``trk`` fit emulation of the dropped z_k, accumulation_bound
   * - 374
     - The bound of under 1 % at -15 dB with the paired phases did not hold at
       NPRE 32 (1.1 to 1.7 % in 20,000 frames).
     - low
     - With the step timing of row 368 the cells give 1.6 to 2.4 % at NPRE
       32, and the manual states the bound as under 2.5 % with the sampling
       error of 2,000 frames a cell.
     - ``trk`` accumulation_bound
   * - 375
     - PPM_SRC FIT and the last ``trk_ppm_vld`` were defined by the fit
       running, which it now does whatever LS_EN.
     - low
     - PPM_SRC is FIT when LS_EN is high and the fit held 3 z_k or more at SFD
       detection, and the interface gives the last ``trk_ppm_vld`` the same
       way.
     - ``trk`` fit_correction_with_ls_en_low
   * - 380
     - With an STS bank as strong as the preamble bank, the joint tap fell
       next to the preamble run's tap on the far side of the CIR's mean, where
       the preamble fraction is clipped at half a sample. The model put 10 % of
       starts of d over 10 cm at a sweep of one sample (P = 508 at +40 against
       -40 ppm, NPRE 40, NSTS 25), up to 37.9 ticks, with or without a slip.
     - serious
     - A joint first path one tap after the preamble run's with the fraction
       -64, or one tap before it with +63, gives the timestamp the preamble
       run's first path, with ``sfd_ts_joint`` low. The model then gives
       2.9 ticks at most. The proposed shift of the STS bank by the mean d
       was not built, because the clipped fraction is the case that the model
       shows over the bound.
     - ``sfd`` joint_tap_clipped_next_to_preamble, ``slip_bound``
       test_placed_interval_joint_and_long_sweeps
   * - 381
     - The bound of a slip during accumulation holds only up to a quarter turn
       of the preamble CIR, and the lock at the reset settings turns a long
       length-31 preamble by more on a share of frames (about 1.7 rad rms over
       239 committed symbols).
     - serious
     - Not mended by the accumulator's interval. Sample timing states that the
       bound needs the tracker's lock to hold the turn to a quarter turn, the
       table gives the error at a half turn, and the known issues list the
       frames beyond it.
     - ``slip_bound`` (no turn, a quarter turn and a half turn)
   * - 382
     - The placed interval was worse than the lock phase's on long sweeps at
       large turns (17.6 against 4.6 ticks at a half turn and a sweep of two
       samples), because its first period spans up to 1.5 samples.
     - serious
     - The placement and the wider interval are left out when the preamble
       sweeps 1.25 samples or more at the fine rate (rate times NPRE), formed
       once per frame in the realigner, so such a frame keeps the lock phase's
       interval. The table has a column for such sweeps.
     - ``slip_bound`` test_placed_interval_joint_and_long_sweeps
   * - 383
     - A tracker that steps the realigner's rate during accumulation can turn
       its sign after the placement, and d then starts near the other edge.
     - minor
     - In this design the rate holds from the fine step to the SFD detection.
       Sample timing states that the placement rests on its sign and that a
       rate change during accumulation must keep it.
     - Not a behaviour of this design
   * - 384
     - The manual did not say where the placement slip lands against the
       window of the first committed symbol.
     - minor
     - It leaves the realigner 8 cycles after the lock pulse, before the
       first accumulated window with ACC_SKIP 2 or more. With ACC_SKIP 0 or 1
       it is counted as a drift slip. Sample timing says so.
     - ``top_rxfront`` slip_edge_rising (the placement slip is counted and the
       timestamp lies within 8 ticks)
   * - 385
     - The placement assumed that the estimate after the lock pulse carries
       the fine rate. After a lock on the coarse estimate d runs at a rate that
       can be several ppm off the pulse's.
     - minor
     - The placement is left out when that estimate is the coarse one
       (PPM_SRC COARSE).
     - No test of its own
   * - 386
     - The reach of a step's load rested on a latency "of 160 samples from the
       window centre", which puts a z_k before the end of its window, and the
       stated reaches follow only from P/2 + 160 samples.
     - serious
     - The manual gives the latency as P/2 and 160 samples from the window
       centre, and T as the age of x_l plus that latency plus the 13 cycles
       from the solve's reading of the age to the new frequency. The unit
       bench measured T against the oscillator record, which showed that the
       step's phase had been about 40 samples short, and the RTL now counts
       them.
     - ``trk`` zk_count_kept_across_steps, moved_phase_on_new_line (T within
       2 samples of the bench at every load)
   * - 387
     - An error in the latency also offsets every z_k after a step, not only
       the straddling one, and no tolerance was stated.
     - minor
     - Sample timing gives both effects, s e / P on every later z_k and up to
       s e (d + 1) / P on a straddling one. The latency itself is the
       design's figure, used since before by the fine feed and the step
       phase, and it was not measured on the top.
     - Not measured on the top
   * - 388
     - The age of a queued z_k had no stated origin, width or use.
     - minor
     - The age counts from the arrival at the z_k input, through both queues
       and the arctangent, is 8 bits wide, saturates at 255 cycles and gives
       T of a step.
     - ``trk`` zk_count_kept_across_steps_p124
   * - 389
     - No worst-case queue depth and no behaviour for a full queue; at
       P = 124 after the lock five angles could be ready against four places.
     - serious
     - The angle queue has eight places and the z_k queue two. Additions wait
       from a step's start to its load. Up to 7 z_k wait after the lock's
       step at P = 124 by the count of cycles, 6 in the unit bench. A z_k
       that finds both queues full is dropped and sets the z_k missed flag.
     - ``trk`` zk_count_kept_across_steps_p124 (fitted count equals the
       committed count)
   * - 390
     - Steps could overlap, with a margin of 0.3 symbol at P = 124, and no
       rule covered an angle within the reach of two steps.
     - serious
     - Additions wait for a step's load, so the next count comes after it.
       Each angle is moved for the last two steps, and the step after next
       needs 24 more fitted z_k against reaches under 13 symbols.
     - ``trk`` zk_count_kept_across_steps_p124 (lock step reach 12.6
       symbols), moved_phase_across_two_steps_p124 (each angle against the
       model's moves of both steps)
   * - 391
     - The reach of the step after the lock was given only for P = 124, its
       phase jump at P = 508 exceeded the limit on the worst frames, and no
       drop rate was given.
     - minor
     - Sample timing gives both reaches for the six formats. The model of the
       frames counts the straddlers dropped, about 2 % of frames at -10 dB,
       all at the step after the lock.
     - ``trk`` fit_bound_at_minus_10_db
   * - 392
     - The limit of 1/16 turn did not keep the error under a third of the
       +12 dB noise at P = 1016.
     - minor
     - The errors are given for both codes with the arrival quantized to a
       cycle (4.8 mrad and 15 mrad at the limit), against the model's z_k
       noise (20 and 41 mrad at +12 dB), and the manual states the ratio that
       holds.
     - ``trk`` moved_phase_on_new_line, moved_phase_on_new_line_p124
   * - 393
     - A z_k wholly after the load is off when the code's chip centroid is not
       at the window centre.
     - minor
     - The default codes have no zero chip, so their centroid is the window
       centre (rx.straddle_error gives no error there). The manual states that
       a loaded code with zero entries is not covered.
     - rx.straddle_error
   * - 394
     - The SFD solve rule left the last SFD symbol and the z_k still queued
       or in the arctangent undefined.
     - serious
     - The SFD solve waits for the angles of every committed z_k that arrived
       before the last SFD symbol, wherever it waits, and leaves that symbol
       out unless its angle was added before the decision.
     - ``trk`` fit_without_last_sfd_symbol, fit_with_sfd_during_step
   * - 395
     - A step pending at the end of accumulation had no stated order against
       the SFD solve.
     - minor
     - A running step loads first, a step count reached after the decision
       starts no step, and the correction lands about 105 cycles after the
       decision behind a step at P = 508 and about 140 at P = 124. The queues
       clear when the receive phase returns to IDLE.
     - ``trk`` fit_with_sfd_during_step, fit_with_sfd_during_step_long_symbols
   * - 396
     - An angle completing after a cancel, an abort in the cycle of a load and
       an abort during the lock's step were not covered.
     - minor
     - The clear removes the in-flight flag with the queues, so a late angle
       is not taken. An abort wins over a load in the same cycle, as before.
     - ``trk`` abort_during_step
   * - 397
     - The count of 40 to 42 fitted z_k could not be derived.
     - minor
     - The bound of the method gives each term: 8 ring angles, the first
       committed symbol 22 symbols after the coarse step (settle drop and
       ACC_SKIP 2), the preamble to symbol 63 and the 2 SFD symbols. The old
       count assumed ACC_SKIP 1.
     - ``trk`` fit_bound_at_minus_10_db
   * - 398
     - The bound covered detections at symbols 8 to 10 only and gave no
       figure for the frames without a full fit.
     - serious
     - At -10 dB the detection comes at symbol 9 or 10 (one to two symbols
       after NMIN). The table adds a row for detection at symbol 11 and the
       error of every estimate, 0.088 to 0.089 ppm for frames without a full
       fit, which report PPM_SRC FIT without FIT_FULL.
     - ``trk`` fit_bound_at_minus_10_db
   * - 399
     - The bound table named no format, detection rule or build.
     - minor
     - The text names the length-127 code at P = 508 on channel 5, a
       detection symbol set per row, 2,000 frames a row. The model has no
       CIR_TAPS dependence.
     - ``trk`` fit_bound_at_minus_10_db
   * - 400
     - The conclusion was written ahead of the figures.
     - minor
     - The figures come from the run named with them, and the text compares
       them with the specification's 0.1 ppm without rewriting it.
     - ``trk`` fit_bound_at_minus_10_db
   * - 401
     - The z_k noise figures did not follow from each other.
     - minor
     - They are the model's two-tap window figures (rx.zk_angles): 0.26 rad
       and 20 mrad with the length-127 code at -10 and +12 dB, 0.62 rad and
       41 mrad with the length-31 code. The 0.25 rad of the bound is the
       reduced bench's figure with every other error of the chain.
     - rx.zk_angles
   * - 402
     - The throughput at P = 124 had a 3 % margin without a stated initiation
       interval.
     - minor
     - The arctangent starts the next z_k in the cycle after it finishes, an
       interval of 15 cycles with no turnaround cycle.
     - ``trk`` zk_count_kept_across_steps_p124 (60 z_k at 15.5 cycles)
   * - 403
     - The jump limit did not say magnitude or which value it is taken from.
     - minor
     - The limit applies to the magnitude of the phase that the NCO adds at
       the load, the exact s T / P. The reach table covers P = 124, 248, 496,
       508, 992 and 1016.
     - ``trk`` straddler_dropped_behind_large_jump
   * - 404
     - The Fine stage sentence dropped "or drops" although a straddler can
       still be dropped, and the single hold of the lock phase at P = 124 was
       not costed.
     - minor
     - The accumulation model drops no z_k because a straddler behind a jump
       of 1/16 turn is rare at the SNRs of its table, and the sentence says
       the z_k are moved. The lock phase's hold register belongs to the lock
       path, which is changed separately.
     - Not a behaviour of the fit
   * - 405
     - The ownership of the arctangent at the lock-to-accumulation boundary
       was not specified.
     - minor
     - The z_k input owns it from the fine step, when the mode becomes
       ACCUM. The lock phase's last arctangent has finished by then, because
       the fine step follows its result or the deadline in the idle state.
     - ``trk`` every fit test (the fine step is followed by accumulation)
   * - 406
     - The STS start kept its filter state from one frame to the next, so a
       frame without STS after one with a long STS, or after an abort inside
       the STS, could start at the old phase.
     - serious
     - The filter, its symbol count and miss history are cleared whenever
       the phase is not STS, GAP or DATA, on an abort and on a soft reset.
       STS start phase says so, and a checker asserts it.
     - ``pay`` test_sts_start_cleared, checker a_sts_cleared
   * - 407
     - The STS fingers had no validity range, and a capture lag past the
       last tap of the STS symbol or below 0 would have read a stale value.
     - serious
     - Each capture carries a flag set when its lag was reached in the
       symbol, and a finger whose lag was not is left out of that sum.
       Fingers are valid from tap 2 to CIR_TAPS - 3, since the realigner
       keeps o within -2 to 1. Wrapped preamble paths add noise only.
     - ``pay`` test_sts_start_after_slip (o = -1 with a finger at tap 0)
   * - 408
     - At -10 dB per pulse the miss test refused about 2 % of good frames
       on the small build, which then start at the phase of the preamble
       CIR, and the table did not say whether it counts them.
     - serious
     - The test allows 3 misses in 16 of the last 16 symbols. The table
       counts refused frames in its columns and gives their share and the
       share past 85 degrees for each row.
     - ``pay_loop`` test_sts_start_bound
   * - 409
     - The entry rule rested on an undefined W and on the earliest load of
       the fingers.
     - minor
     - The manual numbers the STS symbols, takes the latest end of the
       preamble run (2 S cycles after ``sfd_fp_start``) and gives symbol 3
       on every frame and symbol 2 on the default build with the reset WIN.
     - ``pay`` test_sts_start_late_fingers
   * - 410
     - The scaling of the sums into the arctangent was not bounded.
     - minor
     - The 24 bits hold every sum, and from A = 1 at the reset SHIFT the
       shifted sum is at least 2^11 on either build and every converter
       width.
     - Analysis in STS start phase
   * - 411
     - The model's cells held 40 ppm only, not 80 ppm relative.
     - minor
     - The cells are 0 and 80 ppm relative, a slip every 12,500 chips.
     - ``pay_loop`` test_sts_start_bound
   * - 412
     - 16-symbol preambles were not in the cells.
     - minor
     - Not changed. The model of the accumulation needs 16 symbols before
       the first committed one, and short preambles come with short STS, for
       which the start stays at the CIR's phase as before.
     - No test of its own
   * - 413
     - The table had no row for P = 1016 and none at -10 dB for the
       length-31 code or at -15 dB.
     - minor
     - Rows for P = 1016 added. The length-31 code at -10 dB is given in
       the text as not bounded, with its refused share, and the data is not
       decoded at -15 dB.
     - ``pay_loop`` test_sts_start_bound
   * - 414
     - The bound drew angles, not real sums through the rake, and named no
       test of the entry rule, the test, the clears, KP 0 or TRACK.
     - minor
     - The unit tests play STS symbols through the rake with the data
       weights and compare the start with the bit-true model, which forms the
       same sums and the arctangent. The pass bounds of the model test are
       in its docstring.
     - ``pay`` test_pay_sts (six tests)
   * - 415
     - Limits and the clip were not given in integers, and whether the
       start was taken could not be seen.
     - minor
     - The manual gives the filter in 2^-24 turn with its inclusive miss
       limit, the clip and the wrap, and status word 0 bit 4 (STS_START).
     - ``pay`` test_pay_sts, STS_START checked on every frame
   * - 416
     - The frequency left out of the data loop was justified at one point.
     - minor
     - The table gives the tracker's residual at the data for every row,
       at most 0.41 ppm with the length-127 code at -10 dB.
     - ``pay_loop`` test_sts_start_bound
   * - 417
     - The -10 dB figures did not follow from the filter's noise alone.
     - minor
     - The manual says that they come from the pull-in from the tracker's
       start phase of up to about 60 degrees.
     - ``pay_loop`` test_sts_start_bound
   * - 418
     - The drift bound for the STS position held only for low taps.
     - minor
     - Stated as within half an STS symbol and 150 chips of the window
       middle, under 0.06 chip at 80 ppm.
     - Analysis in Rake position
   * - 419
     - Several figures were loose: under a degree at 33 dB, 2.9e-5, the
       rise of the wrong-STS rate where more misses become allowed, the gap
       length, the 7.4 rad and the taps' width.
     - minor
     - Each is stated in full in the manual: 0.9 degree rms, the rate for
       each count, the gap of one STS symbol, r N_sts CIR_TAPS / P with r,
       3 more bits a finger in the 10-bit tap.
     - ``pay_loop`` test_wrong_sts_rarely_taken
   * - 420
     - An early copy whose fingers also hold the genuine STS is not sums of
       random phase.
     - minor
     - Not bounded, and the manual says so.
     - No test of its own
   * - 421
     - The percentiles over 300 frames a lock phase were noisy.
     - minor
     - The table takes 1,000 frames a lock phase.
     - ``pay_loop`` test_sts_start_bound with NPL_PAY_LOOP_STS_TRIALS=1000
   * - 422
     - The captures of symbol n could be overwritten by symbol n + 1 before
       its sum.
     - minor
     - The captures of the symbol that a lag 0 opens go to the other bank,
       and the manual says so.
     - ``pay`` test_sts_start_long_sts
   * - 423
     - The held correction of a one-block lock phase was ready 30 to 31
       cycles after the take of the block's last z_k, later than the lock
       pulse would come when that z_k is also the last of the phase.
     - serious
     - The lock waits for the correction, and the model and the table take
       the wait (lock no sooner than 25 cycles after that take, with the
       timing products one a cycle). Fine stage says so.
     - ``trk`` lock_time tests (the correction lands in the cycle after the
       lock), lock_timeline_bound
   * - 424
     - The slips of the held correction were said to precede the first
       committed window with ACC_SKIP 2, which is not shown at P = 124, and
       ACC_SKIP 0 and 1 had no rule.
     - serious
     - Sample timing gives the bound (two slips at most, within 5 cycles of
       the lock pulse, ahead of the placement slip), says that they precede
       that window from P = 248 on with ACC_SKIP 2, and that at P = 124 and
       with ACC_SKIP 0 or 1 they are counted as drift slips, as the placement
       slip is.
     - No test of its own
   * - 425
     - The one-block phases pair z_k before the timing correction, which was
       justified only at the SNR of a strong detection, with no figure.
     - serious
     - The model gives the lock error with the uncorrected pulse (within a
       sample of the window centre): 1 to 10 % above the corrected rms at +12
       and -15 dB with both codes. Fine stage states it.
     - ``trk`` lock_error_before_correction
   * - 426
     - The claim that no z_k of the lock phase is lost at P = 124 used 16
       cycles a z_k for every z_k and did not cover the paired phases.
     - minor
     - The timing products now run one a cycle beside the arctangent, so a
       measured z_k takes 16 cycles like any other. Sample timing gives the
       wait (4 cycles at most in the one-block phases, under 11 in the paired
       ones), so no z_k of a lock phase is lost, and a pair takes only z_k one
       index apart.
     - ``trk`` lock_time tests (no z_k missed), lock_time_consecutive_p124;
       the index rule has no test of its own
   * - 427
     - Leaving out the range check at P <= 248 removed the guard against a
       noise-wrapped adjacent-period angle.
     - minor
     - The range check runs on every format; only the quarter sums are left
       out at P = 124 and 248, and the coarse load still comes 21 cycles after
       acq_det.
     - ``trk`` coarse_step_from_adjacent_angle
   * - 428
     - L_max took 20 cycles of z_k latency where 18.6 to 20.7 were measured,
       gave no rounding and did not say whether a z_k in the cycle of the lock
       pulse counts.
     - minor
     - L_max takes 17 cycles, under the least measured on all six formats, and
       counts the z_k that arrive in a later cycle than the lock pulse.
     - ``trk_timeline`` zk_arrival_and_lock (17.8 to 20.9 cycles)
   * - 429
     - The budget held for clean windows only, while at +-40 ppm a slipped
       window is likely at P = 1016.
     - minor
     - The model and the table give each lock time and latest detection with
       one slipped window as well.
     - ``trk`` lock_timeline_bound
   * - 430
     - The division was given as 12 cycles and the model took 13, and whether
       a paired-phase correction clears the first fine-stage z_k at P = 248
       rested on an unstated order.
     - minor
     - Sample timing gives the cycle counts of the method exactly, and that the
       correction of the paired phases lands before the next z_k is decided on
       every format.
     - ``trk`` fine_pairs_after_last_correction, lock_time tests
   * - 431
     - A 16-symbol preamble works only with a strong detection, and the SNR
       of the strong test is not named.
     - minor
     - Preamble length states that a 16-symbol preamble needs a strong
       detection by the table's strong column and refers to the acquisition
       budget for the SNR. The Fine stage no longer says that the
       short-preamble settings need no strong detection.
     - No test of its own (acquisition)
   * - 432
     - The held correction had no defined lifetime.
     - minor
     - It is dropped by every coarse step and whenever the receive phase is
       IDLE or SEARCH, so it lands only at the lock of the block that formed
       it. Fine stage says so.
     - ``trk`` held_correction_dropped_by_search
   * - 433
     - The choice of one-block phase was ambiguous for a strong detection with
       FINE_PAIRS 1 to 3 and between the single and consecutive phases.
     - minor
     - Fine stage names them: every strong detection, whatever FINE_PAIRS, the
       consecutive one on a long preamble, and FINE_PAIRS 0 after a detection
       that is not strong.
     - ``trk`` strong_lock_takes_one_pair_on_short_preamble,
       strong_lock_takes_consecutive_pairs
   * - 434
     - The slip count of the held correction assumed a bounded correction.
     - minor
     - The correction is clipped to one sample and d lies in [-1/2, +1/2)
       before it, so it slips twice at most, within 4 cycles. Sample timing
       says so.
     - No test of its own
   * - 435
     - The table could not be recomputed from the text, and the bench's z_k
       spacing and the tests' tolerance were not given.
     - minor
     - Preamble length gives every cycle count of the model and the z_k at
       floor(phase + k P/8). The tests hold the design to the model's longest
       time with no tolerance, and log the model's time for their own phase,
       which the runs met to the cycle.
     - ``trk`` lock_time tests
   * - 436
     - A first classified symbol in the SFD rests on the loaded SFD table and
       leaves a preamble CIR of SFD symbols only.
     - minor
     - Preamble length states the condition (first nonzero entry +1, as in the
       default table) and that the CIR is then taken from the SFD alone.
     - No test of its own
   * - 437
     - At P = 124 the sequencer falls behind the z_k after the lock.
     - minor
     - Sample timing refers to the accumulation, where the z_k are queued
       (Accumulation steps).
     - Not part of the lock
   * - 438
     - The unchanged deadline W could not be checked against the new order.
     - minor
     - W counts every z_k that the SFD unit sends from the coarse step, kept or
       not, so the order inside the tracker does not move it.
     - ``trk`` lock_exits_on_coarse_after_strong_detection and the other
       deadline tests
   * - 439
     - The reset lock phase gave no latest detection.
     - minor
     - Preamble length gives about 40 symbols on a 64-symbol preamble at
       P = 508. The fit bound is that of the clock-offset budget.
     - No test of its own
   * - 440
     - The build of the table and measurements was not named.
     - minor
     - Preamble length states that the lock path does not depend on CIR_TAPS.
     - ``trk_small`` runs the lock_time tests on the small build
   * - 441
     - The evaluation-time paragraph of the early strong test gave no bound,
       and the deadline that it has to meet was not in the manual.
     - serious
     - The acquisition budget states the deadline (a strong ``acq_det`` that
       the tracker's strong lock phase still brings to accumulation on a
       16-symbol preamble) and the latencies that make it up, per P.
     - ``acq`` short_preamble_strong_p124, _p248, _p496, _p992 and
       ``acq_small`` small_short_preamble_strong_p124, _p248, _p496 (every
       frame against the deadline, random grid phase)
   * - 442
     - The window rule does not keep the evaluator free when stage one holds
       the window already at the first filled symbol, and a frame whose
       window moves between the first two filled symbols is declared one
       symbol later.
     - serious
     - Not fixed. The budget gives both cases. At P = 124 the second filled
       symbol gave ``acq_det`` 99 to 115 cycles after the first chip, and the
       third 146 cycles, over the deadline of 137.
     - ``acq`` short_preamble_strong_p124 (fails on the frame declared at the
       third filled symbol)
   * - 443
     - The early test runs only before NMIN stored symbols counted from the
       arm, so a receive whose window opens more than about 5 symbols before
       the preamble falls back to the strong test over all symbols.
     - serious
     - Not fixed. A test at every n needs a second DFT or a second read per
       evaluation, which doubles the evaluation at P <= 248. Known issues
       state the limit.
     - No test of its own
   * - 444
     - The rule for the evaluation time did not reproduce the bench figures.
     - minor
     - The budget gives the evaluation from the bench trace (reads, latency,
       DFT of the bins plus 20 steps) and that a waiting candidate's reads
       overlap the running DFT.
     - ``acq`` short_preamble_strong tests (logged times)
   * - 445
     - The window rule was not defined closely enough: exact or within one
       tap, which candidates update it, when it is cleared.
     - minor
     - Within one tap modulo P. Every candidate of the search updates it,
       also a skipped or dropped one, and it is cleared when SEARCH ends, at
       an abort and at a soft reset.
     - ``acq`` short_preamble_strong tests against the integer reference
   * - 446
     - A candidate that waited could read the two newest symbols in place of
       the two that end at its own symbol.
     - minor
     - The read is placed by the slot of the candidate's own boundary, as for
       every evaluation, so it takes the two symbols that end there.
     - ``acq`` short_preamble_strong tests against the integer reference
   * - 447
     - The early test declares on the STS and data of a length-31 frame at
       20 dB per pulse (up to 73 against 45 at P = 248).
     - minor
     - Stated in Length-31 search as a limit of the early test.
     - ``acq_bound`` test_early_strong_on_aborted_length31_data (states the
       figure)
   * - 448
     - The coherence threshold and the early threshold rested on clean
       +12 dB frames with one segment a symbol.
     - minor
     - The model figures are committed tests. P = 992 runs on the unit bench
       only. Multipath, tones and SNR between 0 and +12 dB were not measured.
     - ``acq_bound`` test_early_strong_length31_at_high_snr,
       test_lone_symbol_length31
   * - 449
     - A frame that fails the early test now waits for NMIN where the strong
       test over all symbols could have passed before.
     - minor
     - Not fixed. Before NMIN the early test replaces the strong test for the
       length-31 code, and a frame at +12 dB passes it at the second or third
       filled symbol in the model, against 6 to 10 for the strong test.
     - ``acq_bound`` test_early_strong_length31_at_high_snr
   * - 450
     - The false-alarm figure of the early test came from 300 windows.
     - minor
     - 10,000 noise windows a format at P = 124 and 248 in the model's full
       count, with the largest early statistic. The RTL count (acq-target at
       these formats) was not run.
     - ``acq_bound`` test_length31_false_alarms_with_early_test
   * - 451
     - The text did not say where O is formed or whether it fits the
       latency.
     - minor
     - O is the window's own energy that the read already sums for the floor,
       and the coherence products take two register stages inside the DFT
       time.
     - ``acq`` short_preamble_strong tests against the integer reference
   * - 452
     - The reduced bins change the normal test at P = 124 and 248 at every n.
     - minor
     - Stated. Fewer bins give the noise fewer cells. The -15 dB figures of
       these formats were not measured again.
     - No test of its own
   * - 453
     - The bin ranges hold for channels 5 and 9 only.
     - minor
     - The second-stage paragraph names the carrier.
     - Not a behaviour of this design
   * - 454
     - Remaining notes of the review (the early statistic's maximum, the
       factor 2 of the coherence, the limit in the interface specification,
       a short burst of the code forcing a declaration).
     - minor
     - The coherence factor is derived in Length-31 search. The others are
       not taken up in this change.
     - No test of its own
