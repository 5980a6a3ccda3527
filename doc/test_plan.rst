Test plan
==
Every test runs from a random initial state with assertions on and a cycle
watchdog. Expected values come from the Python model or from an independent
implementation (NumPy, the cryptography package or plain Python), never from
the design. Unit benches exist for the matched filter and acquisition, the
tracker, the first-path unit, the Viterbi decoder, the key unit and the round
controller. The top-level tests run two instances of ``npl_top`` on their own
clocks, joined by the channel model. Each test runs on the default build and,
where marked, on the small (1, 512, 5) and wide (8, 1016, 8) builds.

.. list-table::
   :header-rows: 1
   :widths: 14 12 40 34

   * - Area
     - Test
     - Checks
     - Cover points
   * - round controller sequencer
     - ``rrc``
     - one record per armed receive, record fields from the modelled
       neighbours, TX record with ``tx_ts``, TX_LATE, arm refused while busy
     - each RX status (OK, CRC_ERROR, PHR_ERROR, STS_FAIL, NO_FRAME,
       SFD_TIMEOUT, ABORTED, KEY_NOT_READY), each TX status, immediate and
       delayed arms, window start in the past, pending key set activated by
       the arm
   * - round controller aborts
     - ``rrc``
     - ``rrc_abort`` and ``rx_en`` low within two cycles of ABORT, ZEROIZE and
       soft reset, one ABORTED record
     - abort in each sequencer state, abort in the cycle a record starts,
       abort with nothing armed, abort causes in one cycle
   * - FIFO reservation
     - ``rrc``
     - reserved words released after each record, overrun with no record when
       free words are short
     - free exactly equal to the need, one word short, reservation while the
       host pops
   * - random operations
     - ``rrc``
     - random arms, results and aborts against a reference sequencer in
       Python
     - every state pair of the sequencer visited
   * - scheduled operations
     - ``rrc``, ``rrc_small``
     - one session against the modelled radio, FIFO and key port: POLL
       RMARKER times and arm lead, STS counters from block, round and slot,
       RESP windows, reservations of 11 and 47 words, retry in the next round
       and RANGE with RETRY_LIMIT, CFG_ERR of a session with too few slots;
       POLL, RESP, FINAL and REPORT bytes and tags against the cryptography
       package, ToF of the responder against Python integers, AUTH_FAIL of a
       FINAL with an altered tag, RESP after re-anchoring on the POLL, round
       of the next block drawn under the hopping key, RESP in the drawn
       contention slot and one receive per contention slot at the initiator,
       ABORT of one session during its receive (ABORTED, no RANGE, session
       stopped), soft reset on the last attempt (ABORTED, then RANGE with
       RETRY_LIMIT), POLL window widened by the time since the anchor
     - initiator and responder, REPORT on and off, round limit before the
       retry limit
   * - shared serial divider
     - ``div``, ``div_small``
     - quotient and over flag against Python integers for quotients of every
       width, numerators beside the largest quotient, zero and full-scale
       operands, latency QUO_W + 2 with busy and done, a start in the done
       cycle, an abort in every cycle of a run
     - both parameter sets, zero denominator
   * - scheduler register stages
     - ``rrc``, ``rrc_small``, ``top_ranging`` (checker bound into
       ``npl_rrc_sched``)
     - the SESS_START check ends before the first plan is written, a
       re-anchoring is written before the planner loads or steps its
       session, no round or block advance in the cycle after a re-anchoring,
       no session chosen in the cycle after its plan was written; the POLL
       handed over in the first cycle at or past its arm time, for an arm time
       on a cycle and one tick to either side; ABORT in the cycle of the
       POLL's hand-over gives one ABORTED TX record, ABORT one or two cycles
       before it gives none; ABORT of a refused session in each cycle from
       SESS_START to the refusal gives no record
     - every scheduled test of the benches named
   * - exchange outcomes
     - ``rrc``, ``rrc_small``
     - a contention responder retries after a FINAL for another responder and
       after a lost FINAL, with a new draw and its RESP after the new anchor;
       a FINAL with STS_FAIL ends the exchange only when it names this
       responder; AUTH_FAIL of a REPORT with no ToF; the words of failed
       RANGE records (Ra, Da, Db and the flags of the ending attempt) from
       the session words and frame times
     - FINAL transmission late, REPORT tag altered, STS_FAIL with the own and
       another RESP_ID
   * - exchange stops
     - ``rrc``, ``rrc_small`` (``test_exchange_stops``)
     - records of the ending side against the ranging model: a REPORT that
       the transmitter ends as TX_LATE, and one skipped because a host
       receive holds the sequencer, each after a RANGE record with the ToF of
       Python integers and no later record in the block; ABORT while the
       FINAL tag is computed and while the ToF runs, with RX(FINAL) as the
       last record, no REPORT, the session silent past the next block's POLL
       and a restart under a new message key that passes; ABORT while the
       REPORT tag is computed; a soft reset in the REPORT window and in the
       REPORT frame, giving RX ABORTED and RANGE ABORTED with Ra, Da and the
       peer RESP_ID
     - ABORT with a key answer owed, abort in the ToF, soft reset before and
       after detection
   * - session index beyond SESSIONS
     - ``rrc_small`` (``test_session_index``), ``top_small``
     - host arms that name sessions 1 to 7 end as KEY_NOT_READY with LEN 0 and
       that index, and reach no unit and no block boundary; ABORT with
       ABORT_ONE for such an index leaves a host receive and a scheduled
       session running (no ``rrc_abort``, no abort count, records as the
       model's). At the top level the session table words of those sessions
       answer PSLVERR and read zero while session 0 keeps its words
     - ABORT_ONE before POLL, during POLL and in the RESP window
   * - refused STS key on a receive
     - ``rrc``, ``rrc_small``
     - RX record KEY_NOT_READY with LEN 0, one ``rrc_abort`` pulse, no abort
       count, reservation released, receiver off within two cycles
     - refusal before the window opens, inside an open window, and the flag
       of the operation before in the cycle after ``rrc_sts_arm``
   * - message header and PHR capture
     - ``rrc`` (``test_mutant_kills``)
     - a POLL of the right length whose header names round 1 in round 0 gives
       an RX record with status OK and is refused, so no RESP is armed. The
       PHR and its check result are taken only in the cycle of
       ``pay_rx_phr_vld``: with both inputs inverted in every other cycle,
       each receive outcome still gives the model's RX record
     - every RX status with the PHR inputs inverted outside the strobe, POLL
       of another round
   * - exchange anchors
     - every test that contains ``npl_rrc_xchg`` (checker bound into it)
     - ``anchor_vld`` only after a responder's POLL receive that ended OK and
       before the next end event, with ``anchor_ts`` equal to the timestamp of
       that end
     - responder exchanges of the ``rrc`` tests
   * - key activation block
     - ``key``
     - a pending set becomes active at the first scheduled boundary whose
       block index reaches ACT_BLOCK and at any host-armed boundary, and a
       boundary that meets the running derivation leaves the session without
       keys for that block
     - block index one below ACT_BLOCK, equal, derivation still running
   * - time of flight
     - ``rrc_tof``
     - ToF against Python integers for uniform and random-width intervals,
       DS-TWR exchanges to 100 m with reply times of 0.2 to 5 ms and both ends
       within 40 ppm (range error under 5 cm), done exactly 53 cycles after
       the start
     - zero denominator, all inputs at 2^32 - 1, negative results, quotients
       2^31 - 1 and 2^31 of both signs, start in the done cycle, abort at
       every cycle of a run
   * - scheduler choice
     - ``rrc_pick``, ``rrc_pick_1``
     - a new input set in every cycle, pick 3 cycles later against the tree
       rule in Python and, for times within 2^39 - 1 ticks, against the
       earliest-session rule, on 8 and on 1 session
     - no session valid, times across the 2^40 wrap, ties, differences of
       2^39 - 1, 2^39 and 2^39 + 1, reset in a stream
   * - AES client
     - ``rrc_aes``, ``rrc_aes_small``
     - with the key unit, root key loaded and session keys derived by the
       KDF command, draws under both kinds and tags of 1 to 16 bytes against
       the cryptography package and the KDF in Python, with and without
       competing STS requests, a start in each done cycle
     - flush at each of 40 cycles of a draw and a tag with the next request
       right after it, flush with a key response owed, session without
       keys, pending keys not yet active, draw under the STS key, 17-byte
       tag, zeroization with a request in flight, with and without a flush
   * - DS-TWR
     - top level
     - ToF against the model, reply times with sub-chip fractions (review 1)
     - initiator and responder roles, REPORT on and off
   * - message tags
     - top level
     - FINAL with altered Ra or Da after a genuine STS is rejected (review 16)
     - tag mismatch in FINAL and in REPORT
   * - counters
     - rrc, key
     - counters from position after a skipped operation (review 17), no
       counter reuse, stop at the last block number (review 12)
     - skipped POLL, skipped FINAL, block number 65535
   * - drift
     - top level
     - +40 ppm against -40 ppm over many blocks, responder stays in its slot
       (review 18, corner case)
     - window widened to the slot edge
   * - contention
     - top level
     - two responders in one contention phase draw different slots
       (review 19), two in one slot (corner case)
     - collision in a contention slot
   * - crystal trim
     - top level
     - TRIM_LOAD during an exchange is held (review 20)
     - TRIM_LOAD at the first and last cycle of an exchange
   * - resets
     - top level
     - each reset alone, in mid-traffic, and an access in the first cycle
       after it ends, with the reset release synchronized (review 21)
     - soft reset in every receive phase, ``rst_n`` released on each clock
       phase
   * - transmit timestamp
     - tx, top level
     - RMARKER on the programmed chip, timestamp with 7 low bits cleared plus
       delay (review 1)
     - every chip offset within a cycle, TX_LATE at the margin
   * - receive timestamp
     - top level
     - timestamp against the true arrival at +40 and -40 ppm with slips before,
       inside and after the committed symbols (review 2)
     - slips of both signs
   * - acquisition target
     - measurement bench
     - detection and false alarm over random sampling phase, both offset
       signs, noise lead-in up to 64 symbols (reviews 3, 4, 14), judged by the
       two-sided 95% Clopper-Pearson bounds with ``make acq-target`` on the
       seed sets ``NPL_ACQ_TARGET_SEEDS=1`` and ``2``, and the length-31 code
       with ``make acq-target-k31``, both at any chip spacing (ACQ_LOG2L) and
       SNR (ACQ_SNR)
     - P = 508 and 1016, and P = 124 to 992 for the length-31 code
   * - fine estimator
     - trk
     - wrap rate at -15 dB (review 13)
     - D = 4 and D = 8
   * - clock-offset fit
     - ``trk.fit_and_ppm``, ``trk.fit_with_skipped_symbols``
     - z_k built from a carrier through the oscillator: slope against NumPy
       over the fine-stage angles and the committed symbols at their symbol
       index since the coarse step, phase step, final frequency against the
       carrier
     - a third of the accumulation symbols not committed
   * - full fit
     - ``trk.fit_below_minimum``, ``trk.fit_at_minimum``,
       ``ppm_target.clock_offset_target``,
       ``ppm_target.full_fit_at_minus_10_db``
     - ``trk_ppm_full`` low on the fine estimate and on a fit of FIT_MIN - 1
       z_k, high on a fit of FIT_MIN, the automatic trim moved only by the
       full fit; at the top, FIT_FULL of every record against the lock time
       of its frame. With reset settings at -10 dB per pulse, every frame
       that locks by symbol 32.3 (the bound of the method) carries FIT_FULL,
       the full fits meet the clock-offset figure and host-armed frames
       leave ``xtal_trim`` unmoved (16 frames, 126 at 0 ppm and 126 at
       +-80 ppm with NPL_PPM_TARGET_FULL=1)
     - one z_k either side of FIT_MIN
   * - coarse branch
     - ``trk.coarse_branch_range_check``, ``_negative``,
       ``coarse_branch_at_80ppm_kept``
     - quarter sums one segment turn off are moved back beyond 104 ppm, an
       80 ppm branch is kept
     - both signs
   * - sample timing
     - ``trk.timing_loop_late_pulse``, ``timing_loop_early_pulse``,
       ``timing_loop_weak_block``, ``timing_loop_noisy_window``
     - window halves that put the pulse 0.75 sample late and 0.3 sample early:
       the first correction against the arithmetic of the design manual, one
       drop for the late pulse and none for the early one, no correction from
       a block whose noise window holds the peak-window energy, and a second
       block with a nonzero latched drift in which one noise window outweighs
       its peak window
     - a correction that slips, one that does not, a weak block, a negative
       window weight
   * - z_k around an oscillator change
     - ``trk.zk_in_the_cycle_of_the_coarse_load``
     - with ZK_SKIP 0 and one fine pair, a z_k of random phase that reaches
       the tracker in the cycle of the coarse frequency load is dropped: the
       fine decision comes after the third carrier z_k (D = 2 in the single
       lock phase) and leaves the oscillator within 0.5 ppm of the carrier
     - the one cycle before the settle count starts
   * - fine pairs and deadline
     - ``trk.fine_pairs_after_last_correction``,
       ``lock_exits_on_coarse_at_deadline``,
       ``lock_exits_on_coarse_after_strong_detection``,
       ``lock_exits_on_coarse_after_strong_detection_long_preamble``,
       ``lock_at_deadline_on_pairs_taken``, ``fine_reach_at_long_symbols``,
       ``strong_lock_takes_consecutive_pairs``,
       ``strong_lock_takes_consecutive_pairs_short_settings``,
       ``strong_lock_takes_one_pair_on_short_preamble``
     - the z_k of the timing blocks carry 0.12 turn of phase error and the
       fine estimate stays within 0.5 ppm; with no pair the lock comes at the
       W-th z_k (21, 6 after a strong detection on a short preamble and 13 on
       a long one) on the coarse frequency with PPM_SRC COARSE; with two pairs
       and then a slip in every window the lock at the deadline takes their
       mean; at P = 1016 a coarse error of 12 ppm is corrected by D = 2; after
       a strong detection a z_k 0.02 turn off inside the stage leaves the
       estimate within 0.1 ppm of the carrier on a 64-symbol preamble, also
       with the short-preamble settings, and moves it by its turn over one
       symbol (3 ppm) on a 47-symbol one
     - reset, single and consecutive lock phases, P = 508 and 1016, NPRE 32,
       47, 48 and 64
   * - lock timeline
     - ``trk.lock_time_strong_p124``, ``_single_p124``, ``_strong_p248``,
       ``_single_p248``, ``_strong_p496``, ``_single_p508``,
       ``_strong_p992``, ``_single_p1016``, ``lock_time_consecutive_p124``,
       ``lock_time_strong_with_slip_p508``, ``_single_with_slip_p124``,
       ``held_correction_dropped_by_search``,
       ``coarse_step_from_adjacent_angle``, ``lock_timeline_bound``,
       ``lock_error_before_correction``, ``trk_timeline``
     - z_k every P/8 cycles after a detection with the short-preamble
       settings: the lock within the model's longest time for the lock phase
       (with one slip where a window slips), no z_k overwritten, the fine
       estimate within 1.5 ppm, the block's correction in the cycle after the
       lock pulse and a held one dropped by SEARCH; the coarse load 21 cycles
       after acq_det at P = 124 and 248; the model's table of lock times and
       latest detections; at the top, the z_k latency after its symbol
     - one-block lock phases, every format, one slipped window among the
       first three kept z_k
   * - crystal trim
     - ``trk.fit_at_minimum``, ``trim_step_limit_register``,
       ``trim_clamped_to_pull_range``,
       ``trim_estimate_dropped_at_next_search``, ``top_trim``
     - the trim moves only on ``rrc_trim_take`` after a full fit, by the
       rounded estimate times TRIM_GAIN limited to TRIM_STEP and clamped to
       [TRIM_MIN, TRIM_MAX] against a model, a second strobe moves nothing,
       and a strobe after the next search finds no estimate
     - TRIM_STEP 8 and 20, a negative step into TRIM_MIN
   * - clock-offset bound
     - ``trk.fit_bound_at_minus_10_db``
     - the model's slope error over the z_k that the lock schedule leaves in
       a 64-symbol preamble stays under 0.08 ppm at 0.25 rad a z_k
     - detection at symbols 8 to 10, lock at the deadline
   * - long symbols at the offset corner
     - ``ppm_target.long_symbol_lock``,
       ``top_review.rx_long_symbols_fast_tx``, ``_slow_tx``
     - P = 1016 frames at +40 against -40 ppm and the reverse lock, reach
       their SFD and report the clock offset within 0.5 ppm (playback bench,
       0 dB per pulse, 2 frames, 4 with ``make ppm-target``), and at the top
       level at 25 dB end OK with the timestamp within 10 cm
     - both signs, two sub-chip starts
   * - strong detection
     - ``acq.strong_detection_before_nmin``,
       ``acq_bound.test_strong_detection_at_high_snr``
     - a preamble far over the threshold is declared before NMIN, every
       evaluation against the integer reference, and in the model a 16-symbol
       preamble at 20 dB passes the strong test at its second full pass
     - noise under one quantizer step
   * - second-stage rules
     - ``acq.boundary_on_last_tap``, ``acq.search_starts_on_tap_zero``,
       ``acq.lone_symbol_not_declared``
     - a window that wraps from tap P - 1 to tap 0, a search whose first
       symbol is complete, and one stored symbol far over the noise that
       passes neither test, every evaluation against the integer reference
     - P = 508
   * - detection capture
     - ``acq.decision_inside_window_pass``, ``acq.search_with_late_readback``
     - quarter sums of the first complete pass of the window after the
       decision against NumPy, with the decision in the row that holds the
       first taps of a window split over two rows
     - four-tap window, P = 508, readback delays of 3 to 40 cycles
   * - acquisition bound
     - ``acq_bound.test_acquisition_target_in_model``,
       ``acq_bound.test_length31_in_model``
     - detection and false alarms of the derotated search in the model at the
       reset settings of the register header (200 trials and 400 windows,
       4,000 and 10,000 with ``make acq-bound``), and of the length-31 code at
       P = 496 with plain and derotated values, held to the false-alarm limit
       only (half those counts in ``make test``)
     - both offset signs
   * - length-31 search against the ideal
     - ``acq_bound.test_ideal_detector_length31``,
       ``acq_bound.test_length31_within_1db_of_ideal``
     - the ideal search's threshold and detection for every length-31
       spacing, checked against draws of the cell statistic, and the search
       as built at P = 496 at the ideal's 99% point and 1 dB above it, held
       to 99% there only at the full count of ``make acq-bound``
     - both offset signs
   * - derotated stored values (model)
     - ``acq_bound.test_derotated_search_in_model``,
       ``acq_bound.test_derotation_at_80ppm_high_snr``
     - plain and derotated stored values on the same trials, detection at
       each offset sign and false alarms, and no later declaration with the
       derotation at 80 ppm and 20 dB
     - +40, -40, +80 and -80 ppm
   * - derotated stored values (RTL)
     - ``acq.derotated_values_k127_l4``, ``acq.derotated_values_negative_turn``,
       ``acq.derotated_values_k31_l4``, ``acq_target``
     - every evaluation of a weak preamble past the fourth stored symbol
       against the integer reference, which turns the quarter sums read from
       the matched filter by the turns of the stage-one window sums, with at
       least 100 or 200 stored values turned; the target bench decisions
       against the reference from the samples
     - turns of +2 and -1 eighths at P = 508, +1 at P = 124 (where a candidate
       closed during a DFT is dropped, so each evaluation is matched in
       order), and the real CIR latency in ``acq_target``
   * - turn written before it is read
     - ``npl_acq_derot_chk`` (every test of ``acq``, ``acq_small``,
       ``acq_target`` and the top level)
     - every entry read from the fourth stored symbol on was written within
       the last P/8 cycles, and the two entries of a cycle differ
     - P = 124 with the CIR stand-in, P = 496 and 508 with the CIR unit
   * - labels past a shorter period
     - ``acq.labels_past_a_shorter_period``,
       ``top_review.noise_windows_alternating_period``
     - the first search at P = 248 after P = 992 takes the tracker's labels
       modulo P, every matched-filter label within the period, evaluations
       against the integer reference, and at the top level no stored symbol
       counted before P taps of the search's own words
     - first labels 736, 496 and 256 at the unit, twelve noise windows of
       300 to 1,500 cycles at the top level
   * - clip events
     - ``fe.clip_count``, ``fe.clip_every_cycle_one_cycle_window``
     - clipped samples counted per window, an event at the end of every
       window over CLIP_THR and at most one per window (``npl_fe_chk``)
     - CLIP_WIN 0 with CLIP_THR 0 and a clipped sample in every cycle
   * - no detection on data symbols
     - ``acq_bound.test_no_detection_on_data``, ``top.abort_during_sts``
     - the STS, gap and data symbols of a frame at 20 dB stay under half of
       either threshold in the model, and a receive armed after an abort
       receives the next frame
     - two payloads
   * - loss of signal
     - ``sfd.loss_of_signal``
     - no loss inside a block that holds the preamble, SEARCH within 32
       symbols of the end of the signal, no end of receive, the next lock
       matches its SFD
     - empty symbols inside the preamble
   * - timestamp source and end of reception
     - ``sfd.frame_timeline``, ``sfd.fallback_timestamp``,
       ``sfd.timestamp_with_slips``, ``sfd.end_waits_for_sts_run``,
       ``sfd.end_wait_guard``, ``sfd.stop_while_end_waits``,
       ``sfd.joint_tap_clipped_next_to_preamble``
     - the timestamp against the timestamp rule with the STS run's first
       path when the bench drives ``fp_joint`` high and the preamble run's
       when low, the preamble run's for a joint tap next to it with the
       fraction clipped toward it (-64 one tap after, +63 one tap before) and
       the joint one at -63, no timestamp before the STS run, the timestamp 9 cycles and
       ``sfd_rx_end`` 10 cycles after the STS run's result when the frame
       ended first, the guard's timestamp and end at E + 1,033 and
       E + 1,034 on the preamble path, and no end after an abort, a soft
       reset or a stop in the wait
     - a header error that ends the frame before the STS run, slips with
       both sources
   * - frame without STS
     - ``sfd.frame_without_sts``, ``top_rxfront.no_sts_clean_frame``
     - with NSTS 0 the timestamp takes the preamble run as soon as it and the
       clock offset are in, DATA follows the first STS-mode tap wrap, no run
       starts on the STS bank and the end does not wait; at the top the frame
       ends OK with STS_CHK NONE, FP_JOINT and STS_FAIL clear
     - P = 508
   * - STS start at P = 124
     - ``sfd.short_symbol_sts_start``, ``top_rxfront.p124_frames_0ppm``,
       ``top_rxfront.p124_frames_fast_tx``, ``top_rxfront.p124_frames_slow_tx``
     - a preamble tap wrap still in the matched filter at the mode change is
       not counted as lag 0 of the STS, and at the top every frame ends OK
       with its payload, so the STS check passed
     - last SFD symbol on lane 4, 0 and +-40 ppm
   * - RX record fields and crystal trim
     - ``rrc.rx_record_per_status``, ``rrc.random_operations``,
       ``rrc.initiator_exchange_without_report``, ``npl_rrc_chk``
     - FP_JOINT and the STS run's tap, fraction, power and NLOS flag when
       ``sfd_ts_joint`` is high, STS_CHK with the STS_FAIL flag and status
       for FAIL and UNVERIFIED, PPM_SRC and FIT_FULL, and one
       ``rrc_trim_take`` with the last word of a scheduled RX record that
       qualifies (the checker fails any strobe from a record that does not)
     - host and scheduled receives
   * - SFD match by distance
     - ``sfd.noisy_empty_symbols``, ``sfd.no_match_on_full_symbols``,
       ``sfd.no_match_on_silence_or_weak_sfd``,
       ``ppm_target.clock_offset_target``
     - empty SFD symbols at 0.55 of the pulse amplitude, four class errors,
       match once on the last SFD symbol; 40 full symbols of random sign after
       a preamble never match; silence and then the SFD at 0.3 of the pulse
       amplitude never match; at -10 dB every frame reaches its SFD
     - both signs on the empty symbols, a pattern without preamble before it
   * - frames lost at -10 dB
     - ``ppm_target.lost_after_lock_seed300_trial15``,
       ``ppm_target.phr_error_seed100_trial18``,
       ``ppm_target.no_frame_seed0_trial85``
     - the three frames of ``clock_offset_target`` that were lost or far off,
       replayed alone with their own stimulus, report a clock offset within
       0.329 ppm of the channel model's (the one-frame bound of the suite),
       and end OK with the payload where the model receiver decodes it from
       the same samples, with the STS outcome logged and not judged
     - a drift slip just before the SFD after a late timing correction, a
       fine estimate about 4.5 ppm off, a frame lost only in a run of every
       trial
   * - short preambles
     - ``ppm_target.short_preamble_frames``
     - 16-symbol preambles at 20 dB with the reset settings and up to +40
       against -40 ppm report a timestamp (4 frames, 200 with
       ``make ppm-target``)
     - +40 against -40 ppm and the reverse
   * - STS gap
     - top level
     - one STS symbol at both CIR_TAPS ends decodes the PHR and passes the STS
       check (review 5), small and wide builds
     - N_sts = 1
   * - CIR overflow
     - cir, top level
     - 64-symbol strong frames on the wide build, CIR readback against the
       model (review 7)
     - exponent increments
   * - CIR memories
     - all
     - RAM wrapper assertion of one access per cycle (reviews 10, 11)
     - detection at every lane offset, with slips
   * - AES tags
     - key, top level
     - abort during STS reception followed by a new frame, soft reset in
       mid-STS (review 8, corner case)
     - stale response dropped
   * - KDF
     - key
     - outputs 1 to 5 against the cryptography package, two instances
       deriving different session sets agree (review 9), repeated epoch
       refused, zeroization bound
     - zeroization during a derivation, key change between blocks
   * - STS consistency
     - top level
     - copy of the frame 10 ns early with a wrong STS raises STS_FAIL
     - delta and power-ratio failures
   * - SFD timeout
     - top level
     - SFD that never comes gives SFD_TIMEOUT
     - timeout at the last symbol
   * - first path
     - fp
     - preamble runs: tap and fraction against the backward-search rule.
       STS runs (``fp.sts_run_joint``): reported tap and fraction, shift d,
       joint or fallback, the STS bank's own first path and time, presence,
       powers and NLOS flag, bit for bit against the integer reference of the
       joint search, with the STS bank drifted by up to 0.6 chip and weaker
       than the preamble bank. An STS run after an abort reports the STS
       bank's own first path. The STS run takes 501 cycles at 1016 taps and 438
       at 512 in these trials, and a checker bounds every run at 1,200.
     - ties at the peak, window clipped at tap 0, joint and fallback runs,
       the preamble path on the last tap with the STS bank one chip early
       (``fp.test_mutants``), where the joint sum one tap past the bank holds
       an STS tap and must not be taken
   * - multipath flag at the top level
     - ``top_mpath.multipath_later_path``,
       ``top_mpath.multipath_earlier_path``, ``top_mpath.multipath_window_end``
     - two-path frames through the channel model, MPATH in the record and the
       fp status against the rule on the model receiver's preamble CIR. A frame
       is judged only when its flag holds on the noise-free channel at every
       sampling phase with both thresholds moved 0.5 dB either way, and the
       paths are drawn again until it does.
     - a later path 3 and 1.5 dB under and 1.5 and 2 dB over MP_FRAC 64 and
       128, an earlier path under and over the first-path threshold and under
       MP_FRAC, MP_WIN 8 with the second path inside and past it
   * - first-path abort
     - ``fp.abort_mid_run``, ``fp.abort_reads_stop``
     - an abort 3, 40 and 100 cycles into a run, a new start in the next
       cycle reads the next frame's bank and matches the rule, no CIR read,
       busy or result after an abort, also one in the cycle of the start
     - reads in flight at the abort
   * - first-path bound
     - ``fp_bound`` (150 frames a row in the suite, 1,000 in
       ``make fp-bound``)
     - the model's clear, weak-path and preamble-energy attack rates for the
       single-bank, pulse-matched and ratio-only joint statistics, and for
       the joint search as built: both targets at the reset values, also with
       the STS bank drifted by half a chip, and every attack moving the first
       path early without STS_FAIL on no more frames than the design as built
       did, the 0 dB copy flagged on every frame and no frame without an STS
       passing
     - joint factor and C swept, STS bank 0, 3, 6 and 10 dB under
   * - slip during accumulation
     - ``slip_bound`` (18 sweeps and 48 starts of the drift accumulator in the
       suite, 99 sweeps and 128 starts in ``make slip-bound``)
     - the model's timestamp error of the preamble run's first path when the
       drift accumulator slips during accumulation: at most 3, 6 and 21
       ticks with the placed interval at no turn, a quarter turn and a half
       turn of the preamble CIR, with a window loss of at most 4.8 dB, no more
       than the lock phase's interval on sweeps of 1.25 samples or more at a
       half turn, at most 4 ticks on the joint first path with an STS bank as
       strong as the preamble bank, at least 15 ticks with the lock phase's
       interval at a quarter turn, and no slip with the placed interval over
       a sweep under half a sample
     - accumulator on either edge, sweeps of 0 to 20.7 samples either way
   * - first-path targets on the RTL
     - ``fp_target.first_path_*`` (50 frames each in the suite, 200 in
       ``make fp-target-full``)
     - the reported first path of the STS run within 10 cm on 95 % of clear
       frames and within 30 cm on 90 % with the first path 10 dB under the
       strongest, both banks at 20 dB and a 64-symbol STS, at 0 ppm and with
       the STS bank drifted by up to half a chip as at +40 against -40 ppm
     - drift of the STS bank
   * - STS check rates
     - ``fp_target.sts_check_rates`` (20 frames a row in the suite, 100 in
       ``make fp-target-full``)
     - STS_FAIL of genuine frames on a clear channel (at most 10 %) and with
       the first path 10 dB under the strongest (at most 90 %, most of them
       lie under the presence factor), and a copy 10 ns early with a wrong
       STS at 0 dB failing on every frame. Reported:
       preamble-only energy, copies at -6 to -14 and +10 dB, pulse trains at
       one chip phase 10 and 20 dB over the noise
     - copy at 0, -6, -10, -14 and +10 dB
   * - early copy at clock offset
     - ``top_review.sts_copy_early_wrong_fast_tx``,
       ``top_review.sts_copy_early_wrong_slow_tx``
     - the 10 ns early copy with a wrong STS at +40 against -40 ppm and the
       reverse raises STS_FAIL
     - both signs
   * - STS attacks at the top level
     - ``top_review.sts_copy_loud_wrong``, ``top_review.sts_pulse_train``
     - one frame at 0 ppm and 20 dB per pulse with a wrong-STS copy 10 ns
       early and 10 dB over it, or with random-polarity pulses 3 chips ahead
       of the STS pulses at 20 dB over the noise a pulse. The record must
       have STS_FAIL, or status OK with the timestamp within 10 cm of the
       genuine path
     - copy stronger than the frame, attack energy in the STS bank alone
   * - weak first path at the top level
     - ``top_review.sts_weak_first_path``
     - a genuine frame whose first path lies 10 dB under a path 5 chips later
       passes the STS check with its timestamp within 30 cm of the first path
     - one STS symbol
   * - STS attack rates
     - ``fp_target.sts_attack_rates``
     - the outcome (PASS, FAIL, UNVERIFIED) and a pass with the reported
       first path more than 30 cm early, on the RTL and in the model, for
       genuine frames (one path, first path 10 dB under the strongest),
       wrong-STS copies 10 ns early at 0, -6, -10 and +10 dB, pulses at one
       chip phase at 10 and 20 dB over the noise a pulse, and a comb of
       preamble-only copies 8 dB over the floor on the 31 taps ahead of the
       path. Both banks are at 20 dB peak-to-noise, with one and with 64 STS
       symbols. A frame whose model outcome holds with every threshold moved
       by a factor of 1.15 either way (FALLBACK by 0.6 dB, DELTA_MAX by 16
       ticks) must give the same outcome on the RTL. No copy at 0 or +10 dB
       may pass, and no attacked frame may pass with its first path moved
       early. The suite runs 3 frames a row and ``make sts-attacks`` 200, in
       six parts that each take every sixth row
     - copy stronger than the frame, pulse trains, comb, both STS lengths
   * - STS check in the model
     - ``sts_bound`` (40 frames a row in the suite, 1,000 in ``make
       fp-bound``)
     - the rows of the STS attack rates and a copy at +20 dB in the model: no
       attacked frame passes with its first path more than 30 cm early, no
       copy at 0 or +10 dB passes, 95 % of clear frames with a 64-symbol STS
       pass, and the presence statistic over every reachable tap of a
       noise-only STS bank reaches the reset C on under one frame in 1,000
     - C from 8 to 15, WIN 32 and 64
   * - rake position
     - ``pay.test_rake_follows_drift``, ``pay.test_rake_track_off``
     - data that moves two to three chips against the preamble CIR, with
       the realigner's slips, decodes, and the rake offset and fraction lie
       within 2/64 chip of the drift computed in Python from the committed
       symbols, on every symbol not within two cycles of a slip; with TRACK
       low the rake does not move
     - both signs of the drift, skipped symbols in the preamble, slips in the
       data
   * - carrier phase loop
     - ``pay.test_loop_follows_carrier``,
       ``pay.test_loop_lock_error_short_frames``, ``pay.test_loop_off_plain_rake``
     - 127-byte frames turned by +-0.3 ppm from a start phase of +-60 degrees,
       and frames of 0 to 3 bytes at 1.5 to 2 ppm from 45 to 75 degrees,
       decode, and every soft bit equals that of the model's bit-true loop
       on the same matched-filter values; with KP 0 the soft bits are those
       of the plain rake whatever KI holds, and each frame's loop starts
       from zero
     - 1 to 16 fingers, both signs, loop on and off in turn
   * - reach of the phase loop
     - ``pay_loop`` (2 frames a point in the suite, 20 with
       ``NPL_PAY_LOOP_FRAMES=20``)
     - in the model at the reset gains, 127-byte frames at +12 dB per pulse
       decode with 2 ppm at a soft amplitude of 3 and 3 ppm at 6 from start
       phases up to 60 degrees, and at -10 dB per pulse and 0.5 ppm no frame
       is lost or slips; the table test prints the reach of the design
       manual
     - soft amplitudes 2 to 7, loop on and off
   * - start phase from the STS
     - ``pay.test_sts_start_long_sts``, ``pay.test_sts_start_after_slip``,
       ``pay.test_sts_start_late_fingers``,
       ``pay.test_sts_short_or_wrong_keeps_cir_phase``,
       ``pay.test_sts_loop_off_plain_rake``, ``pay.test_sts_start_cleared``
     - frames whose data start 150 to 200 degrees off the preamble CIR after
       24 to 60 STS symbols decode, the rake's start equals that of the
       model's bit-true filter and arctangent on the same matched-filter
       values, and every soft bit equals the model's; the symbols before the
       fingers' load and the one after it stay out; an STS of 10 symbols or
       of random phase, KP 0, an abort inside the STS and frames without STS
       leave the start at zero; STS_START follows every frame
     - STS symbols of 1016 and 512 taps, taps above 127, a slip before the
       STS with TRACK set and a finger whose lag lies before the symbol
   * - bound of the STS start
     - ``pay_loop`` test_sts_start_bound (30 frames a lock phase in the
       suite, 1,000 with ``NPL_PAY_LOOP_STS_TRIALS=1000``),
       test_wrong_sts_rarely_taken, test_vector_form_matches_filter
     - in the model, at +12 dB per pulse every start from the STS lies within
       45 degrees and every start before it within 85, with the length-127
       code at -10 dB the 99th percentile lies within 85, and sums of random
       phase pass the test no more often than the binomial law gives
     - P = 124 to 1016, both builds, NPRE 32 to 64, N_sts 1 to 127, 0 and
       80 ppm
   * - data frame errors
     - ``data_fer``
     - RTL and model frame error rates on the same samples agree within a
       Fisher test at 1 %, energy bound reported (2 frames at -10 dB, 20 at
       each point with ``make data-fer``)
     - -10 and -4 dB per pulse, +/-40 ppm
   * - key agreement
     - ``top_review.kdf_shared_session_sts_pulses``
     - a derives sessions 0 and 1 with two epochs, b only session 1, and a's
       STS pulses under session 1 match AES-CTR from the cryptography package
       (review 9)
     - two AES blocks in one STS
   * - key agreement
     - ``top_review.kdf_shared_session_sts_check``
     - as above, and b's RX record passes the STS check (review 9)
     - STS delta at zero
   * - key agreement
     - ``top_review.kdf_identifier_at_other_index``
     - the shared session sits at table index 1 in a and 3 in b with one
       identifier, and both ends derive the keys of that identifier
     - identifier other than the index
   * - key epochs
     - ``top_review.kdf_repeated_epoch_refused``
     - a repeated (session, epoch) pair is refused with cause 1 and leaves the
       key sets, the same epoch on another session is taken, ZEROIZE forgets
       the used pairs (review 9)
     - refusal after other derivations, no root key
   * - key epochs
     - ``top_review.kdf_lower_epoch_accepted``
     - an unused epoch below a used one is taken
     - epoch one below the last
   * - transmit timestamp
     - ``top_review.tx_timestamp_subchip``
     - delayed transmits with random sub-chip bits, TX record and tx status
       timestamp equal to the programmed time with 7 low bits cleared plus the
       antenna delay, RMARKER on the programmed chip, frame against the model
       (review 1)
     - RMARKER on each of the 8 lanes
   * - transmit timing
     - ``top_review.tx_late_at_margin``
     - a start 6 cycles beyond the setup margin after the arm is sent, 6
       cycles short of it ends as TX_LATE with nothing sent
     - TX_LATE at the margin
   * - transmit timing
     - ``top_review.tx_late_boundary_exact``
     - first chip exactly MARGIN cycles after the arm cycle is sent, one cycle
       less ends as TX_LATE, an immediate transmit starts at least 10 cycles
       after the arm, once the STS blocks are in
     - both sides of the margin
   * - transmit arm checks
     - ``tx``
     - TX_LATE at MARGIN and MARGIN - 1 on every start lane, the MARGIN floor,
       each frame-format limit and the 2^29 horizon end as CFG_ERR, the 2^20
       past window as TX_LATE, STS blocks missing at the start, key error
       before the start and on air, abort and soft reset in the arm cycle
     - first chip carried into the next cycle, immediate start moved by the
       STS prefetch
   * - transmit record status
     - ``tx``, ``top_review.tx_record_status``
     - STS underrun and payload underrun end with TX_UNDERRUN, CFG_ERR and a
       past time reach the TX record with LEN 0, a key error on air gives
       KEY_NOT_READY
     - each TX status
   * - AES tags
     - ``sts``, ``sts_key``
     - two re-arms that bring a sequence bit back while its answers are owed
       under a slow key unit, aborts, soft resets and re-arms with the real
       key unit under KDF and round-controller load, an abort in the cycle of
       an STS request and of an answer, every frame's pulses against AES-CTR
     - stale answer dropped, new frame waiting for owed answers
   * - resets
     - ``top_review.soft_reset_alone_mid_traffic``,
       ``top_review.hardware_reset_alone_mid_traffic``
     - each reset alone during a receive stream and a transmission, with
       register, datapath, FIFO_DATA and CIR transfers in the soft reset, a
       transfer in flight at ``rst_n``, ports checked in every reset cycle and
       a transfer in the first cycle after each reset
     - receiver and transmitter reset, FIFO read during the soft reset
   * - hardware reset in acquisition
     - ``top_rxreset.rst_n_in_search``, ``top_rxreset.rst_n_after_detection``
     - ``rst_n`` of a receiver in SEARCH (in the noise ahead of the preamble
       and 0.5, 1.5 and 2.5 symbols into it) and in LOCK (at the first phase
       read that shows it and 40 cycles later), an acquisition register read
       in the first cycle after the reset with its reset value, then a clean
       frame with its code boundary half a symbol away received OK with its
       payload and a timestamp within 10 cm
     - reset before and after the detection, non-reset setting left by the
       host before the reset
   * - receive timestamp
     - ``top_review.rx_timestamp_slips_fast_tx``,
       ``top_review.rx_timestamp_slips_slow_tx``
     - model-sent frames at +40 against -40 ppm and the reverse, timestamp
       within 10 cm of the true arrival (review 2)
     - preambles of 16, 24, 40 and 64 symbols at four sub-chip starts
   * - CIR overflow
     - ``top_review_wide.strong_frame_cir``
     - 64-symbol preamble of 64-LSB pulses at 30 dB, no saturated tap, both
       banks read back after the frame, preamble bank against the noise-free
       model CIR, first path and fraction by the backward search on the read
       taps (review 7)
     - nonzero exponent
   * - host conflicts
     - ``top_review.cir_read_while_accumulating``
     - CIR reads in ACCUM and in STS end with PSLVERR and zero data within 8
       wait cycles, the frame is still received, idle banks read normally
     - both banks
   * - host conflicts
     - ``top_review.table_write_while_armed``
     - writes to the code, SFD and STS map tables, the frame-format block and
       the transmit buffer under an armed receive and an armed transmission
       end with PSLVERR and change nothing, a unit config write completes
     - receive and transmission armed
   * - configuration lock
     - ``top_review.configuration_lock``
     - writes to the code, SFD and STS map tables, the frame-format block,
       tracker words 0 and 1 and SFD word 0 end with PSLVERR and change
       nothing during a preamble search, under an armed transmission and
       with a session running and nothing armed, the transfer right after
       the arm or SESS_START is refused, the transfer right after the ABORT
       that stops the idle session is taken, STATUS.LOCK and BUSY, the trim,
       both antenna delays and an fp word stay writable
     - receive, transmission and session
   * - refused settings
     - ``top_review.configuration_refusals``
     - FINE_D8 = 1 and every ZK_WIN outside 2 to 4 refused and not stored,
       an SFD table whose entry 7 is +1 or 0 turns RX and TX arms into CFG_ERR
       records with LEN 0 (also for a session without keys), nothing is
       sent, and the restored table receives again
     - entry +1 and 0
   * - config word fields
     - ``hif.config_words_read_fields``,
       ``top_review.config_words_read_fields``
     - all ones written to each of the 96 unit config words reads back as the
       field bits of the interface manual's tables, zero for a word without
       fields, and the unit port carries the same bits
     - FINE_D8 and ZK_WIN held at accepted values
   * - configuration lock
     - ``hif.configuration_lock``, ``hif.lock_taken_in_access_cycle``,
       ``hif.refused_values``
     - every locked word refused under ``rrc_busy``, ``rrc_sess_run`` and
       both, its neighbours taken, the transmit buffer refused under
       ``rrc_busy`` alone, the lock taken from the access cycle and not the
       setup cycle, FINE_D8 and ZK_WIN refused with and without the lock
     - lock rising and falling between setup and access
   * - SFD table and lock level
     - ``rrc.sfd_table_refused_at_arm``,
       ``rrc.lock_level_of_sessions_and_operations``
     - CFG_ERR record in the cycle of a KEY_NOT_READY record and ahead of it,
       reservation released, no unit armed, a table that ends in -1 at
       N_sfd 16 received. ``rrc_busy`` or ``rrc_sess_run`` high in every
       cycle from the one after SESS_START to ABORT and through a refusal,
       low after ABORT
     - RX, TX, missing key
   * - round controller edges
     - ``rrc.refusal_with_all_sessions_queued``, ``rrc.sess_start_with_abort``,
       ``rrc.ant_delay_written_after_resp``, ``rrc.window_closes_on_a_cycle``
     - the last of all queued sessions refused 9 cycles later per session
       ahead with one ERR record, SESS_START with ABORT of all or of one
       session, Da of FINAL from the ANT_DELAY of the RESP header cycle
       (values one cycle either side differ), a RESP window closing on a
       cycle and one tick either side against the model's window
     - every build's session count
   * - ZEROIZE at an STS symbol edge
     - ``top_review.zeroize_at_sts_symbol_edge``
     - a clean frame (40-symbol preamble, NSTS 4) with ZEROIZE in the cycle
       before the second STS symbol edge, so that the take at the edge finds
       no valid coefficients, ends with one ABORTED record, the checkers
       hold and neither coefficients-late flag is set
     - take in the cycle after the clear
   * - host conflicts
     - ``top_review.arm_conflicts``
     - an arm over an armed operation and RX_ARM beside TX_ARM are refused and
       counted, SRST, ABORT and ZEROIZE refuse an arm in the same write, one
       ABORTED record per operation
     - idle ABORT
   * - host conflicts
     - ``top_review.soft_reset_access``
     - during a soft reset the datapath resources end with PSLVERR and keep
       their values while registers, tables, session table, rrc and key blocks
       answer, arms are refused, datapath access in the first cycle after
     - every unit block 0 to 8, both CIR windows
   * - FIFO reservation
     - ``top_review.fifo_nearly_full_overrun``,
       ``top_review.fifo_nearly_full_receive``
     - FIFO filled to 39 free words, a receive armed at exactly its need, one
       word short is an overrun with no record, a transmission reserves 3,
       a received frame fits after two pops, records in sequence (review 6)
     - free equal to the need, one word short
   * - resets
     - ``top_review.reset_release_offsets``
     - ``rst_n`` released 2 ps to a whole cycle before an edge, control
       outputs low through the second edge, the block leaves reset on the
       same edge every time, APB access in the first cycle after (review 21)
     - release 2 and 7 ps before and after an edge
   * - ranging model
     - ``ranging_model``
     - schedule times with BLK_INDEX, slot plan, SESS_START checks, receive
       windows with widening and clipping, hopping and contention draws
       against AES from the cryptography package, counters from position,
       message bytes, FINAL and REPORT tags against AES-CMAC, ToF rounded
       toward zero in Python integers, record sequences of both ends, and the
       top-level checker on ideal traces with corrupted records
     - every outcome row of the exchange, REPORT on and off, contention
   * - DS-TWR
     - ``top_ranging.full_round_0ppm``, ``full_round_40ppm``,
       ``full_round_report_0ppm``, ``full_round_report_40ppm``
     - every record of both ends against the model, transmitted chips against
       the model frame (header, intervals, tag, STS counter), TX timestamps on
       the schedule, RX timestamps within 10 cm of the true arrival, receive
       windows within 2 cycles of the model, RANGE words from the timestamps
       (in a failed attempt only the intervals that the end measured itself),
       ToF against the channel delay within the tolerance below
     - 0 ppm, +40 against -40 ppm, REPORT on and off
   * - interleaved sessions
     - ``top_ranging.eight_sessions_one_block``,
       ``eight_sessions_slow_host``
     - eight sessions on each instance, initiators on both, one round of
       each session in every block with the rounds placed one after the
       other, the host popping 24 words every 2,048 cycles, every record
       checked, no overrun. The short test runs one block without REPORT,
       so that the rounds follow each other with no free slot. The slow-host
       test runs two blocks with REPORT on sessions 0, 3 and 6
     - REPORT on some sessions, rounds of different sessions back to back
   * - hopping
     - ``top_ranging.hopping_drawn_round``, ``hopping_after_anchor``,
       ``hopping_rounds``
     - both ends use the model's drawn round in every block. The short test
       lets block 0 fail on a silent channel and ends with the POLL of block 1
       on round 1. In the second only that POLL reaches b in block 1, so b
       anchors on round 1 and must find the POLL of block 2 on round 0
     - a block on a round other than 0
   * - contention
     - ``top_ranging.full_round_0ppm_contention``,
       ``full_round_40ppm_contention``
     - the responder's draw puts RESP in the second contention slot, the
       initiator's first contention receive ends as NO_FRAME and the second
       is accepted
     - a contention receive that finds nothing
   * - contention
     - ``top_ranging.two_responders_one_slot``
     - b and the model's own responder draw one slot in round 0, and the
       second RESP lags the first by half its length. The check takes the
       branch from a's RX record of that slot and the arrival times: a
       captured RESP is accepted and the exchange goes on with its RESP_ID
       (a FINAL for the model's responder is received by b and not
       accepted), a captured RESP with STS_FAIL ends a's exchange, and with
       both lost both retry and draw apart in round 1
     - collision, capture, retry
   * - key change
     - ``top_ranging.key_change_between_blocks``
     - a new derivation with ACT_BLOCK 1 at both ends in block 0, block 1
       uses the new keys with the block field restarted and passes the STS
       check
     - derivation in the slot before the last
   * - restart
     - ``top_ranging.restarted_session_one_key_set``
     - after an exchange in block 0 both ends are stopped and started again
       on block 0 under the same key set, and both write KEY_NOT_READY and
       RETRY_LIMIT with nothing on the air. After a new derivation the same
       restart passes with counters from zero under the new keys
     - restart over used block indices
   * - skipped round
     - ``top_ranging.skipped_round_then_sts_pass``
     - b's host transmission holds the radio over the POLL window, b writes
       SKIPPED, round 1 passes with counters from position
     - SKIP record
   * - message tags
     - ``top_ranging.final_ra_changed_rejected_contention``,
       ``final_ra_changed_rejected``
     - the model's initiator sends a FINAL with Ra changed and the CRC
       recomputed, b writes RANGE with AUTH_FAIL and no time of flight. In the
       first b answers in the contention slot that the model draws for its
       RESP_ID
     - tag mismatch in FINAL, RESP in the last contention slot
   * - lost frames
     - ``top_ranging.lost_final``, ``lost_report``
     - FINAL or REPORT removed from the channel. Without REPORT the
       initiator writes RANGE OK, and the responder retries its failed FINAL
       receive and, with one round, ends with RETRY_LIMIT and its own Db. A
       lost REPORT gives the initiator RANGE NO_FRAME with its Ra and Da while
       the responder has its ToF
     - each outcome row of a receive after FINAL
   * - drift
     - ``top_ranging.responder_drift_reanchor``
     - +40 against -40 ppm over five blocks with an 8-cycle window margin and
       DRIFT 0, so that without re-anchoring the schedules part by more than
       the margin after four blocks
     - re-anchoring on every POLL
   * - crystal trim
     - ``top_ranging.trim_held_during_exchange``,
       ``trim_update_held_40ppm``
     - TRIM_LOAD after POLL changes ``xtal_trim`` only after FINAL. With
       TRIM_AUTO at +40 against -40 ppm, and FIT_MIN lowered to 3 because a
       16-symbol preamble never makes a full fit at the reset value, the code
       of neither end changes during its exchange, and a's changes within 400
       cycles of the end of FINAL
     - TRIM_LOAD and the tracker's update inside an exchange
   * - aborts
     - ``top_ranging.host_abort_during_exchange``
     - ABORT while a receives RESP gives one ABORTED record and no more, b
       retries its failed FINAL receive and ends with RETRY_LIMIT
     - abort in a scheduled receive
   * - aborts
     - ``top_ranging.abort_in_final_tag_check``
     - ABORT at b a few cycles after its record interrupt for RX(FINAL), so
       inside the tag check. RX(FINAL) stays b's last record, b sends no
       REPORT and counts no ABORTED operation, all 512 FIFO words are free
       again, and a writes RX NO_FRAME and RANGE NO_FRAME for REPORT
     - abort in a tag check
   * - soft reset
     - ``top_ranging.soft_reset_in_report_receive``
     - soft reset at a with its access phase at the RMARKER of the REPORT
       that a is receiving, RX ABORTED and RANGE ABORTED at a with Ra, Da
       and b's RESP_ID, b's records as without the reset
     - soft reset in a scheduled REPORT receive
   * - failed REPORT
     - ``top_ranging.report_transmission_refused``
     - b's host raises the counter floor to REPORT's counter during the data
       of FINAL, b writes RANGE OK and then TX KEY_NOT_READY for REPORT with
       nothing on the air, and a writes RX NO_FRAME and RANGE NO_FRAME
     - REPORT transmission failed at the responder
   * - aborts
     - ``top_ranging.abort_at_scheduled_arm``
     - ABORT at both ends with its access phase 3 cycles before to 2 cycles
       after the cycle in which the scheduler hands POLL to the sequencer
       (64 cycles before the frame or window). Before it the session stops
       with no record, from it on the operation ends in one ABORTED record.
       Nothing is sent, no window opens, and every reservation is returned.
       The long run also waits through the RESP slot for silence
     - abort in the arm cycle, one cycle before and after
   * - retries
     - ``top_ranging.retry_limit_reached``
     - no responder, POLL in rounds 0 and 1, RANGE with RETRY_LIMIT
     - last allowed attempt
   * - random sessions
     - ``top_ranging.random_configuration_seed1`` to ``seed3``
     - REPORT, hopping, rounds, retries, margin, drift shift and BLK_INDEX
       drawn on fixed seeds, two blocks, every record checked
     - nonzero BLK_INDEX
   * - time wrap
     - ``rrc.initiator_rounds_across_time_wrap``,
       ``rrc.initiator_exchange_across_time_wrap``
     - the scheduled rounds and the exchange of the unit bench with the
       system time wrapping through 2^40 between two rounds and between POLL
       and RESP (Ra spans the wrap). The top level cannot reach the wrap,
       which comes 17.2 s after reset
     - schedule times and intervals across the wrap

Ranging runs
------------

The two instances simulate at about 120 to 260 cycles a second, slower while
a receiver is busy, and one exchange takes about 30,000 cycles. ``make test``
therefore runs a reduced set (``test_ranging.py``) that covers the plain round
at both offsets, contention, hopping, the FINAL tag, an abort and the
requirements' corner cases (two responders in one contention slot, a key change
between blocks and eight concurrent sessions), and ``make ranging-long`` runs
the rest (``test_ranging_long.py``). The times below are
single runs on the shared machine at a load of 14 to 22.

