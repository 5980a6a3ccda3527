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
coverage per unit. `make formal` runs the bounded proofs of the round
controller with the result FIFO, `make formal-slot` the bounded check of the
slot rule on the scheduler, and `make ranging-long` the long ranging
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
| 16-symbol preambles at 20 dB, +-40 ppm, reset settings | 99 % report a timestamp | 6 of 6 in the suite, 60 of 60 in one longer run; the full count has not run | `make test-top_rxfront` |
| Frames at +40 against -40 ppm, every frame format | received, timestamp within 10 cm | 64 of 64 frames of 16 to 64 symbols and P = 124 to 1016, within 3.8 cm (the full counts of the slip and format tests, run before the last merge; the suite runs 8 of them) | `make rxfront-full` |
| First path at 20 dB peak-to-noise | 95 % of frames within 10 cm | 98.5 % of 200 frames | `make test-fp_target` |
| First path 10 dB under the strongest | 90 % of frames within 30 cm | 79.0 % of 200 frames | `make test-fp_target` |
| Clock offset, 64-symbol preamble at -10 dB per pulse | under 0.1 ppm rms | 0.122 ppm rms over 86 frames from six seeds, with 4 of 90 frames lost (missed); 0.057 ppm rms over the suite's 8 frames | `make test-ppm_target` |
| Transmit timing | RMARKER on the programmed chip | 48 of 48 delayed transmits, 6 at each chip offset | `make test-tx` |
| STS check, 10 ns early copy with a wrong STS | consistency flag raised | 100 of 100 copies at 0 dB flagged; genuine frames flagged on 3 % (clear) and 13 % (first path 10 dB under) | `make test-fp_target` |
| DS-TWR round between two instances, 18 m | ToF within the tolerance derived from the timestamp accuracy | -0.36 ticks at 0 ppm (tolerance 21.38), -1.29 ticks at +40 against -40 ppm (tolerance 21.68) | `make test-top_ranging` |
| Eight sessions interleaved, slow host | every record as the model expects | 16 of 16 exchanges, ToF errors -1.86 to +0.39 ticks | `make ranging-long` |
| Time of flight from the four intervals | | within 0.0031 m over 120 exchanges up to 100 m at +-40 ppm | `make test-rrc_tof` |
| Data frames at -10 dB per pulse, +-40 ppm | | RTL 1 and model 1 frame error of 8 on the same samples | `make test-data_fer` |

Line and branch coverage on Verilator (`make coverage`, a run before the last
merges, without the top-level benches, which time out there):

| Unit | Lines | Branches |
| --- | --- | --- |
| acq | 99.9 % | 98.7 % |
| cir | 99.0 % | 98.2 % |
| fe | 99.4 % | 96.9 % |
| fp | 99.6 % | 98.4 % |
| hif | 97.7 % | 98.7 % |
| key | 99.4 % | 97.9 % |
| pay | 98.5 % | 96.6 % |
| rrc | 97.2 % | 94.5 % |
| sfd | 99.4 % | 98.9 % |
| sts | 100 % | 100 % |
| trk | 98.5 % | 94.9 % |
| tx | 99.3 % | 98.5 % |
| common | 26.5 % | 28.6 % |
| all | 97.9 % | 96.0 % |

Every unit of the round controller meets 16.03 ns at the slow corner by the
layout estimate of synthesis (`make synth-rrc`, 0.06 ns to spare), with the
static estimates listed as a weakness.

The last `.ci/run` on a clean clone passed lint, elab, `make test` (529
passed, 0 failed, 1 known failure) and `make formal`, and failed its mutant
step: two rows had lost their lines to this round's changes, and after they
were moved m16 is killed and m14 still survives. The missed targets, the
surviving mutant and the failing tests are listed in `doc/known_issues.rst`.
