# Nopal-UWB

Nopal-UWB is the digital baseband and ranging controller of a UWB car-access
anchor, written in Verilog-2005. It receives and transmits HRP-style frames at
eight samples per 62.4 MHz cycle, timestamps them in 15.65 ps ticks, finds the
first path and checks the STS against the preamble. The round controller
runs host-armed transmit and receive operations and schedules up to eight
ranging sessions in blocks, rounds and slots with DS-TWR, message tags,
hopping and contention draws. Scheduled DS-TWR rounds between two
instances pass at 0 ppm and at +40 against -40 ppm. Missed targets, failing
tests and features not complete are listed in `doc/known_issues.rst`.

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
  slip and a crystal-trim output.
- CIR accumulation in preamble and STS banks of up to 1,016 taps, first-path
  search with sub-chip interpolation, multipath and NLOS indicators, and a
  joint search of both banks with eight STS noise floors, one per lag residue.
- AES-128 counter-mode STS with a consistency check against the preamble of
  three tests: presence, ratio and time.
- Rate-1/2 convolutional code with a soft-decision Viterbi decoder and CRC-16.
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
`make mutants` and `make formal`. The test command is
`make test`, which runs every testbench under `dv/tests/` and ends with one
`N passed, N failed` line. `make test-NAME` runs one testbench and
`make vtest-NAME` the same testbench on Verilator. `make test-verilator` and
`make coverage` run the suite on Verilator and report line and branch
coverage per unit and the top-level covergroup bins. `make formal` runs the
unbounded proofs of the round controller with the result FIFO, the
scheduler's hand-over rules, the stop check and the slot rule's proof at both
ends of the slot range, and `make formal-slot` that proof alone.
`make ranging-long` runs the long ranging scenarios. `make acq-target`
(with `NPL_ACQ_TARGET_SEEDS=1` or `2`), `make acq-target-k31`,
`make ppm-target`, `make rxfront-full`, `make data-fer`, `make fp-target-full`
and `make sts-attacks` run the statistical benches at their full counts,
which `make test` reduces, and `make acq-bound` and `make fp-bound` the model
bounds. `make test-times` lists the slowest runs of the last `make test`.
`make synth` synthesizes the top at the slow corner and `make synth-units`
each unit alone. `make layout` lays out the top (or `LAYOUT_UNIT=<unit>`)
and reads its reports, `make eqcheck` proves the routed netlist equal to its
source and `make gl-test` runs the gate-level reset check and frame test;
these stay outside `.ci/run` and are described in `syn/README.rst`. The tools
that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Acquisition at -15 dB per pulse, +-40 ppm, reset settings, K = 127, P = 508 | 99 % detection within 16 symbols, under 0.1 % false alarms per 64-symbol window | 99.55 % and 99.68 % of 4,000 trials on two seed sets (95 % lower ends 99.29 % and 99.44 %), 3 and 3 false alarms in 10,000 windows (upper ends 0.088 %) | `make acq-target NPL_ACQ_TARGET_SEEDS=1` and `=2` |
| Acquisition, length-31 code, P = 496 | as above | 2.82 % detection (missed), 1 false alarm in 10,000 windows | `make acq-target-k31` |
| 16-symbol preambles at 20 dB, +-40 ppm, reset settings | 99 % report a timestamp | 8 of 8 tests of the suite pass; the full count has not run on the final design | `make test-top_rxfront` |
| Frames at +40 against -40 ppm, every frame format | received, timestamp within 10 cm | 64 of 64 frames of 16 to 64 symbols and P = 124 to 1016, within 3.8 cm, on the design of an earlier round; the suite runs 8 of them | `make rxfront-full` |
| First path at 20 dB peak-to-noise, first-path unit | 95 % of frames within 10 cm | 99.5 % of 200 frames, 97.0 % with the STS bank drifted up to 0.5 chip | `make fp-target-full` |
| First path 10 dB under the strongest, first-path unit | 90 % of frames within 30 cm | 91.5 % of 200 frames, 94.0 % with drift; the suite's 50 frames gave 88.0 % (known failure), and the timestamp still takes the preamble run's first path (known issue) | `make fp-target-full` |
| Clock offset, 64-symbol preamble at -10 dB per pulse | under 0.1 ppm rms over every frame | 0.0660 ppm rms over 120 of the 121 trials reached of 200, trial 85 lost (missed) | `make ppm-target` |
| Transmit timing | RMARKER on the programmed chip | 48 of 48 delayed transmits, 6 at each chip offset | `make test-tx` |
| STS check, 10 ns early copy with a wrong STS, one STS symbol | consistency flag raised | flagged on 99, 99, 67 and 19 of 100 copies at 0, -6, -10 and -14 dB; first path moved early without the flag on 1, 1, 1 and 0; genuine frames flagged on 3 % (clear) and 25 % (first path 10 dB under) | `make sts-attacks` |
| STS check, other attacks, one STS symbol | no first path moved early without the flag | +10 dB wrong-STS copy 2 %, preamble energy 10 ns early 1 %, pulses at one chip phase 3 % (10 dB a pulse) and 0 % (20 dB) | `make sts-attacks` |
| DS-TWR round between two instances, 18 m | ToF within the tolerance derived from the timestamp accuracy | -0.11 ticks at 0 ppm (tolerance 21.38), -1.29 ticks at +40 against -40 ppm (tolerance 21.68), on the design of the last round | `make test-top_ranging` |
| Two responders in one contention slot, key change between blocks, eight sessions over one block | every record as the model expects | all three pass | `make test-top_ranging` |
| Time of flight from the four intervals | | within 0.0031 m over 120 exchanges up to 100 m at +-40 ppm | `make test-rrc_tof` |
| Data frames at -10 and -4 dB per pulse, +-40 ppm | | RTL 2 and model 3 frame errors of 20 at -10 dB, none of 20 for either at -4 dB | `make data-fer` |