.. list-table::
   :header-rows: 1

   * - Test
     - Run by
     - Simulated time (ms)
     - Run time (s)
   * - ``full_round_0ppm``
     - ``make test``
     - 0.53
     - 255
   * - ``full_round_40ppm``
     - ``make test``
     - 0.53
     - 325
   * - ``final_ra_changed_rejected_contention``
     - ``make test``
     - 0.68
     - 244
   * - ``hopping_drawn_round``
     - ``make test``
     - 1.58
     - 475
   * - ``abort_at_scheduled_arm``
     - ``make test``
     - 0.19
     - 31
   * - ``two_responders_one_slot``
     - ``make test``
     - 0.81
     - 242
   * - ``key_change_between_blocks``
     - ``make test``
     - 1.33
     - 452
   * - ``eight_sessions_one_block``
     - ``make test``
     - 4.00
     - 958
   * - ``full_round_report_0ppm``
     - ``make ranging-long``
     - 0.66
     - 239
   * - ``lost_final``
     - ``make ranging-long``
     - 0.53
     - 292
   * - ``lost_report``
     - ``make ranging-long``
     - 0.66
     - 354
   * - ``restarted_session_one_key_set``
     - ``make ranging-long``
     - 1.08
     - 953
   * - ``eight_sessions_slow_host``
     - ``make ranging-long``
     - 10.35
     - 5,699
   * - ``host_abort_during_exchange``
     - ``make ranging-long``
     - 0.72
     - 283
   * - ``trim_held_during_exchange``
     - ``make ranging-long``
     - 0.52
     - 285
   * - ``full_round_40ppm_contention``
     - ``make ranging-long``
     - 0.69
     - 334
   * - ``trim_update_held_40ppm``
     - ``make ranging-long``
     - 0.53
     - 208
   * - ``abort_in_final_tag_check``
     - ``make ranging-long``
     - 0.73
     - 280
   * - ``soft_reset_in_report_receive``
     - ``make ranging-long``
     - 0.65
     - 379
   * - ``report_transmission_refused``
     - ``make ranging-long``
     - 0.56
     - 347

