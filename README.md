# Nopal-UWB

Nopal-UWB is the digital baseband and ranging controller of a UWB car-access
anchor, written in Verilog-2005. It receives and transmits HRP-style frames at
eight samples per 62.4 MHz cycle, timestamps them in 15.65 ps ticks, finds the
first path and checks the STS against the preamble. The round controller
runs host-armed transmit and receive operations and schedules up to eight
ranging sessions in blocks, rounds and slots with DS-TWR, message tags,
hopping and contention draws. One scheduled DS-TWR round between two
instances has been run at 0 ppm. The longer ranging scenarios are listed in
`doc/known_issues.rst`.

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

`.ci/run` installs what the flow needs and runs lint, elab, `make test` and
`make mutants` (without the round controller's rows). The test command is
`make test`, which runs every testbench under `dv/tests/` and ends with one
`N passed, N failed` line. `make test-NAME` runs one testbench and
`make vtest-NAME` the same testbench on Verilator. `make test-verilator` and
`make coverage` run the suite on Verilator and report line and branch
coverage per unit. `make formal` runs the bounded proofs of the round
controller with the result FIFO, and `make ranging-long` the long ranging
scenarios. `make acq-target`, `make ppm-target` and `make data-fer` run the
statistical benches at their full counts, which `make test` reduces. `make synth` synthesizes the top at the slow corner and
`make synth-units` each unit alone. The tools that run each step and their
versions are listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Acquisition at -15 dB per pulse, +-40 ppm | 99 % detection within 16 symbols, under 0.1 % false alarms per 64-symbol window | 99.2 % of 4,000 trials, 10 false alarms in 10,000 windows (0.10 %), with settings that are not the reset values | `make acq-target` |
| First path at 20 dB peak-to-noise | 95 % of frames within 10 cm | 98.5 % of 200 frames | `make test-fp_target` |
| First path 10 dB under the strongest | 90 % of frames within 30 cm | 79.0 % of 200 frames | `make test-fp_target` |
| Clock offset, 64-symbol preamble at -10 dB per pulse | under 0.1 ppm rms | 0.096 ppm rms over 8 frames with the reset settings (reduced count; the 200-frame run of `make ppm-target` has not been made) | `make test-ppm_target` |
| Transmit timing | RMARKER on the programmed chip | 48 of 48 delayed transmits, 6 at each chip offset | `make test-tx` |
| STS check, 10 ns early copy with a wrong STS | consistency flag raised | 100 of 100 copies at 0 dB flagged; genuine frames flagged on 3 % (clear) and 15 % (first path 10 dB under) | `make test-fp_target` |
| DS-TWR round between two instances, 0 ppm, 18 m | | ToF error -0.86 ticks (0.4 cm) | `make test-top_ranging` |
| Time of flight from the four intervals | | within 0.0031 m over 120 exchanges up to 100 m at +-40 ppm | `make test-rrc_tof` |

Line and branch coverage on Verilator (`make coverage`) has been measured for
the testbenches of fe, fp, cir, hif, key and pay only: 99.0 % of the lines and
97.0 % of the branches of those units. The other units have no figure yet.

The missed targets and the failing tests are listed in `doc/known_issues.rst`.
