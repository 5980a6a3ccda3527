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
       the final design.
     - On the final design 27 of the 28 scenarios were run by name and
       passed. trim_update_held_40ppm failed at first, because the automatic
       trim now takes only a full fit and its 16-symbol preambles never reach
       the reset FIT_MIN. The scenario now lowers FIT_MIN to 3, and it passes
       (ToF error -8.29 ticks against 21.68).
       eight_sessions_slow_host passed in this round only before the round
       controller's register stages (16 exchanges, ToF errors -2.17 to -0.67
       ticks), and was not run again because it takes about two hours.
   * - A session across the 2^40 wrap of the system time is tested in the
       round controller's unit bench only (``rrc``
       initiator_rounds_across_time_wrap and
       initiator_exchange_across_time_wrap).
     - The top level reaches the wrap only 17.2 s after reset, because the
       time base cannot be preset from the host.
   * - Round-controller cases without a test.
     - A refusal with eight sessions queued, a write of ANT_DELAY in the cycle
       after a RESP receive, a receive window that closes exactly on a cycle
       boundary and SESS_START together with ABORT in one write have no
       directed test. The interface manual states each outcome.
   * - The slot rule is proved only at one slot length and slot count, and
       under stated assumptions.
     - ``make formal`` (in CI) proves by induction on the scheduler that every
       transmission it hands over lies inside its own slot (``make
       formal-slot``, 120 checks, 496 s with two jobs), at SLOT_LEN 10,156
       cycles and SLOTS 5 only. With free lengths the round-start steps did not
       finish in 6 to 10 minutes. It assumes one SESS_START, a session table
       and frame format that hold still, that an anchor comes only for a
       responder's POLL receive, and that the outcome after an anchor is NEXT.
       The prove task asserts the last rule and the sequencer and draw
       handshakes only to depth 20, where no anchor, outcome or draw is
       reached. That the transmitter's frame lasts the scheduler's lead plus
       tail is tested (``tx`` test_frame_formats and test_rmarker_timing) and
       not proved.
   * - After empty receive windows a POLL at 0 ppm was detected and stayed
       locked without accumulating, and it ended as NO_FRAME about 1,700
       cycles after its last chip.
     - Seen in ``make ranging-long`` (hopping_after_anchor) before the
       tracker's timing loop was merged. The scenario passes on the final
       design, but the cause was not analysed.
   * - The Verilator runs of the final design are partial.
     - Every folder passed on Verilator at the state before the last merges
       (``make vtest-NAME``), except three that were stopped for time without
       a failure: ``top_review`` hardware_reset_alone_mid_traffic,
       ``top_ranging`` hopping_drawn_round and both ``ppm_target`` tests. The
       shared divider and the scheduler, tracker and SFD changes of the last
       merges have not run on Verilator.
   * - The coverage figures predate the last merges, and ``rtl/top`` has no
       figure.
     - ``make coverage`` ran before the shared divider and the scheduler,
       tracker and SFD changes were merged, and without the three runs
       stopped above. ``rtl/top`` holds only instances and one continuous
       assignment, so Verilator counts no line or branch there. Coverage stays
       outside ``.ci/run`` because building the Verilator models of every
       folder takes about an hour on two cores.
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
   * - Acquisition at the reset values (``make acq-target``, 4,000 trials and
       10,000 windows): 99.05 % detection within 16 symbols at -15 dB per
       pulse (38 missed) and 9 false alarms in 10,000 windows of 64 symbols,
       against 99 % and under 0.1 %. Both are met, without the margin that a
       run with other seeds needs.
     - The model of the same method reaches 99.18 % with 3 false alarms
       (``make acq-bound``). The missing decibel is the carrier turning within
       a symbol at 40 ppm. Undoing it per tap needs the differential-sum angle
       when a value is stored, seven cycles before the CIR unit delivers it,
       and is not built. Only K = 127, P = 508 was measured. The length-31
       codes carry 6 dB less energy a symbol and cannot meet the figure, and
       their false-alarm rate was not measured.
   * - A derotation of the stored search values (each quarter sum turned
       back by the differential angle of the symbol before) is not built.
     - In the model it reaches 99.63 % (15 missed of 4,000: 9 at +40 ppm and
       6 at -40 ppm) with 3 false alarms in 10,000 windows, against 99.18 %
       (16 and 17 missed) for the method as built (``make acq-bound``,
       test_derotated_search_in_model). The design manual lists what building
       it needs: a sector memory addressed by tap, slip and first-symbol
       flags, a search tag on both write paths and 32 quarter rotations a
       cycle.
   * - First path 10 dB under the strongest (``make test-fp_target``,
       first_path_weak): 79.0 % of 200 frames within 30 cm, against 90 %.
       Best figure after the attempts listed in the design manual.
     - In the model (``make test-fp_bound``) no single-bank statistic that
       keeps the clear-channel target exceeds 82.7 %. A joint search over
       the preamble and STS banks reaches 93.5 % but lets preamble-only
       energy move the first path without STS_FAIL on 10.2 % of frames, and
       at an attack rate near 1 % it reaches 53.0 %, so it was not built.
   * - Clock offset at -10 dB per pulse over a 64-symbol preamble: under
       0.1 ppm rms is not shown over every frame.
     - Two longer runs on the final tracker and SFD unit (``make
       test-ppm_target`` with ``NPL_PPM_TARGET_TRIALS=25``) gave 0.0669 ppm
       rms over 24 of 25 frames at seed 300, with one frame lost (below), and
       0.0541 ppm rms over 22 frames at seed 200 (the run was cut at frame
       22). At seed 100, frame 18 alone was rerun and ended with PHR_ERROR and
       an estimate 0.71 ppm off. It was not traced. The bench judges the rms
       over every frame and fails a frame without an estimate. The suite's 8
       frames give 0.0574 ppm, all from a full fit. The 200-frame ``make
       ppm-target`` was not run. The late locks of the earlier runs (0.122 ppm
       over 86 frames) were traced to a sign fault in the tracker's timing
       loop, now fixed. The frame of those runs that was 0.97 ppm off was not
       found again, and its cause is not confirmed.
   * - At -10 dB per pulse frame 15 of seed 300 (25 frames) ended as NO_FRAME
       after a normal lock, against every frame reaching its SFD.
     - Not traced. The earlier losses at seeds 200 and 300 came from a sign
       fault in the tracker's timing loop and from SFD misses under the count
       of class errors. Both are fixed, by the sign of the drift term and by
       the match by distance.
   * - 16-symbol preambles at the top-level SNR, +-40 ppm and the reset
       settings: 99 % must report a timestamp. Shown at reduced counts only.
     - ``make test-top_rxfront`` (4 frames in the suite) and ``make
       test-ppm_target`` pass. The full counts (``make rxfront-full``, ``make
       ppm-target``) were not run on the final design.
   * - Data frame error rate at its full count (``make data-fer``).
     - Not completed. Reduced counts on the same samples give the RTL 1 and
       the model 1 frame error of 8 at -10 dB per pulse, and none of 4 for
       either at -4 and +2 dB (``make test-data_fer`` with
       ``NPL_DATA_FER_FRAMES`` and ``NPL_DATA_FER_SNR``).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reason
   * - ``fp_target`` first_path_weak
     - The missed target above.