Every other test of ``test_ranging_long.py`` runs in ``make ranging-long``. A
block of the eight-session tests holds eight rounds, so that the slow-host test
alone simulates about 0.65 million cycles. The reduced set took about 22
minutes of one core before the corner cases joined it, over the 10 minutes
aimed at, because hopping needs a whole block of two rounds before the drawn
round shows.

The corner cases are as short as each case allows. Two responders need one
block of two rounds, because a collision that destroys both RESPs is retried in
round 1. The key change needs two blocks and two free slots after the exchange
of block 0, in which both ends derive the new keys. The eight-session test
needs one block of eight rounds, with no REPORT. On the simulator they took
187 s, 301 s and 841 s of processor time (the last up to its failure, listed in
``dv/tests/known_failures.txt``), at a load of about 25 on the shared machine.
Under another noise seed the eight-session test passed after 4.00 ms of
simulated time and 1,114 s. Verilator failed the eight-session test at the same
record and time, after 434 s, and passed two responders in 111 s. It failed
the key change on the key checker's counter assertion, a fault of the checker's
table that is now fixed, and the key change then passed on both simulators
(214 s on Verilator, 294 s on the simulator). ``make test`` runs the folder on
Verilator (CI tiers and budget, below). The slow-host test passed on Verilator
after 10.35 ms of simulated time and 1,593 s of processor time.

