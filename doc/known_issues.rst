Known issues
============

Every failing test named here is listed in ``dv/tests/known_failures.txt``.
It still runs in ``make test`` and its failure is printed, but it is counted
apart and does not fail the suite.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Block, round and slot scheduling of the round controller.
     - Only the radio sequencer for host-armed operations exists. Every
       host-armed operation counts as a block boundary of its session, so
       derived keys become active when it is armed. The session table words
       are at their final addresses but the sequencer reads only the
       identifier field.
   * - DS-TWR exchange, time of flight and the RANGE record.
     - Follows the scheduler.
   * - Contention phase, hopping draws and retries.
     - Follows the scheduler. ``rrc_key_req`` is held low.
   * - Message tags of FINAL and REPORT, counters computed from position,
       responder re-anchoring and window widening.
     - Specified in the design manual, part of the DS-TWR exchange.
   * - Crystal-trim hold over a whole exchange.
     - The tracker holds a trim change only while a frame is received. No
       exchange exists yet, so no range is biased today.
   * - Coverage, formal proofs, layout of the units with SRAM macros and of the
       top, equivalence of routed netlists and gate-level simulation.
     - Not run. ``make pnr`` has laid out the sfd, trk and fp units alone.
       Lint does not read the files of ``dv/checkers``. The testbenches run on
       the simulator only, not yet on Verilator, so no coverage is counted.
   * - ``make mutants`` is not part of CI yet.
     - Of the 30 rows of ``dv/mutants/mutants.tsv``, 24 are killed by the
       unit tests, 3 are proved equivalent (m17, m26, m27) and 2 are waived
       with their reasons (m23, m31). m11 (fe) survives. It makes the
       frequency-loop step of the tone canceller truncate instead of round, and
       the specification does not yet say which, so no test can tell them
       apart and the run fails (29 passed, 1 failed, 5 minutes on 8 cores).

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
       under 0.1 %. The reduced count of ``make test`` passes.
     - The confirmation leaves about 1.5 dB over the threshold that the
       false-alarm target needs, so both figures sit at their limits. Two runs
       with other seeds (8,000 trials, 30,000 windows), from which DTHR was
       chosen, gave 99.1 % and 0.03 %.
   * - First path 10 dB under the strongest (``make test-fp_target``,
       ``first_path_weak``): 79.0 % of 200 frames within 30 cm (81.1 % of
       2,000), against 90 %. Best figure after two attempts.
     - At 20 dB peak-to-noise such a path is 10 dB above the noise, and the
       threshold that the clear-channel target needs finds it on about 82 %
       of frames. The clear-channel target is met (98.5 %).
   * - Clock offset (``make test-ppm_target``, ``make ppm-target``): 0.25 ppm
       rms over 55 frames at -10 dB per pulse with a 64-symbol preamble,
       against 0.1 ppm. About one frame in 60 locks one symbol rate (about
       152 ppm) off, and 5 of 60 end in SFD_TIMEOUT.
     - The least-squares fit takes the count of committed symbols as its
       abscissa, so a symbol classified 0 shifts every later phase and leaks
       the fine-estimate error into the slope. No range check follows the
       branch decision at lock. Only 25 to 41 symbols are committed, against
       the 48 of the budget.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Reason
   * - ``top`` abort_during_sts
     - After an abort in STS symbol 0 the transmitter still sends the data
       symbols of the aborted frame. Acquisition detects on them, the false
       lock lasts the 128-symbol SFD timeout, and the next frame ends as
       SFD_TIMEOUT. An exit from ACCUM on lost signal would end it.
   * - ``top_review`` rx_timestamp_slips_fast_tx and
       rx_timestamp_slips_slow_tx
     - At +40 against -40 ppm with preambles of 16 to 64 symbols, 6 of 8
       frames end in SFD_TIMEOUT, PHR_ERROR or CRC_ERROR. Every timestamp that
       was reported lay within 5.2 cm of the true arrival.
   * - ``top_review`` fifo_nearly_full_receive
     - The acquisition checker finds STS coefficients taken while not valid
       in a 0 ppm receive with counter 0x600. Not yet traced.
   * - ``top_review`` tx_late_at_margin
     - A delayed transmit whose first chip is 22 cycles after the arm with
       MARGIN 16 ends as TX_LATE. The boundary lies about 8 cycles later,
       because the margin is counted from an internal start cycle 3 cycles
       before the first chip and from 4 cycles after the arm, which the
       interface manual does not yet state.
   * - ``acq_target``, ``fp_target`` first_path_weak, ``ppm_target``
     - The missed targets above.

Weaknesses found by probes and reviews
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - A 16-symbol preamble is received only when detection comes within
       about 6 symbols.
     - Lock takes about 8.6 symbols after detection (coarse step, settling
       and a fine estimate over D = 4). The top-level tests program short
       preamble settings (minimum stored symbols 4, no fine pairs, one
       skipped symbol, peak fraction 64/256), and at 20 dB detection came
       between 5.3 and 10 symbols.
   * - Most frames at -10 dB per pulse end in PHR_ERROR or CRC_ERROR.
     - Seen on the clock-offset bench. Not yet traced.
   * - The first-path unit has no abort input.
     - A preamble run continues about 140 cycles after ``rrc_abort`` and
       reads the preamble bank while the next search writes into it.
   * - The SFD register SLIP_DELAY resets to the value for P = 508 only.
     - Other frame formats need the host to program P/16 - L/8 + 4.
   * - The peak tap is held in two registers (tracker word 0 and sfd word 0).
     - The host must program both with the same value.
   * - A transmit underrun of the STS or payload stream is seen only in the
       transmitter's status word.
     - The frame ends at once and ``tx_done`` still pulses, so the TX record
       does not show it.
   * - The transmitter does not check the frame-format block.
     - log2 L must be 2 to 5 and K L/4 at most 254. N_sfd above 16 wraps the
       SFD table. A programmed time more than 2^29 cycles ahead reads as past.
   * - Stale-tag protection of the STS unit holds its requests for 64 cycles
       after a flush.
     - It relies on the key unit answering within two blocks.
   * - With the STS-bank peak fraction at its reset value, the STS first path
       is missed when it is more than 9 dB under the strongest path.
     - The STS check can then call such a frame late. No test measures it.
   * - The least-squares fit of the tracker assumes consecutive committed
       symbols.
     - See the clock-offset target above.
