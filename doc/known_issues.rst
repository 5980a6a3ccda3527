Known issues
============

Every failing test named here is listed in ``dv/tests/known_failures.txt``.
It still runs in ``make test`` and its failure is printed, but it is counted
apart and does not fail the suite. Lines that begin with ``verilator:`` apply
to the Verilator runs only.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The long ranging scenarios (``make ranging-long``) have not all run on
       the final design, and eight_sessions_slow_host has run on Verilator only.
     - eight_sessions_slow_host passed on Verilator (``NPL_RANGING_LONG=1 make
       vtest-top_ranging``, that test alone) in 10.35 ms of simulated time and
       1,593 s of processor time, every exchange of both blocks within its
       tolerance and no overrun. Its run on the simulator was stopped for time.
       The other scenarios were run by name on the design of the last round.
   * - A session across the 2^40 wrap of the system time is tested in the
       round controller's unit bench only (``rrc``
       initiator_rounds_across_time_wrap and
       initiator_exchange_across_time_wrap).
     - The top level reaches the wrap only 17.2 s after reset, because the
       time base cannot be preset from the host.
   * - The slot rule is proved at two points of its range only, SLOT_LEN 8,383
       cycles with 3 slots and 16,777,215 cycles with 15 slots.
     - A proof with the slot length and count free did not finish. The frame
       length of the transmitter against the scheduler's lead and tail is
       tested (``tx`` test_frame_formats and test_rmarker_timing) and neither
       proved nor asserted on the transmitter. The outcome, NEXT-after-anchor
       and draw handshakes are proved to depth 20 and asserted in every
       simulation of the round controller.
   * - Coverage holes: 28 of the 54 covergroup bins of the top checker and
       the cover property ``c_abort_on_air`` of the transmitter's checker
       are never hit by the runs that ``make coverage`` merges. Each is
       listed with its reason in ``scripts/coverage_exclusions.txt``, so
       ``make coverage`` reports them as known holes and fails only on a bin
       or cover property that is not listed. Every unit has 90 % or more of
       its lines and branches.
     - The top-level folders that ``make test`` runs on Verilator give a
       responder no hopping or contention exchange in ``exchange_cg``, no
       RANGE record other than OK, no RX record other than OK and NO_FRAME,
       no ERR or SKIP record, and neither 2 nor 3 to 7 sessions at
       SESSION_START. The figures merge the 19 unit folders, ``top``,
       ``top_review`` and all eight tests of ``top_ranging`` on Verilator, the
       runs that ``make coverage`` merges in CI (the test plan gives the
       table).
   * - A payload underrun is tested at the unit level only.
     - Forcing the payload codec's ready signal at the top level trips that
       unit's own checker.