``NPL_RANGING_NPRE`` sets the preamble length of the ranging tests (16 by
default, as the requirements ask). A longer preamble separates a scheduling
fault from a frame that the receiver loses.

Receive front
-------------

The folder ``top_rxfront`` plays frames of the frame model into one ``npl_top``
from the sample memory of the clock-offset testbench (``npl_ppm_target_tb``),
so that no Python runs while a frame plays. The frames pass through the channel
model and are sampled on the receiver's own clock at 20 dB per pulse and
amplitude 6, as in the two-instance tests. The host writes the frame-format
block, the code, SFD and STS tables, the root key and the session keys, and
never a register of the acquisition, tracker, SFD or first-path blocks, so
every test runs at the reset settings. A frame counts as received when its RX
record has status OK, the payload of the frame model and a timestamp within 10
cm of the true arrival. The true arrival is the system time of the cycle that
carries sample 0 of the playback, plus the first-path arrival of the RMARKER in
receiver chips from the channel model. A lost frame is logged with the status
words of the acquisition, tracker and SFD blocks and, in the 16-symbol test,
with the result of the model receiver on the same samples.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Frames
     - Passes when
   * - ``short_preamble_reset_defaults``
     - 16-symbol preambles, P = 508, ends at +40 against -40 ppm, the reverse
       and random pairs within 40 ppm
     - at most the allowed number of frames lack a timestamp within 10 cm
   * - ``slips_fast_tx``, ``slips_slow_tx``
     - preambles of 16, 24, 40 and 64 symbols at +40 against -40 ppm and the
       reverse, at a random sub-chip start (four starts each in the full run)
     - every frame is received
   * - ``format_only_k127_l4``, ``format_only_k127_l8``,
       ``format_only_k31_l16``, ``format_only_k31_l32``
     - 32-symbol preambles of each format at +40 against -40 ppm or the
       reverse, the host programming the frame format alone, so that the peak
       tap and the slip delay must follow from it
     - every frame is received and its clock offset lies within 2 ppm of the
       true one, which rules out a lock on a wrong coarse branch
   * - ``abort_in_sts_then_next_frame``
     - ABORT while the STS of a 64-symbol frame comes in, a receive armed at
       once, then a second 64-symbol frame in the same window
     - the aborted receive ends in one ABORTED record, the receive phase,
       read every 48 cycles, never leaves IDLE or SEARCH over the data
       symbols of the aborted frame, and the second frame is received
   * - ``no_sts_clean_frame``
     - one 64-symbol frame of P = 508 with NSTS 0 and 5 payload bytes
     - the frame is received with STS_CHK NONE, FP_JOINT and STS_FAIL clear
   * - ``p124_frames_0ppm``, ``p124_frames_fast_tx``, ``p124_frames_slow_tx``
     - 64-symbol frames of P = 124 with NSTS 2 and 0 to 5 payload bytes, the
       transmitter at 0, +40 and -40 ppm
     - every frame is received
   * - ``p124_frames_12db``
     - three such frames at +12 dB per pulse and amplitude 12, 0 and +-40 ppm
     - every frame is received
   * - ``p248_frame``
     - one 32-symbol frame of P = 248 at +40 ppm
     - the frame is received

