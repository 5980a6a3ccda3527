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
   * - The long ranging scenarios (``make ranging-long``) have not run in
       full on the final design.
     - After the last receive and round-controller changes, 15 of the 25
       scenarios were run by name (``make ranging-long``). Fourteen passed:
       hopping_rounds, hopping_after_anchor, responder_drift_reanchor,
       key_change_between_blocks, skipped_round_then_sts_pass,
       final_ra_changed_rejected, retry_limit_reached,
       full_round_report_40ppm, full_round_0ppm_contention, the two
       host-armed exchanges and the three random configurations.
       two_responders_one_slot failed (below). The other ten passed on an
       earlier state of the round controller and receiver in this round and
       were not run again: eight_sessions_slow_host, full_round_report_0ppm,
       full_round_40ppm_contention, lost_final, lost_report,
       restarted_session_one_key_set, host_abort_during_exchange,
       trim_held_during_exchange and trim_update_held_40ppm. The long form
       of abort_at_scheduled_arm has not run, and its short form in
       ``make test`` passes.
   * - A session across the 2^40 wrap of the system time is tested in the
       round controller's unit bench only (``rrc``
       initiator_rounds_across_time_wrap and
       initiator_exchange_across_time_wrap).
     - The top level reaches the wrap only 17.2 s after reset, because the
       time base cannot be preset from the host.
   * - Untested round-controller cases.
     - A REPORT transmission that fails at the responder, an ABORT during a
       tag check, a soft reset during a REPORT receive and a session index at
       or above SESSIONS have no test.
   * - The slot rule of scheduled transmissions is not proved.
     - ``make formal`` (in CI) proves to depth 20 one RX record per armed
       receive, no transmission armed while another runs or the receiver is
       on, and a scheduled transmission armed at its planned time. The slot
       rule has a bounded check of its own on the scheduler with fixed lengths
       and frame format (``make formal-slot``, depth 34). That run has not
       completed: it had checked 30 steps without a failure after 16 minutes.
       FINAL and REPORT transmissions need about 42 steps and are not reached.
       Induction with about 25 invariants did not converge and was removed.
   * - After empty receive windows a POLL at 0 ppm was detected and stayed
       locked without accumulating, and it ended as NO_FRAME about 1,700
       cycles after its last chip.
     - Seen in ``make ranging-long`` (hopping_after_anchor) before the
       tracker's timing loop was merged. The scenario passes on the final
       design, but the cause was not analysed.
   * - The Verilator runs are partial.
     - Every bench built on the top-level testbench times out on Verilator
       with no clock edge (``make vtest-top``, ten tests). Moving the clear of
       the top's inputs ahead of every initial block did not change that. The
       testbench's clock generators wait on a period input that the test
       writes, and that wait is probably never woken on Verilator. ``top_small``,
       ``top_review_wide``, ``acq_target`` and ``top_rxfront`` have not run on
       Verilator. The other folders pass there.
   * - Coverage has no figure for ``rtl/top``, and ``rtl/common`` stands at
       26.5 % of lines and 28.6 % of branches (``make coverage``).
     - The top-level benches time out on Verilator (above). Only the
       ``ram_sp`` benches exercise ``rtl/common`` on that simulator.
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
   * - First path 10 dB under the strongest (``make test-fp_target``,
       first_path_weak): 79.0 % of 200 frames within 30 cm, against 90 %.
       Best figure after the attempts listed in the design manual.
     - In the model (``make test-fp_bound``) no single-bank statistic that
       keeps the clear-channel target exceeds 82.7 %. A joint search over
       the preamble and STS banks reaches 93.5 % but lets preamble-only
       energy move the first path without STS_FAIL on 10.2 % of frames, and
       at an attack rate near 1 % it reaches 53.0 %, so it was not built.
   * - Clock offset at -10 dB per pulse over a 64-symbol preamble: 0.122 ppm
       rms over 86 frames, against under 0.1 ppm. Best figure after two
       attempts.
     - Six runs of 15 frames with other seeds (``make test-ppm_target`` with
       ``NPL_PPM_TARGET_TRIALS=15`` and ``NPL_PPM_TARGET_SEED`` 100 to 600).
       One frame, detected with only 3 preamble symbols left, carries an
       error of 0.97 ppm, and the other 85 give 0.062 ppm. A lock that late
       leaves the fit too few symbols, and such frames are not yet kept out
       of the estimate. The suite's 8 frames give 0.057 ppm. The 200-frame
       ``make ppm-target`` was not completed.
   * - At -10 dB per pulse 4 of 90 frames of the clock-offset bench ended as
       NO_FRAME after locking, against every frame reaching its SFD.
     - Seen in the runs above (seeds 200, 300 and 600). Probably a false loss
       of signal in the SFD search. Not traced.
   * - 16-symbol preambles at the top-level SNR, +-40 ppm and the reset
       settings: 99 % must report a timestamp. Shown at reduced counts only.
     - ``make test-top_rxfront`` (6 of 6), ``make test-ppm_target``
       (6 of 6) and one run of 60 frames (60 of 60) pass. A run of 24 frames
       of the 16-symbol preamble bench gave 23, and the lost frame (-4.3
       against +15.2 ppm, NO_FRAME) was not traced. The full counts
       (``make rxfront-full``, ``make ppm-target``) were not run.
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
   * - ``top_ranging`` two_responders_one_slot (``make ranging-long``)
     - The initiator received one of the two colliding RESPs, accepted it and
       sent FINAL, as the contention rule of the design manual says. The
       scenario's model assumes that a collision loses both RESPs and expects
       the receive of the next contention slot. The model does not yet follow
       the branch in which one RESP is captured.
   * - ``make mutants`` m14 (``npl_acq``, a capture that starts when it is
       armed instead of at the next segment boundary)
     - Survives ``acq``, ``acq_small`` and ``acq_target``. It was killed
       before this round's acquisition changes, and the statement it mutates
       is unchanged, so the tests lost the case in which a detection arrives
       inside a segment. Whether the new search makes the mutant equivalent
       was not analysed. The mutant step of ``.ci/run`` fails on it.
   * - ``top`` on Verilator (ten tests)
     - The clock generator of the top-level testbench made no edge within
       the 4 ms timeout (see the Verilator runs above).

CI time
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The test step of ``.ci/run`` took 1,157 s on 8 cores (529 passed),
       against the aim of ten minutes. Its runs add up to 7,490 s of processor
       time, which gives about 3,750 s on 2 cores against the 3,000 s limit
       (``make test-times``).
     - The two-instance benches dominate (``top_review`` 1,806 s,
       ``top_ranging`` 1,040 s and ``top`` 770 s of processor time), and this
       round added the receive-front folder and the reduced ranging set. The
       run shared the machine with other simulations, so its wall time is
       high. ``make test`` starts the longest runs first. No further cut was
       made after the two attempts.

Weaknesses found by probes and reviews
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The round controller's scheduler and exchange meet 16.03 ns by the
       layout estimate with 0.01 ns and 0.08 ns to spare (``make
       synth-rrc_sched``, ``make synth-rrc_xchg``), and the whole controller
       with 0.06 ns (``make synth-rrc``). The static estimate misses by 1.67,
       0.48 and 2.00 ns.
     - Synthesis trades spare time for area and reports about 5.5 ns and
       8.6 ns to spare for a build for speed. The planner's 40-bit multiplies
       were not pipelined.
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
