# Nopal-UWB

Nopal-UWB is the digital baseband and ranging controller of a UWB car-access
anchor, written in Verilog-2005. It receives and transmits HRP-style frames at
eight samples per 62.4 MHz cycle, timestamps them in 15.65 ps ticks, finds the
first path and checks the STS against the preamble. The round controller
runs host-armed transmit and receive operations and schedules up to eight
ranging sessions in blocks, rounds and slots with DS-TWR, message tags,
hopping and contention draws. Scheduled DS-TWR rounds between two
instances pass at 0 ppm and at +40 against -40 ppm. Missed targets, failing
tests and features not complete are listed in `doc/known_issues.rst`, among
them the size of the first-path unit, the clock-offset and length-31
acquisition targets, the layout of eight of the twelve units, and frames lost
at +40 against -40 ppm after a strong detection and on 32-symbol preambles
since the fine frequency stage was added.

```
 adc_i/q   +----+   +-----+   +-----+   +-----+   +----+
 --------->| fe |-->| trk |-->| acq |-->| cir |<->| fp |
           +----+   +-----+   +-----+   +-----+   +----+
             |         |         |                   |
   rx_gain <-+         |         +------>+-----+<----+
   xtal_trim <---------+         |       | sfd |  time base, timestamps
                                 |       +-----+
                                 +------>+-----+       +-----+
                                 |       | sts |<----->| key |  AES, KDF
                                 |       +-----+       +-----+
                                 +------>+-----+          ^
                                         | pay |  Viterbi, CRC
                                         +-----+          |
 tx_chip   +----+                                         |
 <---------| tx |<------- STS pulses, coded bits          |
           +----+                                         |
              ^        +---------------------------+      |
              +--------| rrc  sequencer, sessions  |------+
                       +---------------------------+
                                    |
 APB, irq  +----------------------------------------+
 <-------->| hif  registers, tables, FIFO, CIR read |
           +----------------------------------------+
```

## Features

- Preamble codes of length 31 or 127 from a loadable table, SFD patterns and
  the STS bit map in loadable tables.
- Two-stage preamble search with the stored search values derotated by the
  carrier turn of the symbol before, carrier and clock tracking with sample
  slip, a fine frequency stage that takes its pairs only after the last
  timing correction, and a least-squares fit that steps the oscillator
  during the preamble and corrects it at SFD detection. Each record gives
  the source of its clock-offset estimate (fit, fine or coarse).
- Crystal-trim output that moves only on a fitted estimate from a frame of a
  session's own exchange that passed the STS check, by a limited step,
  clamped to the pull range and held until the exchange ends.
- CIR accumulation in preamble and STS banks of up to 1,016 taps, first-path
  search with sub-chip interpolation, multipath and NLOS indicators, and a
  joint search of both banks with eight STS noise floors, one per lag residue.
- Receive timestamp, RX record and the DS-TWR intervals from the joint first
  path whenever the STS run does not fall back, else from the preamble run.
  The record waits for the STS run, within a stated bound.
- AES-128 counter-mode STS with a consistency check against the preamble of
  three tests (presence, ratio and time) and three outcomes: PASS, FAIL and
  UNVERIFIED, which is flagged and never a pass.
- A rake of up to 16 fingers that follows the sampling phase of the data and,
  with a decision-directed loop, its carrier phase. Rate-1/2 convolutional
  code with a soft-decision Viterbi decoder and CRC-16.
- Delayed transmission placed to the chip.
- Key derivation by NIST SP 800-108 with AES-CMAC, zeroization.
- Session scheduler with a registered compare tree, slot plan, receive
  windows with responder re-anchoring and drift widening, retries, STS
  counters from position, hopping and contention draws from AES.
- DS-TWR with POLL, RESP, FINAL and REPORT, AES-CMAC tags under a derived
  message key, a shift-and-add and non-restoring time-of-flight unit.
- APB slave, result FIFO of typed records, one interrupt. Frame format,
  tables and tracker settings are locked while an operation is armed or a
  session runs, and settings that cannot work are refused.
- Build parameters SESSIONS (1 to 8), CIR_TAPS (512 to 1016) and ADC_WIDTH
  (5 to 8).

The specification is in `doc/`: `design.rst`, `interface.rst`,
`test_plan.rst`, `design_review.rst` and `known_issues.rst`.

## Running the tests

```
make lint
make elab
make test
```

