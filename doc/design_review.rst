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
     - not yet covered
   * - 2
     - Receive timestamp added the slips since lock. At 40 ppm a slip after the
       CIR centre added 128 ticks (60 cm) on about 65% of frames.
     - serious
     - Start from the unslipped grid boundary, add the mean slip count over
       the committed symbols and the drift term.
     - not yet covered
   * - 3
     - A running differential sum gave 90% detection at -15 dB and 40 ppm, 83%
       after a 64-symbol noise lead-in.
     - serious
     - Two-stage search, a leaky differential sum over a window of taps and
       then a coherent 32-bin DFT confirmation over a 16-symbol history.
     - not yet covered
   * - 4
     - Search over whole symbols of P = 992 or 1016 lost the preamble at
       80 ppm relative (1.06 turns per symbol), and the half-code lag wrapped.
     - serious
     - Coherent segments of at most 508 chips, branch from quarter-code sums.
     - not yet covered
   * - 5
     - The last STS symbol and the PHR needed the matched filter at once, and
       one STS symbol left the STS bank empty.
     - serious
     - Silent STS gap of 8 S chips after the last STS symbol.
     - not yet covered
   * - 6
     - The responder's FINAL receive reserved one record, the RX record filled
       the FIFO and the ranging result was lost or stalled the controller.
     - serious
     - Reserve at arm time the words of every record the operation can
       produce. A SKIPPED or KEY_NOT_READY record without room is an overrun.
     - not yet covered
   * - 7
     - 16-bit CIR rails overflowed at the 17th symbol on the default build and
       the 5th on the 8-bit build, and D summed 27-bit products.
     - serious
     - Block floating point per CIR bank, saturating D with the coarse angle
       from unsaturated products.
     - not yet covered
   * - 8
     - An AES block in flight survived an abort or soft reset and was used by
       the next frame.
     - serious
     - Tagged requests, STS port flushed on abort, zeroization and soft reset,
       stale responses dropped, counter kept consumed.
     - not yet covered
   * - 9
     - A hardware derivation counter in the KDF context broke key agreement
       between ends that derive different sessions, and repeated after reset.
     - serious
     - Context is session identifier and host-written epoch, a repeated pair
       is refused within one root-key load, fresh epoch required after reset.
     - not yet covered
   * - 10
     - A CIR copy was read by the new symbol while the old symbol's last writes
       were still going in.
     - serious
     - The taps of the last cycles of every symbol, at least the read-to-write
       latency, are held in registers.
     - not yet covered
   * - 11
     - The half split of a CIR copy collided at grid offsets other than 0 or 4
       mod 8, and every slip moved the offset.
     - serious
     - The realigner starts every symbol on lane 0 (lanes 0 and 4 when P/4 is
       odd) and keeps it across slips.
     - not yet covered
   * - 12
     - The 32-bit lower STS counter could wrap under one key in about 19 hours.
     - minor
     - Allocation stops at the last value, operations end as KEY_NOT_READY
       until a new derivation.
     - not yet covered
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
     - not yet covered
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
     - not yet covered
   * - 21
     - The release of ``rst_n`` was not synchronized.
     - serious
     - ``npl_rst_sync`` in the top, asynchronous assertion, release through
       two flip-flops, all units reset from its output.
     - not yet covered