Targets missed or not shown
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - At P = 124 a clean length-31 preamble at +12 dB per pulse whose
       second filled stored symbol is not evaluated is declared at the third,
       and ``acq_det`` comes 146 cycles after the first chip at the
       acquisition unit, 9 over the strong deadline of a 16-symbol preamble
       (``acq`` short_preamble_strong_p124, ``acq_small``
       small_short_preamble_strong_p124, 1 frame of 6 in each).
     - Stage one moved its window between the first two filled symbols, so
       the early test skips the second, or the evaluator was still busy with
       the candidate before. The evaluation at P = 124 takes 40 cycles
       against a symbol of 15.5.
   * - The early strong test of the length-31 code runs only before NMIN
       stored symbols. A receive whose window opens more than about 5
       symbols before a short preamble is declared by the strong test over
       all symbols, after 6 to 10 stored preamble symbols, or by the normal
       test.
     - A test over the last two symbols at every n needs a second DFT or a
       second read each evaluation, which would double the evaluation time
       at P = 124 and 248.
   * - With the length-31 code the early strong test can declare on the STS
       and data of a frame at 20 dB per pulse (73 against 45 at P = 248 in
       the model).
     - Two stored symbols of that data hold coherent structure at one tap.
   * - With the length-31 code at -15 dB per pulse the accumulation steps do
       not hold the preamble CIR. In the model 29 to 77 % of frames keep
       under half of the CIR against the data (``make test-trk``,
       accumulation_bound), and the single lock phase (FINE_PAIRS 0) leaves
       3 to 17 % with the length-127 code at -15 dB.
     - A length-31 z_k holds about 0 dB of signal against noise at -15 dB, so
       neither the lock nor the fit follows the phase. That SNR lies below
       the reach of the length-31 acquisition as well.
   * - After a 32-symbol length-31 preamble at P = 124 the fit leaves up to
       4.5 mrad a symbol (99th percentile), which turns 127 STS symbols by
       4.7 rad and a 127-byte payload by 9.8 rad.
     - The tracker's steps bound the CIR, not the residual of a short fit.
       The data loop starts from the phase measured on the STS (STS start
       phase), but the STS bank of a long STS after a short length-31
       preamble still loses magnitude to that turn.
   * - ``npl_fp`` takes 322,286 cells (``make synth-fp``), against the
       120,000 of the size plan. By submodule (``make synth-fp-parts``, each
       synthesized alone): the STS run 187,125, of which normalization
       63,991 and one fit 22,688, and the preamble run about 128,000.
     - The size change was not built in this release. The plan, re-reading
       CIR rows for each step, one multiplier set and one fit shared by both
       runs, and a row-at-a-time window and rake scan, is in the design
       manual under Size.
   * - ``npl_fp_joint.v`` is the largest first-path file, at 724 lines, of
       which 535 are logic (blank lines, comments and port declarations not
       counted). The preamble run, the STS run's levels and its picks are in
       modules of their own.
     - The STS run's read order, state machine and fits share one set of row
       counters and were not split further.
   * - ``fp_target`` sts_check_rates at its full count (``make
       fp-target-full``, 100 frames a row, one STS symbol): the 0 dB copy
       passed on 2 of 100 frames and the +10 dB copy on 1, each with the
       first path moved early. Genuine frames were flagged on 2 % clear and
       74 % with the first path 10 dB under the strongest. The suite's 20
       frames pass.
     - Traced with the integer reference. In two of the frames the joint
       search stopped on a single real-valued lag of one STS symbol (a
       sidelobe of the genuine STS 24 chips ahead, and a lag of the copy's
       cross-correlation 8 chips ahead of it) that cleared 15 floors, and the
       STS bank's own first path stopped there too. In the third the search
       fell back onto the copy and its STS tap held a quarter of the STS
       peak power, which was not explained. PRESENT cannot go past 15.9 in
       its field, and one-degree lags need about 19.
   * - ``sts_bound`` test_copies_flagged at 1,000 frames a row (``make
       fp-bound``): the wrong-STS copy at 0 dB with one STS symbol passed on
       1 frame. The suite's 40 frames a row pass.
     - Not traced. It is the 0 dB pass with the first path more than 30 cm
       early that test_no_early_pass counts at the same count.
   * - 16-symbol preambles at the top-level SNR, +-40 ppm: 99 % must report a
       timestamp. Shown at reduced counts only.
     - ``make test-top_rxfront`` passes. ``make rxfront-full`` was not run on
       the final design.
   * - The data frame error rate at +2 dB was not run at its full count.
     - ``make data-fer`` was run one SNR at a time: RTL 2 and model 3 frame
       errors of 20 at -10 dB, none of 20 for either at -4 dB.
   * - Frames at -10.1 dB per pulse on a 32-symbol preamble with 8 STS
       symbols, at +40 against -40 ppm and the reverse, were lost after
       detection on 4 of 16 clear-channel frames of the ``top_fp`` bench
       (first_path_clear_40ppm with TARGET_STS = 8, frames 1, 5, 7 and 8),
       where every frame of the case at 0 ppm was received. The tracker's
       estimate read after them lay on the wrong side (+87.5 ppm for a true
       -80 on frame 7, -68.7 for +80 on frame 8).
     - The design manual (Preamble length) leaves about ten symbols after the
       lock on this format. Each lost frame is a miss of the first-path target
       at clock offset, which allows 10 of 200.

   * - Clean frames at +12 dB per pulse must all be received with the
       timestamp within 10 cm. A slip during the preamble accumulation is
       held to 5.4 ticks only while the frequency error of the lock turns
       the preamble CIR by a quarter turn or less. The runs of 200 frames a
       case (``make rxclean-full``) were not made on this design.
     - The model gives up to 19.6 ticks at a half turn (``make slip-bound``),
       close to the 21.3 ticks of 10 cm, and more beyond it. The tracker's
       accumulation steps bound the share of CIRs turned past half their
       size (Fine stage), and the share turned past a quarter turn was not
       computed. Four runs of frames with one slip each, found on the design
       before these changes and not in the suite (``NPL_RXCLEAN_SEEDS`` set
       to 313963,314043,314149,314465,314530, to 202330,202440,202468,202753,
       to 203003,203105,203106 and to 203353,203373 for ``top_rxclean``
       long_preamble_slip), were received with every timestamp within
       2 ticks.