The tests of ``test_rx_formats`` run the model receiver on the same samples
too, and a frame that it does not decode, or places more than 10 cm off the
true arrival, fails the test.

The module ``test_rx_strong`` of the same folder plays clean frames at 0 ppm
and +12 dB per pulse (amplitude 12 and 2 LSB of noise a rail at the 6-bit
converter), each from reset with the SFD timeout raised to 255 symbols. Their
seeds put the one fine pair of a strong detection far enough off that the
preamble CIR of the frame turned by more than a turn and a half before the
consecutive lock phase (Fine stage in the design manual). Every frame must
end OK with its payload and a timestamp within 10 cm of the true arrival.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Frames
     - Passes when
   * - ``traced_k127_93_symbols``
     - K = 127, L = 4, 93 preamble symbols, NSTS 2, 3 payload bytes, the
       pulse 0.75 chip after a sample
     - the frame is received
   * - ``traced_k127_98_symbols``
     - K = 127, L = 4, 98 preamble symbols, NSTS 3, 5 payload bytes, the
       pulse 0.816 chip after a sample
     - the frame is received
   * - ``long_k31_l8_200_symbols``
     - K = 31, L = 8, 200 preamble symbols, NSTS 2, 2 payload bytes
     - the frame is received

The module ``test_rx_slip`` plays K = 31, L = 8 frames of 200 preamble
symbols at +12 dB per pulse on the same bench, from reset with the SFD
timeout raised. Their seeds, offsets and pulse fractions leave the drift
accumulator within 0.04 sample of the edge of the lock phase's interval
toward which it moves, so that interval slips once 60 to 130 symbols into the
accumulation (Sample timing in the design manual). Every frame must end OK
with its payload and a timestamp within 8 ticks of the true arrival, the
model's bound of 5.4 ticks at a quarter turn of the preamble CIR and about 3
ticks for the noise.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Frames
     - Passes when
   * - ``slip_edge_rising``
     - seeds 53 and 12 at +2 and +1 ppm, the pulse 0.74 and 0.73 chip after a
       sample
     - both frames are received within 8 ticks
   * - ``slip_edge_falling``
     - seeds 42 and 62 at -1 and -2 ppm, the pulse 0.715 and 0.70 chip after a
       sample
     - both frames are received within 8 ticks
   * - ``slip_edge_0ppm``
     - seeds 32 and 33 at 0 ppm, the pulse 0.75 and 0.76 chip after a sample
     - both frames are received within 8 ticks

``make test`` runs 4 frames of 16 symbols, the 16- and 40-symbol frames at +40
against -40 ppm and the 24- and 64-symbol frames at the reverse, two frames of
the P = 1016 format (one of each sign, which is the lock test at +40 against
-40 ppm with P = 1016) and one of each other format. ``make rxfront-full`` runs
300 frames of 16 symbols, every length at both signs with four sub-chip
starts, and eight frames of each format.

The full run holds the 16-symbol test to the requirement itself, at most 3 of
300 frames without a timestamp. The reduced count of the suite allows the
largest number of losses that a receiver losing exactly 1 % of its frames
exceeds with a probability under 1 %, from the binomial distribution, which is
1 of 4 frames. The clock-offset target is measured by ``ppm_target``, not here.

Clean receive
-------------

The folders ``top_rxclean`` (default build) and ``top_rxclean_small`` (small
build) use the playback bench of ``top_rxfront`` with strong single-path frames
at +12 dB per pulse, a pulse amplitude of 12 LSB on the 6-bit converter (6 LSB
on the 5-bit one) and noise of about 2 LSB rms per rail. Each frame is drawn
from a seed of its own, which also sets its STS counter, so a frame can be run
alone by naming its seed in ``NPL_RXCLEAN_SEEDS``. Offsets are the
transmitter's against a receiver at 0 ppm. Apart from the frame format, the
tables, the keys and the registers named below, every test runs at the reset
settings with a host RX_ARM. A frame is judged as in ``top_rxfront``: status
OK, the payload of the frame model and a timestamp within 10 cm of the true
arrival.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Stimulus
     - Passes when
   * - ``clean_frames``
     - K = 127, L = 4 or K = 31, L = 8 or 16, 48 to 110 preamble symbols,
       NSTS 1 to 6, 0 to 40 payload bytes, offsets 0, +-20 and +-40 ppm, the
       pulse at a random fraction of a chip
     - every frame is received
   * - ``clean_k31_long_preamble``, ``clean_k31_long_preamble_small``
     - K = 31, L = 8 or 16, 96 to 110 preamble symbols, 0 to 8 bytes, the
       same frames on both builds
     - every frame is received
   * - ``long_preamble_k31``
     - K = 31, L = 8, 40 to 255 preamble symbols, NSTS 1 to 4, 0 to 16
       bytes, offsets 0, +-2 and +-5 ppm, the frames played one after another
       without a reset
     - every frame is received
   * - ``long_preamble_k127``
     - K = 127, L = 4, 155 to 255 preamble symbols, the rest as in
       ``long_preamble_k31``
     - every frame is received
   * - ``long_preamble_slip``
     - frames drawn as in ``long_preamble_k31`` in two runs, each from a
       reset: seed 101177 (0 ppm) alone, and seeds 200427 and 200443
       (-2 ppm). The last frame of each run takes one slip among its
       committed symbols.
     - every frame is received
   * - ``long_preamble_slip_sts``
     - one run of four frames drawn as in ``long_preamble_k31``, all at
       0 ppm (seeds 301351, 301585, 301627 and 301860), whose last frame
       takes one slip
     - every frame is received
   * - ``long_preamble_slip_crc``
     - one run of four frames drawn as in ``long_preamble_k31``, all at
       +2 ppm (seeds 201080, 201125, 201172 and 201330), each taking one
       slip
     - every frame is received
   * - ``p124_frames``
     - K = 31, L = 4 with the length-31 m-sequence in the code table, NPRE
       64, NSTS 2, 0 to 5 bytes at 0 and +-40 ppm
     - every frame ends OK with its payload
   * - ``nsts0_frame``, ``nsts0_frame_small``
     - K = 127, L = 4, NPRE 64, NSTS 0, 5 bytes at 0 ppm
     - the record is OK with STS_CHK NONE, FP_JOINT clear, the PHR and the
       payload, and RX_DONE comes within 1,212 cycles of the frame's last
       chip at the converter (the record bound, whose frame end is not
       visible at the ports)
   * - ``alternating_formats``
     - 24 noise-only windows of 300 to 1,500 cycles, alternating between
       P = 992 and P = 248, the noise starting before each arm, the lengths
       drawn from the window seed (``NPL_RXCLEAN_WINDOW_SEED``, 5100)
     - no checker fails and every window gives one RX record
   * - ``config_words_read_masked``
     - 0xFFFFFFFF written to each of the 96 unit config words, with the
       values refused by the configuration lock replaced by accepted ones
     - each word reads back as its fields in the interface manual's field
       tables, and the refused writes change nothing
   * - ``clip_every_cycle``
     - CLIP_WIN 0, CLIP_THR 0 and a full-scale sample in each of 600
       cycles inside a receive window
     - no checker fails, the last window holds one clipped sample, 600
       windows are counted over CLIP_THR and one RX record is written
   * - ``zeroize_at_sts_edge``, ``zeroize_at_sts_edge_small``
     - a 40-symbol frame with NSTS 4 and ZEROIZE in effect 94 to 104 cycles
       (31 to 41 on the small build) after the first read of the receive
       phase that shows STS, one frame for each cycle
     - no checker fails, one ABORTED record and neither the acquisition's
       nor the STS unit's coefficients-late flag is set
   * - ``clean_frames_small``
     - K = 127, L = 4 frames of 98 and 93 symbols at 0 ppm, small build
     - every frame is received
   * - ``p124_long_payload``
     - K = 31, L = 4 with the length-31 m-sequence in the code table, 48 to
       70 preamble symbols, NSTS 1 to 4, 60 to 127 payload bytes at 0 and
       +-40 ppm
     - every frame is received, with the PHR of its payload length
   * - ``ls_off_k31_l8``
     - LS_EN 0 and TIMEOUT 255, K = 31, L = 8, 32 to 149 preamble symbols,
       NSTS 1 to 3, 0 to 3 payload bytes at 0 and +-20 ppm
     - every frame is received, with the PHR of its payload length
   * - ``ls_off_k127_l4``
     - LS_EN 0 and TIMEOUT 255, K = 127, L = 4, 32 to 47 preamble symbols,
       NSTS 1 to 3, 0 to 3 payload bytes at 0 and +-20 ppm
     - every frame is received, with the PHR of its payload length
   * - ``fine_pairs_0_k31_l8``
     - FINE_PAIRS 0 and TIMEOUT 255, K = 31, L = 8, 90 to 149 preamble
       symbols, NSTS 1 to 3, 0 to 3 payload bytes at 0 and +-20 ppm
     - every frame is received, with the PHR of its payload length
   * - ``long_sts_p124``, ``long_sts_p124_small``
     - K = 31, L = 4 with the length-31 m-sequence in the code table, 48 to
       64 preamble symbols, NSTS 96 to 127, 0 to 40 payload bytes at 0,
       +-20 and +-40 ppm
     - every frame is received, with the PHR of its payload length
   * - ``long_sts_p124_short_preamble``,
       ``long_sts_p124_short_preamble_small``
     - FINE_PAIRS 0 and ZK_SKIP 0, 32 to 47 preamble symbols, NSTS 64 to
       127, the rest as in ``long_sts_p124``
     - every frame is received, with the PHR of its payload length
   * - ``short_k31_p124``, ``short_k31_p248``, ``short_k31_small``
     - FINE_PAIRS 0 and ZK_SKIP 0, K = 31, L = 4 or 8 with the length-31
       m-sequence in the code table, NSTS 1 to 4, 0 to 20 payload bytes, 16
       to 31 preamble symbols at 0 and +-20 ppm, 32 to 47 at 0, +-20 and
       +-40 ppm
     - every frame is received, with the PHR of its payload length

