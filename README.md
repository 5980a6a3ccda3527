# Nopal-UWB

Nopal-UWB is the digital baseband and ranging controller of a UWB car-access
anchor, written in Verilog-2005. It receives and transmits HRP-style frames at
eight samples per 62.4 MHz cycle, timestamps them in 15.65 ps ticks, finds the
first path and checks the STS against the preamble. The round controller
runs host-armed transmit and receive operations. Its scheduler for eight
ranging sessions and the DS-TWR exchange are specified but not built yet
(`doc/known_issues.rst`).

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

`.ci/run` installs what the flow needs and runs these three targets; the
test command is `make test`, which runs every testbench under `dv/tests/` and
ends with one `N passed, N failed` line. `make test-NAME` runs one testbench.
`make synth` synthesizes the top at the slow corner and `make synth-units`
each unit alone. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Acquisition at -15 dB per pulse, +-40 ppm | 99 % detection within 16 symbols, under 0.1 % false alarms per 64-symbol window | 99.2 % of 4,000 trials, 10 false alarms in 10,000 windows (0.10 %) | `make acq-target` |
| First path at 20 dB peak-to-noise | 95 % of frames within 10 cm | 98.5 % of 200 frames | `make test-fp_target` |
| First path 10 dB under the strongest | 90 % of frames within 30 cm | 79.0 % of 200 frames | `make test-fp_target` |
| Clock offset, 64-symbol preamble at -10 dB per pulse | under 0.1 ppm rms | 0.25 ppm rms over 55 frames | `make test-ppm_target` |
| Transmit timing | RMARKER on the programmed chip | 48 of 48 delayed transmits, 6 at each chip offset | `make test-tx` |

The missed targets and the failing tests are listed in `doc/known_issues.rst`.