Failing tests and surviving mutants
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test or row
     - Reason
   * - ``top_fp`` first_path_clear_40ppm, first_path_weak_0ppm and
       first_path_weak_40ppm: every frame of the suite's 4 a case ends
       NO_FRAME with the tracker not locked, on the bench's 32-symbol
       preamble with 12 STS symbols at about -11.8 dB per pulse.
     - With reset settings and a detection that is not strong, the lock comes
       about 19 symbols after the coarse step, because the reset lock
       schedule (a deadline of 21 symbols) is sized for 64-symbol preambles.
       Accumulation then starts after the preamble has ended. The
       first-path target through the top is therefore not shown on this
       format.
   * - ``ppm_target`` no_frame_seed0_trial85: the frame at -34.7 ppm and
       -10 dB per pulse ends CRC_ERROR with the clock-offset estimate
       0.05 ppm off, where the model receiver decodes the payload. It ended
       STS_FAIL with the payload right, which the test accepts, on the design
       before the receive changes.
     - Traced. The placed interval of the drift accumulator keeps the
       frame's one slip out of the preamble, so the preamble CIR peaks at
       tap 65 with 65 % of the peak power on tap 64. The rake takes its
       fingers from the first path (tap 65) on and leaves tap 64 out, about a
       third of the path's energy, and the rake's output SNR falls from 1.36
       to 0.99. 8 of 120 coded bits are then wrong. Steps, slips, the rake
       position and the oscillator phase were traced and are correct.
       Fingers that start one tap before the first path decode the frame,
       and that change of the finger rule (manual, model, first-path bench)
       was not made.
   * - ``top_fp`` first_path_clear_0ppm: frames 1 to 3 of 4 end NO_FRAME with
       the tracker not locked, where 2 misses are allowed. On the design
       before the receive changes frame 3 was received.
     - Traced. Frame 3 locks at about symbol 29 of 32 (first_path_weak_0ppm
       gives the cause), and its SFD match rests on the zero test of the
       last SFD symbol, about 1 % over its threshold before the changes and
       1 % under it now. The oscillator phase runs on between receives, so
       the frames before move the phase that frame 3 starts with. The
       tracker's step just after the lock (about 0.9 ppm, within the fit's
       noise at this SNR) decides it.
   * - ``verilator:trk`` and ``verilator:trk_small``
       lock_at_deadline_on_pairs_taken: the lock comes after 10 z_k where the
       deadline is 21. The test passes on the simulator.
     - Not traced. A difference between the simulators on a new tracker test
       can come from a register that relies on its start value, so it is
       listed as a weakness as well.
   * - Mutant rows m23 and m47 are waived, the two that the rules allow.
       Both run in every mutant step and pass every test of their folder.
     - m47 drops the reset of ``cur_blk`` in the exchange. Every scheduled
       operation loads it before its decision reads it, but the exchange alone
       can reach a decision from a scheduled end of the sequencer without a
       start, so a proof needs the sequencer's side as well. A miter of the
       exchange with that end ruled out before the first start was stopped
       after 100 s of pdr with outputs still timing out, abc's signal
       correspondence on its 8,268 latches did not finish in 300 s, and the
       induction over the whole round controller did not close in 1,400 s. m23 changes the default unit number of the host
       decoder, which is read only in the unit regions, where every branch
       sets it. eqy over the whole host interface did not finish in 25
       minutes, and with the FIFO's RAM as a black box and the unit and
       region registers unmatched it was still partitioning after 8 minutes. Because m47 survives, its row runs all 56 tests of ``rrc``,
       808 s of the 2,500 s that the rows took in the last run of the table,
       which brings the mutant step past its 1,200 s limit on two cores.
   * - ``top_ranging`` trim_update_held_40ppm (``NPL_RANGING_LONG``)
     - It failed while the round controller did not drive ``rrc_trim_take``
       and has not run since the strobe and the hold through the exchange
       were merged. It runs only in ``make test-full``.
   * - ``top_trim`` trim_loop_64_symbols at its full count (``make
       test-full``, b at +6 ppm, 10 rounds, 20 frames) has not been seen to
       pass.
     - The run of the full count was stopped after rounds 0 to 6, each of
       which passed with the trim held through the exchange (codes 128, 120,
       112, 104, 96, 88 and 80 at the POLLs of rounds 0 to 6). The reduced
       count of ``make test`` (b at +2 ppm, 3 rounds) passes.
   * - ``sts_bound`` test_no_early_pass. At 1,000 frames a row (``make
       fp-bound``) the model passed with the first path
       more than 30 cm early a wrong-STS copy at +20 dB on 9 frames, at 0 and
       -6 dB on 1 each, and pulse trains on 1 or 2, against a bound of under
       one in 1,000. The suite's 40 frames a row fail on the +20 dB copy and
       the 10 dB pulse train. The RTL rows of ``make sts-attacks`` (no +20 dB
       row, other seeds) had no such pass in 200 frames.
     - Traced in the model. The copy's zero-lag cross-correlation was the
       largest raw STS tap, so the ratio test was referred to the copy itself
       and presence passed on its real-valued lag. Taking the STS peak from
       the normalized powers would refer the test to the genuine path, and
       was not built. The pulse train moved the joint first path onto one of
       its own lags, whose one-degree value cleared 15 floors, and the STS
       bank's own first path followed it, so no test failed.