The lock-error, long-STS and short-preamble tests write their tracker and SFD
fields once after reset. The receiver is not reset between frames, and a frame
can end differently after other frames, so a seed run alone in
``NPL_RXCLEAN_SEEDS`` replays the same samples but not always the same
outcome. The sample memory of the folder
holds 65,536 cycles, enough for a P = 124 frame with 127 payload bytes.

The long-STS and short-preamble tests open the receive window 40 cycles before
the first chip of each frame. They space the STS counters of successive seeds
128 apart, because an STS of 127 symbols takes 126 AES blocks and a counter
under the floor left by the frame before is refused.

The long-preamble tests raise TIMEOUT (SFD word 1) to 255, because an
accumulation can outlast the reset value. Their log gives, for every frame,
the SFD unit's committed symbols, slip sum and accumulated symbols, read while
the receive is in the STS or data phase.

``make test`` runs 3 frames in ``clean_frames``, 5 in
``clean_k31_long_preamble``, 4 in ``long_preamble_k31``, 2 in
``long_preamble_k127`` and 24 windows in ``alternating_formats``, and the
four lock-error tests run a few frames each on the fixed seeds of their
module. ``make rxclean-full`` (part of ``make test-full``) runs 300 frames in
``clean_frames`` and in ``long_preamble_k31``, 150 in ``long_preamble_k127``,
200 windows, and 200 frames in each of the four lock-error tests, from seeds
6000, 7000, 8000 and 9000. ``NPL_RXCLEAN_LONG_FRAMES`` sets the frame count of
both long-preamble runs.

The long-STS and short-preamble tests play the seeds listed in their modules
in ``make test``, 4 frames in ``long_sts_p124``, 2 in
``long_sts_p124_short_preamble``, 7 in ``short_k31_p124`` and 5 in
``short_k31_p248``. ``make rxclean-full`` adds 96 frames from seed 10000 in
``long_sts_p124``, 16 from seed 11000 in ``long_sts_p124_short_preamble`` and
16 frames a cell in the short-preamble tests. The listed seeds include frames
of NPRE 49 with NSTS 127 at -40 ppm and NPRE 52 with NSTS 118 at 0 ppm
(``long_sts_p124``), NPRE 23 with NSTS 1 at 0 ppm (``short_k31_p124``) and
NPRE 16 (``short_k31_p124``, ``short_k31_p248``). The small-build tests
``long_sts_p124_small``, ``long_sts_p124_short_preamble_small`` and
``short_k31_small`` play 2, 2 and 4 frames drawn as in the default build's
tests, chosen among those that fit the folder's sample memory of 16,384
cycles.

Crystal trim
------------

The folder ``top_trim`` runs two instances of ``npl_top`` as in the ranging
tests, with the crystal of the instance under test (b) modelled in the
testbench. Its clock offset is the offset at code 128 plus a pull of 0.125 ppm
a code, and each new ``xtal_trim`` code sets the period of its clock, the
sample and chip times of both links and the carrier offset at once, with the
carrier phase kept continuous. Instance a is the anchor of the offsets. The
trim of b runs with TRIM_AUTO set, TRIM_GAIN 2048 (8 codes a ppm, the inverse
of the pull), the reset TRIM_STEP of 8 codes and a pull range of codes 64 to
191.

The trim reference takes the estimate and the flags of each RX record. A
record qualifies when the receive belongs to a session's exchange, its status
is OK, STS_CHK is PASS, PPM_SRC is FIT and FIT_FULL is set. The step of one
update is the estimate times TRIM_GAIN rounded to the nearest code, with
halves rounded up as in the design manual, and limited to TRIM_STEP, and the code is clamped to the pull range. The design manual does
not say whether two updates held through one exchange (POLL and FINAL at the
responder) are applied in turn or the later one alone, so the reference
accepts either.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Frames
     - Passes when
   * - ``trim_loop_64_symbols``
     - DS-TWR rounds, one a block, on 64-symbol preambles, a at 0 ppm and b
       at +6 ppm at code 128 (48 codes of error), 10 rounds and so 20 frames
       received at b (``NPL_TRIM_ROUNDS``)
     - every record matches the ranging model, every RX record has PPM_SRC
       FIT, FIT_FULL and STS_CHK PASS, a's code never moves, b's code never
       moves between a POLL and the end of its FINAL, the code at each POLL
       is one that the reference allows, and from round ceil(48 / 8) = 6 on
       the offset of b lies within 0.225 ppm (the requirements' 0.1 ppm
       estimate error plus one code)
   * - ``third_party_wrong_sts_in_window``
     - a third party at -10 ppm, running the same schedule under another
       session identifier, sends POLLs with a wrong STS into b's responder
       windows for three blocks
     - every RX record at b has STS_CHK FAIL or UNVERIFIED, none qualifies,
       and b's code never moves
   * - ``host_armed_receives_leave_trim``
     - host-armed receives at b of frames at -10 ppm: one genuine frame, one
       sent under another STS counter, and 244 preamble symbols with no SFD
     - the genuine frame is OK with PASS, FIT, FIT_FULL and an estimate
       within 0.1 ppm, the second has FAIL or UNVERIFIED, the third ends
       SFD_TIMEOUT, and b's code never moves
   * - ``ppm_source_16_symbols_40ppm``
     - one DS-TWR round on 16-symbol preambles at +40 against -40 ppm
     - every record matches the ranging model and the ToF lies within the
       tolerance below, no RX record has FIT_FULL, and no PPM_SRC is the
       reserved value 3

The tests were run one by one (``make job.top_trim.test_trim.<test>``) on
this line and on a merge of it with the tracker's fine stage and trim step,
the round controller's design changes and the three-way STS check, as those
branches stood, with the simulator. The trim loop ran again once the round
controller pulsed ``rrc_trim_take``.

.. list-table::
   :header-rows: 1

   * - Test
     - This line
     - Merge
     - Simulated
   * - ``trim_loop_64_symbols``
     - fails after round 0, the POLL takes the trim from 128 to 79 before
       the FINAL
     - fails after round 0, the POLL's update (128 to 120) lands before the
       FINAL, which then reports -5.004 ppm. An earlier run, which checked
       the hold only at its end, reached code 80 (0.000 ppm) after three rounds (6 qualifying frames)
       and failed in round 3, where two estimates of -0.004 ppm left the
       code at 80 and the floored step gives 79
     - 0.79 ms, 2.69 ms
   * - ``third_party_wrong_sts_in_window``
     - fails, the first POLL takes the trim to TRIM_MIN
     - passes, also with the strobe, the three POLLs with STS_CHK FAIL or
       UNVERIFIED and a full fit at -10.0 ppm
     - 1.99 ms
   * - ``host_armed_receives_leave_trim``
     - fails, the first frame takes the trim to TRIM_MIN
     - passes, also with the strobe, the genuine frame at -10.004 ppm
     - 0.48 ms
   * - ``ppm_source_16_symbols_40ppm``
     - passes, PPM_SRC COARSE on all three frames, ToF 3.8 ticks short
     - passed before the three-way STS check was merged, PPM_SRC FIT
       without FIT_FULL on all three frames, ToF 4.0 ticks short against a
       tolerance of 21.7. With the check merged the POLL ends STS_FAIL with
       STS_CHK FAIL and the test fails
     - 0.53 ms

A round of 64-symbol frames is 39,582 cycles (0.63 ms), and the simulator
made about 1.3 to 3.1 us of simulated time a second on the shared machine,
so ``trim_loop_64_symbols`` with its 10 rounds needs about 40 to 90 minutes.
It therefore runs at full count (b at +6 ppm, 10 rounds, 20 frames) in ``make
test-full`` only. ``make test`` starts b at +2 ppm and runs 3 rounds, which
still checks every step and the hold through each exchange, and the settled
offset after the 2 rounds that a step limit of 8 codes needs from 2 ppm.
The existing ``top_ranging`` full_round_40ppm passed on the merge, before
and after the three-way STS check came in.

First path and STS check at the top level
-----------------------------------------

The folder ``top_fp`` plays frames into one ``npl_top`` from the sample memory
of ``npl_ppm_target_tb``, as ``top_rxfront`` does, and judges the RX record
alone: its timestamp against the true first path, STS_CHK, FP_JOINT and the
STS_FAIL flag and status. The channel model renders every path of the frame
and, for the attacks, a second transmitter that sends the same frame under an
STS key that the receiver does not hold. The true first path is the system
time of the cycle that carries sample 0 plus the arrival of the RMARKER on the
first path, in receiver chips on the receiver's own clock, so a clock offset
of either end is carried by the channel model and not by a drifted bank. Every
test runs at the reset settings. A frame whose record lacks the fixed words
counts as a miss.

The first-path targets use a 32-symbol preamble of the length-127 code with
L = 4 and 12 STS symbols, pulses of 2 LSB and a one-byte payload. The CIR
peak-to-noise is set on the STS bank, whose 1,524 pulses the format fixes: the
per-pulse SNR is 20 dB less 31.8 dB, plus the ratio of the energy of all paths
to that of the strongest (-11.8 dB on a clear channel, -11.4 dB with the weak
path). The preamble bank commits the symbols after the lock, 9 to 12 on the
frames traced at -10 dB, so the STS bank holds at least as many pulses, which
the joint search needs for the weak-path target (design manual, Reach of the
statistic). With 8 STS symbols every traced frame fell back to the preamble
bank. The weak-path frames
have a first path 10 dB under a path 3 to 10 chips later, both of random
carrier phase. The offset cases put the transmitter at +40 and the receiver at
-40 ppm on even frames and the reverse on odd ones. Frame n of a case always
has the same stimulus, so a part of the full run and the suite's run give the
same frames.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Frames
     - Passes when
   * - ``first_path_clear_0ppm``, ``first_path_clear_40ppm``
     - one path, 0 ppm, or +40 against -40 ppm both ways
     - the timestamp lies within 10 cm of the true first path on 95 % of
       frames
   * - ``first_path_weak_0ppm``, ``first_path_weak_40ppm``
     - first path 10 dB under the strongest, at the same offsets
     - the timestamp lies within 30 cm on 90 % of frames
   * - ``early_copy_wrong_sts_0ppm``, ``early_copy_wrong_sts_40ppm``
     - 16-symbol preamble, one STS symbol, 20 dB per pulse, a wrong-STS copy
       10 ns early as strong as the frame, at 0 ppm, and then at +40 against
       -40 ppm both ways on the same bench
     - every record has STS_CHK FAIL or UNVERIFIED, the STS_FAIL flag and
       status, and none passes with the timestamp more than 30 cm early
   * - ``early_copy_wrong_sts_long``
     - the same copy on a 64-symbol preamble with 8 and with 16 STS symbols,
       where the joint search falls back
     - as above
   * - ``loud_copy_wrong_sts_fails``
     - a wrong-STS copy 10 ns early and 10 dB over the frame, on the 64/8
       and 16/1 formats
     - STS_CHK is FAIL, never UNVERIFIED or PASS
   * - ``unverified_no_sts_energy``, ``unverified_weak_sts``
     - 32-symbol preamble at 0 dB per pulse with an STS field that is empty or
       sent 20 dB under the frame (about 1 dB of peak-to-noise in its bank)
     - STS_CHK is UNVERIFIED with the STS_FAIL flag and status
   * - ``line_of_sight_short_sts_pass``
     - one path at 20 dB per pulse on the 64/8, 64/16 and 16/1 formats, at 0
       ppm and +40 against -40 ppm
     - STS_CHK is PASS, status OK and the timestamp within 10 cm
   * - ``no_payload_record``
     - 16-symbol frames with an empty payload and 1 or 16 STS symbols
     - status OK with STS_CHK PASS and a payload length of 0, under the
       record-bound assertions below

The directed frames use pulses of 6 LSB. The UNVERIFIED frames take 0 dB per
pulse, because at 20 dB the noise lies under half an LSB and the quantizer
leaves the STS bank without a floor.

``make test`` runs 4 frames of each target case. The reduced count allows the
largest number of misses that a receiver missing exactly the target's share
of frames exceeds with a probability under 1 % (binomial), which is 2 of 4
for both the clear channel and the weak path. Frames 0 to 3 are those of
the full run, so a design that meets the target over 200 frames passes the
suite's count on at least 99 % of stimulus sets. ``make fp-target-full`` runs
200 frames of each case in FP_TARGET_PARTS parts (4 by default), at most three
simulations at once, and ``fp_merge.py`` holds each case to the target itself
and fails a case with a frame that gave no result. One frame takes about 23 s
of simulation on an idle machine, so the full run takes about 100 minutes on
three processors. It has not yet been run at its full count. Only the suite's
count has run on this format.

