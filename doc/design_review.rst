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
