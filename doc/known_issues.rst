Known issues
============

Every failing test named here is listed in ``dv/tests/known_failures.txt``.
It still runs in ``make test`` and its failure is printed, but it is counted
apart and does not fail the suite.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The ranging scenarios over many blocks (``make ranging-long``: eight
       sessions, hopping, contention with two responders, key change,
       skipped round, tampered FINAL, drift, trim hold, abort, retry limit,
       random configurations) have not run against the scheduler.
     - Not run in this round. One DS-TWR round between two instances
       (``top_ranging`` full_round_0ppm) passes, with a ToF error of
       -0.86 ticks against a tolerance of 21.38 ticks.
   * - Timing of ``npl_rrc_sched`` and ``npl_rrc_xchg`` at 62.4 MHz.
     - Not measured by synthesis. The planner forms slot, window and round
       times with 40-bit multiplies and adds in single steps, and the
       SESS_START check chains two multiplies. The time-of-flight unit has
       0.040 ns of static slack on its own (``make synth-rrc_tof``).
   * - The scheduler keeps per-session state for eight sessions on every
       build.
     - The one-session build carries seven unused sessions of state.
   * - Untested round-controller cases.
     - An abort in the same cycle as a scheduled arm, the lost REPORT or
       FINAL paths, a session across the time wrap, a restarted session
       under one key set and a trim update during an exchange have no test.
   * - The slot property of scheduled transmissions is checked in simulation
       only.
     - Its immediate form failed in the bounded proof (``make formal``) with
       traces that were not resolved. Responder transmissions are not
       checked against the slot grid. ``make formal`` proves one RX record
       per armed receive and no transmission armed while another runs or the
       receiver is on, to depth 20, and reaches its two covers. It passed in
       21 minutes on a loaded machine (3 for the proof, the rest for the
       covers), so it is not yet part of CI.
   * - The peak tap is held in two registers (tracker word 0 and sfd word 0),
       and SLIP_DELAY resets to the value for P = 508 only.
     - The derivation in hardware is not built. The host must program both
       peak taps alike and SLIP_DELAY = P/16 - L/8 + 4 for other formats.
   * - No lock test at +40 against -40 ppm with P = 1016.
     - Not written.
   * - A detection can still come from the data symbols of an aborted frame.
     - A test on the spread of the DFT bin energy blocked real preambles
       with few stored symbols and was withdrawn. Loss of signal now ends such
       a lock (see ``abort_during_sts`` below).
   * - The Verilator runs and coverage are partial.
     - ``make test-verilator`` and ``make coverage`` have completed for fe,
       fp, cir, hif, key, pay and the round controller's arithmetic units.
       The acquisition and top-level builds compiled for over 90 minutes on a
       loaded machine and did not finish, so acq, trk, sfd, sts, tx, rrc and
       top have no coverage figure yet.
   * - The round controller's mutant rows (m04, m31) are not in the CI mutant
       step.
     - They join once the top-level ranging tests pass.
   * - A payload underrun is tested at the unit level only.
     - Forcing the payload codec's ready signal at the top level trips that
       unit's own checker.

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Acquisition (``make acq-target``, 4,000 trials and 10,000 windows):
       99.2 % detection within 16 symbols at -15 dB per pulse and 10 false
       alarms in 10,000 noise windows of 64 symbols (0.10 %), against 99 % and
       under 0.1 %, measured with host-written settings that are not the
       reset values.
     - Not measured again. The settings that the clock-offset bench prefers
       (DTHR 352, QSHIFT 10, PROD_SHIFT 8) lost the top-level early-copy
       frames as reset values, so the reset values stay at DTHR 240, QSHIFT 5,
       PROD_SHIFT 6.
   * - First path 10 dB under the strongest (``make test-fp_target``,
       first_path_weak): 79.0 % of 200 frames within 30 cm, against 90 %.
       Best figure after the attempts listed in the design manual.
     - In the model (``make test-fp_bound``) no single-bank statistic that
       keeps the clear-channel target exceeds 82.7 %. A joint search over
       the preamble and STS banks reaches 93.5 % but lets preamble-only
       energy move the first path without STS_FAIL on 10.2 % of frames, and
       at an attack rate near 1 % it reaches 53.0 %, so it was not built.
   * - Clock offset: 0.096 ppm rms over 8 frames at -10 dB per pulse with the
       reset settings (``make test-ppm_target``, the reduced count, which
       passes its bound of 0.181 ppm), against 0.1 ppm. The full count
       (``make ppm-target``, 200 frames) was not run, so the target is not
       shown met.
     - The fit now takes the symbol index since lock and the fine-stage
       symbols, with a range check on the coarse branch. The figure holds for
       the length-127 codes only.
   * - 16-symbol preambles (``make test-ppm_target``,
       short_preamble_frames): with the reset settings none of 24 frames at
       20 dB reports a timestamp (all NO_FRAME), against 99 %. With the
       acquisition settings that the clock-offset bench prefers, 22 of 24 did.
     - Strong detection before NMIN and a short fine stage are built, but the
       reset values of the acquisition registers are still the long-preamble
       settings. The top-level tests program short-preamble settings.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reason
   * - ``top_review`` rx_timestamp_slips_fast_tx and
       rx_timestamp_slips_slow_tx
     - At +40 against -40 ppm the 16-symbol frame passes, the 24-symbol
       frame ends as NO_FRAME and the 40- and 64-symbol frames end in
       PHR_ERROR or CRC_ERROR. Every reported timestamp lay within 1 cm.
   * - ``top_review`` sts_copy_early_wrong_fast_tx and
       sts_copy_early_wrong_slow_tx
     - At +40 against -40 ppm the frame with its copy 10 ns early ends in
       SFD_TIMEOUT, so the STS check never runs.
   * - ``acq_small`` small_search_k127_l4
     - Passed before the strong detection was added. On the small build the
       RTL counts one stored symbol more than the reference (3 against 2 at
       the first evaluation, with the same noise floor), so its second
       evaluation takes the normal threshold where the reference takes the
       strong one, and it declares a detection one evaluation early. Which
       count the specification means for a search that starts inside a
       symbol is not yet settled.
   * - ``fp_target`` first_path_weak, ``ppm_target`` short_preamble_frames
     - The missed targets above.