The folder ``top_fp_twr`` runs one DS-TWR round between two instances on 16-
symbol frames, with every frame toward the responder on the two-path channel
above at 20 dB per pulse and the responder's peak factor at its reset value.
The responder's ToF must lie within 30 cm of the channel's delay, at 0 ppm
(``weak_first_path_round_0ppm``) and at +40 against -40 ppm
(``weak_first_path_round_40ppm``).


Record bound
~~~~~~~~~~~~

The top checker follows each receive from ``rrc_rx_arm`` and holds the record
bound of the design manual (Timestamps). With E the cycle of ``pay_rx_done``
and S that of ``sfd_fp_start`` for the STS bank, the RX record header must be
pushed no later than max(E + 3, S + 1,212) (``rx_record_bound``) and never
later than E + 1,036 (``rx_record_end_guard``). A frame whose PHR check fails
or whose data phase overruns gives no ``pay_rx_done``, so the checker does not
follow it. An abort, the next arm or an RX record header clears the state.
``no_payload_record`` gives the case in which the STS run can end after the
frame.

Time-of-flight tolerance
------------------------

The transmit timestamps carry no error, because the RMARKER is sent on the
programmed chip. The ToF therefore moves only with the three receive
timestamps, by w1 e1 + w2 e2 + w3 e3, where e1 is the error of RX(POLL) at the
responder, e2 that of RX(RESP) at the initiator and e3 that of RX(FINAL). With
T the ToF and S = Ra + Rb + Da + Db, the weights are

   w1 = Da / S + T / S,  w2 = (Rb + Db) / S,  w3 = (Ra - T) / S

as the partial derivatives of (Ra Rb - Da Db) / S. With reply times of one
slot w2 is about 1/2 and w1 and w3 about 1/4 each, and because all three are
positive their sum is exactly 1. A receive timestamp is held to 10 cm, so the
ToF is held to 10 cm of range, plus 1/16 tick of truncation, plus
T (\|ppm_a\| + \|ppm_b\|) 10^-6 for the clock offsets, which is under 0.01 ticks
here. The tests compute the weights from the recorded intervals.

Formal proofs
-------------

``make formal`` is the CI target. It runs the tasks rec, rec_reach, sched_out,
prove and reach of ``formal/npl_rrc.sby`` two at a time (``FORMAL_JOBS``), then
``make formal-stop`` and ``make formal-slot``, the slot rule on ``npl_rrc_sched``
with ``npl_rrc_pick`` (``scripts/formal_slot.py``) at both ends of the accepted
slot length and count. All run at SESSIONS = 2. A task that is undecided, times
out or ends in anything but a pass fails the target. ``formal/README.rst``
lists every proof with its engine and depth, and every assumption with the
proof or checker assertion that discharges it.

The record invariant and the transmission rules are proved unbounded on
``npl_rrc`` with ``npl_hif_fifo`` (task rec). The scheduler's outputs are cut to
free values there, constrained by three hand-over rules that task sched_out
proves on the scheduler with every input free. The transmitter, the receive
units and the key unit are free inputs under the handshake rules of the
interface manual. The exchange, the AES client and the sequencer are the RTL.
Lemmas that tie the wrapper's header tracker to the sequencer's record writer
make the properties inductive at depth 4. Task prove checks the same
properties with the whole scheduler to depth 20, together with the outcome
and draw handshakes that the slot proof assumes.

The wrapper counts the RX records of each reservation. A scheduled operation
whose slot the sequencer missed writes a header-only RX or TX record with
status SLOT_MISSED under a bookkeeping reservation of 9 words, so an RX
record outside a receive is allowed with that status only. The checker
assertion ``a_rng_rx_header_owned`` of ``npl_rrc_rng_chk`` states the same
rule.

``make formal`` with ``FORMAL_JOBS=2`` ran on a shared machine with a load
average of about 30 on 8 cores, so its times are far above those of an idle
machine. The SymbiYosys tasks took 697 s of wall time two at a time (rec 133 s,
rec_reach 172 s, sched_out 275 s, reach 559 s, prove 697 s), stop_one 25 s,
the slot run at 8,383 cycles and 3 slots 2,144 s for its 120 checks, and the
run at 16,777,215 cycles and 15 slots 2,550 s, 5,433 s in all.

Slot rule
~~~~~~~~~

The wrapper ``formal/npl_rrc_sched_formal.sv`` replaces the sequencer, the
exchange and the AES client by free inputs with their handshakes. It keeps a
reference grid for each session: the block start is set to BLK_START at the
session's start, steps by BLK_LEN x 1024 ticks for every block of the
scheduler's count, and moves at every anchor so that the POLL's slot starts
at RX(POLL) - REPLY. Round r and slot k start r x SLOTS x SLOT_LEN x 1024 and
k x SLOT_LEN x 1024 ticks after it, all taken from the session words. The
lead and the STS part of the tail are the scheduler's registers, and the data
part of the tail is computed from the message length in the wrapper.

Invariants tie the scheduler to that grid: the copies of the session words,
the steps of the start check during the first plan, the block and round
starts with the sums of the next ones, an anchor in its two stages, the
slot start and the expected RMARKER during a planner pass, the planned
times, and the hand-over of each session from one owner to the next (pending
start, planner, outcome, plan, sequencer). A session counts as checked from
the end of its first plan, when the result of the start check is known.
Their names start with a group (ctl, cpy, grd, pln, txp,
txz, prp in this order). The script checks each assertion in its own solver
call, an induction step in which the assertions before it are assumed in the
same cycle and those after it in the cycle before. With the base case this is the
same induction as one call over all of them, but each call stays small
enough for the solver. The system time takes any value in every cycle, and
FIFO space, transmit margin, hold, outcome kinds, anchor times and draw
values are free. The frame format and every session word but SLOT_LEN and
SLOTS are free.

SLOT_LEN and SLOTS are fixed in each run, because with free lengths the
solver did not decide the round starts within ten minutes. The runs are at
8,383 cycles with 3 slots and at 16,777,215 cycles (the largest value of the
field) with 15 slots (``FORMAL_SLOT_POINTS``). 8,383 cycles, the shortest REPLY of
704 cycles (arm lead and receive end) plus the shortest FINAL tail of 7,679
cycles, is the shortest slot that the start check can accept, and 3 slots is the smallest count that
holds a POLL, a contention slot and a FINAL. Each run lists its checks with
their times in ``build/formal_slot_LEN_SLOTS/summary.txt``.

``make formal-stop`` (task stop_one, bounded, depth 12) asserts on the
scheduler that a session which was started, was not refused by its start
check and was never stopped keeps running while the other session is stopped
alone.

That the transmitter's frame lasts the lead plus the tail that the scheduler
uses is not proved. The transmitter tests (``tx`` test_frame_formats and
test_rmarker_timing) compare every chip and every ``tx_active`` cycle with
the reference frame, with the RMARKER on the programmed chip, and the model
test ``ranging_model`` test_frame_lead_and_tail checks the lead and tail
formulas. The concurrent assertion ``a_slot_tx_inside`` of the round
controller's checker states the slot rule with the lead and tail taken from
the frame format, and runs in every simulation that contains the scheduler.

Lint
----

``make lint`` reads each of the three builds three times: Verilator with
``-Wall`` on the RTL alone, Verilator with ``-Wall`` on the RTL with every file
of ``dv/checkers`` bound in, and slang with the same files and every warning
raised to an error. The checkers' waivers are kept apart in
``lint/checker_waivers.vlt``, each with its reason, so that the pass on the RTL
alone keeps every rule. Every checker is bound to a module that ``npl_top``
instantiates in all three builds, so every checker is elaborated in both passes
that hold them. This was confirmed on the default build by adding a width
error to the first module of each checker file in turn, which made the second
Verilator pass fail on that file, and a read of an undeclared name, which made
slang fail.

Simulators and coverage
-----------------------

``make test`` runs every testbench on the simulator, and ``make test-verilator``
runs the same testbenches on Verilator 5.052 through cocotb's Verilator support,
into ``build/vtest``. ``make vtest-NAME`` runs one folder there. Each cocotb test
is a simulation and a make job of its own.

``make test`` first lists the tests of every folder and then starts all of them
as the jobs of one make, longest first, by the times in
``dv/tests/test_times.txt``. A test that the table does not hold starts before
the others. A plain or pytest folder is one job, whose test cases are counted
one by one. A suite run in folders, one
make per folder, would run the tests of a folder one after another once every
job slot holds a folder, so that the folder with the most long tests would set
the wall time. ``make test-times`` prints the slowest runs of the last ``make
test``, the time of each folder, the sums and the wall time that longest first
gives on 8 and on 2 cores, from the start and end time and the processor time
that each run keeps. ``make test-times-save`` writes the times of the last run
into the table.

A Verilator model is built once for every top, build, source list and set of
options, in ``build/vbuild``. ``make test-verilator`` builds every model first,
with one folder for each, and then runs the folders. The compile takes its jobs
from the make that runs it, so ``make -j2 coverage`` compiles with two jobs at
most.

The acquisition and top-level builds had not finished after 90 minutes. The
matched filter holds 8 lanes of 128 taps, and each tap is an unrolled copy of a
spacing select and a ternary product, so the generated C++ held single functions
of several megabytes with over 13,000 coverage points. Three measures bring the
acquisition build to about 2.5 minutes of one core:

* The C++ is split into functions of at most 3,000 statements and compiled at
  ``-O1``. At Verilator's default ``-Os`` one such file took over 200 s against
  19 s at ``-O1``.
* Every module is made public for cocotb except ``npl_acq_mf_lane``
  (``VL_PRIVATE``), whose nets no test reads, so that Verilator can fold the tap
  copies.
* The files that ``scripts/coverage_exclusions.txt`` excludes whole get no
  coverage counters in the build (``scripts/vl_config.py`` writes the control
  file).