The proofs of `make formal` at two sessions: every armed receive ends in
exactly one RX record (k-induction at depth 4 on `npl_rrc` with
`npl_hif_fifo`, the scheduler's outputs cut free under three hand-over rules
that abc pdr proves on the scheduler), and every transmission that the
scheduler hands over lies inside its own slot (induction, 120 of 120 checks
at 8,383 cycles with 3 slots and at 16,777,215 cycles with 15 slots). The
assumptions and where each is proved or asserted are in `formal/README.rst`.

Line and branch coverage on Verilator (`make coverage`, a partial run of 323
runs of the unit folders, rx_backend and three top_ranging tests, before this
round's merges; the other top-level folders did not run for time).

| Unit | Lines | Branches |
| --- | --- | --- |
| acq | 100 % | 98.5 % |
| cir | 99.8 % | 99.4 % |
| common | 100 % | 100 % |
| fe | 99.4 % | 96.9 % |
| fp | 99.6 % | 98.5 % |
| hif | 97.7 % | 98.7 % |
| key | 99.4 % | 97.9 % |
| pay | 98.9 % | 98.7 % |
| rrc | 98.5 % | 96.8 % |
| sfd | 99.8 % | 99.0 % |
| sts | 100 % | 100 % |
| trk | 98.8 % | 94.1 % |
| tx | 99.6 % | 99.2 % |
| all | 99.2 % | 97.7 % |

Synthesis of the top at the slow corner against 16.03 ns (`make synth`):
1,072,023 cells, 110,336 registers and 22 SRAM macros, 16.96 mm2, with
0.012 ns to spare by the layout estimate. The small build (`make synth
BUILD=small`) has 923,956 cells and 13.79 mm2 and misses the clock by 0.17 ns
in the SFD pattern sum. The synthesized top leaves reset with every output
known (`make gl-reset-synth`). The top was not laid out; `npl_pay` alone was
laid out with setup met by 2.258 ns at the slow corner, hold by 0.191 ns at
the fast corner and no router DRC violation (`make layout-flow
LAYOUT_UNIT=pay`), and its routed netlist is proved equal to its source
(`make eqcheck LAYOUT_UNIT=pay`).

The last `.ci/run` on a clean clone of this round's design, on 8 cores with
an empty HOME, took 2,835 s: lint 50 s, elab 7 s, `make test` 1,643 s
(639 passed, 2 failed, 2 known failures; 10,513 s of processor time), the
mutant step 817 s (44 rows passed, none failed, four known survivors not
run) and `make formal` 313 s. The two failures were fixed after that run:
the top checker did not yet take the RX record with CFG_ERR that the
interface manual gives, and the weak-path first-path test at the suite's 50
frames gave 88.0 % and is now a known failure. Both folders were run again
after the fixes (`make test-fp_target test-top_review`): 5 and 29 passed,
none failed, one known failure. A clean-clone run pinned to
two cores with make -j2, on the state before this round's merges, reached the
3,000 s limit of its test step after 199 of about 430 runs, so the whole run
does not fit 6,000 s on two cores. Both are in `doc/known_issues.rst`.