CI time
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``.ci/run`` does not fit 3,600 s on two cores. The plan of the test
       plan (CI tiers and budget) gives about 8,300 s, of which make test
       takes about 4,240 s even with ``top_ranging``, ``top_review`` and
       ``top`` on Verilator, and the step limits (6,550 s in all) will stop
       the test and coverage steps. Not measured pinned on this branch.
     - The two-instance top-level benches and the round controller's folders
       hold most of the suite's processor time, and every one of their tests
       is a directed or corner-case test that make test keeps. Formal takes
       about 1,200 s of the two cores. The run needs cheaper top-level
       benches (the radio bench works in Python every cycle) or a shorter
       formal step.

Weaknesses found by probes and reviews
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The acquisition unit misses setup at the slow corner in layout by
       0.364 ns (49.5 ns total, ``make synth-acq``, ``make pnr-acq``), so
       ``make pnr`` does not pass. Its proof was not run. The other eleven
       units meet every check at both corners (``make pnr-table``).
     - The failing endpoints are the unit's outputs to other units, each
       driven straight from a register and due 0.20 of the period after the
       edge, and the unit's clock tree reaches those registers 2.3 to 2.4 ns
       after its port. A tree of inverters alone with the SRAMs set apart
       met every output, but hold repair then slowed nine paths from the
       inputs ``sfd_mf_mode`` and ``cfg_frm``, which missed by up to
       0.636 ns, and lower placement densities lengthened the tree (synthesis
       and layout manual, Layout results). A registered copy of those inputs
       in the unit, or a smaller unit, was not made.
   * - The SFD unit's proof ended undecided (``make eqcheck-sfd``, 2,400 s on
       the present RTL, 3,600 s on the RTL before and on a netlist of it with
       every register kept), with no difference found. The first-path unit's
       proof ended undecided after 2,270 s of a 3,000 s budget
       (``make eqcheck-fp``), with no difference found. So ``make eqcheck``
       fails.
     - Not traced to the end. In the SFD proof 3,577 compare points stay
       open, about 400 on one wide data bus, and 128 reference registers have
       no partner. The first-path proof found no relation between the
       registers of the two netlists (1,331 without a partner). Neither was
       tried on the present RTL with every register kept, which fe, trk and
       cir need to be proved, at 2.5 to 4 % more cells.
   * - The PDK's DRC and LVS were run on tx alone, on an earlier layout of
       the same netlist and constraints. The gate-level checks run with zero
       delays and cover a transmit only, with no receive (``make gl-test``).
     - The LVS of key and fe was stopped unfinished after 50 minutes in an
       earlier round, and the time for the others was spent on layout.
   * - When the payload unit's GDS was merged, the flow warned that two
       delay-line cells of its 2048 x 64 SRAM were not found.
     - Not traced. LVS of that unit was not run, so the merged GDS is not
       shown to be complete.
   * - 8,463 of the host interface's 46,085 cells are hold buffers, and its
       pins need two layers a side and a free track between two pins of one
       layer to route.
     - The unit laid out alone has its wide configuration buses (about 8,000
       bits) as ports with zero minimum input delay. In the top they are
       internal wires.
   * - The PDK's density deck flags Metal1 to Metal5 and active fill on a
       unit's GDS (``make layout-drc LAYOUT_UNIT=tx``, six markers), so
       ``make layout-report LAYOUT_UNIT=tx`` fails.
     - The layout flow has no fill step.
   * - The port shares of the unit constraints are set by hand from the
       structure of the units' RTL (synthesis and layout manual,
       Constraints), and no check compares them with the netlists. An output
       that comes to leave its unit through logic keeps the registered share
       of 0.20, so a path through it is checked to more than a period until
       the table is changed.
     - The outputs were traced back to registers, macros and inputs once, on
       the elaborated RTL of this round. The trace is not part of the flow.
   * - Between two units only the clock uncertainty (0.30 ns) is left for
       the wire of the top, and no layout times a path through two units as
       a whole.
     - The units are laid out alone, each against its share of the period.
       The top is synthesized whole with the layout estimate of its wires,
       but not laid out.
   * - The top of the default build meets 16.0256 ns with 0.378 ns to spare
       by the layout estimate and misses by 5.002 ns by the static estimate
       (``make synth``, 1,328,684 cells).
     - The worst path by the layout estimate runs in the first-path unit's
       joint search. The static estimate has been negative in every round,
       and the layout estimate does not foresee the miss of acq in layout.
   * - Length-31 codes (P = 496): 2.82 % detection within 16 symbols at
       -15 dB per pulse, against 99 % (``make acq-target-k31``). The
       false-alarm limit holds (1 in 10,000 windows).
     - No search can meet it. The ideal search of 16 symbols reaches 25.9 %
       at -15 dB and 99 % only at -11.3 dB (P = 496), see the acquisition
       budget of the design manual.
   * - The length-31 search lies 2.0 dB from the ideal search: 71.03 % at
       -11.3 dB per pulse (``make acq-target-k31 ACQ_LOG2L=4
       ACQ_SNR=-11.3``), which the ideal search reaches at -13.3 dB. The
       full ``make acq-bound`` holds the model to 99 % at 1 dB above the
       ideal (test_length31_within_1db_of_ideal), which it misses.
     - Stage two alone lies about 2.1 dB from the ideal on the last pass,
       and at most 1.55 dB of it is accounted for. The changed length-31
       search of the design manual was reviewed and not built, and by the
       model it would still lie more than 1 dB from the ideal.
   * - K = 127, P = 1016: 6.40 % detection at -15 dB per pulse, 2 false
       alarms in 10,000 windows (``make acq-target ACQ_LOG2L=3``), and the
       run fails its reference case (3 of 16 decisions differ from the
       integer reference).
     - Not traced. The bench places the first pass at one symbol for every
       format, and the half-code segments of P = 1016 may not match that.
   * - K = 31, P = 992: 0 of 4,000 preambles at -15 dB per pulse, 3 false
       alarms in 10,000 windows (``make acq-target-k31 ACQ_LOG2L=5``).
     - With two segments a symbol the DFT reads the last 3 stored symbols
       only, and the 15- or 16-pulse half codes are stored apart, so the
       method falls far short of the 16-symbol ideal (22.5 %). Not traced
       further.
   * - The full ``make acq-bound`` on the bit-true model was run test by test
       at the full count, and only test_acquisition_target_in_model finished
       (99.65 %, 3 false alarms in 10,000 windows).
     - Cut for time. The other tests of the folder were not run at the full
       count.
   * - K = 31, P = 124: the RTL detects 1 of 4,000 preambles at -15 dB per
       pulse (``make acq-target-k31 ACQ_LOG2L=2``), where the model of the
       search gives 4 of 100 and the ideal search 33.6 %.
     - Not traced. The model does not hold the evaluator busy, and at
       P = 124 a symbol lasts 15.5 cycles, so the likely cause is candidates
       that arrive while an evaluation runs and are not tested.
   * - The acquisition figures hold for K = 127, P = 508 on channel 5.
     - On channel 9 the 40 ppm turn lies beyond 5/16 turn and is not applied,
       and P = 992 and 1016 keep the plain sums. Channel 9 was not measured.
       The other formats at -15 dB are in the acquisition budget.
   * - Clock offset at -10 dB per pulse over a 64-symbol preamble: under
       0.1 ppm rms over every frame is missed. ``make ppm-target`` on the
       fine stage of this round reached 65 of its 200 trials (0 to 21, 66 to
       87 and 133 to 153) before its parts were stopped to free the machine
       for other tests. The 32 trials with the receiver at 0 ppm gave
       0.071 ppm rms, every frame with an estimate. Of the 33 trials at +40
       against -40 ppm, 137 and 149 ended NO_FRAME and trial 7 ended
       PHR_ERROR with the estimate 6.8 ppm off, and the other 30 gave
       0.070 ppm rms. Over all 63 estimates the figure is 0.863 ppm rms.
     - The losses at +40 against -40 ppm were not traced. Trial 7 locked 26
       symbols before the SFD, near the deadline, and classified 10 symbols
       -1 and 10 as 0, and trial 137 locked with the tracker 4.7 ppm off,
       which points to fine pairs taken where the pulse sweep leaves z_k
       several dB down. The run played the design before the strong lock
       phase took consecutive symbols, a change that reaches only frames
       with a strong detection.
       On the present design the suite's 8 trials of
       ``clock_offset_target`` and the frame of
       lost_after_lock_seed300_trial15 pass (``make test``), and the full
       ``make ppm-target`` was not run again.
   * - The round controller has thin margins at 16.0256 ns: the exchange
       misses by 0.82 ns by the static estimate and meets by 0.80 ns by the
       layout estimate (``make synth-rrc_xchg``), the scheduler meets by
       0.34 and 0.07 ns (``make synth-rrc_sched``), and the whole unit by
       0.019 ns by the layout estimate, on ``rrc_sess_run`` to the host
       interface (``make synth-rrc``).
     - Synthesis trades spare time for area, and these figures moved by up to
       1 ns between runs of nearly identical RTL. The layout estimate is the
       figure that must be positive.
   * - The register stages of the round controller cost 18,391 cells and
       3,544 registers (73,739 cells against 55,348, ``make synth-rrc``). The
       scheduler alone grew from 28,590 to 46,800 cells
       (``make synth-rrc_sched``).
     - Every session's comparisons with the system time are registered in
       every cycle.
   * - The scheduler decides its arms against the system time plus 1024
       ticks, so it relies on the time advancing by 1024 ticks in every cycle.
     - The SFD unit's counter does so. The slot proof's wrapper lets the time
       jump, and there the arm is decided on the time of the cycle before
       plus one cycle.
   * - The scheduler relies on the exchange giving the outcome NEXT after an
       anchor, because it moves the grid three cycles after the anchor and
       reads the next round and block starts a cycle later.
     - The exchange sets the anchor together with NEXT. The slot proof assumes
       the rule, and the bounded proof asserts it only to depth 20, where no
       anchor is reached.
   * - Only the time-of-flight unit uses the shared divider ``npl_div``.
     - The payload unit's position divider and the tracker's timing divider
       keep their own serial dividers.
   * - The front-end bench keeps cocotb's Python clock.
     - Its reset counts the clock's edge at time zero, and the clock of the
       simulator interface moved the reset by one cycle.
   * - The coarse-branch range check (104 ppm) catches a wrong branch only
       for true offsets under about 45 ppm with P = 508.
     - Above that the branch rests on the quarter sums. Their error rate at
       80 ppm has not been measured.
   * - In multipath whose strongest two taps hold under about 40 % of the
       energy, the strong detection passes only after 4 to 6 stored symbols.
     - Leaving a span of taps out of the floor would need more reads per
       evaluation.
   * - At high SNR the stored 4-bit search values clip on each rail, so the
       DFT bin leans toward multiples of 8.
     - The coarse step refines the offset with the differential-sum angle.
   * - One soft bit per realigner slip in the data loses up to about half its
       size, and the rake's finger lags are valid from 1 to 125.
     - The rake position is taken once a symbol.
   * - At -10 dB per pulse the soft bits use about 2 LSB of their 4-bit range
       with SHIFT 16.
     - Not measured against a smaller shift.
   * - The compare tree gives the earliest session only while all valid
       event times lie within 2^39 - 1 ticks of each other.
     - The schedule's distance limits keep the scheduler inside that span.
   * - NOTCH_KF values 18 to 31 are reserved.
     - The canceller's frequency step is then 0 or -1.
   * - Checker lint needs waivers that the checkers' owners should remove.
     - Width warnings in ``npl_key_chk.sv`` and ``npl_acq_chk.sv``, the
       21-cycle ``$past`` in ``npl_pay_chk.sv``, and the FIFO checker inside
       ``npl_hif_chk.sv``.
   * - ZK_WIN 3 or 4 under-corrects large offsets in the sample-timing loop.
     - ZK_WIN 0, 1 and 5 to 7 and FINE_D8 = 1 are refused when written. The
       reset values (ZK_WIN 2, FINE_D8 0) are the settings that the tests use.
   * - The STS noise floors miss pulses sent only in the early STS slots,
       whose lags stay under the floor window. A short STS makes the joint
       search fall back, and weak genuine paths then fail the presence test.
     - Review findings of the joint search that were not fixed (rows of the
       design review on the first path).
   * - Genuine frames whose first path lies 10 dB under the strongest are
       flagged on 76.5 % (one STS symbol) and 84 % (64 symbols) of frames,
       and clear frames on 3.5 % and 2.5 % (``make sts-attacks``).
     - PRESENT of 15 floors bounds the comb and the strong copy, and a first
       path 10 dB over the STS floor lies under it. The timestamp still takes
       the path.
   * - A wrong-STS copy more than about 12 dB over the frame ends as
       UNVERIFIED instead of FAIL, because its cross-correlation holds the
       largest raw STS tap.
     - Both give STS_FAIL. The STS peak is taken from raw powers, and taking
       it from the normalized powers was not built.
   * - The acquisition false-alarm rule of ``make acq-target`` allows at most
       3 alarms in 10,000 windows, and both seed sets raised exactly 3.
     - DTHR 360 lies near the 1-in-1,000 point. A higher DTHR was not tried
       against the detection figure.
   * - ``npl_trk_est.v`` holds 758 lines of logic and ``npl_acq_eval.v``
       612, past the limit of about 600.
     - The fine pairs, the lock deadline and the feed of the fine angles into
       the fit are in ``npl_trk_fine.v``, and the fit with its solution and
       the accumulation steps in ``npl_trk_accum.v``. The rest is the
       sequencer, whose states load the operands of the shared multiplier for
       the coarse stage, the fine estimate and the estimate report. Its split
       would need a new state encoding or a port list of about 90 signals,
       and was not made. The evaluator of the acquisition unit grew past the
       limit with the early strong test and was not split.
   * - ``npl_rrc_sched.v`` holds 864 lines of logic, past the limit of about
       600.
     - The frame lengths and the planner's time sums were moved to
       ``npl_rrc_sched_time.v`` and the compare tree to
       ``npl_rrc_sched_due.v``. The session table, the start check and the
       planner still share one clocked block, and their split was cut for
       time.
   * - The derotation of the stored search values was built before its
       review came back. The review's findings are in the design review
       table and did not change the RTL.
     - The description changed while it was built (4 bits a tap, 3 cycles to
       the history, a rule in place of the search tag).
   * - In the model of the fit about 2 % of 64-symbol frames at -10 dB per
       pulse drop the z_k that straddles the step after the lock, behind a
       phase jump of 1/16 turn or more, and end with 39 z_k, one under
       FIT_MIN (``make test-trk``, fit_bound_at_minus_10_db).
     - The move of a straddling z_k is bounded only below that jump. The
       latency of 160 samples from a window's centre to its z_k, on which
       the move rests, is the design's figure and was not measured on the
       top.
   * - The one-block lock phases (every strong detection, and FINE_PAIRS 0)
       pair z_k before the timing correction of the block. The model gives 1
       to 10 % more rms lock error, and the Lock error tables of the design
       manual were not run again. The rule that a pair takes only z_k one
       index apart has no test of its own.
     - The pairs are taken during the block so that the lock of a 16-symbol
       length-31 preamble comes in time.
   * - On the design before this round, 21 of 126 frames at -10 dB per pulse
       and +-80 ppm relative ended NO_FRAME with reset settings (MAX_ERR 0),
       and 30 of the frames that locked in time held fewer than FIT_MIN - 8
       symbols classified +1 (full count of ``ppm_target``
       full_fit_at_minus_10_db). Neither was measured on this design.
     - The suite count of that test judges only frames with enough +1
       symbols, and frame loss is held by clock_offset_target, which plays
       its frames with MAX_ERR 2.
   * - The early strong test of the length-31 code was measured in the model
       on clean frames at +12 dB per pulse only (smallest statistic 50.8
       against 45) and on noise alone at P = 124 and 248 (at most one false
       alarm in 10,000 windows each). SNRs between 0 and +12 dB, multipath,
       a tone, P = 992 in the model, the RTL's false-alarm count at the
       length-31 formats and the -15 dB figures with the reduced DFT bins
       were not measured.
     - Cut for time.
   * - The STS start of the data loop was bounded in a model that takes a
       single path with 0.9 of the pulse energy in the rake and the phase
       from the CIR's gain, and the floating-point receiver of the model does
       not use the STS start.
     - The top-level tests with long STS hold the RTL to the payload and
       timestamp, not to the start phase.
   * - The small build's playback memory holds 16,384 cycles, so its
       long-STS tests carry payloads of at most about 25 bytes.
     - The testbench memory, not the design, sets the limit.
   * - The automatic trim hunts between sessions whose peers differ in
       frequency, and a third party's frame whose STS check passes falsely
       moves it by up to TRIM_STEP codes.
     - A per-session trim enable and a rule of two passing frames before an
       update were not built. The manual states both limits.
   * - Every frame of the partial ``make ppm-target`` run (-10 dB per pulse,
       one STS symbol) with a record and the two replays that reach one ended
       with the STS_FAIL status,
       with the estimate and, where the model decodes it, the payload right.
     - The STS check with one 127-pulse STS symbol at -10 dB was not part of
       this round's tracker work. The clock-offset bench logs the outcome and
       does not judge it.
   * - The record proof cuts the scheduler's outputs free under three
       hand-over rules, and the proofs assume one SESS_START and a session
       table that holds still while a session runs.
     - The hand-over rules are proved on the scheduler (task sched_out). The
       configuration lock keeps the frame format still while a session runs,
       but the proofs do not check it.
   * - ``npl_rrc_sched`` leaves the contention slot counts ``cslots_q`` out of
       its reset, so they hold their values through reset.
     - Found by the equivalence proof of m44. Both readers use a count only
       while ``cont_q`` of its session is set, and ``cont_q`` resets to 0 and
       is set in the cycle in which the count is written, so no value from
       before a reset is ever used. The counts are kept as session storage
       without a reset.
   * - The acquisition search tests compared only the evaluations, so a change
       of one unit in an outer derotation coefficient (m52) passed all of them.
     - ``acq`` test_mutants derotated_values_each_tap now compares every
       derotated value with the reference at one and two eighths of a turn.
   * - Most reduced counts of ``make test`` (``ppm_target``, ``data_fer``,
       ``top_rxfront``, ``acq_target``, ``acq_bound`` and ``fp_target``
       sts_check_rates) still hold the full-count bound.
     - Only the first-path figures of ``fp_target`` take the bound of
       ``dv/tests/common/counts.py`` so far. A reduced run held to the target
       itself can fail on a design that meets it.
   * - The joint-search tests had no run whose joint sum one tap past the
       bank held energy, so m53 (the anchor step allowed onto that tap) passed
       all of them, and the reference fitted the STS bank's own first path
       without the STS bank's last tap when the shift was -1.
     - ``fp`` test_mutants joint_anchor_stays_in_bank puts the preamble path on
       the last tap with the STS bank one chip early and kills m53. The
       reference now fits the STS bank itself, as the design manual states.
   * - The m45 kill rests on the random start value of ``anchor_vld`` under
       each test's seed.
     - The exchange checker allows an anchor only after a responder's POLL
       receive that ended OK, and a dropped reset shows only when the start
       value is 1.
   * - The ratio test takes its reference from the strongest of three
       preamble taps around the path of the STS peak. By reasoning, not by a
       run, a wrong-STS copy that is stronger than the genuine frame and lies
       about 1.5 to 2 chips ahead of it can put its energy on the early
       neighbour and pass the ratio test, where a single tap failed it. A
       copy one chip ahead already passes, because the shift d moves the
       reference tap onto it.
     - The single tap failed genuine frames whose banks lie about half a chip
       apart. The genuine POLL of ``top_trim`` ppm_source_16_symbols_40ppm
       had its STS peak one tap after the preamble path, whose power there
       was 1/34 of the path's, and failed the ratio test at R = 2. The attack
       rates under STS check were measured before this change and before the
       second time test, and ``make sts-attacks`` has not been run again.
   * - With reset settings and a detection that is not strong, the lock phase
       ends about 19 symbols after the coarse step, so on a 32-symbol preamble
       accumulation starts after the preamble and the SFD is missed
       (``top_fp`` first_path_weak_0ppm, all four frames).
     - The reset lock schedule (W = 21) is sized for a 64-symbol preamble,
       and the strong lock phase does not apply to these frames.
   * - A 16-symbol frame with 16 STS symbols at 0 ppm (``top_fp``
       no_payload_record, seed 61) is received since the strong lock phase
       took one z_k per block, but its timestamp from the joint search is 204
       ticks early.
     - The error is the same with a strong timing block of two z_k and with a
       pair over two symbols, so it does not come from the lock schedule.
   * - The carrier phase loop of the data resolves half a turn. It starts
       from the STS only when at least 8 STS symbols entered the STS filter,
       so a frame with fewer than 11 STS symbols (12 on the small build)
       starts from the preamble CIR's phase, up to 76 degrees off at P = 124
       and +12 dB in the model (``make test-pay_loop``,
       test_sts_start_bound). An early copy whose fingers also hold the
       genuine path gives a start phase that is not bounded.
     - A short STS gives too few angles for the acceptance rule. The early
       copy case is stated in the design manual (STS start phase) and has no
       test.
   * - The rake position does not follow the loop's frequency, so the
       residual error also moves the data against the fingers. That sets the
       loop's reach at 3.5 ppm at +12 dB per pulse and adds loss at -10 dB
       from 1.5 ppm (``make test-pay_loop``).
     - Feeding the loop frequency into the position needs the frame
       format's RATIO in the payload unit.
   * - The loop gain of the rake follows the soft amplitude of the frame
       (the weights and SHIFT), and the model matches the RTL's gain within a
       factor of 2 only, so at -10 dB per pulse with 1.5 ppm or more of
       residual error the RTL can slip where the model does not.
     - The gain is not normalized to the amplitude in the RTL.
   * - At -15 dB per pulse the tracker's accumulation steps do not bound the
       turn of the preamble CIR with the length-31 code (33 to 81 % of
       frames with the CIR under half its size or inverted in the model), or
       with FINE_PAIRS 0 and the length-127 code (3 to 18 %).
     - The z_k of such frames are too noisy for the fit at the first step
       counts (Fine stage). The length-31 formats already miss the
       acquisition figure at that SNR.
   * - On a design with the realigner's placed interval but without the
       tracker's accumulation steps, the fourth frame of the 0 ppm run of
       ``top_rxclean`` long_preamble_slip_sts ended STS_FAIL with its
       preamble first path at tap 11, 22 taps before the peak, and the
       timestamp 2,835 ticks early. The test passes on the present design.
     - Not traced. A preamble first path far before the peak on a clean
       frame points at the first-path search of a CIR that holds the pulse
       at two taps and turns.