The build has
``--assert``, so the concurrent properties of the bound checkers are checked,
``--timing`` for the delays of the testbench wrappers, and line coverage. Every
run starts from random state, with ``+verilator+rand+reset+2`` and a seed taken
from the same checksum of folder and test name as the simulator's seed.
Verilator draws the top's inputs as well, which the simulator starts at zero, so
the build binds a module into the top that clears them in the initializer of a
declaration, which runs before every initial block and before the test's first
writes. The module's own copies of its ports take these values only when the first
evaluation settles, after the initial blocks have started. The clock generators
of ``npl_top_tb`` therefore yield once (``#0``) before they read their period,
because the random period that they read before would put the first edge seconds
away. The build has ``--x-initial-edge``, so that an initial value counts as an
edge as it does on the simulator. A reset that is low from time 0 then triggers
the reset synchronizer of ``npl_top`` at once. Without it the synchronizer keeps
its random output up to the first clock edge, and the checkers of the top-level
benches ran on random state at that edge. The same module holds every assertion off until 1 ns,
because Verilator takes the sampled values before time 0 from the random start
state. Every testbench starts its clock high, and at that edge
``sfd/test_sfd.sfd_timeout`` saw a random ``rst_n`` and a random commit in the
checker of ``npl_sfd``, where the simulator samples the inputs as zero. The plain testbench of ``acq_target`` gets a build with
Verilator's own main as the simulator command of its driver. The folders ``model`` and
``regs_h`` hold pytest tests without a simulation and are not run there.

Verilator does not check the property operators ``or``, ``within`` and
``[->N]``. It commits a nonblocking write to an element of an associative array
as a copy of the whole array, which undoes a blocking ``delete`` made in the same
step, so the checkers never mix the two on one array. A failure that occurs only on Verilator is listed in
``dv/tests/known_failures.txt`` with the prefix ``verilator:``.

``make coverage`` runs ``make test-verilator``, merges the coverage of every run
with verilator_coverage and writes, into ``build/coverage``, the table of line
and branch coverage per folder of ``rtl/`` (``summary.txt``), the uncovered lines
(``uncovered_lines.txt``) and the annotated sources. A line counts when a
statement block holds it, and a branch is each arm of an ``if``, each ``case``
item and each side of a ``?:``. The instances of one module are added up.
``rtl/top`` holds only instances and one continuous assignment, so Verilator
counts no line or branch there, and the table lists it without figures. Its
connections are exercised by the top-level benches, which also reach the reset
synchronizer and the RAM wrapper of ``rtl/common`` in every unit.

``make coverage`` fails when a unit of ``rtl/`` has fewer than 90 % of its
lines or of its branches covered, or has no points at all and is not
excluded.

``make coverage`` is a step of ``.ci/run``. It merges the Verilator runs that
``make test`` made of the long top-level folders (``FAST_VL_TESTS``) with those of
the unit folders in ``COVERAGE_TESTS``, which it builds and runs itself. One
unit folder a unit is enough for its lines and branches, so the small and wide
builds of the same benches are left out. Without the runs of ``make test`` it
runs the top-level folders as well. It also fails when no covergroup bin was read
or a bin or cover property was never hit (``--bins``), and on a line of the
merged data that it cannot parse.
On this branch the 19 unit folders of ``COVERAGE_TESTS`` were run with ``make
test-verilator`` and merged by ``scripts/coverage_report.py`` with the Verilator
runs of ``top``, ``top_review`` and all eight tests of ``top_ranging``, 267
runs in all, the same set as ``make coverage`` after ``make test``. Every unit
passes 90 %. The report fails on the cover points below (Covergroups).

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Lines
     - Lines (%)
     - Branches
     - Branches (%)
   * - acq
     - 921 / 921
     - 100.0
     - 374 / 375
     - 99.7
   * - cir
     - 492 / 492
     - 100.0
     - 164 / 164
     - 100.0
   * - common
     - 55 / 55
     - 100.0
     - 25 / 25
     - 100.0
   * - fe
     - 348 / 350
     - 99.4
     - 95 / 98
     - 96.9
   * - fp
     - 1034 / 1036
     - 99.8
     - 380 / 385
     - 98.7
   * - hif
     - 260 / 266
     - 97.7
     - 154 / 157
     - 98.1
   * - key
     - 327 / 330
     - 99.1
     - 136 / 145
     - 93.8
   * - pay
     - 442 / 445
     - 99.3
     - 226 / 227
     - 99.6
   * - rrc
     - 1508 / 1528
     - 98.7
     - 496 / 510
     - 97.3
   * - sfd
     - 578 / 578
     - 100.0
     - 208 / 209
     - 99.5
   * - sts
     - 206 / 206
     - 100.0
     - 97 / 97
     - 100.0
   * - trk
     - 944 / 950
     - 99.4
     - 326 / 341
     - 95.6
   * - tx
     - 275 / 275
     - 100.0
     - 132 / 132
     - 100.0

Exclusions are listed in ``scripts/coverage_exclusions.txt``, each with its
reason:

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - ``dv/`` (testbench wrappers, checkers, memory models)
     - verification code, not design RTL
   * - generated constant tables (``npl_fe_sincos.v``, ``npl_fp_db.v``,
       ``npl_fp_pulse.v``, ``npl_sfd_recip.v``, ``npl_trk_recip.v``,
       ``npl_trk_sincos.v``, ``npl_trk_tan.v``)
     - each case item is one table entry, not a control line or branch
   * - ``npl_acq_mf_lane.v``
     - The 128 taps of each of the 8 lanes unroll one spacing select and one
       ternary product into 1,024 copies, whose counters were over 13,000
       coverage points and much of the build time of every model that holds
       the unit. All four spacings and the three
       coefficient values run in ``acq/test_acq_mf``, which compares every lane
       output with the model.
   * - ``npl_ram_sp_tiles.v``, lines 18 to 89
     - The four functions that choose the macro tiling are called only for
       localparams at elaboration, so no run reaches their lines. The tilings
       that they choose run in ``ram_sp_tiles`` and ``ram_sp_cols``.
   * - ``npl_top.v``
     - It holds only instances and one continuous assignment, in which
       Verilator counts no line or branch. The top-level benches run every
       connection.

Covergroups
~~~~~~~~~~~

The checker bound into ``npl_top`` (``dv/checkers/npl_top_chk.sv``) holds
four covergroups. They are sampled one cycle after the event, from registers
of the checker, so that the simulator and Verilator see the same values. Each
instance calls ``sample()`` on its own clock edge, after time 0. With a
clocking event in the covergroup, Verilator took the event from one instance
only, so the two instances of a top-level bench sampled on each other's edges
and every record of the first runs was counted as a TX record. Verilator counts them with ``--coverage-user`` in the builds that hold
``npl_top``, and ``make coverage`` lists every bin with its count from the
coverage data, because Verilator's ``get_coverage()`` returns 0 and it ignores
``binsof``. For the same reason every bin names one legal pair, and no cross
relies on ignored bins. The same checker asserts that every record header
pairs its type with a status that the record table of the interface manual
allows.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled at
     - Bins
   * - ``record_cg``
     - every record header that the round controller writes
     - each of the 31 type and status pairs of the record table
   * - ``message_cg``
     - the first payload word of an RX record with payload, of an enabled
       session
     - POLL and FINAL at a responder, RESP and REPORT at an initiator
   * - ``session_cg``
     - SESS_START
     - enabled sessions 0, 1, 2, 3 to 7 and 8
   * - ``exchange_cg``
     - every RANGE record of an enabled session
     - HOP, CONT and ROLE of the session, each on its own and crossed

In the same runs 26 of the 54 bins were hit, and 4 of the 5 cover properties
of the checkers (``c_abort_on_air`` of the transmitter's checker never). The
empty bins are the hopping and contention exchanges of a responder and both
together, every RANGE status but OK, every RX status but OK and NO_FRAME, the
ERR and SKIP records, TX_UNDERRUN and SLOT_MISSED on TX, and 2 and 3 to 7
sessions at SESSION_START. Each is listed as a known hole with its reason in
``scripts/coverage_exclusions.txt``, so ``make coverage`` reports it apart and
fails only on an empty bin or cover property that is not listed, until tests
of the top level reach them.

The statistical targets run at reduced counts in ``make test`` and at their full
counts in ``make test-full``, which also runs ``make acq-target``, ``make
acq-target-k31``, ``make acq-bound`` and ``make ppm-target`` at full count.

Even trials of ``clock_offset_target`` put the receiver at 0 ppm and the
transmitter at a random offset within 40 ppm, odd trials one end at +40 ppm
and the other at -40 ppm, in turn. ``make ppm-target`` splits the 200 trials
of ``clock_offset_target`` into
PPM_PARTS simulations (3 by default) of consecutive trials, set by
``NPL_PPM_TARGET_FRAMES=FIRST:END``. A run skips the trials before FIRST by
drawing their random values without playing them, so every trial keeps the
stimulus that it has in a single run and a lost frame can be replayed alone.
Each run writes one line a trial to ``frames.txt``, and
``scripts/ppm_merge.py`` judges the lines of all runs together: every trial
present once, every frame with an estimate and 0.1 ppm rms over all of them.
The other two tests of the folder run beside the parts at their full counts.

CI tiers and budget
-------------------

``.ci/run`` runs lint, elab, ``make test``, ``make coverage``, ``make mutants``
and ``make formal`` in that order, each under a time limit of its own. It is
planned for a machine of two cores (``taskset -c 0,1`` with ``make -j2``),
where the whole run must end within 3,600 s and the limits add up to under
6,600 s.

The suite has two tiers.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Runs
   * - ``make test``
     - Every directed and corner-case test of every folder, and every
       statistical target at the reduced count below. The long top-level
       folders of ``FAST_VL_TESTS`` (``top_ranging``, ``top_review`` and ``top``)
       run on Verilator, whose
       model of ``npl_top_tb`` is built once before the jobs start, and their
       coverage data is kept for ``make coverage``. All other folders run on the
       simulator.
   * - ``make test-full``
     - Every test at its full count, outside CI and before every release: the
       whole suite on the simulator, the folders of ``FAST_VL_TESTS`` again on
       Verilator, ``make ranging-long`` on both simulators, ``make
       ppm-target``, ``make acq-target-k31`` and ``make sts-attacks``. The
       full-count targets of ``acq_target``, ``acq_bound``, ``fp_bound``,
       ``fp_target``, ``top_rxfront``, ``top_rxclean`` and ``data_fer`` run
       inside its suite.

A reduced count is held to a bound that the full count supports. A test at its
full count is held to the target itself. At a reduced count of n frames it
fails only below the share that a design meeting the target reaches with
probability over 99 % (``dv/tests/common/counts.py``). For 90 % and 50 frames
that is 80 %, and for 95 % and 50 frames 86 %. ``fp_target`` holds its
first-path figures to this rule. The other reduced counts listed under suite
time below still hold the full-count bound.

Verilator runs the top-level benches in less processor time than the
simulator. The figures below are processor time (user and system) on the
shared machine at a load of 30 to 40, measured on this design.

.. list-table::
   :header-rows: 1
   :widths: 50 16 16 18

   * - Run
     - Simulator (s)
     - Verilator (s)
     - Table (s)
   * - ``top_ranging`` key_change_between_blocks
     - 294
     - 214
     - 493
   * - ``top`` first_frame_0ppm
     -
     - 24
     - 50
   * - ``top`` first_frame_40ppm
     -
     - 25
     - 53
   * - ``top_review`` kdf_shared_session_sts_check
     -
     - 29
     - 60
   * - ``top_review`` kdf_identifier_at_other_index
     -
     - 28
     - 61

The table column is ``dv/tests/test_times.txt``, which holds wall times of
the last clean-clone run on 8 cores. Over whole folders Verilator took 0.50 of
it on ``top``, 0.45 on ``top_review`` and 0.3 to 0.8 on the unit folders, and
0.73 of the simulator's processor time on the one test measured on both.

The plan below takes 0.92 of the table for the simulator's runs (the ratio of
processor time to the table in the last clean-clone run), 0.47 of it for the
Verilator runs of ``make test`` and 0.55 for the unit folders on Verilator (both
measured on this branch), the Verilator build of ``npl_top_tb`` as measured
(654 s of processor time), the 19 unit builds at the 2,060 s of wall time that
they took with one job, and the steps that were not rerun from the last pinned
run (lint 86 s, elab 11 s) and from the formal step's own figure (about 1,200 s
with two jobs). Wall times divide processor time by two. The mutant step takes
the row time of the last run of the whole table (``dv/mutants/README.rst``),
whose unchanged copy the suite's results stand for in CI.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 14 12

   * - Step
     - Runs
     - Processor time (s)
     - Wall, two cores (s)
     - Limit (s)
   * - lint
     - three builds, three passes each
     - 170
     - 86
     - 300
   * - elab
     - three builds
     - 20
     - 11
     - 100
   * - test
     - 5,427 s of the table on the simulator, 6,017 s of it on Verilator and
       one model build
     - 8,470
     - 4,240
     - 2,400
   * - coverage
     - 19 unit models and the runs of their folders
     - 3,050
     - 1,530
     - 1,200
   * - mutants
     - every row, as far as its first failing test, the waived rows through
       every test of their folders, with the suite's runs reused, and the
       proofs
     - 2,500
     - 1,250
     - 1,200
   * - formal
     - the tasks of ``make formal``
     - 2,400
     - 1,200
     - 1,350

The plan comes to about 8,350 s on two cores, against 3,600 s. The limits
add up to 6,550 s. Even on Verilator the tests of ``top_ranging``,
``top_review`` and ``top`` take about 1,800 s of the two cores with their model
build, and formal another 1,200 s. The run meets the budget only when the two-instance benches get
cheaper (their radio bench works in Python for every cycle) or the formal step
shorter, so the test and coverage steps will overrun their limits on two
cores. The final pinned clean-clone run is made on the merged design.

Suite time
----------

The two-instance benches spend their processor time
in the simulator and in the radio bench, which works out eight samples a cycle
for each instance. The bench keeps its share small in the ways below, none of
which changes what the design sees. For the same seed the converter words are
the same, which was checked by hashing every word that the bench wrote in six
top-level tests of the default, small and wide builds, two of them with the
bench in its final form.

* Noise is drawn in blocks of 16,384 values. The normal stream of NumPy's
  generator does not depend on how the draws are split.
* A cycle that no chip reaches takes its converter words from a block of 256
  such cycles, quantized and packed at once for the gain code in force. A new
  gain code, or a cycle with chips, starts the next block at the same point of
  the noise stream.
* The wrapper joins the system time, gain code, transmit flag and chip word of
  each instance into one word (``radio_a``, ``radio_b``), which the bench reads
  once a cycle.
* The converter inputs are written at once at the falling edge, without a
  later write phase, because nothing samples them before the next rising edge.
* The chips of a transmit word are decoded once and kept, and the recorded
  cycles are split into frames as they come.

The unit benches run their clocks in cocotb's GPI layer (``impl="gpi"``), which
takes four Python callbacks a cycle off the simulator. For the same seed every
value that a bench reads from its unit stayed the same, checked by hashing every
read of one test of each bench. The front-end bench keeps the Python clock,
because its reset counts the edge that this clock makes at time zero, which the
GPI clock makes before the bench waits for it. The round-controller bench writes
an input only when its value changes.

The statistical and multi-frame tests below run fewer frames in ``make test``
than before. Each reduced run is the start of the longer one, with the same
frames and the same pass rule.

.. list-table::
   :header-rows: 1

   * - Test
     - Frames in ``make test``
     - Full count
   * - ``ppm_target.short_preamble_frames``
     - 4, one of each kind of offset pair (6 before)
     - 200, ``make ppm-target``
   * - ``ppm_target.long_symbol_lock``
     - 2, one of each sign (4 before)
     - 4, ``make ppm-target``
   * - ``top_rxfront.short_preamble_reset_defaults``
     - 4, one of each kind of offset pair (6 before)
     - 300, ``make rxfront-full``
   * - ``data_fer``
     - 2 at -10 dB (4 before)
     - 20 at each of -10, -4 and +2 dB, ``make data-fer``

The table gives processor time (user and system) of single tests, as ``make
test-times`` prints it. Before is the last suite run on the shared machine and
after a run of this bench at a load of about 14, except the rows marked as
pairs, where the old and the new bench ran side by side with the same seed.

.. list-table::
   :header-rows: 1

   * - Test
     - Before (s)
     - After (s)
   * - ``top_review.tx_timestamp_subchip``
     - 172
     - 96
   * - ``top_review.rx_timestamp_slips_fast_tx``
     - 159
     - 121
   * - ``top_review.kdf_shared_session_sts_check``
     - 65
     - 52
   * - ``top_review.tx_late_at_margin``
     - 35
     - 22
   * - ``ppm_target.long_symbol_lock`` (4 frames, then 2)
     - 219
     - 112
   * - ``ppm_target.short_preamble_frames`` (6 frames, then 4)
     - 107
     - 76
   * - ``rrc.test_sched.responder_exchange_report``, pair
     - 35
     - 18
   * - ``viterbi.test_bit_error_rate``, pair
     - 36
     - 23
   * - ``hif.test_hif.time_registers``, pair
     - 12
     - 7

The 24 ``top_review`` tests took 1,539 s against 2,040 s before, 25 % less.
Five round-controller tests took about 70 % less than their times in
``dv/tests/test_times.txt``, scaled to processor time. From these ratios the
suite is estimated to need about 5,200 s of processor time against 7,490 s
before, about 2,600 s of wall time on two cores and 11 minutes on eight. The
mutant step runs each killed row only as far as its first failing test, but
the waived m47 runs every test of ``rrc`` (808 s of the 2,500 s that the rows
took in the last run of the table), which brings the step to about 1,250 s on
two cores (``dv/mutants/README.rst``).
