# Nopal-UWB

Nopal-UWB is the digital baseband and ranging controller of a UWB car-access
anchor, written in Verilog-2005. It receives and transmits HRP-style frames at
eight samples per 62.4 MHz cycle, timestamps them in 15.65 ps ticks, finds the
first path and checks the STS against the preamble. The round controller
runs host-armed transmit and receive operations and schedules up to eight
ranging sessions in blocks, rounds and slots with DS-TWR, message tags,
hopping and contention draws. Scheduled DS-TWR rounds between two
instances pass at 0 ppm and at +40 against -40 ppm. The ranging scenarios
that have not run on the final design are listed in `doc/known_issues.rst`.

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
- Two-stage preamble search, carrier and clock tracking with sample slip and a
  crystal-trim output.
- CIR accumulation in preamble and STS banks of up to 1,016 taps, first-path
  search with sub-chip interpolation, multipath and NLOS indicators.
- AES-128 counter-mode STS with a consistency check against the preamble.
- Rate-1/2 convolutional code with a soft-decision Viterbi decoder and CRC-16.
- Delayed transmission placed to the chip.
- Key derivation by NIST SP 800-108 with AES-CMAC, zeroization.
- Session scheduler with a registered compare tree, slot plan, receive
  windows with responder re-anchoring and drift widening, retries, STS
  counters from position, hopping and contention draws from AES.
- DS-TWR with POLL, RESP, FINAL and REPORT, AES-CMAC tags under a derived
  message key, a shift-and-add and non-restoring time-of-flight unit.
- APB slave, result FIFO of typed records, one interrupt.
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
coverage per unit. `make formal` runs the proofs of the round
controller with the result FIFO and the slot rule's proof on the scheduler,
`make formal-slot` that proof alone, and `make ranging-long` the long ranging
scenarios. `make acq-target`, `make ppm-target`, `make rxfront-full` and
`make data-fer` run the statistical benches at their full counts, which
`make test` reduces, and `make acq-bound` the model bound of the preamble
search. `make test-times` lists the slowest runs of the last `make test`.
`make synth` synthesizes the top at the slow corner and
`make synth-units` each unit alone. The tools that run each step and their
versions are listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Acquisition at -15 dB per pulse, +-40 ppm, reset settings | 99 % detection within 16 symbols, under 0.1 % false alarms per 64-symbol window | 99.05 % of 4,000 trials, 9 false alarms in 10,000 windows (met without margin; model 99.18 % and 3 by `make acq-bound`) | `make acq-target` |
| 16-symbol preambles at 20 dB, +-40 ppm, reset settings | 99 % report a timestamp | 4 of 4 in the suite; the full count has not run on the final design | `make test-top_rxfront` |
| Frames at +40 against -40 ppm, every frame format | received, timestamp within 10 cm | 64 of 64 frames of 16 to 64 symbols and P = 124 to 1016, within 3.8 cm (the full counts of the slip and format tests, run before this round's tracker and SFD changes; the suite runs 8 of them, which pass) | `make rxfront-full` |
| First path at 20 dB peak-to-noise | 95 % of frames within 10 cm | 98.5 % of 200 frames | `make test-fp_target` |
| First path 10 dB under the strongest | 90 % of frames within 30 cm | 79.0 % of 200 frames | `make test-fp_target` |
| Clock offset, 64-symbol preamble at -10 dB per pulse | under 0.1 ppm rms over every frame | 0.0574 ppm rms over the suite's 8 frames; 0.0669 ppm over 24 of 25 frames (one lost) and 0.0541 ppm over 22 frames in two longer runs; one more frame 0.71 ppm off (not shown over every frame) | `make test-ppm_target` |
| Transmit timing | RMARKER on the programmed chip | 48 of 48 delayed transmits, 6 at each chip offset | `make test-tx` |
| STS check, 10 ns early copy with a wrong STS | consistency flag raised | 100 of 100 copies at 0 dB flagged; genuine frames flagged on 3 % (clear) and 13 % (first path 10 dB under) | `make test-fp_target` |
| DS-TWR round between two instances, 18 m | ToF within the tolerance derived from the timestamp accuracy | -0.11 ticks at 0 ppm (tolerance 21.38), -1.29 ticks at +40 against -40 ppm (tolerance 21.68) | `make test-top_ranging` |
| Eight sessions interleaved, slow host | every record as the model expects | 16 of 16 exchanges, ToF errors -2.17 to -0.67 ticks (before the round controller's register stages) | `make ranging-long` |
| Time of flight from the four intervals | | within 0.0031 m over 120 exchanges up to 100 m at +-40 ppm | `make test-rrc_tof` |
| Data frames at -10 dB per pulse, +-40 ppm | | RTL 1 and model 1 frame error of 8 on the same samples | `make test-data_fer` |

Line and branch coverage on Verilator (`make coverage`, a run before the last
merges, which brought the shared divider and the scheduler, tracker and SFD
changes; three top-level runs were stopped for time and are not counted).
`rtl/top` holds only instances and one assignment, so it has no points.

| Unit | Lines | Branches |
| --- | --- | --- |
| acq | 100 % | 100 % |
| cir | 100 % | 100 % |
| common | 100 % | 100 % |
| fe | 99.4 % | 96.9 % |
| fp | 100 % | 100 % |
| hif | 97.7 % | 98.7 % |
| key | 99.4 % | 97.9 % |
| pay | 99.3 % | 99.6 % |
| rrc | 98.4 % | 96.6 % |
| sfd | 100 % | 99.5 % |
| sts | 100 % | 100 % |
| trk | 99.4 % | 95.8 % |
| tx | 100 % | 100 % |
| all | 99.4 % | 98.4 % |

Every unit of the round controller meets 16.03 ns at the slow corner by both
the layout estimate and the static estimate of synthesis (`make synth-rrc`,
1.51 ns and 0.47 ns to spare; the thinnest unit is the exchange with 0.18 ns
static, `make synth-rrc_xchg`).

The last `.ci/run` on a clean clone passed every step: lint (43 s), elab,
`make test` (590 passed, 0 failed, 1 known failure, 846 s on 8 cores),
the mutant step (30 rows, none surviving, 572 s) and `make formal` with the
slot proof (183 s). The missed targets, the CI time on two cores and the
failing test are listed in `doc/known_issues.rst`.