`.ci/run` installs what the flow needs and runs lint, elab, `make test`,
`make coverage`, `make mutants` and `make formal`, each under its own time
limit. The test command is `make test`, which runs every testbench under
`dv/tests/`, the long top-level folders (`top_ranging`, `top_review`, `top`)
on Verilator, and ends with one `N passed, N failed` line. It holds every
directed and corner-case test and each target test at a reduced count.
`make test-full`, part of every release, runs the suite with every target at
its full count, the long folders on both simulators, the long ranging
scenarios, and `make ppm-target`, `make acq-target-k31` and `make
sts-attacks`. `make test-NAME` runs one testbench and `make vtest-NAME` the
same testbench on Verilator. `make coverage` merges the Verilator runs and
fails a unit under 90 % of its lines or branches, or a covergroup bin or cover
property that is empty and not listed as a known hole in
`scripts/coverage_exclusions.txt`. `make formal` runs the unbounded proofs of
the round controller with the result FIFO, the scheduler's hand-over rules,
the stop check and the slot rule's proof at both ends of the slot range.

The statistical benches at full count: `make acq-target` and `make
acq-target-k31` (with `ACQ_LOG2L`, `ACQ_SNR` and `NPL_ACQ_TARGET_SEEDS`),
`make ppm-target`, `make rxfront-full`, `make rxclean-full` (clean strong
frames over every format), `make data-fer`, `make
fp-target-full` (the RX record's timestamp through the top), `make
fp-unit-target-full` (the first-path unit alone) and `make sts-attacks`, and
the model bounds `make acq-bound`, `make fp-bound` and `make slip-bound`. `make test-times` lists
the slowest runs of the last `make test`.

`make synth` synthesizes the top at the slow corner, `make synth-units` and
`make synth-<unit>` each unit alone, and `make synth-fp-parts` the
first-path unit's submodules. The top is far past 40,000 cells, so it is
synthesized and timed whole but laid out unit by unit. `make pnr` synthesizes
and lays out each of the twelve units from one config and one unit SDC, reads
their reports into one row each (`make pnr-table`), proves each routed unit
equal to its source (`make eqcheck`) and runs the gate-level reset check and a
transmit with its record on the synthesized top (`make gl-test`). It runs every
step and fails if any layout, row, proof or gate-level check fails.
These stay outside `.ci/run` and are described in
`syn/README.rst`. The tools that run each step, and their versions, are
listed in `tools/README.rst`.

## Measured results

Figures marked as from a branch were measured on one unit's change before
the merge of this round, and figures marked as an earlier design were not
measured again.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Acquisition at -15 dB per pulse, +-40 ppm, K = 127, P = 508 | 99 % detection within 16 symbols, under one false alarm in 1,000 windows of 64 symbols | 99.55 % of 4,000 trials, 3 false alarms in 10,000 windows | `make acq-target ACQ_LOG2L=2` |
| Acquisition, K = 127, P = 1016 | as above | 6.40 % (missed; 3 of 16 decisions differ from the bench's integer reference, not traced), 2 false alarms | `make acq-target ACQ_LOG2L=3` |
| Acquisition, length-31 code | as above | P = 124, 248, 496 and 992: 1 of 4,000, 4.13 %, 2.82 % and 0 % (missed). No 16-symbol search can meet it: the ideal search reaches 33.6, 29.6, 25.9 and 22.5 % at -15 dB, and 99 % near -11.3 dB. The RTL lies 2.0 dB from the ideal search (71.03 % at -11.3 dB, P = 496). Measured before the early strong test and the 13 and 23 DFT bins at P = 124 and 248, and not run again | `make acq-target-k31 ACQ_LOG2L=2` to `5`, `ACQ_SNR=-11.3` |
| First path through the top, 20 dB CIR peak-to-noise, 0 and +40 against -40 ppm | 95 % of RX timestamps within 10 cm | suite of 4 frames a case, 32-symbol preamble, 12 STS symbols: 1 of 4 within 10 cm at 0 ppm (three frames NO_FRAME, known failure), 0 of 4 at +40 against -40 ppm (every frame NO_FRAME, known failure). The 200-frame runs were not made | `make fp-target-full`, suite `make test-top_fp` |
| First path 10 dB under the strongest, through the top | 90 % within 30 cm | suite: 0 of 4 at 0 ppm and at +40 against -40 ppm, every frame NO_FRAME (known failures). The 200-frame runs were not made | `make fp-target-full`, suite `make test-top_fp` |
| DS-TWR round with the responder's first path 10 dB under the strongest | ToF within 30 cm | one round each: ToF 0.1 cm off at 0 ppm and 0.7 cm at +40 against -40 ppm. The STS check still flags most genuine frames with such a weak first path (see STS check, genuine frames), so a round can end without a ToF | `make test-top_fp_twr` |
| Clock offset, 64-symbol preamble at -10 dB per pulse, 0 ppm and +40 against -40 ppm | under 0.1 ppm rms over every frame | not shown: the full run was not made on this design. Suite of 16 frames (12 at 0 ppm, 4 at +-80 ppm relative): 11 full fits at 0.087 ppm rms, 0.094 ppm rms over the 15 estimates, one frame NO_FRAME. The model of the fit gives 98 % full fits at 0.080 to 0.082 ppm rms for a detection by symbol 10 | `make ppm-target`, suite `make job.ppm_target.test_fit_full.full_fit_at_minus_10_db`, model `make test-trk` (fit_bound_at_minus_10_db) |
| Crystal trim over 64-symbol DS-TWR rounds | converges, third-party frames leave it | responder at +6 ppm stepped 128 to 80 (0.000 ppm) in six rounds with the trim held through each exchange, and the run was stopped after seven of its ten rounds; third-party and host-armed frames left the trim unmoved | `make job.top_trim.test_trim.<name>` with `NPL_TRIM_ROUNDS=10 NPL_TRIM_OFFSET_PPM=6` |
| Transmit timing | RMARKER on the programmed chip | 48 of 48 delayed transmits, 6 at each chip offset | `make test-tx` |
| STS check, attacks, one and 64 STS symbols, RTL | a 10 ns early copy with a wrong STS raises the flag, no first path moved early without it | 200 frames a row on the first-path branch: no attacked frame passed with its first path moved early; the 0 dB and +10 dB copies and the comb flagged on every frame. Not measured again after the ratio reference moved to the strongest of three taps | `make sts-attacks` |
| STS check, attacks, model | as above | 1,000 frames a row: a +20 dB copy passed early on 9 frames, 0 and -6 dB copies on 1 each, pulse trains on 1 or 2 (missed, listed) | `make fp-bound` |
| STS check, genuine frames | stated | flagged on 3.5 % (one STS symbol) and 2.5 % (64) clear, and on 76.5 % and 84 % with the first path 10 dB under the strongest, the cost of a presence factor of 15 floors | `make sts-attacks` |
| DS-TWR round between two instances, 18 m | ToF within the tolerance of the timestamp accuracy | -1.61 ticks at 0 ppm (tolerance 21.38) and -1.79 ticks at +40 against -40 ppm (tolerance 21.68), on Verilator | `make test-top_ranging` |
| Eight sessions over one block, slow host | every record as the model expects | passed on Verilator, 10.35 ms simulated, on the CI branch | `make ranging-long` |
| Time of flight from the four intervals | | within 0.0031 m over 120 exchanges up to 100 m at +-40 ppm, earlier design | `make test-rrc_tof` |
| Clean strong frames at +12 dB per pulse (K = 127, L = 4, and K = 31, L = 4 to 16), 0 to +-40 ppm | every frame OK with its payload, timestamp within 10 cm | suite: every frame OK with its payload and within 10 cm in `clean_frames` (3), `clean_k31_long_preamble` (5), `long_preamble_k31` (4, NPRE 40 to 255), `long_preamble_k127` (2), the three runs of frames with a slip in the accumulation (10), P = 124 frames of 60 to 127 bytes (`p124_long_payload`), LS_EN 0 (`ls_off_k31_l8`, `ls_off_k127_l4`) and FINE_PAIRS 0 (`fine_pairs_0_k31_l8`), long STS after P = 124 preambles (`long_sts_p124` (4, NSTS 96 to 127), `long_sts_p124_short_preamble` (2)), short length-31 preambles with FINE_PAIRS 0 and ZK_SKIP 0 (`short_k31_p124` (7, NPRE 16 to 47), `short_k31_p248` (5)), and the small-build cases. The 300-frame and 200-frame runs and the full counts of the long-STS and short-preamble tests were not made on this design. At P = 124 the acquisition unit's bench declares 1 frame of 6 too late for a 16-symbol preamble (known failure) | `make rxclean-full`, suite `make test-top_rxclean test-top_rxclean_small` |
| Data frames at -10 and -4 dB per pulse, +-40 ppm | | with the carrier phase loop, on the payload unit's branch before the merge: RTL 0 and model 0 frame errors of 20 at -10 dB, and of 4 at -4 and +2 dB; the full count at -4 and +2 dB was not run | `make data-fer` with `NPL_DATA_FER_SNR` one point at a time |

The proofs of `make formal` at two sessions: every armed receive ends in
exactly one RX record, now with the wait for the STS run in its assumptions
(k-induction at depth 4 on `npl_rrc` with `npl_hif_fifo`, the scheduler's
outputs cut free under three hand-over rules that abc pdr proves on the
scheduler), and every transmission that the scheduler hands over lies inside
its own slot (induction, 120 of 120 checks at 8,383 cycles with 3 slots and at
16,777,215 cycles with 15 slots). The assumptions and where each is proved or
asserted are in `formal/README.rst`.

Line and branch coverage on Verilator (`make coverage` in the clean-clone
`.ci/run` below, 338 runs merged: the unit folders and the Verilator runs of
`top`, `top_review` and `top_ranging`). 26 of the 54 covergroup bins of the
top checker and 4 of the 5 cover properties were hit, and the rest are listed
as known holes with their reasons in `scripts/coverage_exclusions.txt`.

| Unit | Lines | Branches |
| --- | --- | --- |
| acq | 100 % | 99.3 % |
| cir | 100 % | 100 % |
| common | 100 % | 100 % |
| fe | 99.4 % | 96.9 % |
| fp | 99.7 % | 98.3 % |
| hif | 97.7 % | 98.1 % |
| key | 99.1 % | 93.8 % |
| pay | 99.5 % | 99.7 % |
| rrc | 98.8 % | 97.5 % |
| sfd | 100 % | 99.6 % |
| sts | 100 % | 100 % |
| trk | 98.1 % | 97.2 % |
| tx | 100 % | 100 % |
| all | 99.2 % | 98.3 % |

Mutants (`make mutants`, 54 rows, deliberate test bugs applied to a copy):
the mutant step runs every row and ends with the count of each result. In the
clean-clone `.ci/run` below, 43 rows were killed, 9 proved equivalent (m17,
m26, m27, m33 and m49 by eqy, m31, m35, m44 and m50 by miter) and m23 and m47
waived, the two that the rules allow, and no row survived. m53 is killed by a
first-path test with the path on the last tap of the bank, m27 is proved on
the tracker estimator alone, and m31 in two halves on the sequencer and the
host FIFO. m05 and m19 left the table when their lines were rewritten, and
both had been killed (`dv/mutants/README.rst`).

## Synthesis and layout

The clock is constrained at 16.0256 ns (62.4 MHz) in every synthesis, layout
and gate-level run. Each signal between two units has a share of the period,
so the budgets of a path through two units add up to the period, and the
units that own chip ports take the top's delays on them (`syn/README.rst`).

`make synth` of the default build gives 1,328,684 cells, 132,841 registers
(the 22 SRAM macros included) and 20.28 mm2, with 0.378 ns to spare by the
layout estimate (-5.002 ns static). The small build met it by 0.360 ns and the wide build by 0.165 ns on
an earlier design (`make synth BUILD=small`, `BUILD=wide`). Every unit
synthesized alone meets the clock by the layout estimate, the tightest with
0.017 ns to spare (pay, `make synth-<unit>`), and rrc and key with 0.019 ns. The first-path unit is
321,202 cells against a plan of 120,000 (`make synth-fp`), which is listed.

Every unit was synthesized and laid out again on its present RTL (`make
pnr-<unit>` or `make unit-<unit>`). Eleven units route every net with no
router DRC or antenna violation, meet setup and hold at both corners and
recovery and removal, and give every port a minimum and a maximum delay
(`make pnr-table`). The acquisition unit misses setup at the slow corner by
0.364 ns on its outputs to other units, so `make pnr` does not pass. fe, trk
and cir are synthesized with every register kept, and tx, sts, hif, key,
rrc, pay, fe, trk and cir are proved equal to their source (`make
eqcheck-<unit>`). The proofs of fp and sfd ended undecided at their budgets, and
that of acq was not run. `make pnr` was not run end to end on the merged
design. The PDK's LVS of tx matches and its DRC finds only six density
markers, because the flow has no fill step (`make layout-lvs`, `make
layout-drc`, `LAYOUT_UNIT=tx`), and neither check was run on the other
units. The synthesized top leaves reset with every output known and passes a
transmit with its record read over APB (`make gl-test`).
The figures and misses are in `syn/README.rst` and `doc/known_issues.rst`.

## CI

A clean clone of the merged design was run with `.ci/run` on 8 cores, with
HOME set to an empty folder, while layouts and proofs shared the machine, and
exited 0: lint 51 s, elab 7 s, `make test` 2,130 s (845 passed, 0 failed, 8
known failures), `make coverage` 310 s (passed), `make mutants` 356 s (54
rows: 43 killed, 9 equivalent, 2 waived) and `make formal` 240 s (passed).
Only documents changed after it.

`.ci/run` does not fit 3,600 s on two cores. It was not run pinned to two
cores. The plan in `doc/test_plan.rst`, from measured processor times, gives
about 8,350 s. The step limits in
`.ci/run` (6,550 s in all) fit the 8-core landing.