CI time
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The test step of ``.ci/run`` took 952 s on 8 cores (468 passed), against
       the aim of ten minutes, and its tests add up to about 6,100 s of one
       core, so on 2 cores it would sit near its 3,000 s limit.
     - The longest tests are two-instance and sample-memory benches of 3 to 9
       minutes each. The 16-symbol preamble bench and the data error-rate
       bench were then cut to reduced counts (``make ppm-target`` and
       ``make data-fer`` keep the full ones), which removes about 600 s of
       one core. The suite has not been timed again after that cut.

Weaknesses found by probes and reviews
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - The STS check passes a copy 10 ns early at -6, -10 and -14 dB on 4 %,
       4 % and 1 % of frames, and fails genuine weak-path frames on 15 %
       (``make test-fp_target``, sts_check_rates).
     - The check measures the STS bank at the preamble first-path tap with a
       peak-normalized ratio. A noise-normalized form needs the STS noise
       floor inside the STS unit.
   * - Preamble-only energy just under the threshold moves the first path
       without STS_FAIL on 5.1 % of frames in the model
       (``make test-fp_bound``).
     - A property of the single-bank statistic.
   * - A receive whose STS key request is refused runs on without STS
       coefficients, and the acquisition checker fires at the STS start.
     - Seen with a receive armed at a counter below the key unit's counter
       floor. The specification does not yet say how such a receive ends.
   * - At -10 dB per pulse the RTL loses more data frames than the model
       receiver (2 of 4 against 0 of 4 in ``make test-data_fer``, which
       passes within its statistical bound).
     - The rake keeps its weights from the preamble CIR while the realigner
       slips, so the sampling phase moves by up to one chip against them
       (about 1.7 dB of coded-bit SNR at 40 ppm). Following the slips needs a
       new stream from the tracker to the payload codec. PHRs are also lost
       near the start of the data, which is not yet traced.
   * - The coarse-branch range check cannot catch a wrong branch between 64
       and 88 ppm.
     - A wrong branch of a frame at 80 ppm relative lands at -72 ppm, inside
       the limit.
   * - At -10 dB, 2 of 15 frames ended as NO_FRAME after locking.
     - Probably a false loss of signal. Not traced.
   * - The compare tree gives the earliest session only while all valid
       event times lie within 2^39 - 1 ticks of each other.
     - The schedule's distance limits keep the scheduler inside that span.
   * - NOTCH_KF values 18 to 31 are reserved.
     - The canceller's frequency step is then 0 or -1.
   * - Checker lint needs waivers that the checkers' owners should remove.
     - Width warnings in ``npl_key_chk.sv`` and ``npl_acq_chk.sv``, the
       21-cycle ``$past`` in ``npl_pay_chk.sv``, and the FIFO checker inside
       ``npl_hif_chk.sv``.
   * - Specification gaps in the exchange outcomes.
     - Without REPORT a responder that collides in a contention slot ends its
       attempt at once, which contradicts the sentence that both responders
       retry. AUTH_FAIL is listed as an RX status but not in the RX status
       rule, and the RANGE words of STS_FAIL, AUTH_FAIL and RETRY_LIMIT
       records are not specified.