CI time
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The test step of ``.ci/run`` would take about 3,230 s on two cores,
       against its limit of 3,000 s, and took 858 s on 8 cores against the
       aim of ten minutes. Best figures after two attempts.
     - The last clean-clone run of ``.ci/run`` (409 runs, 590 tests passed,
       0 failed) added up to 6,458 s of processor time (``make test-times``),
       which gives the two-core figure. It was not run on two cores. The
       bench changes of this round cut the processor time of the benches they
       touch by 20 to 75 %, and the suite's statistical tests run fewer
       frames, but this round also added 61 runs (mostly the round
       controller's exchange and session-index tests, on both builds). The
       two-instance benches still dominate (``top_review`` 1,550 s,
       ``top_ranging`` 656 s, ``top`` 656 s). In the same run the mutant step
       took 742 s and the formal step 243 s on 8 cores. Each mutant row now
       stops at its first killing test, which gives an estimate of 1,200 to
       1,430 s on two cores against its limit of 2,700 s.

Weaknesses found by probes and reviews
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The round controller meets 16.03 ns with thin static margins: 0.18 ns
       for the exchange (``make synth-rrc_xchg``) and 0.28 ns for the
       scheduler (``make synth-rrc_sched``). The layout estimates leave 0.63
       and 0.20 ns.
     - Synthesis trades spare time for area, and these figures moved by up to
       0.8 ns between runs of nearly identical RTL.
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
   * - A write of the frame format between two operations of a running
       session is accepted. It changes the lead and tail without the
       SESS_START checks, so a frame can leave its slot.
     - Found by reasoning during the slot proof. Not tested.
   * - Only the time-of-flight unit uses the shared divider ``npl_div``.
     - The payload unit's position divider and the tracker's timing divider
       keep their own serial dividers.
   * - The last SFD symbol enters the preamble CIR when it is classified +1,
       because the distance match is decided 4 cycles after its
       classification. A loaded SFD table must end in -1, which the hardware
       does not enforce.
     - The tracker drops that symbol from the clock-offset fit.
   * - The front-end bench keeps cocotb's Python clock.
     - Its reset counts the clock's edge at time zero, and the clock of the
       simulator interface moved the reset by one cycle.
   * - The STS check passes a copy 10 ns early without STS_FAIL and with its
       first path moved early on 5 % of frames at -10 dB, and fails genuine
       frames on 3 % (clear channel) and 13 % (first path 10 dB under)
       (``make test-fp_target``, sts_check_rates).
     - The ratio test takes the single-tap power of the strongest of the kept
       tap and its two neighbours in the STS bank. A pulse-matched energy at
       the fitted fraction and a noise-normalized form are not built.
   * - Preamble-only energy just under the threshold moves the first path
       without STS_FAIL on 5.1 % of frames in the model
       (``make test-fp_bound``).
     - A property of the single-bank statistic.
   * - The coarse-branch range check (104 ppm) catches a wrong branch only
       for true offsets under about 45 ppm with P = 508.
     - Above that the branch rests on the quarter sums. Their error rate at
       80 ppm has not been measured.
   * - The sample-timing loop corrects nothing with ZK_WIN = 1, so the +-40
       ppm corner is then unmet, and it under-corrects large offsets with
       ZK_WIN 3 or 4. With FINE_D8 = 1 the fine stage takes only 9.5 ppm of
       coarse error.
     - The reset values (ZK_WIN 2, FINE_D8 0) are the settings that the tests
       use. Other values are not refused.
   * - In multipath whose strongest two taps hold under about 40 % of the
       energy, the strong detection passes only after 4 to 6 stored symbols.
     - Leaving a span of taps out of the floor would need more reads per
       evaluation.
   * - At high SNR the stored 4-bit search values clip on each rail, so the
       DFT bin leans toward multiples of 8.
     - The coarse step refines the offset with the differential-sum angle.
   * - A change of the frame format during a preamble search is not handled.
     - The stored shift is taken when the search starts. The host must not
       change the format while a receive is armed.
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
