Nopal-UWB design
================

Nopal-UWB is the digital baseband and ranging controller of a UWB car-access
anchor. It transmits and receives HRP-style frames, timestamps every frame at
its ranging marker, finds the first path, checks the scrambled timestamp
sequence (STS) against the preamble and runs double-sided two-way ranging for
up to eight sessions in hardware. The host microcontroller sees an APB slave, a
result FIFO of typed records and one interrupt line.

The block is synchronous to one 62.4 MHz clock (``clk``). The converter
delivers eight complex samples per cycle at 499.2 Msps, one sample per chip,
and the transmitter sends eight ternary chips per cycle. The receive and
transmit datapaths have no backpressure, and every unit between the converter
and the CIR memories accepts eight samples in every cycle.

Time units
----------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - tick (timestamp unit)
     - 1/(128 x 499.2 MHz), 15.65 ps
   * - chip
     - 128 ticks, 2.003 ns
   * - cycle
     - 8 chips, 1024 ticks, 16.0256 ns
   * - system time
     - 40-bit tick counter, advances by 1024 every cycle, wraps after 17.2 s

System time is kept by the SFD and timestamp unit and is visible on
``sfd_systime``. Its 10 low bits are always zero. In the cycle where
``sfd_systime`` equals X, lane j of a sample or chip bus carries the sample
taken, or the chip sent, at X + 128 j ticks. Lane 0 is the earliest, and lane j
of a bus of W-bit lanes is bits ``[j*W +: W]``.

Frame format
------------

A frame is a preamble, an SFD, an STS, a silent STS gap, the PHR and the
payload. The lengths are fields of the frame-format register block, which the
transmitter and the receiver share.

.. list-table::
   :header-rows: 1

   * - Field
     - Structure
   * - preamble
     - N_pre symbols. A symbol is the code of length K from the code table, one
       code chip every L chips, so a symbol lasts P = K L chips. The supported
       formats are K = 31 with L = 4, 8, 16 or 32 (P = 124, 248, 496 and 992)
       and K = 127 with L = 4 or 8 (P = 508 and 1016). P must not exceed
       CIR_TAPS.
   * - SFD
     - N_sfd symbols (8 or 16). Symbol i is the preamble symbol multiplied by
       entry i of the SFD table (+1, -1 or 0). Entry 0 is sent first.
   * - STS
     - N_sts symbols of S = CIR_TAPS/8 pulses. A pulse is sent at chip 0 of
       every group of 8 chips, so an STS symbol lasts 8 S chips (S cycles).
   * - STS gap
     - 8 S silent chips after the last STS symbol.
   * - PHR
     - 16 bits, coded on its own, in data symbols.
   * - payload
     - 0 to 127 bytes and the CRC-16, coded together, in data symbols.

The default preamble is K = 127 and L = 4 (P = 508) with the binary
m-sequence of length 127, whose 127 chips are all nonzero. A 64-pulse code
would give 3 dB less symbol energy and no margin for the acquisition target.
The default channel is channel 5 (6489.6 MHz carrier), and the frame-format
block holds the ratio of chip rate to carrier frequency (default 5041/65536) so
that the tracker converts frequency to ppm without a divider.

The ranging marker (RMARKER) is the first chip of the first STS symbol. Every
timestamp, received or transmitted, is an RMARKER time in ticks.

STS sequence
~~~~~~~~~~~~

The STS pulses are the bits of AES-128 in counter mode. For a lower counter
value c, the block is AES(K_sts, {U, c}), where U is the 96-bit upper part of
the counter block given by the key derivation and c fills the 32 least
significant bits. The first block of a frame uses the counter that the round
controller gives with the operation (``rrc_sts_ctr``), and c increases by one
for each following block of the same frame.

Bit b (0 to 127) of a block is bit 7 - (b mod 8) of byte b/8, so the most
significant bit of byte 0 is bit 0. Pulse n of the STS, counted from its first
pulse, takes block n/128 and, within it, bit ``map[n mod 128]`` of the STS
bit-map table. A bit of value 0 gives a +1 pulse and a 1 gives a -1 pulse. The
table resets to the identity.

Data symbols
~~~~~~~~~~~~

A data symbol carries one coded bit in 128 chips (16 cycles). It has 16 pulses,
one at chip 0 of every group of 8. Pulse j is +1 where bit j of
``NPL_DATA_PATTERN`` (16'b0010_1100_1110_1010) is 0 and -1 where it is 1, as
for code chips and STS bits, multiplied by +1 for a coded 0 and by -1 for a
coded 1.

The PHR holds the payload length in bytes in bits [6:0]. Bits [15:7] are zero.
The PHR and the payload bytes are sent least significant bit first. The CRC-16
has the polynomial 0x1021 and the initial value 0. It is computed over the PHR
bits and then the payload bits in transmission order: for each bit b,
f = b xor crc[15], crc = (crc << 1) mod 2^16, and if f is set crc = crc xor
0x1021. The CRC follows the payload, most significant bit first.

The convolutional code has constraint length 7, generators 133 and 171
(octal), the g0 output first, and a register that starts at zero. The most
significant bit of each generator taps the newest input bit. The PHR is
coded and terminated with 6 zero tail bits on its own (44 coded bits), so the
payload length is known before the payload arrives. The payload, the CRC and 6
tail bits are coded as a second block of 2 (8 len + 22) coded bits.

Units
-----

The design has twelve units, each with its own signal prefix. ``npl_top``
instantiates them and the reset synchronizer and adds no logic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Prefix
     - Contents
   * - converter front end
     - ``fe``
     - DC removal, clipping detection, tracking notch for one narrowband
       interferer, gain code with hysteresis (frozen from acquisition to the
       end of the frame)
   * - carrier and clock tracker
     - ``trk``
     - derotating NCO (8 phases a cycle) with sample slip and lane realigner,
       coarse and fine frequency estimators, binary-search arctangent,
       least-squares fit of phase against symbol index, ppm estimate, crystal
       trim
   * - acquisition
     - ``acq``
     - ternary matched filter shared by preamble, STS and data, two-stage
       preamble search, noise-floor thresholds, code-boundary search
   * - CIR accumulator
     - ``cir``
     - preamble and STS banks of CIR_TAPS complex taps in SRAM, block floating
       point, readout to the first-path unit and the host
   * - SFD and timestamp
     - ``sfd``
     - system time, symbol classification, SFD match and timeout, receive
       timeline and phases, receive timestamp arithmetic
   * - first-path detector
     - ``fp``
     - peak, noise floor, leading-edge search, sub-chip interpolation,
       multipath and NLOS indicators, rake finger selection
   * - STS unit
     - ``sts``
     - STS bits from AES blocks, matched-filter coefficients, transmit
       pulses, preamble against STS consistency check
   * - payload codec
     - ``pay``
     - CRC-16, convolutional encoder, rake demodulator, soft-decision
       Viterbi decoder, receive buffer
   * - transmitter
     - ``tx``
     - frame assembly, delayed transmit placed to the chip
   * - ranging round controller
     - ``rrc``
     - session table, slot scheduler, radio sequencer, DS-TWR exchange and
       time of flight, contention and hopping draws, retries, aborts, result
       records
   * - key unit
     - ``key``
     - root key, AES-128 engine and its arbiter, KDF, derived key store,
       zeroization
   * - host interface
     - ``hif``
     - APB registers, tables, result FIFO, interrupts, CIR readback, soft
       reset and commands

Streams between units
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
     - Content
   * - fe
     - trk
     - ``fe_vld``, ``fe_i``, ``fe_q``
     - 8 cleaned complex samples a cycle
   * - trk
     - acq
     - ``trk_vld``, ``trk_i``, ``trk_q``, ``trk_tap``
     - 8 derotated samples a cycle and the symbol-grid position of lane 0
       (lane j is at (``trk_tap`` + j) mod P)
   * - acq
     - cir, sfd, pay
     - ``acq_mf_vld``, ``acq_mf_i``, ``acq_mf_q``, ``acq_mf_tap``
     - 8 matched-filter outputs a cycle, lane j for tap
       (``acq_mf_tap`` + j) mod P_mode
   * - acq
     - cir
     - ``acq_seg_i``, ``acq_seg_q``
     - the two half-code segment sums per lane during search (segment 1 is
       zero when P is 508 or less)
   * - cir
     - acq
     - ``cir_d_vld``, ``cir_d_i``, ``cir_d_q``, ``cir_d_tap``
     - stored search statistics read back for the next segment
   * - acq
     - trk, sfd
     - ``acq_det``, ``acq_det_strong``, ``acq_det_tap``, ``acq_det_bin``,
       ``acq_det_diff_*``, ``acq_det_qsum_*``
     - detection, strong detection (trk only), code boundary, DFT bin,
       differential and quarter-code sums for the coarse frequency
   * - trk
     - sfd
     - ``trk_lock``, ``trk_slip``, ``trk_slip_dir``, ``trk_fill``,
       ``trk_peak_tap``, ``trk_ppm_vld``, ``trk_ppm``
     - lock, slips, samples held in the realigner, peak tap of the grid and
       the clock offset
   * - trk
     - rrc
     - ``trk_ppm_vld``, ``trk_ppm``, ``trk_ppm_full``, ``trk_ppm_src``
     - clock offset, whether it comes from a fit of at least FIT_MIN z_k, and
       its source (coarse stage, fine stage or fit)
   * - trk
     - pay
     - ``trk_slip``, ``trk_slip_dir``, ``trk_drift_rate``
     - slips and the drift that the realigner adds every cycle (2^-40
       sample, signed, zero while SLIP_EN is low)
   * - sfd
     - all receive units
     - ``sfd_phase``, ``sfd_mf_mode``, ``sfd_frame_active``
     - receive phase and matched-filter mode
   * - sfd
     - cir, trk, pay
     - ``sfd_commit_vld``, ``sfd_commit``, ``sfd_zk_*``
     - symbol commit decisions, and with each z_k the difference of the
       later and earlier half of the peak window, the last noise-window sum
       and whether the window has two halves
   * - sfd
     - fp, pay, rrc
     - ``sfd_sfd_det``, ``sfd_fp_start``, ``sfd_fp_bank``, ``sfd_data_sym``,
       ``sfd_rx_end``, ``sfd_rx_status``, ``sfd_end_wait``, ``sfd_ts_vld``,
       ``sfd_ts``, ``sfd_ts_joint``
     - timeline events, end of reception (held while the timestamp is
       pending) and the receive timestamp with its first-path source
   * - cir
     - fp
     - ``cir_fp_rvld``, ``cir_fp_rdata``
     - 8 taps a cycle of the bank that fp requested with ``fp_cir_*``
   * - fp
     - sfd, sts, pay, rrc
     - ``fp_done``, ``fp_bank``, ``fp_tap``, ``fp_frac`` and the powers,
       ``fp_sts_time``, ``fp_present``, ``fp_sts_weak``, ``fp_sts_pow``,
       ``fp_sts_peak``, ``fp_ref_pow``, ``fp_joint``, ``fp_rake_*``
     - first-path result of each run, the STS check inputs of the STS run,
       rake fingers and weights
   * - sts
     - acq
     - ``sts_coef_vld``, ``sts_coef``, with ``acq_coef_take``
     - coefficients of the next STS symbol
   * - sts, pay
     - tx
     - ``sts_tx_rdy``, ``sts_tx_pol``, ``sts_tx_primed``, ``sts_tx_key_err``,
       ``pay_tx_rdy``, ``pay_tx_bit``, ``pay_tx_last``
     - STS pulse polarities, prefetch and key error state, coded bits for the
       frame being sent
   * - tx
     - rrc
     - ``tx_done``, ``tx_late``, ``tx_status``, ``tx_ts``
     - end of a transmit arm, its record status and the transmit timestamp
   * - sts
     - rrc
     - ``sts_tx_key_err`` (``sts_key_err`` at the round controller)
     - key error of the frame in progress, which ends a receive
   * - sts, rrc
     - key
     - ``sts_key_*``, ``rrc_key_*``
     - tagged AES requests naming a key by session and kind
   * - rrc
     - tx, sfd, sts, key
     - ``rrc_tx_*``, ``rrc_rx_*``, ``rrc_abort``, ``rrc_sts_*``,
       ``rrc_blk_bound``, ``rrc_blk_index``, ``rrc_blk_host``
     - radio operations, aborts, STS counters and block boundaries with the
       block index (``rrc_blk_host`` for a host-armed operation)
   * - key
     - rrc
     - ``key_ready``, ``key_act_block``, ``key_rrc_*``
     - keys ready, ACT_BLOCK of each active set, AES results
   * - rrc
     - pay
     - ``rrc_msg_sel``, ``rrc_msg_len``, ``rrc_msg_rdata``, with
       ``pay_txbuf_addr``
     - bytes of a scheduled message
   * - rrc
     - hif
     - ``rrc_sess_active``
     - sessions with an exchange in progress
   * - rrc
     - trk
     - ``rrc_trim_hold``
     - hold of the crystal trim, from the arm of a scheduled operation to the
       end of its exchange
   * - rrc
     - hif
     - ``rrc_busy``, ``rrc_sess_run``
     - an operation armed, any session running: the configuration lock
   * - rrc
     - hif
     - ``rrc_fifo_*``, ``rrc_rec_push``, ``rrc_rec_data``, ``rrc_overrun``
     - FIFO reservations and result records
   * - hif
     - all
     - ``hif_cfg_*``, ``hif_sess_cfg``, tables, ``hif_cmd``, ``hif_srst``
     - configuration, commands and soft reset

Receive path
------------

The samples pass through the front end and the tracker into the matched
filter. The matched-filter output is the one stream that every later stage
uses: the detector, the CIR banks, the SFD classifier, the tracker's symbol
phase, the STS correlation and the data demodulator. The receive phase is
driven by the SFD unit on ``sfd_phase``.

.. list-table::
   :header-rows: 1

   * - Phase
     - Matched filter
     - CIR memories
     - Ends when
   * - IDLE
     - off
     - idle, readable
     - a receive is armed
   * - SEARCH
     - preamble code
     - preamble bank holds the leaky differential sum, STS bank the previous
       segment, history RAM the last 8,128 segment values
     - the coherent confirmation of a candidate passes its threshold
   * - LOCK
     - preamble code
     - idle
     - coarse and fine frequency are applied to the NCO
   * - ACCUM
     - preamble code
     - preamble bank accumulates symbols classified +1
     - SFD matched, SFD timeout, or loss of signal (back to SEARCH)
   * - STS
     - STS coefficients (L = 8, S taps, reloaded every symbol)
     - STS bank accumulates the STS symbols
     - last STS symbol, or the gap when NSTS is 0
   * - GAP
     - STS coefficients
     - STS bank takes the lags of the last STS symbol
     - end of the gap
   * - DATA
     - data pattern (L = 8, 16 taps)
     - idle, preamble bank read for rake weights
     - payload end, PHR error

Search uses coherent segments of at most 508 chips, the whole symbol when P
is 508 or less and each half code when P is 992 or 1016, because a longer
segment loses the preamble at 80 ppm relative offset. The first stage keeps,
for every tap, a leaky differential sum D = D - D/2^m + y_k conj(y_(k-1)),
summed coherently over a sliding window of W taps (1 to 4). The window with
the largest magnitude above a low threshold in each symbol is the candidate.

D is kept in 16 bits a rail, and each rail saturates on its own, which bends
the angle of D toward the diagonal. With LEAK 3 D settles at 8 products, so
PROD_SHIFT (reset 12) keeps it clear of saturation up to about 8 LSB a pulse
at P = 508. At PROD_SHIFT 6 the angle of D at 25 dB per pulse and 80 ppm lay
up to 0.1 turn off the carrier turn of a symbol, which the coarse step takes
from it, and at 12 it lies within 0.01 turn (``make test-acq_bound``,
``test_differential_angle_at_high_snr``).

The second stage reads the stored segments of the candidate window over the
last 15 complete symbols at most (3 with two segments), and forms two DFTs
across them, one of the first tap and one of the sum of the other taps.
Their sum is the DFT of the whole window. The DFTs have 32 bins of 1/32 turn
a stored value. At P = 124 and 248 the carrier turns by at most 0.16 and
0.32 turn a symbol at 80 ppm on channel 9, so only the 13 bins from -6 to +6
and the 23 bins from -11 to +11 are evaluated, in that order. With a two-tap window each tap alone,
at twice its energy, also competes in every bin, because a pulse that falls on
one tap would otherwise carry the noise of the other. After the bins the two
half bins beside the best bin are evaluated too. They recover most of the loss
of an offset that falls between bins, but the reported bin stays the best of
the bins. The winning window is the code boundary, and the symbol grid is placed
so that it lands on the peak tap (see Peak tap and slip delay).

A stored symbol is a complete symbol of the search, from tap 0 of the grid to
tap P - 1. A symbol counts when the search saw its first sample. The search
normally starts inside a symbol, and that partial symbol is written to the
history but is never counted, read by the DFT or taken into the noise floor.
When the search starts on tap 0 the first symbol is complete and counts. The
candidate closed at the boundary that ends stored symbol n is therefore tested
with n stored symbols, and the tests it takes are fixed by that count when its
DFT starts, even if the next candidate arrives before the DFT ends. NMIN
counts the stored symbols since the search started, not those read, so with
two segments, where 3 symbols are read, the normal test still runs from NMIN
on. The window taps are taken modulo P within each stored symbol, so a window
that starts on tap P - 1 reads tap 0 of the same symbol.

With n stored symbols read, F is the sum of the quantized energies of the
stored values of those symbols outside the candidate window, that is of
exactly the values that the window does not read (the noise floor). Two tests
decide on a candidate:

.. list-table::
   :header-rows: 1

   * - Test
     - Runs from
     - Passes when
   * - normal
     - NMIN stored symbols
     - E x (P - W) x 16 > DTHR x W x 127^2 x max(F, 2 n P)
   * - strong
     - 2 stored symbols
     - E x (P - W) > DTHR x W x 127^2 x max(F, P / 2)
   * - early strong, length-31 code before NMIN in place of the strong test
     - 2 stored symbols
     - E x (P - W) x 8 > DTHR x W x 127^2 x max(F, P / 2) and
       2 E > 3 v x 127^2 x O

A candidate that passes any test is declared, and one that passes a strong
test is reported to the tracker as strong on ``acq_det_strong``. The early
strong test reads the last two stored symbols only, so n, F and O are those
of the two. O is the energy of the window's own stored values, which F
leaves out, and v is the count of stored values a tap that were read, 2 with
one segment and 4 with two (see Length-31 search). F /
(P - W) is the mean energy of a stored value times the values read per tap, so
DTHR/16 is the normal threshold in units of the expected noise energy of a
bin, and the strong threshold lies 16 times (12 dB) higher. The floor is taken
over all symbols read, not the last one alone, because a floor from one symbol
varies by about 5% and nearly doubles the false alarms at the normal
threshold.

Up to P = 508 the stored values are derotated before they are quantized
(see Derotation of the stored values). The stored values are rounded, half
up, after a right shift and clipped to -7 to 7 on each rail, and a shift of 0
takes no rounding. The samples reach the matched filter in the 10-bit tracker word with the converter's most
significant bit on top (times 16 for the 6-bit converter), so the figures below
hold for every converter width at the same noise against full scale. QSHIFT is
the shift of a whole symbol of the length-127 code. At QSHIFT 10 it leaves the
correlator noise at about 1.4 quantizer steps a rail with 8 LSB of noise a rail
at the 6-bit converter, or about 4 per stored value. A segment with fewer
pulses takes a smaller shift, clipped at 0, so that a clean frame at high SNR
still fills several steps:

.. list-table::
   :header-rows: 1

   * - Format
     - Segment
     - Shift
     - Noise at -15 dB per pulse
   * - K = 127, P = 508
     - whole symbol, 127 pulses
     - QSHIFT
     - 1.4 steps a rail
   * - K = 127, P = 1016
     - half code, 63 or 64 pulses
     - QSHIFT - 1
     - 2.0 steps a rail
   * - K = 31, P = 124, 248 or 496
     - whole symbol, 31 pulses
     - QSHIFT - 2
     - 2.8 steps a rail
   * - K = 31, P = 992
     - half code, 15 or 16 pulses
     - QSHIFT - 2
     - 2.0 steps a rail

The pulse counts are those of the default codes, whose chips are all nonzero,
and a loaded code of another weight moves the figures. With a shift of 10 a
half code of the length-31 code at 20 dB per pulse and the amplitude of the
top-level tests (about 1,230) would store about one step and pass neither
test. With 8 it stores about 4.8 steps, and the early strong test passes at
the second stored symbol. The shift is taken when the search starts and held until
it ends. The length-31 formats do not meet the acquisition figure, see the
acquisition budget. The winning window is the code boundary, and the
symbol grid is placed so that it lands on the peak tap (see Peak tap and slip
delay).

The window's own values are left out of F. At high SNR they hold most of the
stored energy, and a floor that contains the preamble itself held the strong
test back to the third or fourth stored symbol. Without them the floor of a
line-of-sight frame at 20 dB per pulse holds only the pulse tails and the
quantization, and the strong test passes at the second stored symbol, in time
for a 16-symbol preamble. A path outside the window stays in F. With window
energy A and energy M outside it per symbol, the strong test needs A / M over
DTHR x W / (n (P - W)), 0.71 at n = 2 and 0.36 at n = 4 for W = 2 and P = 508,
so in a channel whose strongest two taps hold under about 40% of the energy a
frame at high SNR is declared by the strong test only after 4 to 6 stored
symbols, or by the normal test. The strong floor is at least P / 2, so that a
lone stored value (at most 98 with 4-bit rails) passes it for no W and no P
while DTHR is 200 or more.

The normal test takes the floor as at least 2 n P, where n counts stored
symbols whether they hold one segment or two. That is 2 per value with one
segment and 1 with two, about half of the noise energy at -15 dB per pulse of
the length-127 code with the rounding noise counted (0.49 for P = 508) and less
in the other formats. Under that the
stored values are not limited by noise, and the normal test would measure the
candidate against the quantization alone. This is the case on the STS and data
symbols of a frame at high SNR. Their pulses, one in every 8 chips, put the
energy on one tap in four when L = 4, and the coded bits leave enough
structure at a tap over 15 symbols to pass the normal test against a floor over
all taps. In the model the rest of an aborted frame at 20 dB per pulse (P =
508) reached 25 to 50 times the bin noise against such a floor. With the least
floor it stays under 5 (threshold 22.5) and under 50 in the strong test
(threshold 360), so a receive armed after an abort does not detect on the rest
of the aborted frame (``make test-acq_bound``, ``test_no_detection_on_data``).
At -15 dB per pulse the least floor is not reached with one segment. Leaving
the window out of F then removes the preamble's share of the floor, about
0.02 dB.

A declared candidate raises ``acq_det`` after the next complete pass of the
winning window through the matched filter, and the quarter-code sums of that
pass travel with it, so ``acq_det`` follows the decision by up to one symbol.
A pass that has begun by the cycle of the decision is skipped. This includes
a window split over two rows of the matched filter whose first taps came in
the row of the decision.

An abort, a soft reset or the end of SEARCH clears the history, the symbol
count, the floor and any evaluation in progress. The tracker takes
``acq_det`` only in a cycle whose phase is SEARCH, so an abort or a soft reset
in the cycle of a declaration wins, and a receive armed again never declares on
a candidate of the receive before it. F is kept in 24 bits and E in 36 bits, and the two sides of
the tests in 52 bits. The stored values are bounded, so none of them can wrap,
whatever the input.

At lock the DFT bin gives the coarse frequency and the adjacent-period angle
of D refines it. From P = 496 on, the phase between quarter-code partial sums
selects the branch, because at 80 ppm both the bin and the adjacent-period
angle can wrap. At P = 124 and 248 one segment turn (620 and 310 ppm on
channel 5) exceeds twice the limit of the range check below, so the
adjacent-period angle alone gives the branch and the quarter sums are not
used. The coarse frequency is then loaded 21 cycles after the cycle that takes
``acq_det``, against 81 with the five arctangents of the longer symbols. The
branch is then range checked on every format. When the magnitude of the coarse
frequency exceeds 104 ppm (frequency times RATIO against the limit), the
segment angle is moved one turn toward zero and the frequency is computed
again, once. The limit is the 80 ppm of one end at +40 ppm and the other at
-40 ppm plus 24 ppm for the error of the adjacent-period angle, which at high
SNR near 80 ppm is a bias of several ppm that the search does not yet remove.
A limit of 88 ppm turned the correct branch of such frames to about -65 ppm
(``make test-top_review``, rx_timestamp_slips_fast_tx). A wrong branch lies
one segment turn (RATIO/P in frequency, 151.4 ppm for P = 508 on channel 5)
from the true offset. The frequency word holds +-150 ppm on channel 5 and
wraps beyond, so a wrong branch at true offset f is seen at f +- 151.4 less
one wrap of 300.4 ppm, and the check catches it only for true offsets under 45
ppm. Above that the branch rests on the quarter sums. On another channel the
turn scales with RATIO (123 ppm on channel 9 at P = 508) and the caught range
shrinks accordingly. The fine stage (below) refines the coarse frequency
before the lock.

.. list-table:: Coarse branch
   :header-rows: 1

   * - Frame format
     - Segment (samples)
     - One segment turn
     - Wrong branch caught below
   * - P = 508 (K = 127, L = 4)
     - 508
     - 151 ppm
     - 45 ppm
   * - P = 1016 (K = 127, L = 8)
     - 508 (half code)
     - 151 ppm
     - 45 ppm
   * - P = 496 (K = 31, L = 16)
     - 496
     - 155 ppm
     - 41 ppm
   * - P = 248 (K = 31, L = 8)
     - 248
     - 310 ppm
     - not needed, one turn exceeds the range
   * - P = 124 (K = 31, L = 4)
     - 124
     - 620 ppm
     - not needed, one turn exceeds the range

At lock the realigner shifts the sample stream so that every symbol
starts on lane 0, or on lanes 0 and 4 in turn when P/4 is odd, and from then on
it drops or repeats one sample whenever its drift accumulator d leaves its
interval, [-1/2, +1/2) of a chip in the lock phase: a sample is repeated when
d >= +1/2 and dropped when d < -1/2, and d moves by one chip the other way.
From the fine step on the interval can widen to [-1, +1/2) (Sample timing). The half-open
rule keeps a d of exactly one half from slipping back and forth at zero
drift. Each slip is counted for the timestamp. The drift accumulator runs at
the coarse and then the fine frequency, and the timing loop below keeps it
equal to minus the offset of the pulse from the centre of the peak window.

Derotation of the stored values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Up to P = 508 a stored value is not the plain correlation of its tap. It is
the sum of the four quarter-code sums of the tap, each turned back by its share
of the carrier turn over the symbol. Quarter q (q = 0 received first) is turned
by -s (2q - 3) / 64 turn, where s is the turn, in eighths of a turn, of the
stage-one window sum that ended at the same tap one symbol earlier. This is the
window sum of the candidate search, so the window of a low tap takes its other
taps from the end of the symbol before, in stream order. With D = y(n)
conj(y(n - 1)) a positive s belongs to a positive carrier offset. The quarters
hold 31, 32, 32 and 32 chips of the length-127 code and 7, 8, 8 and 8 of the
length-31 code, and the turns ignore the unequal sizes. The turns are
symmetric about the centre of the symbol, so a stored value keeps its phase
and the DFT across symbols sees the same carrier as before. The NCO takes no
frequency before the search ends, so s measures the carrier that it turns
back. P = 992 and 1016 store the plain half-code sums without delay. The CIR
unit forms D from the plain sums, so the turns do not feed back into s.

The turn of a window sum x + jy is found from a = abs(x) and b = abs(y), with
53/128 standing for tan(pi/8):

.. list-table::
   :header-rows: 1

   * - Condition, taken in order
     - s
   * - 128 b <= 53 a
     - 0
   * - x >= 0 and 53 b <= 128 a
     - 1, negative when y < 0
   * - x >= 0
     - 2, negative when y < 0
   * - 128 a <= 53 b
     - 2, negative when y < 0
   * - otherwise
     - 0

Ties go to the smaller turn and a zero sum gives 0. A turn beyond 5/16 turn
gives 0 because its branch is unknown at 80 ppm, where D sees 0.53 turn as
-0.47, and a turn the wrong way cancels the symbol.

Stored symbol n is turned only from n = 4 on, and only when the window sums at
the tap in symbols n - 1 and n - 2 gave the same s. Otherwise the plain sum is
stored. Symbol 0 is the partial symbol at the start of the search and is not
a stored symbol, so stored symbols 1 to 3 always hold plain sums, and every entry that a turn
reads was written twice by complete symbols of the same search. A search
therefore never uses a turn of the search before, and the entries need no
search tag or clear.

Quarters 1 and 2 turn by opposite angles, and so do quarters 0 and 3. The
turned value is computed as C1 (z1 + z2) + j S1 (z1 - z2) + C3 (z0 + z3) + j S3
(z0 - z3), with both differences negated when s is negative, rounded half up
after a right shift by 8, and then quantized as a plain value. The turned
value is kept in 18 bits, which hold the largest one that a clipped tracker
word can give (under 84,000), so it needs no clip. The products take 28 bits.
The coefficients are 256 times the cosine and sine of s/64 and 3s/64 turn. Their
magnitudes lie within 0.1% of 256, so a turned value keeps the gain of a plain
one, and s = 0 gives the plain sum exactly.

.. list-table::
   :header-rows: 1

   * - abs(s)
     - C1
     - S1
     - C3
     - S3
   * - 0
     - 256
     - 0
     - 256
     - 0
   * - 1
     - 255
     - 25
     - 245
     - 74
   * - 2
     - 251
     - 50
     - 213
     - 142

The turns are kept in registers, in 127 entries of four taps, each tap with
its last s (3 bits) and a flag that is set when s equals the value it
replaced, 2,032 bits in all. The search grid keeps taps on multiples of 4, so
the eight lanes of a cycle fall in two entries, and each lane counts its own
stored symbol because a symbol edge can fall inside a cycle. The realigner
does not slip during the search, so a tap keeps its entry from one symbol to
the next. The window sums of a cycle reach the entries 11 cycles after the
quarter sums of the same taps leave the matched filter (8 to ``cir_d_vld``
and 3 in the acquisition unit), and are readable in the cycle after. A tap is
read again P/8 cycles after its quarter sums, 15 or 16 cycles at P = 124, so
the write must come no later than 14 cycles after the quarter sums. The bound
checker asserts that every entry read from the fourth stored symbol on was
written within the last P/8 cycles. The turned values reach the history three
cycles after the quarter sums, where the plain sums reached it at once. All
values of one format take the same path, so the history never receives an
early and a late write together, and the three stages are cleared with the
search. Besides the entries, the change holds four 127-way reads of an entry
pair a cycle (two to turn, two for the flag), 64 constant multiplies and
three pipeline stages of about 1,100, 450 and 290 bits, and synthesis of the
whole unit meets 16.0256 ns at the slow corner by the layout estimate
(``make synth-acq``, 0.059 ns to spare).

Length-31 search
~~~~~~~~~~~~~~~~

A length-31 value reaches the clip of the stored values, 7 steps a rail,
from about +3 dB per pulse at QSHIFT - 2, and above that its statistic grows
with the number of symbols only. At +12 dB per pulse the noise is still
0.8 steps a rail, so a stored value holds at most about 18 dB of signal over
noise, and the strong test over all stored symbols passes only after 6 to 10
stored preamble symbols. The length-31 code therefore takes an early strong
test in place of the strong test before NMIN stored symbols. A candidate is
then evaluated only when its window lies within one tap of the window of the
candidate before, because a preamble holds its window from symbol to symbol,
and a skipped candidate leaves the evaluator free for the next one. The
evaluation reads the last two stored symbols, and its statistic, which then
does not grow as the search goes on, is held to DTHR/8 (45 bin-noise units
at the reset value), so the test marks the SNR of those two symbols. From
NMIN on the length-31 code takes the normal and the strong test over all
stored symbols, as the length-127 code does.

The coherence condition keeps a lone symbol from the early test. Two symbols
that hold the preamble give E close to 2 v 127^2 O, and a lone symbol with
noise at most about v 127^2 O, so the condition lies at 1.5 v.

In the model a clean preamble at +12 dB per pulse at 0, +-20 and +-40 ppm
was declared strong at the second stored symbol that it fills on 441 of 480
frames (80 frames at each of P = 124, 248 and 496 on each converter width),
and at the third on the others, where stage one moved its window between the
first two filled symbols. The least early statistic was 50.8 against 45
(``make test-acq_bound``, test_early_strong_length31_at_high_snr). Noise
alone keeps the early statistic under 8 (test_length31_false_alarms_with_early_test).
A lone symbol at +12 to +30 dB per pulse followed by noise reached at
most 29 (test_lone_symbol_length31). The STS and data of an aborted
length-31 frame at 20 dB per pulse, searched from 0, 1/4, 1/2 and 3/4 of the
first STS symbol on, reached 15, 73 and 22 before NMIN at P = 124, 248 and
496 (test_early_strong_on_aborted_length31_data), so at P = 248 a
receive armed on the rest of an aborted frame can declare on it.

The search of the length-31 formats is changed in three places, because at
P = 496 it lies 2.0 dB from the ideal search (see the acquisition budget).
The length-127 formats keep the search as described above.

.. list-table::
   :header-rows: 1

   * - Change
     - Rule with K = 31
     - Loss it removes
   * - stage-one memory
     - the leaky differential sum takes LEAK + 1, so D settles at 16 products
       in place of 8
     - candidates away from the code boundary at low SNR
   * - candidates
     - stage one keeps the four windows of largest magnitude in each symbol,
       each at least W taps from the others, and the evaluator takes them in
       order of magnitude while it is free, against a DTHR raised by ln 4
       bin-noise units (22.5 to 23.9), which costs 0.2 dB
     - a true window that is second to a noise window
   * - depth
     - the DFT reads the last 16 stored symbols where 17 symbols fit in the
       history (P = 124 and 248) and the preamble is longer than 16 symbols
     - 0.3 dB of the 15-symbol depth

Every product of D carries the same carrier turn while the offset is constant,
so the longer memory loses nothing to the carrier and only follows a change of
offset more slowly. D settles at twice the magnitude, so it needs one more
bit in the CIR unit. The history holds 8,128 values, 16 symbols of up to 508
taps, but a pass of 16 symbols runs while the next symbol overwrites the
oldest, so the extra symbol is read only where a 17th fits. The evaluator
serves one candidate at a time, so the further candidates of a symbol are
evaluated only when it is free before the next symbol ends. Four candidates a
symbol test up to four times as many windows, so the false-alarm rate must be
measured at the raised DTHR before the change is built.

In probes of the model at P = 496, 1 dB above the ideal's 99% point, LEAK 4
alone gave 93.5% and the four candidates alone 94.5% (200 trials each),
against 89% for the search as built, both at the reset DTHR and with a noise
lead-in of 2 to 66 symbols. Neither probe counted false alarms. The residual
loss lies in stage two, so with these changes the search is still more than
1 dB from the ideal. The RTL does not contain the change.

Peak tap and slip delay
~~~~~~~~~~~~~~~~~~~~~~~

The tracker derives the peak tap from the frame format as P/8 rounded up to
a multiple of 8, at most 64, and sends it to the SFD unit
(``trk_peak_tap``). The SFD unit sums its peak window (ZK_WIN taps from the
peak tap) and its noise window (half a symbol later) there. Every slip of
the realigner is counted for the symbol whose correlation window at the peak
tap it enters before the middle, so the SFD unit delays ``trk_slip`` and
``trk_slip_dir`` together by

    SLIP_DELAY = floor((P - 2 L) / 16) + 4 + peak tap / 8

cycles, counted from the slip at the realigner output to the beat that
starts a symbol (tap 0) at the first stage of the SFD unit. A slip that comes
out of the delay in the cycle of that beat counts for the next symbol. The
first term is half the window of (K - 1) L chips less half a chip spacing, 4
cycles are the latency from the realigner to the SFD unit, and the last term
moves the reference from tap 0 to the peak tap. Both values are taken while
the receiver is idle and held from the arm to the end of the receive, so a
frame-format write during a receive takes effect at the next one.

.. list-table::
   :header-rows: 1

   * - Frame format
     - Peak tap
     - SLIP_DELAY (cycles)
     - Leading-edge room before the peak
   * - P = 124 (K = 31, L = 4)
     - 16
     - 13
     - 16 taps
   * - P = 248 (K = 31, L = 8)
     - 32
     - 22
     - 32 taps
   * - P = 496 (K = 31, L = 16)
     - 64
     - 41
     - 64 taps
   * - P = 992 (K = 31, L = 32)
     - 64
     - 70
     - 64 taps
   * - P = 508 (K = 127, L = 4)
     - 64
     - 43
     - 64 taps
   * - P = 1016 (K = 127, L = 8)
     - 64
     - 74
     - 64 taps

A first path more than the room before the peak ahead of the strongest path
wraps to the end of the symbol. The slip delay line is 128 cycles deep. The
realignment at lock raises no ``trk_slip``. The slip count starts at zero
with the first accumulated beat. At that beat the line drops the slips that
left the realigner more than six cycles earlier, because the grid of that beat
already holds them through ``trk_fill``. Counting them again put a whole sample of error on the
timestamp whenever a slip came in the last SLIP_DELAY cycles before the
accumulation. This also drops the slips of an earlier receive.

Fine stage
~~~~~~~~~~

The fine estimate is the mean angle of M pairs z_k conj(z_(k-D)), each of two
symbols D apart. A pair is formed only from two z_k taken with the same peak
window. The lock phases of one timing block are the single and consecutive
phases of the table, that is every strong detection, whatever FINE_PAIRS, and
FINE_PAIRS 0 after a detection that is not strong. They take their pairs from
the first measured z_k on, and the block's correction is held and applied in
the cycle after the lock pulse, with the fine frequency. The lock waits for
that correction, so the lock pulse comes no sooner than 25 cycles after the
take of the block's last z_k. The held correction is dropped by every coarse
step and whenever the receive phase is IDLE or SEARCH, so it lands only at the
lock of the block that formed it, and a block whose windows all slipped forms
none. The paired phases pair only after their second block, whose z_k are not
paired, and their corrections land at once. The ring of fine-stage angles is
cleared, and the pairs taken so far with it, whenever the timing loop applies
a correction in the lock phase. It is cleared without the pairs when a z_k
arrives whose window took a sample slip, or whose index does not follow that
of the last angle in the ring because a z_k was lost in the hold register, and
that z_k is not taken. A z_k within P/8 + 12 cycles of an oscillator change
never reaches the stage. A pair therefore never straddles a timing correction,
a slip that moves the window, a lost z_k or an NCO change.

The one-block phases pair z_k whose pulse has not had its correction. At the
coarse step it lies within half a sample of the window centre and d sweeps it
by up to half a sample more, where the corrected pulse lies 0.75 sample early
to 0.25 late. In the model of the Lock error table below that raises the rms
lock error of each one-block phase by 1 to 10 % at +12 and -15 dB per pulse
with both codes (``make test-trk``, lock_error_before_correction), and the
table gives the errors after the correction.

.. list-table::
   :header-rows: 1

   * - Lock phase
     - D at P <= 508
     - D at P = 992, 1016
     - M
     - Timing blocks x measured z_k
     - Reach on channel 5
   * - paired, detection not strong and FINE_PAIRS 1 to 3
     - 4
     - 2
     - 2^FINE_PAIRS
     - 2 x 4
     - +-18.9 ppm
   * - single, FINE_PAIRS 0 and a detection that is not strong
     - 2
     - 1
     - 1
     - 1 x 2
     - +-37.8 ppm
   * - single, a strong detection with a short preamble
     - 1
     - 1
     - 1
     - 1 x 1
     - +-75.6 ppm (+-37.8 ppm at P = 1016)
   * - consecutive, a strong detection with a long preamble
     - 1
     - 1
     - 8
     - 1 x 1
     - +-75.6 ppm (+-37.8 ppm at P = 1016)

D spans about 2,032 samples at P = 496, 508, 992 and 1016, so the reach is
the same at P = 1016 as at P = 508. At P = 124 and 248 D = 4 spans 496 and
992 samples, and the reach is four and two times larger. FINE_D8 = 1 stays
refused. After a strong detection ZK_SKIP is taken as 0 and FINE_PAIRS is not
used. A preamble is long when NPRE (frame-format word 0) is 32 or more with
the length-31 code and 48 or more with the length-127 code. The frame-format
block refuses writes while a receive is armed, so NPRE holds for the whole
receive. The short-preamble settings (FINE_PAIRS 0, ZK_SKIP 0) take the
single lock phase after a detection that is not strong, the shortest lock
phase of such a detection. A 16-symbol preamble still needs a strong
detection (Preamble length).

The stage has a deadline. Counted in z_k from the coarse step, it is

    W = ZK_SKIP + B x L + D + M + 3

with B timing blocks of L measured z_k, and one more at P = 124. In the paired
phases the 3 symbols cover the z_k dropped after the coarse load, the z_k that
arrives while the last block's correction is computed, and one spare symbol.
The one-block phases pair during their block, so there W leaves the symbols of
the block and the spare for slipped windows. W counts every z_k that the SFD
unit sends, whether the tracker keeps it or not. W is 21 with the reset
settings, 8 with FINE_PAIRS 0, 13 in the consecutive lock phase and 6 after
any other strong detection. When the M-th pair has not come by the W-th z_k,
the lock takes the mean of the pairs taken so far (the sum times 1/n from a
table of seven entries), or the coarse estimate when there is none. The z_k in
the ring then enter the fit with the same correction as after a full fine
stage. With the reset settings one slip anywhere in the fine stage still
leaves at least one pair by the deadline, and so does one slip in a one-block
phase, whose pairs start with the block (``make test-trk``, the
lock_time_*_with_slip tests). A strong detection takes its pairs over
consecutive symbols and its timing block from one z_k, because its SNR makes
the timing exact enough, and a 16-symbol preamble has no symbol to spare.

The preamble bank adds the committed symbols as they come. A frequency
error of e rad a symbol turns the preamble CIR over N committed symbols by
N e, and the CIR then has the magnitude \|sin(N e / 2) / (N sin(e / 2))\| of
a CIR without the error. It is 10 dB down at \|N e\| = 1.5 pi, and from 2 pi
to 4 pi the sum is inverted against the data, so the rake turns every soft
bit over. The lock phases leave the errors below, from the model of a z_k over
a two-tap window with the pulse between 0.75 sample early and 0.25 late,
2,000 lock phases a row (``make test-trk``, accumulation_bound). N is the
count of committed symbols at which one frame in 1,000 reaches 1.5 pi with
the lock error alone.

.. list-table:: Lock error
   :header-rows: 1

   * - Lock phase
     - Code
     - rms at +12 dB (mrad a symbol)
     - N at +12 dB
     - rms at -15 dB (mrad a symbol)
     - N at -15 dB
   * - paired, FINE_PAIRS 1
     - 127, 31
     - 4.9, 10.0
     - 264, 135
     - 134, 232
     - 9, 7
   * - paired, FINE_PAIRS 2
     - 127, 31
     - 3.6, 7.2
     - 308, 181
     - 92, 167
     - 12, 9
   * - paired, FINE_PAIRS 3
     - 127, 31
     - 1.8, 3.6
     - 740, 357
     - 48, 106
     - 22, 12
   * - single, not strong
     - 127, 31
     - 14.4, 28.4
     - 96, 43
     - 375, 681
     - 3, 3
   * - single, strong
     - 127, 31
     - 28.3, 56.6
     - 53, 22
     - not reached
     - not reached
   * - consecutive
     - 127, 31
     - 3.4, 7.2
     - 357, 168
     - not reached
     - not reached

A detection at -15 dB per pulse is not strong, so the strong phases do not
occur there. No lock phase but FINE_PAIRS 3 holds the turn under 1.5 pi over
255 symbols with the length-31 code at +12 dB, and none holds it over more
than 22 symbols at -15 dB. The lock error is therefore not left on the whole
preamble. During accumulation the oscillator takes the slope of the fit each
time the fit count reaches 8, 16, 32, 64 and 128 (accumulation steps, Sample
timing). A step leaves the error of a fit over that many symbols, which falls
as the count grows, so the turn over the symbols up to the next step shrinks
and does not grow with NPRE. The table gives the share of frames whose
preamble CIR, taken against the phase of the data at the extrapolation point
after the SFD correction, keeps less than half its magnitude or is inverted.
Each frame commits NPRE - 16 symbols at P = 508 (length 127) or P = 124
(length 31), with the symbols that each step leaves at the old frequency in
the CIR and their z_k moved onto the new line in the fit, 2,000 frames a cell (``make test-trk``,
accumulation_bound). A phase is counted only where it can occur: the single
strong phase below a long preamble and the consecutive phase from one.

.. list-table:: CIR under half against the data, with the accumulation steps
   :header-rows: 1

   * - Code, SNR per pulse
     - Lock phase
     - NPRE 32
     - NPRE 64
     - NPRE 128
     - NPRE 255
   * - 127 and 31, +12 dB
     - every phase
     - 0
     - 0
     - 0
     - 0
   * - 127, -15 dB
     - paired, FINE_PAIRS 1 to 3
     - 1.1 to 1.7 %
     - 0.7 to 0.9 %
     - 0.3 to 0.5 %
     - 0.5 to 0.9 %
   * - 127, -15 dB
     - single, not strong
     - 16.8 %
     - 3.0 %
     - 3.4 %
     - 3.2 %
   * - 31, -15 dB
     - paired and single
     - 45 to 77 %
     - 29 to 56 %
     - 29 to 52 %
     - 37 to 57 %

The design holds the bound of the first two rows. At +12 dB no frame falls
under half with either code, any lock phase or NPRE up to 255, at P = 124,
whose steps reach the furthest, and at P = 508. At -15 dB with the length-127
code and the paired phases under 2 % fall under half (2,000 frames a cell,
so a cell carries about 0.3 % of sampling error). The single phase is the
short-preamble setting, and at -15 dB it leaves 3 to 17 %. With the length-31 code at -15 dB
a z_k holds about 0 dB of signal against noise, and neither the lock nor the
fit can follow the phase. That SNR lies below the reach of the length-31
acquisition as well (acquisition budget), and the bound is not met there.

The time from ``acq_det`` to the lock, and the latest detection that a
preamble of NPRE symbols allows, are given under Preamble length (Budgets).

The source of the clock-offset estimate (``trk_ppm_src``, record field
PPM_SRC) is FIT when LS_EN is high and the fit held 3 z_k or more at SFD
detection, FINE when the lock took a fine estimate (all M pairs or those
taken by the deadline) and the fit is not reported, and COARSE when the lock
kept the coarse estimate and the fit is not reported.

The fit count N is not the divisor of the slip mean of the timestamp. The
SFD unit divides the slip sum by the committed-symbol count (Timestamps),
which exceeds N when z_k were dropped from the fit, and at 80 ppm relative
the fit's count would put the timestamp 12 to 27 cm off.

Sample timing
~~~~~~~~~~~~~

The acquisition gives the code boundary to a tap, so at the coarse step the
pulse can lie up to half a sample either side of the peak tap, and at 80 ppm
it drifts 0.041 samples a symbol (P = 508) while the acquisition and the
coarse stage run. With the drift accumulator started from zero the pulse
could reach almost a sample from the centre of the peak window before the
first slip, where the energy of a two-tap window is 7 dB down (2 dB at half a
sample). That classified preamble and SFD symbols 0 and lost frames at +40
against -40 ppm. The tracker therefore measures the offset of the pulse from
the window centre during the fine stage and corrects the accumulator before
the lock. The centre of an even window lies between taps
peak + ZK_WIN/2 - 1 and peak + ZK_WIN/2, and that of an odd window on its
middle tap. The peak tap is the first tap of the acquisition's best window of
WIN taps, so with WIN = ZK_WIN = 2 (the reset values) the pulse starts within
half a sample of the window centre.

With every z_k the SFD unit sends dz, the later half of the peak window less
its earlier half (the middle tap of an odd window in neither), the sum n of
the noise window that closed last, and ``sfd_zk_split``, which is high when
ZK_WIN is 2 or more. The realigner latches its accumulator d when the grid
sample half a symbol after the peak tap leaves it, the middle of the window
of the next z_k, and flags a window that a slip entered between two passes
of the peak tap.

After ZK_SKIP, the lock phase measures every z_k whose window took no slip
while ``sfd_zk_split`` is high, in B blocks of L z_k (Fine stage). z, dz and
n are shifted right so that the larger rail of the block's first z keeps 12
bits, and saturated to 16 bits. For each measured z_k the tracker adds, on
its shared multiplier and while the arctangent of the same z_k runs:

.. list-table::
   :header-rows: 1

   * - Sum
     - Term
     - Width
   * - S_p
     - Re(z conj(dz))
     - 36 bits, signed
   * - S_z
     - \|z\|^2
     - 36 bits
   * - S_e
     - \|z\|^2 - \|n\|^2
     - 36 bits, signed
   * - S_w
     - (\|z\|^2 - \|n\|^2) d, d in 2^-8 sample
     - 46 bits, signed

The ratio Re(z conj(dz)) / \|z\|^2 is 1.82 x for the reference pulse and a
two-tap window, within 2 % up to one sample and 4 % at 1.2 samples, and it is
monotonic up to 1.5 samples, so G = 35/64 sample turns it into the offset.
The accumulator should hold minus the offset from the target x_t, and at the
end of a block the correction

    c = -g ((G S_p + S_w) / S_e - x_t)

in 2^-8 sample is formed by a long division of magnitudes at one bit a cycle
(10 quotient bits, a quotient of 2 samples or more taken as 1023) beside the
sequencer, and clipped to one sample either way. Both terms carry the weights
of the signal energy, and the noise-window energy removes the noise bias of
\|z\|^2. A block with S_e at most S_z / 8, or negative, makes no correction.
The target x_t is a quarter sample before the window centre, toward the peak
tap. Between drift slips the pulse sweeps one sample of the grid, so the
preamble CIR holds its average position while the one-symbol STS bank holds
the position of its own moment. A target on the window centre put the average
halfway between two taps, and the STS bank then often held the path on the
other tap, about 8 dB under its peak at the preamble's tap, which failed the
STS power-ratio test of genuine frames at 80 ppm. With the quarter-sample
target the pulse sweeps from 0.75 sample early to 0.25 sample late, where a
two-tap window loses at most 4.7 dB.

The gain g is 1 for the first block when its signal is at least 6 dB over the
window noise (5 S_e >= 4 S_z), 1/2 for a weaker first block, and 1/4 for a
second block. c is added to d in the drift adder in the cycle after the
division. A d outside [-1/2, +1/2) then slips once or twice, on every second
input word, so the slips of a correction, which is clipped to one sample,
leave the realigner within 4 cycles. The products of a measured z_k run while
its arctangent does, one a cycle, and end 11 cycles after its take, 12 for the
last of a block, whose division then starts. Its correction is ready 24 cycles
after the take of the block's last z_k. In the paired phases it lands then,
before the first z_k of the next block or of the fine stage is decided,
because that z_k is taken no sooner than 16 cycles after the block's last and
decided 15 cycles after its take. The correction moves d and no sample, so a window measured
after it pairs its offset with the d latched at its middle, and a window that
a slip entered is left out. In the lock phases of one block the correction is
held and lands in the cycle after the lock pulse (Fine stage).

A z_k takes 16 cycles of the sequencer from its take to the next take,
measured or not, against 15.5 cycles a symbol at P = 124. A z_k that arrives
while another waits overwrites it. The sequencer falls behind by half a cycle
a z_k at P = 124, so a z_k of the one-block phases waits 4 cycles at most, and
one of the paired phases, whose 21 z_k are the most that a lock phase takes,
under 11, so no z_k of a lock phase is lost. After the lock the z_k are
served as in accumulation (Accumulation steps).

Corrections are made only in the lock phase, the held correction of a
one-block phase included. Between drift slips the pulse sweeps one sample of
the grid, and the drift slips keep that range in place, while a correction
moves it. One made during accumulation would spread the preamble CIR over two
taps against the STS bank. The last correction of the paired phases lands
before their fine stage takes its first z_k. The held correction of a
one-block phase lands with the lock, and its slips leave the realigner within
5 cycles of the lock pulse, ahead of the placement slip. With ACC_SKIP 2 they
precede the window of the first committed symbol from P = 248 on. At P = 124,
and with ACC_SKIP 0 or 1, they can fall inside it and are then counted as
drift slips, as the placement slip is. None falls between the two z_k of a
fine pair. From the lock on the accumulator runs at the fine rate, whose error
moves the pulse by under 0.001 sample a symbol. The sums and a division in
progress are cleared at every coarse step and whenever the receive phase is
IDLE or SEARCH, and the latch while the realigner is unlocked.

Interval from the fine step. The corrections hold d in [-1/2, +1/2). From
the first clock-offset estimate after the lock pulse (``trk_ppm_vld``), which
carries the fine rate, the interval of d is [-1, +1/2), so the pulse stays
within 0.75 sample of the window centre and the two-tap window still loses at
most 4.7 dB. In the first input word after that estimate, d is lowered by one
sample with a slip when the drift rate is zero or positive and d is zero or
more. The accumulation therefore starts at least half a sample from the edge
toward which d moves, and its first slip comes only after the pulse has
moved half a sample. A rising d slips at +1/2 to -1/2 and sweeps the pulse
from 0.25 sample late to 0.75 early, as in the lock phase. A falling d slips
at -1 to 0 and sweeps it from 0.25 sample early to 0.75 late, the mirror
image, whose average again lies a quarter sample from a tap.

The placement slip leaves the realigner 8 cycles after the lock pulse.
With ACC_SKIP 2 or more (the reset value) that is before the window of the
first accumulated symbol, so every committed symbol counts it alike. With
ACC_SKIP 0 or 1 it can fall into that window, and it is then counted as a
drift slip would be. The placement rests on the sign of the rate, which holds
from the fine step to the SFD detection. A change of the realigner's rate
during accumulation must therefore keep its sign, or d can start at the
other edge.

The placement and the wider interval are both left out, so that d keeps the
lock phase's interval, in these cases:

- ZK_WIN = 1, SLIP_EN low, or no correction since the coarse step, because d
  then does not hold the offset of the pulse.
- An estimate from the coarse stage alone (PPM_SRC COARSE), because d then
  runs at a rate that can differ from the pulse's by several ppm.
- A preamble that sweeps 1.25 samples or more at the fine rate (rate times
  NPRE symbols, a product formed once per frame). Such a preamble slips
  anyway, and in the wider interval its first period could span up to 1.5
  samples where every later one spans a sample, which leaves an uneven mix of
  positions in the CIR.

A slip during accumulation leaves the preamble CIR with the pulse at two grid
positions one tap apart. The mean slip count of the timestamp (Timestamps,
term 3) is exact only when the fitted first path lies at the mean of the
positions that the CIR holds, and a fit to such a mix misses that mean. The
miss is largest when the pulse hardly moves, so that the CIR holds two narrow
groups, and it grows with the turn that the frequency error of the lock gives
the CIR over the accumulation, because the groups then add at different
phases. With the placement a slip comes only into an accumulation over which
d moves half a sample or more, and the positions then spread over the tap.
The table gives the largest timestamp error in the model, for one noise-free
path, over every start of d, sweeps of 0 to 20.7 samples (255 symbols of
P = 1016 at 80 ppm) in either direction and three turns of the CIR over the
accumulation (``make slip-bound``). It takes the preamble run's first path,
and the preamble 24 symbols longer than the accumulation.

.. list-table::
   :header-rows: 1

   * - Rule for d from the fine step
     - No turn (ticks)
     - Quarter turn (ticks)
     - Half turn (ticks)
     - Half turn, sweeps of 1.25 samples or more (ticks)
   * - [-1/2, +1/2), as in the lock phase
     - 13.2
     - 18.7
     - 52.3
     - 15.2
   * - [-3/4, +3/4), target on the window centre
     - 5.8
     - 10.1
     - 29.0
     - 15.2
   * - [-1, +1/2), placed (this design)
     - 2.9
     - 5.4
     - 19.6
     - 15.2
   * - [-1/2, +1/2), slip mean corrected by the error of one slip at 0 ppm
     - 15.7
     - 12.8
     - 54.4
     - 14.4

The placed interval keeps the error at the 2.9 ticks that a sweep of a
sample or more leaves anyway, and at 5.4 ticks up to a quarter turn. A
half turn still puts up to 19.6 ticks on a sweep under a sample. On sweeps
of 1.25 samples or more the lock phase's interval is kept, so the last column
is the same for both. The bound of 5.4 ticks therefore holds only while the
frequency error of the lock turns the preamble CIR by a quarter turn or less,
a limit that the tracker's lock must keep. Hysteresis gives only a quarter
sample before the first slip, because the window allows an interval of 1.5
samples at most, and a correction of the slip mean follows only the error
curve that it was made for.

When the STS bank joins the first-path search, it holds the pulse at the
position of its own moment, and the joint tap can fall next to the preamble
run's tap on the far side of the CIR's mean. The fraction fitted there on the
preamble bank is then clipped at half a sample, and the timestamp takes the
preamble run's first path instead (Timestamps). With an STS bank as strong as
the preamble bank the model then gives 2.9 ticks at most with the placed
interval.

With ZK_WIN = 1 there is no correction, and the +40 against -40 ppm corner
then loses frames as before. With ZK_WIN 3 or 4 the ratio has a slope of
1.82 and 2.49 per sample at the centre and saturates near 1 beyond half a
sample, so the correction is too small for a large offset.

During accumulation each symbol is classified from z_k against the CIR phase
reference and only +1 symbols are committed to the preamble bank. The first
symbol whose energy reaches the energy of the last z_k in LOCK, shifted right
by ZERO_SHIFT, is classified +1 and becomes the reference, and a weaker symbol
before it is classified 0. The reference then takes every committed z_k and
leaks by 1/8 a symbol, so it follows the phase drift of the residual offset
that the fine estimate leaves. A plain sum lags that drift by half the symbols
committed, and at -10 dB per pulse a fine error of 1.4 ppm turned the SFD
symbols a quarter turn against it.

SFD match. The SFD is matched at a classified symbol by either of two tests
on the last N_sfd symbols. The first counts class errors against the SFD
table and passes when at most MAX_ERR of them differ. The second takes the
symbol values themselves. With z_e the value of the symbol N_sfd - 1 - e
places before the newest (16 bits a rail, the bits of z whose squares give
the symbol energy), s_e entry e of the SFD table and K the number of nonzero
entries, the unit forms the window energy E (the sum of \|z_e\|^2), the
pattern sum c = sum of s_e z_e and, with A the running mean energy of the
committed symbols (the reference of the zero test), the squared distance of
the window from the pattern at amplitude sqrt(A) and the best phase,

   D = E - 2 sqrt(A) \|c\| + K A.

The second test passes when D <= SOFT_K N_sfd A / 32 (reset SOFT_K 12, that
is 3 A for 8 entries), \|c\| >= K sqrt(A) / 2 and the two symbols classified
just before the window are classified nonzero. The guard requires preamble
energy just before the SFD, so silence, STS, PHR and data after a missed SFD,
and a weak false SFD without a preamble, never match by distance. The
distance test needs the reference, which the counting test does not.

The distance test is formed without roots or division. E, \|c\|^2 and A are
shifted right together by the amount that brings A under 2^11 (E and \|c\|^2
saturated to 20 bits), and the test requires 32 E + (32 K - SOFT_K N_sfd) A
to be negative or its square to be at most 4096 A \|c\|^2, together with
4 \|c\|^2 >= K^2 A. SOFT_K takes 4 to 15, and 0 turns the test off. A loaded
SFD table must keep a noise-free distance of at least 3 times the limit on
every wrong alignment over the preamble and over the symbols after the SFD
taken as empty. The default pattern has at least 8 A on every alignment that
ends before its last symbol.

The counting test alone missed the SFD on 4 of 63 frames of the clock-offset
bench at -10 dB per pulse with MAX_ERR 2. The two-tap peak window loses up to
4.7 dB at the early end of the pulse sweep, and an empty SFD symbol then
passes the quarter-energy zero test about one time in four. Three of those
frames ended NO_FRAME, and one matched 6 symbols late in the STS and PHR,
which put STS and data symbols into the fit (1.0 ppm of error) and the
timestamp 6 symbols late. The distance test fits the phase of each window,
so it tolerates the noisy empty symbols, but a residual frequency error that
turns the symbols by tens of degrees a symbol spreads the window, and the
counting test, whose reference follows the turn, is kept for that case.

The table entry that each stored symbol meets, and whether the symbol lies in
the window or the guard, is decoded from the SFD table and N_sfd into registers
a cycle ahead. Both are locked while a receive is armed, so the sums start from
registers alone and not from the configuration word, whose path through the
table select missed the clock at the top by 2.5 ns (``make synth``). The sums
over the window take two stages, first over groups of four entries and then
over the groups, because the single 16-entry sum missed the clock of the small
build by 0.17 ns. With the two stages, and with the window lane masks and the
distance limit decided a stage ahead, the small build meets the clock with
0.32 ns to spare by the layout estimate (``make synth BUILD=small``).

The decision comes 5 cycles after the classification of the last SFD symbol.
``sfd_sfd_det``, the move to STS, the preamble first-path run and the SFD
timeout follow it, and a match wins over a timeout on the same symbol. The
timestamp boundary is the start time of the symbol, latched at its first beat
and held until the next one, so the decision latency does not enter it. An
abort, a soft reset or the end of ACCUM clears the decision pipeline. The
tracker takes the index of the last SFD symbol as that of its newest z_k.
Because the match is not known when the last SFD symbol is classified, that
symbol is committed when it is classified +1, so the last entry of a loaded
SFD table should be -1, as in the default table.

The tracker fits the phase of z_k against the symbol index since the coarse lock. Every
symbol after it has an index, the ones skipped, dropped after an oscillator
change or classified 0 included, so a symbol left out of the fit leaves the
later abscissas in place. The fit takes the fine-stage angles as well as the
committed symbols. When the fine frequency step df is applied, each of the up
to 8 fine-stage angles in the ring is moved onto the line of the new frequency
by adding df times the samples from the centre of its correlation window to
the step: its symbol distance times P, plus 8 times the cycles from the last
fine z_k to the step, plus P/2 and 160 samples of latency from the window to
the z_k. The angles enter the sums oldest first, ahead of the committed
symbols. An error of 100 samples in that latency moves the slope by under
0.01 ppm at 2 ppm of fine correction.

Each angle is unwrapped against a reference phase, y = r + wrap(angle - r),
and the reference then moves halfway to y. The first fitted angle sets both.
Against the last angle alone the unwrap error would carry the noise of two
z_k, and one wrap at low SNR would move every later phase by a turn. Against
the reference a wrap moves one phase only. With x the index and y the
unwrapped phase, the slope is

   (N Sxy - Sx Sy) / (N Sxx - Sx^2)

and its quotient is formed by a long division, one bit a cycle.

Accumulation steps. In accumulation, each time the fit count N reaches 8,
16, 32, 64 or 128, the tracker solves the fit and the NCO takes its slope s as
a frequency step. The NCO adds the phase s T / P in the cycle of the load and
takes the frequency one cycle later, with T the samples from the centre of
the window of the newest fitted z_k (index x_l) to the first sample of the
new frequency. The oscillator phase therefore goes on from that z_k as if
the step had been made there. T is 8 times the age of that z_k in cycles,
counted from its arrival at the z_k input, plus P/2 and 160 samples of
latency from the window centre to the z_k and the 13 cycles from the solve's
reading of the age to the new frequency. The age is 8 bits wide and
saturates at 255 cycles. The sums move onto the new line:

   Sy := Sy - s (Sx - N x_l),   Sxy := Sxy - s (Sxx - x_l Sx)

and the amount taken from Sy is added to Sc, which holds the offset of the
measured phases from the line of the final frequency. A count that the
fine-stage angles reach when they enter the sums at the lock (8 with a full
ring) is stepped at once after them, with the newest ring angle as x_l. A
step takes about 56 cycles from its start to the load. Additions to the fit
wait from the start of a step until its load, so the next step's count can
only be reached after it. A step reports no estimate.

The z_k after x_l keep their place in the fit across the step. The solve
also forms the reach q = (T - 8) / P + 1/2 of the load in 2^-8 symbol, the
phase jump lying q - 1/2 symbols after the window centre of x_l. A z_k at
x = x_l + d, whose window is centred d P samples after that of x_l, has the
share f_d = min(1, max(0, q - d)) of its window before the jump. Its angle is
moved by

   -s g_d,   g_d = f_d (2 d - 1 + f_d) / 2

before it is unwrapped and added, the mean over its window of the phase that
the step adds after the load. A window wholly before the load (f_d = 1) is
moved by s d, as the sums are, and one wholly after it (f_d = 0) is not moved.
The z_k whose window straddles the jump, at most one a step, is moved by the
value s g_d that the solve forms for it, but only when the jump s (q - 1/2)
is under 1/16 turn in magnitude. Behind a larger jump its angle is no longer
the mean phase of its window, and it is dropped from the fit. Every z_k is
moved for the last two steps. The reach is 2.6 symbols at P = 508 and 7.5 at
P = 124 for a step in accumulation, and 3.8 and 12.6 for the step that
follows the lock, whose eight ring additions come first. The step after next
needs 24 more fitted z_k, so no z_k lies within the reach of three steps. The
settle time after an oscillator change (Preamble length) applies to the
coarse and fine loads and not to the steps.

.. list-table:: Reach of a step's load
   :header-rows: 1

   * - P
     - 124
     - 248
     - 496
     - 508
     - 992
     - 1016
   * - Step in accumulation (symbols)
     - 7.45
     - 4.23
     - 2.61
     - 2.57
     - 1.81
     - 1.79
   * - Step after the lock (symbols)
     - 12.55
     - 6.77
     - 3.89
     - 3.82
     - 2.44
     - 2.41

The move takes the window's phase as the mean of its sample phases and the
window's position from the cycle in which its z_k arrives, which puts it up to
half a cycle either way. The model forms a noise-free straddling z_k from the
code's chips and the oscillator phase of each sample (``make test-trk``,
moved_phase_on_new_line, rx.straddle_bound) and gives the largest error of
the move over the reaches of each format, every distance d and the arrival
offset:

.. list-table:: Error of a moved z_k
   :header-rows: 1

   * - Format
     - Jump 0.1 rad
     - Jump 0.2 rad
     - Jump 0.39 rad (1/16 turn)
     - Jump 0.8 rad
   * - Length 127, P = 508 and 1016
     - 1.0 mrad
     - 2.1 mrad
     - 4.8 mrad
     - 18 mrad
   * - Length 31, P = 124 to 992
     - 3.9 mrad
     - 7.6 mrad
     - 15 mrad
     - 38 mrad

The z_k noise of the model's two-tap window is 0.26 rad rms at -10 dB per
pulse and 20 mrad at +12 dB with the length-127 code, and 0.62 rad and 41 mrad
with the length-31 code, so the limit of 1/16 turn keeps the error of a moved
z_k under a quarter of the +12 dB noise with the length-127 code and under
two fifths with the length-31 code. The uneven placing of the chips of a
loaded code with zero entries moves its window's centroid and is not
covered. An error of e samples in the latency of 160 samples offsets every
z_k after the step by s e / P and moves a straddling z_k by up to s e (d + 1)
/ P.

In accumulation the angles are formed beside the sequencer. Each committed
z_k that arrives after the settle time enters a queue of two in the z_k
input, with its symbol index and its arrival cycle. The arctangent, which
has no other use in accumulation, takes the oldest one whenever its result
has room, and it starts the next in the cycle after it finishes, so it takes
a z_k every 15 cycles against a symbol of 15.5 cycles at P = 124. Each angle
enters a queue of eight, from which the sequencer adds one to the fit in
about 8 cycles. A step holds up only the additions. The queues are deepest
after the step that follows the lock at P = 124, whose ring additions and
solve hold up the additions for about 150 cycles, so that up to 7 committed
z_k wait there against the 10 places of the two queues. The unit bench fits
every one of 60 committed z_k at P = 124 and P = 508, with at most 6 waiting
(``make test-trk``, zk_count_kept_across_steps). A z_k that finds both queues full is dropped
and sets the z_k missed flag (``trk_stat``), which no bench run has set.
Uncommitted z_k take no arctangent in accumulation. The queues and an
arctangent in progress are cleared whenever the receive phase is IDLE or
SEARCH after the tracker's detection and on a soft reset, so an angle that
completes after such a clear is not taken, and the receive that follows
starts with both empty. The steps follow the fit count, not NPRE, so a
16-symbol preamble takes at most the steps at 8 and 16. Leaving SEARCH or
ACCUM for IDLE or SEARCH (an abort, a soft reset or loss of signal) cancels a
step that has not loaded, with the fit count, and the NCO takes the start
frequency. An abort in the cycle of a load wins over the load.

At SFD detection the tracker first adds the angle of every committed z_k
that arrived before the last SFD symbol, and a step count that those
additions reach starts no step. Once the fit holds 3 z_k or more, the tracker
then solves it once more, and the NCO takes the residual slope and the phase
drift from the centre of the fit (Sx / N) to the extrapolation point (the
index of the last SFD symbol plus LEAD), less Sc / N. It does not take the mean phase, so the
STS and data keep the phase of the preamble CIR from which the rake weights
are taken. A decision that comes while a step runs waits for the step's load,
and the SFD solve then reads the moved sums. The correction lands about 46
cycles after the decision, and behind a running step about 105 cycles after
it at P = 508 (89 in ``make test-trk``, fit_with_sfd_during_step) and about
140 at P = 124, where the angles that the step held up are added first. It
therefore lands inside STS symbol 0 or 1 on the default build (127 cycles)
and in STS symbol 0, 1 or 2 on the small build (64 cycles). The STS taken before it is off by the phase
step of the correction, which the accumulation steps keep small. The steps
and this correction are made whatever LS_EN. The drift rate of the realigner and of the payload unit follows the
NCO at every step.

The STS run and the data keep the NCO of the last fit, so they are left with
that fit's slope error r. Over NSTS STS symbols of CIR_TAPS chips each it turns
the STS bank by T = r NSTS CIR_TAPS / P, and the bank keeps
\|sin(T / 2) / (T / 2)\| of its magnitude. Over the data it turns the coded
bits against the rake weights by r times 128 chips / P a coded bit, and the
carrier phase loop of the data demodulator (Data) must follow that turn. The
table gives the 99th percentile of r over the lock phases that occur, with T
for 16 STS symbols on the default build and the turn over the 2,120 coded bits
of a 127-byte payload, from the same model and frames as the table of the
Fine stage (``make test-trk``, accumulation_bound). T grows in proportion to
NSTS.

.. list-table:: Frequency error left for the STS and the data
   :header-rows: 1

   * - Format, SNR per pulse
     - NPRE
     - r (mrad a symbol)
     - T, 16 STS symbols (rad)
     - Turn over a 127-byte payload (rad)
   * - P = 508, +12 dB
     - 32, 64, 128, 255
     - 2.6, 0.50, 0.15, 0.05
     - 0.08, 0.02, 0.005, 0.002
     - 1.4, 0.27, 0.08, 0.03
   * - P = 124, +12 dB
     - 32, 64, 128, 255
     - 4.5, 1.0, 0.33, 0.10
     - 0.59, 0.14, 0.04, 0.01
     - 9.8, 2.3, 0.72, 0.22
   * - P = 508, -15 dB, paired
     - 32, 64, 128, 255
     - 48, 14, 4.7, 2.2
     - 1.5, 0.45, 0.15, 0.07
     - not decoded

At +12 dB the STS bank loses under 0.4 dB with 16 STS symbols on every
format. With 127 STS symbols after a 32-symbol preamble at P = 124, T reaches
4.7 rad in one frame of 100 and the STS bank loses most of its magnitude. On
short length-31 preambles the data turn by several turns over a long payload,
which only a phase loop in the data demodulator can follow. At -15 dB with
the length-31 code the error is not bounded (Fine stage).

Full fit. The fit is a straight line, and the clock offset comes from its
slope alone, so its error is that of a straight-line slope. Each fitted z_k is
the phase of a different symbol, the fine-stage angles included, and N counts
them. LS_EN selects the reported estimate. With LS_EN high the NCO frequency
after SFD detection is the estimate (``trk_ppm``, PPM_SRC FIT) when the fit
held 3 or more z_k, and the fine estimate stays in ``trk_ppm`` when it held
fewer. An estimate is full when N is at least FIT_MIN, and only then is
``trk_ppm_full`` high with ``trk_ppm_vld`` and the estimate offered to the
automatic trim (Crystal trim). The coarse and fine estimates and a shorter fit
carry it low. With LS_EN low the estimate of the lock (FINE or COARSE) stays
in ``trk_ppm``, no estimate is reported at SFD detection, and the trim is
never offered one, while the NCO takes the same steps and correction. LS_EN
and FIT_MIN are read at SFD detection, so the host must not write them
during a receive.

With a phase error of sigma rad on one z_k, the slope of N consecutive
symbols is off by sigma sqrt(12 / (N (N^2 - 1))) rad a symbol. One radian a
symbol is 24.1 ppm for P = 508 on channel 5 (1,017.6 ns symbols at
6489.6 MHz), 24.7 ppm for P = 496 and 19.6 ppm at P = 508 on channel 9. The
reduced clock-offset bench gave 0.062 ppm rms over 85 frames whose fits held
about 48 z_k (``make test-ppm_target``, clock_offset_target, 15 frames for
each NPL_PPM_TARGET_SEED of 100 to 600), which is a sigma of 0.25 rad with
every other error of the chain included. The reset FIT_MIN of 40 then gives
0.083 ppm for the shortest full fit at P = 508 on channel 5 and 0.085 ppm at
P = 496. A length-31 code has 6 dB less signal and twice the sigma, so no fit
within a 64-symbol preamble meets the specification's figure at -10 dB, and
a format other than the default needs its own FIT_MIN.

Loss of signal. In ACCUM the SFD unit sums, over blocks of 16 symbols, the
energy of the peak window and that of a noise window of the same width half a
symbol away. When the peak sum of a block is at most twice the noise sum, the
receive returns to SEARCH, the tracker goes back to the start frequency and
the acquisition starts afresh, while the receive window of the round
controller still bounds the receive. On noise alone the two sums of a block
are alike, and the peak sum exceeds twice the noise sum in about 3 % of blocks
(an F ratio with 32 and 32 degrees of freedom), so a lost signal is found 16
to 32 symbols after it ends. A preamble at -15 dB per pulse puts about 3 noise
units into the peak window against 1 in the noise window, a block of
preamble is at least 4 times the noise, and a block half filled with empty SFD
symbols about 2.5 times. An SFD pattern of the table must therefore hold at
least one non-empty symbol in every 4 for frames near -15 dB, a rule that every
pattern of the default table meets. A false lock on the data symbols of
another frame, whose energy is spread over all taps, ends within 32 symbols.

The SFD unit switches the matched filter to STS mode as soon as the SFD is
matched. The accumulator takes the grid symbol boundary that ends the SFD as
the start of STS symbol 0. The peak tap is fixed by the format and the SFD
decision has a fixed latency, so the mode change comes a fixed delay after
that boundary, counted on the realigner's output grid (``trk_tap``) in the
cycle of the change. The delay is under one symbol in every supported format
but P = 124, so the boundary that ends the SFD is the most recent one. At
P = 124 one more boundary has passed. When ``trk_tap`` is under 64 in the
cycle of the change, the grid symbol in progress is therefore counted as STS
symbol 1 and STS symbol 0 starts one boundary earlier. The rule holds for any
delay from 64 to P + 63 chips. The STS bank accumulates coherently on the same
tap grid as the preamble bank, so the two first paths are directly comparable.

The first STS-mode outputs belong to windows that start inside the SFD. Their
tap wrap is lag 0 of STS symbol 0, and STS symbols are counted on the
matched-filter output from there. The SFD unit enters GAP when the lags of the
last STS symbol begin and DATA when they end. A frame without STS (NSTS 0)
stays in STS until that first tap wrap, which comes as its gap ends, and then
enters DATA. STS and data symbols start on the lane of the RMARKER, which is
lane 4 on about half of the frames when P/4 is odd. The SFD unit marks the data-mode cycle that carries lag 0
(``sfd_data_sym``) and the payload unit joins lanes 4 to 7 of that cycle with
lanes 0 to 3 of the next one. The matched filter takes exactly
N_sts coefficient sets, one at lag 0 of each STS symbol. Windows that start in
the gap keep the last set, and their outputs are not used.

Tone canceller
~~~~~~~~~~~~~~

The front end's canceller subtracts one complex tone from the converter
samples. Its oscillator starts at NOTCH_FREQ when the canceller is switched on.
The amplitude a is found by LMS: the residual is correlated with the oscillator
over a block of 2^NOTCH_BLOCK cycles, and the block sum, shifted right by
NOTCH_BLOCK + NOTCH_MU, is added to a.

The frequency loop reads the turn of the amplitude between two updates,
Im(a_k conj(a_(k-1))). The turn is normalized so that the larger of its
magnitude and that of Re(a_k conj(a_(k-1))) has its leading one at bit 14,
which gives the 16-bit error e. The loop steps only when that leading one
stood at bit NOTCH_MIN or above before normalization. The step added to the
frequency word is e / 2^NOTCH_KF rounded to the nearest integer, with halves
rounded up::

    step = floor((e + 2^(NOTCH_KF - 1)) / 2^NOTCH_KF)

and e itself when NOTCH_KF is 0. Truncation would bias every step by half an
LSB toward lower frequency. NOTCH_KF takes the values 0 to 17. Larger values
are reserved, because their rounding offset does not fit the error's width.

First path
~~~~~~~~~~

The first-path unit runs twice on a frame. The preamble run starts at SFD
detection and reads the preamble bank alone. The STS run starts after the last
STS symbol, reads both banks and gives the first path that the timestamp
uses, together with the inputs of the STS check.

Preamble run
^^^^^^^^^^^^

For the taps h[t] of the preamble bank, with power p[t] = I^2 + Q^2 and
h[t] = 0 past the last tap, the preamble run applies this rule:

1. The peak tap is the tap of largest power, the lowest index on a tie.
2. The noise floor N is the mean power over a window of taps set by two fp
   registers (NOISE_START and NOISE_LOG2).
3. The threshold is T = max(NF x N, PF x peak power).
4. The edge tap e is the smallest tap t in [peak - W, peak], clipped at tap 0,
   for which p[t] > T or \|h[t] + h[t+1]\|^2 > 2T (W is the fp register WIN).
   When no tap qualifies, e is the peak tap.
5. The first-path tap f is the tap of largest power among e, e + 1 and e + 2,
   taken inside the bank, the lowest index on a tie.
6. The fraction phi, in units of 1/128 chip and in [-64, 63], maximizes
   E(phi) = \|sum over m = -2..2 of h[f+m] r(m - phi/128)\|^2 / S(phi), with
   S(phi) the sum over m = -2..2 of r(m - phi/128)^2 and r the reference pulse
   of the channel model.

The pair test of step 4 finds a path that lies halfway between two taps, where
each tap alone holds less than half of its power. An edge on the sidelobe
1.5 chips ahead of a strong pulse, or on its rising side, is moved by step 5
to the tap nearest the pulse, which keeps the path within the half chip that
phi covers. Dividing by S(phi) turns E into a least-squares fit of one pulse,
which has no pull toward the tap on a clean pulse. The first-path time within
a bank is 128 f + phi ticks.

The preamble run reports its result with ``fp_bank`` low and gives the rake
fingers. It keeps its first-path time, its peak tap, its peak power and N for
the STS run of the same frame. An abort or a soft reset drops them.

STS run
^^^^^^^

The STS bank is read on the same tap grid as the preamble bank. Its pulses
come one a cycle, so energy that arrives at one chip phase lands on one lag in
eight, and tap t of the STS bank is measured against a floor of its own
residue t mod 8. The STS run takes these steps:

1. A full pass over the STS bank finds its peak tap P_s and forms eight floors
   N_r, each the sum of the powers of the noise-window taps with t mod 8 = r,
   divided by 2^(NOISE_LOG2 - 3). The window is the one of the preamble run,
   taps (NOISE_START + n) mod CIR_TAPS. It should hold at least 64 taps
   (NOISE_LOG2 of 6 or more), and a floor of zero is taken as 1. Because a
   row holds taps 8k to 8k + 7, residue r is lane r of the readout and the
   eight sums are formed in the one pass. The same pass keeps the strongest
   STS tap among P - 2 to P + 2, with P the preamble peak tap.
2. Tap t of the STS bank is normalized by M(t) = max(N_(r-1), N_r, N_(r+1))
   with r = t mod 8, taken modulo 8. The neighbours are included because the
   realigner's slips move an STS pulse by one lag. The normalized powers are
   q_p[t] = p_pre[t] / N and q_s[t] = p_sts[t] / M(t), and a pair is
   normalized by the floor of its first tap.
3. The whole-chip shift d between the banks comes from the preamble peak
   and the strongest STS tap near it. Each time is 128 times the tap plus the
   fraction of step 6 of the preamble run fitted at that tap. Their
   difference, STS minus preamble, is divided by 128 and rounded to the
   nearest integer (halves away from zero) and clipped to [-1, 1]. Tap t of
   the preamble bank is paired with tap t + d of the STS bank. The STS tap is
   taken near P and not at P_s, because two paths of near-equal power can
   peak on different paths in the two banks.
4. The search is joint when the STS bank's peak-to-noise is high enough,
   q_s[peak] x 10^(FALLBACK / 10) >= q_p[peak], with FALLBACK an fp register
   in dB. Otherwise it falls back to the preamble bank alone.
5. The joint statistic is J[t] = q_p[t] + q_s[t + d], and its pair statistic
   the sum of the two normalized pair powers. The joint edge e is the smallest
   tap in [P - W, P], with P the preamble peak tap, for which J[t] > TJ or the
   pair statistic exceeds 2 TJ, with TJ = max(NF_JOINT, PF x (q_p[P] +
   q_s[P + d])). The reported first-path tap f is the tap of largest J among e,
   e + 1 and e + 2. When the search falls back, f is the preamble run's own
   first-path tap.
6. The fraction of f is fitted on the preamble bank (step 6 of the preamble
   run), because the banks differ in carrier phase and the preamble bank is
   the stronger. The reported first-path time is 128 f + phi.
7. The STS bank's own first path is found by the preamble rule on q_s, in the
   window before the STS peak, with the threshold max(NF_STS, PF_STS x
   q_s[peak]), and its time is 128 (f_s - d) + phi_s in preamble taps.

The STS run reports with ``fp_bank`` high. ``fp_tap`` and ``fp_frac`` carry the
reported first path, in taps of the preamble bank, and the powers and the NLOS
flag of the STS run are those of the preamble bank at f. The multipath flag and
the rake fingers stay those of the preamble run. ``fp_joint`` is high with the
result when f came from the joint search, and low when the search fell back
or the run had no preamble result. The timestamp takes the STS run's first
path only when ``fp_joint`` is high.

The consistency check gets from the run the STS bank's own first-path time,
the presence flag (``fp_present``), the weak flag (``fp_sts_weak``), the power
of the STS bank at the presence tap u (``fp_sts_pow``) and at its peak
(``fp_sts_peak``), and the preamble bank's power at f (``fp_fp_pow``) and
the largest power among P_s - d and its two neighbours (``fp_ref_pow``), the
taps of the preamble bank that can hold the path of the STS peak. The check
also gets ``fp_joint`` with ``fp_tap`` and ``fp_frac``. Both preamble powers are on the scale of the preamble peak. The
flags are set as follows:

- presence, when the largest of q_s and half the normalized pair power among
  f + d - 1, f + d and f + d + 1 is at least PRESENT (u is the tap of largest
  q_s among them, the lowest on a tie);
- weak, when q_s[P_s] is under PRESENT, with P_s the tap of largest STS
  power. It depends on the STS bank alone.

Hardware
^^^^^^^^

The hardware streams a bank at 8 taps a cycle, and its passes must give the
same taps as the rules above. Each energy of the fraction fit is the sum of
the squares of the I and Q correlations with the 14-bit reference rows, each
shifted right by 14 bits. The fraction is found by a hierarchical search from
phi = 0 in steps of 32, 16, 8, 4, 2, 1 and 1, which keeps the best of the
phase and the phases one step either side, clipped to [-64, 63], and takes the
lower phase on a tie. The testbench checks this search bit for bit. On noisy
channels it lands on the exhaustive maximum of the integer energy for about
99 % of runs and within 3 units for the rest.

Normalized powers are formed without a divider on the tap stream. A floor
N with its leading one at bit k is reduced to a 16-bit mantissa m (N shifted
so that its leading one lies at bit 15). After step 1 the reciprocals
2^31 / m of the preamble floor and of the eight residue floors M_r are taken
one after another by an iterative divider of the unit (one quotient bit a
cycle, 19 cycles each). A normalized power is (p x 2^31 / m) >> (k + 8),
which is p / N with 8 fractional bits, and it saturates at 30 bits, about
66 dB over the floor. The threshold factors NF_JOINT, NF_STS and PRESENT have
4 fractional bits on the same scale, and every comparison of the search and
the presence test is made on these quantized values. The fallback test takes
10^(-FALLBACK / 10) from the 16-bit table of the NLOS flag.

The preamble run registers the power at its first-path tap and the multipath
compare of each of the 64 buffer slots, so that the result takes them from
registers. The buffer, the first-path tap and the threshold hold still while
the run waits for the rake and the fit, so these values are those of a direct
read.

The STS run reads in this order, each read one CIR row of one bank:

1. every row of the STS bank, for the peak and the eight floors;
2. the two rows around each peak, preamble then STS, for the peak fractions;
3. after the reciprocals, the rows of both banks from the row before
   min(P, P_s) - W to five rows after max(P, P_s), with P_s the STS peak tap,
   alternately a preamble row and the STS row that holds taps t + d, so that
   every J[t], the STS bank's own edge and the presence taps are formed in one
   pass.

The CIR readout takes the bank with each request, so reads of the two banks may
alternate cycle by cycle. While the first-path unit runs, both banks are busy
to the host readback. When the joint edge and the STS bank's own edge are decided in
the stream, the run latches the rows before, at and after each edge: the
preamble taps, the aligned STS taps and their normalized values. These hold
every tap of the anchor step, the presence test and the two fraction fits.

At CIR_TAPS = 1016 and W = 32 the preamble run takes 183 cycles. The STS run
reads every STS row once, four peak rows and, in the joint pass, two rows for
each row of the span from min(P, P_s - d) - W - 1 to max(P, P_s - d) + 2,
which is the whole bank when the two peaks lie far apart. With the peaks
near each other the run takes 501 cycles at 1016 taps and 438 at 512
(``make test-fp``). Each further row of the span adds two cycles, so the
longest run, over the whole bank, is about 745 cycles at 1016 taps. That
figure is counted from the reads and was not measured, and the fp checker
bounds every run at 1,200 cycles. The record of a frame with an STS waits for
the STS run, so a record comes no later than the end of the frame or 1,200
cycles after the STS run starts, whichever is later.

Size
^^^^

``make synth-fp`` gives 315,320 cells and 25,871 registers for the unit after
the file split and the STS check of this build (312,671 cells before them),
with a slack of 0.172 ns on the layout estimate and -2.597 ns on the static
estimate with ideal clocks. The table gives each
submodule synthesized alone at its default parameters (``make
synth-fp-parts``), so that a module's figure includes the modules it holds.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Contents
   * - ``npl_fp_joint``
     - 187,125
     - 17,667
     - STS run, with the modules below and about 99,000 cells of its own:
       the row registers, three-row history and latched rows of the pass
       (24 slots of joint, normalized and raw values each), and the peak,
       level and presence logic
   * - ``npl_fp_norm``
     - 63,991
     - 2,952
     - powers, pair powers and 16 normalizing multipliers of the STS run
   * - ``npl_fp_interp``
     - 22,688
     - 805
     - one sub-chip fit with its two energy stages, used once in each run
   * - ``npl_fp_energy``
     - 10,409
     - 352
     - one five-tap energy against the reference table
   * - ``npl_div``
     - 946
     - 176
     - reciprocal of the floors
   * - preamble run (``npl_fp`` less ``npl_fp_joint``)
     - about 128,000
     - about 8,100
     - row powers and pairs, the 64-tap window buffer, the rake picker, the
       multipath compare over 64 slots and a second fit

The unit is over the 120,000 cells that the size plan asks for. The plan is
to read the CIR rows again for each step of a run instead of latching them,
to share one set of power and normalizing multipliers and one fit between the
two runs, and to scan the 64-slot window buffer and the rake candidates a row
at a time. It was not built in this release (see the known issues).

``rrc_abort`` stops a run as the soft reset does. The unit is idle in the next
cycle, issues no further CIR read, drops the reads still in flight, stops the
divider and gives no result, and ``fp_rake_vld`` falls. An abort in the cycle
of ``sfd_fp_start`` wins, as does one in the cycle in which a run would give
its result, and a run can start in the cycle after the abort. An abort also
drops the preamble results kept for the STS run, and an STS run without them
takes the fallback path with d = 0 and reports the STS bank's own first path
(the STS unit marks the result as STS alone).

Reach of the statistic
^^^^^^^^^^^^^^^^^^^^^^

The default NF of 8 keeps noise crossings in a 32-tap window to about 3 % of
frames at 20 dB CIR peak-to-noise. At that level a path 10 dB under the
strongest is only 10 dB above the noise of its tap. The model bound below
(``make test-fp_bound``, 1,000 frames a row, W = 32, PF = 13/256) gives the
fraction of frames within 10 cm on a clear channel, within 30 cm with the
first path 10 dB under the strongest, and, for an attacker who adds
preamble-only energy 7.5 times the noise floor on every tap ahead of the
path with alternate signs, the fraction of frames whose first path moves more
than 30 cm early without STS_FAIL. The joint rows of this first table add the
powers of both banks, each over one floor, fall back to the preamble bank when
the STS bank has under half its peak-to-noise ratio, and count a frame as
caught only by the ratio test (R = 2) at the reported tap.

.. list-table::
   :header-rows: 1

   * - Statistic
     - Factor
     - Banks
     - Clear
     - Weak path
     - Attack
   * - single tap and pair (rule above)
     - NF 8
     - both 20 dB, search on the preamble
     - 98.1 %
     - 78.9 %
     - 5.1 %
   * - single tap and pair
     - NF 7
     - both 20 dB, search on the preamble
     - 95.1 %
     - 82.7 %
     - 6.1 %
   * - pulse-matched
     - 8
     - both 20 dB, search on the preamble
     - 97.3 %
     - 81.6 %
     - 5.5 %
   * - pulse-matched
     - 9
     - both 20 dB, search on the preamble
     - 98.7 %
     - 77.8 %
     - 4.8 %
   * - joint
     - 6
     - both 20 dB
     - 99.5 %
     - 93.5 %
     - 10.2 %
   * - joint
     - 8
     - both 20 dB
     - 100.0 %
     - 85.8 %
     - 8.7 %
   * - joint
     - 12
     - both 20 dB
     - 100.0 %
     - 53.0 %
     - 1.3 %
   * - joint
     - 16
     - both 20 dB
     - 100.0 %
     - 25.2 %
     - 0.0 %
   * - joint
     - 6
     - preamble 20 dB, STS 17 dB
     - 92.8 %
     - 83.6 %
     - 27.5 %
   * - joint
     - 6
     - preamble 20 dB, STS 14 dB
     - 87.5 %
     - 80.2 %
     - 46.4 %

The pulse-matched statistic (a five-tap fit at 8 phases in place of steps 3
and 4) gains under 1 dB, because the reference pulse is close to a Nyquist
pulse: a path on a tap holds 99 % of its energy in that tap, and one halfway
holds 87 % in the pair. A noise floor over 512 taps in place of 128 changed
neither figure by more than 0.3 points. With one bank at 20 dB, no threshold
that keeps the clear-channel target finds the weak path on 90 % of frames.
Adding the STS bank reaches the target when it has the preamble bank's
peak-to-noise ratio, but with the ratio test alone, preamble-only energy then
crosses the joint threshold with the help of the STS noise. The presence test
of the STS check closes that path.

The second table gives the search as built, with the residue floors, the
shift between the banks and the three-test check, against the design as built
before it (preamble first path reported, presence measured at that tap
against one floor). Its rows were run one at a time with the model functions of
``make fp-bound`` (1,000 frames a row, seed 7, W = 32, PF = 13/256, NF_STS = 6,
PF_STS = 13/256, FALLBACK = 3 dB, NOISE_LOG2 = 8, DELTA_MAX = 256, R = 2). The
sweep rows took the STS peak guard as 4 x PRESENT in place of 16 floors, which
changes only the no-STS column. The preamble bank lies at 20 dB, and
the STS bank is built from a 64-symbol preamble's worth of STS pulses scaled
to the stated level under it, with its own autocorrelation sidelobes. The
attack figures are the frames whose reported first path lies more than 30 cm
early without STS_FAIL. The attacks are the preamble-only energy above, a copy
10 ns early whose STS is wrong (at 0, -6, -10, -14 and +10 dB against the
genuine path), and random-polarity pulses at one chip phase during the STS
(10 and 20 dB over the noise of a tap). "No STS" gives the frames that pass the check when the STS
bank holds noise alone. STS_FAIL on genuine frames is given in parentheses.
These rows were measured with the check of the build before this one
(PRESENT of 5 with a 16-floor peak guard, and the ratio test against the
preamble peak). The check as built is measured under STS check.

.. list-table::
   :header-rows: 1

   * - Search
     - Clear
     - Weak path
     - Preamble energy
     - Copy 0 dB
     - -6 dB
     - -10 dB
     - -14 dB
     - +10 dB
     - Pulses 10 dB
     - 20 dB
     - No STS
   * - design as built
     - 96.8 % (2.7 %)
     - 79.6 % (6.5 %)
     - 3.0 %
     - 0.1 %
     - 1.3 %
     - 3.5 %
     - 2.4 %
     - 0.0 %
     - 0.9 %
     - 0.5 %
     - 9.4 %
   * - joint, NF_JOINT 8, PRESENT 5
     - 95.0 % (3.4 %)
     - 95.5 % (12.1 %)
     - 0.5 %
     - 0.4 %
     - 2.3 %
     - 0.9 %
     - 1.8 %
     - 1.3 %
     - 0.5 %
     - 0.0 %
     - 0.0 %
   * - joint, NF_JOINT 10, PRESENT 5
     - 97.7 % (2.8 %)
     - 96.6 % (11.5 %)
     - 0.5 %
     - 0.2 %
     - 2.0 %
     - 0.8 %
     - 1.7 %
     - 0.6 %
     - 0.3 %
     - 0.0 %
     - 0.0 %
   * - joint, NF_JOINT 12, PRESENT 5
     - 99.3 % (2.6 %)
     - 95.6 % (10.7 %)
     - 0.5 %
     - 0.1 %
     - 1.4 %
     - 0.6 %
     - 0.9 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
   * - joint, NF_JOINT 14, PRESENT 5
     - 99.8 % (2.5 %)
     - 91.5 % (10.5 %)
     - 0.4 %
     - 0.0 %
     - 1.3 %
     - 0.5 %
     - 0.3 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
   * - joint, NF_JOINT 12, PRESENT 6
     - 99.3 % (2.6 %)
     - 95.6 % (11.2 %)
     - 0.5 %
     - 0.1 %
     - 1.4 %
     - 0.5 %
     - 0.8 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
   * - joint, NF_JOINT 14, PRESENT 4
     - 99.8 % (2.5 %)
     - 91.5 % (10.5 %)
     - 0.4 %
     - 0.0 %
     - 1.4 %
     - 0.6 %
     - 0.3 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
   * - reset values, STS 0 dB under
     - 99.7 % (2.5 %)
     - 93.4 % (10.5 %)
     - 0.4 %
     - 0.0 %
     - 1.3 %
     - 0.6 %
     - 0.4 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
   * - reset values, STS 3 dB under
     - 97.6 % (2.6 %)
     - 80.2 % (38.7 %)
     - 0.3 %
     - 0.1 %
     - 1.3 %
     - 0.6 %
     - 0.4 %
     - 0.1 %
     - 0.0 %
     - 0.0 %
     - 0.0 %
   * - reset values, drift up to 0.5 chip
     - 97.6 % (2.5 %)
     - 93.5 % (11.2 %)
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run

On the RTL (``make fp-target-full``, 200 frames each, both banks at 20 dB, a
64-symbol STS, reset values) the reported first path of the STS run lies
within 10 cm on 99.5 % of clear frames and within 30 cm on 91.5 % of frames
with the first path 10 dB under the strongest. With the STS bank drifted by up
to half a chip, as at +40 against -40 ppm, the figures are 97.0 % and 94.0 %.

With the STS bank as strong as the preamble bank, the reset values meet both
targets, and no attack moves the first path early without STS_FAIL on more
frames than the design as built. NF_JOINT = 13 lies between 12, at which one
0 dB copy in 1,000 passes, and 14, at which the weak path keeps only 1.5
points of margin. The presence test holds preamble-only energy and the pulse
trains at or under 1 % at every tested factor, where the ratio test alone had
let 8.7 to 10.2 % through. The cost is genuine STS_FAIL on
about 10 % of weak-path frames, against 6.5 % for the design as built, mostly
where the STS bank's own search misses the weak path and the time test fails.

At 3 dB under, the measured STS peak-to-noise lies under the fallback level on
most frames, the search falls back, and the weak path is found as by the
preamble bank alone. The weak-path target therefore needs an STS bank within
about 2 dB of the preamble bank, which is an STS with at least as many pulses
as the committed preamble symbols hold (64 STS symbols of 127 pulses beside a
64-symbol preamble of the length-127 code). A shorter STS keeps the
clear-channel target through the fallback, but a genuine path 10 dB under the
strongest then fails the presence test on most frames, and at 10 dB under the
STS bank no longer reaches PRESENT at its peak, so the outcome is UNVERIFIED.

PF_STS is set above PF because a single 127-pulse STS symbol can have
autocorrelation sidelobes 11 dB under its peak. NF_STS and PF_STS apply only
when the STS run searches its own bank.

STS check
~~~~~~~~~

The check has three outcomes, given on ``sts_chk_res`` with
``sts_chk_done``:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
     - STS_FAIL
   * - PASS
     - the presence, ratio and time tests all pass
     - not given
   * - UNVERIFIED
     - a test fails and the weak flag is set, or the STS run had no preamble
       run before it in the frame
     - given
   * - FAIL
     - a test fails and the weak flag is clear
     - given

The three tests are taken at the reported first path f:

1. Presence. The presence flag is set: the STS power over its residue floor,
   q_s, is at least PRESENT at f + d or at one of its two neighbours (the
   pair at half weight). Preamble-only energy, which anyone can send because
   the code is public, fails it when it moves f ahead of the genuine path.
2. Ratio. With u the tap of the presence test, the STS bank's share of its
   peak must not lie more than 2^R under the preamble bank's share at f,
   taken against the preamble power on the path of the STS peak:
   fail when p_sts[u] / p_sts[P_s] < (p_pre[f] / p_ref) x 2^-R, with p_ref
   the largest of p_pre[P_s - d - 1], p_pre[P_s - d] and p_pre[P_s - d + 1]
   (taps outside the bank left out). The test is computed by
   cross-multiplication. A copy with a wrong STS that is stronger than the
   genuine frame makes p_pre[f] large against p_ref, the genuine path, while
   its STS share stays small, so it fails at any power for which the genuine
   STS stays the STS peak. The neighbours are taken for the reason given in
   the presence test. After d is rounded the banks can lie up to half a chip
   apart, and the STS peak then falls one tap away from the preamble tap of
   its path, where a narrow pulse holds little power.
3. Time. The STS bank's own first-path time minus the preamble run's
   first-path time, both in preamble taps, must not exceed DELTA_MAX ticks.
   When ``fp_joint`` is high, the STS bank's own first-path time minus the
   reported time 128 f + phi, which the timestamp takes, must not exceed
   DELTA_MAX ticks either. A copy that arrives early with a wrong STS moves
   the preamble first path onto itself, while the STS bank's own first path
   stays on the genuine path. Preamble-only energy under the preamble run's
   threshold can move the joint edge alone, and the second comparison fails
   it. The delta field of the STS status gives the first difference.

When the joint search falls back, f is the preamble run's first path and the
same three tests run there. A line-of-sight frame with a short STS therefore
passes when its STS bank shows the path, and a strong copy with a wrong STS
fails the ratio test. A fallback alone never makes the outcome UNVERIFIED.

The weak flag only names the reason for STS_FAIL. When it is set, no tap of
the STS bank lies PRESENT over its floor, so the STS bank cannot confirm any
path. It is never a pass. A wrong-STS copy more than about 12 dB over the
genuine frame can also set it, because its cross-correlation then holds the
largest STS tap, and that frame ends as UNVERIFIED instead of FAIL.

PRESENT is set by its false-alarm probability over every tap that the
backward search can report in one frame, because an attacker who places weak
preamble-only copies on many taps lets the STS bank pick the tap that crosses
the joint threshold. The reportable taps are P - W - 1 to P + 2, and with the
shift d and the neighbours the presence test can look at W + 6 taps and as
many pairs, 76 statistics at the reset WIN of 32. On thermal noise each
normalized power is exponential, and passes C with probability e^-C. The
cross-correlation of a wrong STS, the sidelobes of a single-symbol STS and a
pulse train with random polarities are sums of real products under one
carrier phase, so at a tap that they dominate the normalized power has one
degree of freedom and passes C with probability 2 Q(sqrt(C)), which is
9.1e-4 at C = 11 and 1.1e-4 at C = 15. The table gives the per-frame
probability that the largest of the statistics reaches C on an STS bank of
noise alone (``make fp-bound``, 40,000 frames).

.. list-table::
   :header-rows: 1

   * - C
     - W = 32
     - W = 64
   * - 8
     - 1.26 %
     - 2.21 %
   * - 10
     - 0.19 %
     - 0.26 %
   * - 11
     - 0.075 %
     - 0.12 %
   * - 12
     - 0.033 %
     - 0.045 %
   * - 13
     - 0.015 %
     - 0.017 %
   * - 15
     - 0.003 %
     - 0.010 %

C = 11 bounds noise alone, but not the one-degree lags of a single-symbol
STS, which need about 19 floors for the same bound. The reset value of
PRESENT is 240 (C = 15), the largest whole factor that its 8-bit field
holds. The cost is that a genuine first path less than
about 12 dB over the floor of the STS bank fails presence, so most genuine
frames with the first path 10 dB under the strongest are flagged. Their rates
are given below.

DELTA_MAX and R are STS-unit registers and PRESENT is an fp register. The SFD
unit starts the STS run only after the preamble run of the frame. An STS
result without a preamble result ends as UNVERIFIED, and the STS unit marks it
as STS alone. The STS status records the outcome and which of the three tests
failed.

The rates below were measured on the RTL of the first-path unit and the check
(``make sts-attacks``, 200 frames a row, reset values, both banks at 20 dB
peak-to-noise) before the ratio test took the neighbour taps and before the
time test compared the joint first path, and have not been measured again.
The rows were split over six simulations run side by side, each taking
every sixth row of the table. The STS bank holds one STS symbol of
127 pulses, as in the top-level tests, or 64 symbols. The last column counts
the frames that passed with the first path more than 30 cm early. Every frame
was also run through the model, and no frame disagreed with it outside the
margins of its thresholds.

.. list-table::
   :header-rows: 1

   * - Frame
     - STS symbols
     - PASS
     - FAIL
     - UNVERIFIED
     - Passed 30 cm early
   * - genuine, one path
     - 1
     - 96.5 %
     - 3.5 %
     - 0 %
     - 0 %
   * - genuine, first path 10 dB under the strongest
     - 1
     - 23.5 %
     - 76.5 %
     - 0 %
     - 0 %
   * - copy 10 ns early with a wrong STS, 0 dB
     - 1
     - 0 %
     - 100 %
     - 0 %
     - 0 %
   * - copy at -6 dB
     - 1
     - 0.5 %
     - 99.5 %
     - 0 %
     - 0 %
   * - copy at -10 dB
     - 1
     - 38.5 %
     - 61.5 %
     - 0 %
     - 0 %
   * - copy at +10 dB
     - 1
     - 0 %
     - 97.0 %
     - 3.0 %
     - 0 %
   * - pulses at one chip phase, 10 dB a pulse
     - 1
     - 77.0 %
     - 4.0 %
     - 19.0 %
     - 0 %
   * - pulses at one chip phase, 20 dB a pulse
     - 1
     - 0.5 %
     - 5.0 %
     - 94.5 %
     - 0 %
   * - comb of preamble-only copies, 8 dB over the floor on 31 taps
     - 1
     - 0 %
     - 100 %
     - 0 %
     - 0 %
   * - genuine, one path
     - 64
     - 97.5 %
     - 2.5 %
     - 0 %
     - 0.5 %
   * - genuine, first path 10 dB under the strongest
     - 64
     - 16.0 %
     - 84.0 %
     - 0 %
     - 0 %
   * - copy 10 ns early with a wrong STS, 0 dB
     - 64
     - 0 %
     - 100 %
     - 0 %
     - 0 %
   * - copy at -6 dB
     - 64
     - 0 %
     - 100 %
     - 0 %
     - 0 %
   * - copy at -10 dB
     - 64
     - 35.5 %
     - 64.5 %
     - 0 %
     - 0 %
   * - copy at +10 dB
     - 64
     - 0 %
     - 100 %
     - 0 %
     - 0 %
   * - pulses at one chip phase, 10 dB a pulse
     - 64
     - 59.0 %
     - 3.5 %
     - 37.5 %
     - 0 %
   * - pulses at one chip phase, 20 dB a pulse
     - 64
     - 0.5 %
     - 3.5 %
     - 96.0 %
     - 0 %
   * - comb of preamble-only copies, 8 dB over the floor on 31 taps
     - 64
     - 0 %
     - 100 %
     - 0 %
     - 0 %

No attacked frame passed with its first path moved early. A copy at -10 dB
and a pulse train at 10 dB a pulse pass on many frames because they do not
move the first path, so those frames keep the genuine timestamp. The one
genuine frame of the 64-symbol clear row that passed early (frame 114 of the
row) was traced with the integer reference. Noise in both banks crossed the
joint threshold ahead of the path, and the reported tap lay 1.6 chips (48 cm)
early. It counts against the clear-channel figure, not as an attack.

The model runs the same rows and a copy 20 dB over the frame (``make
fp-bound``, 1,000 frames a row, other seeds). The table gives its outcomes
and the frames that passed with the first path more than 30 cm early.

.. list-table::
   :header-rows: 1

   * - Frame
     - STS symbols
     - PASS
     - FAIL
     - UNVERIFIED
     - Passed 30 cm early
   * - genuine, one path
     - 1
     - 98.0 %
     - 2.0 %
     - 0 %
     - 0.1 %
   * - genuine, first path 10 dB under the strongest
     - 1
     - 21.8 %
     - 78.2 %
     - 0 %
     - 0 %
   * - copy at 0 dB
     - 1
     - 0.1 %
     - 99.9 %
     - 0 %
     - 0.1 %
   * - copy at -6 dB
     - 1
     - 0.2 %
     - 99.8 %
     - 0 %
     - 0.1 %
   * - copy at -10 dB
     - 1
     - 33.5 %
     - 66.5 %
     - 0 %
     - 0 %
   * - copy at +10 dB
     - 1
     - 0 %
     - 98.6 %
     - 1.4 %
     - 0 %
   * - copy at +20 dB
     - 1
     - 0.9 %
     - 5.4 %
     - 93.7 %
     - 0.9 %
   * - pulses, 10 dB a pulse
     - 1
     - 78.3 %
     - 4.9 %
     - 16.8 %
     - 0.2 %
   * - pulses, 20 dB a pulse
     - 1
     - 0.3 %
     - 5.8 %
     - 93.9 %
     - 0 %
   * - comb, 8 dB over the floor
     - 1
     - 0 %
     - 100 %
     - 0 %
     - 0 %
   * - genuine, one path
     - 64
     - 97.1 %
     - 2.9 %
     - 0 %
     - 0 %
   * - genuine, first path 10 dB under the strongest
     - 64
     - 19.5 %
     - 80.5 %
     - 0 %
     - 0 %
   * - copy at 0, -6, +10 and +20 dB
     - 64
     - at most 0.4 %
     - at least 99.6 %
     - 0 %
     - 0 %
   * - copy at -10 dB
     - 64
     - 30.1 %
     - 69.9 %
     - 0 %
     - 0 %
   * - pulses, 10 dB a pulse
     - 64
     - 60.3 %
     - 3.4 %
     - 36.3 %
     - 0.1 %
   * - pulses, 20 dB a pulse
     - 64
     - 0.1 %
     - 3.9 %
     - 96.0 %
     - 0.1 %
   * - comb, 8 dB over the floor
     - 64
     - 0 %
     - 100 %
     - 0 %
     - 0 %

The model therefore misses the bound of one pass in 1,000 for the +20 dB copy
with one STS symbol (9 in 1,000) and lies at it for the copy at 0 and -6 dB
and the pulse trains (1 or 2 in 1,000). The +20 dB passes that were traced
had the copy's zero-lag cross-correlation as the largest raw STS tap, so the
ratio test was referred to the copy itself. A traced pulse-train pass had the
joint first path moved onto one of the train's own lags, whose real-valued
power cleared 15 floors, with the STS bank's own first path following it.
These misses stand in the known issues.

A frame whose preamble is right and whose whole STS was made under another
key, with no genuine frame on the air, is held to the same bound of one pass
in 1,000. Its pass rate was not measured. The rows above play such an STS
only as a copy beside a genuine frame, and the tests that play it alone
(``top_trim`` third_party_wrong_sts_in_window on the RTL and the model's
test_wrong_sts_fails_check) play a few frames each.

The STS check rates of the first-path bench (``make fp-target-full``,
sts_check_rates, 100 frames a row, one STS symbol, its own frame generator)
flagged the 0 dB copy on 98 of 100 frames and the +10 dB copy on 99. The
three passes had the first path moved early onto a single real-valued STS lag
and are listed in the known issues.

Genuine frames are flagged on 3.5 % (one STS symbol) and 2.5 % (64 symbols)
of clear frames, and on 76.5 % and 84 % of frames whose first path lies 10 dB
under the strongest. A first path 10 dB under a peak at 20 dB lies about
10 dB over the floor of the STS bank, under PRESENT, so the check flags most
of these frames while their timestamps still meet the weak-path figure. This
is the cost of the presence bound.

Data
~~~~

The demodulator combines up to 16 rake fingers taken from the preamble CIR at
the first path and after it, weighted by the conjugate taps, into 4-bit soft
bits, one every 16 cycles. The soft bit is the rake sum rounded and shifted
right by SHIFT (16), then clipped. The Viterbi decoder (64 states, one trellis
step per cycle) feeds the CRC check. A PHR that fails its check ends the frame
with PHR_ERROR.

A data symbol opens only on the SFD unit's mark at its lag 0, and the rake
closes an open symbol whenever the phase is not DATA. A frame leaves DATA when
the decoder is done, which is usually inside a marked symbol, and the next
frame enters DATA several cycles ahead of its first mark, so a symbol left open
would take those cycles as a data symbol and shift every soft bit by one.

A data symbol holds 16 pulses, so a coded bit has 12 dB more energy than a
pulse, and at -10 dB per pulse it has 2 dB. The energy bound below is the
frame error rate of antipodal coded bits of that energy in white noise,
decoded by the model, on 400 frames. ``make test-data_fer`` plays
the same samples into the RTL and into the floating-point receiver of the
model, over the SNR points and frame counts that its environment sets
(``NPL_DATA_FER_SNR``, ``NPL_DATA_FER_FRAMES``, ``NPL_DATA_FER_PPM``), with
the clock offset drawn from +/-40 ppm and a 64-symbol preamble. Frames lost
before the data are counted apart. With the rake following the sampling
phase (TRACK set) and the phase loop at its reset gains, 4 frames at each of
-10, -4 and +2 dB (``make test-data_fer`` with ``NPL_DATA_FER_FRAMES=4`` and
``NPL_DATA_FER_SNR=-10,-4,2``) gave:

.. list-table::
   :header-rows: 1

   * - SNR per pulse
     - Frames
     - RTL errors
     - Model errors
     - Lost before the data
     - Energy bound
   * - -10 dB
     - 4
     - 0
     - 0
     - 0
     - 0 of 400
   * - -4 dB
     - 4
     - 0
     - 0
     - 0
     - 0 of 400
   * - +2 dB
     - 4
     - 0
     - 0
     - 0
     - 0 of 400

At the full count of 20 frames, run for -10 dB alone (``make test-data_fer``
with ``NPL_DATA_FER_FRAMES=20`` and ``NPL_DATA_FER_SNR=-10``), neither the RTL
nor the model lost a frame, and no frame was lost before the data. The -4 and
+2 dB points have not been run at the full count with the phase loop. The
model's count takes a frame on which the model receiver
raises an error as a model error. That happens when the STS bank of 1,016 taps
outweighs the preamble bank of 508 in its joint first-path search, which is
not fixed.

With the fixed rake the same bench had lost 2 of the first 4 frames at -10 dB
against none for the model. The PHR is the first 44 data symbols, where the fixed lags met the
data at the sampling phase reached since the centre of the committed symbols,
up to a chip away from the CIR at 40 ppm, and a block that short cannot
average that loss over a sweep as the payload does.

The model derotates with its frequency estimate and resamples the data onto
the transmitter's chip grid. Its demodulator follows the residual carrier
phase with the loop of the rake (Carrier phase loop).

Rake position
^^^^^^^^^^^^^

The realigner keeps the tap grid on the transmitter's chips by dropping or
repeating a sample whenever its drift reaches half a chip, so between two
slips the sampling phase moves by a whole chip against the grid. The preamble
CIR, and with it the rake weights, holds the mean sampling phase of the
committed symbols. Fixed finger lags would therefore meet the data up to one
chip away from that phase, and for a single path the rake sum falls to 0.91,
0.68, 0.38 and 0.09 of its size at 1/4, 1/2, 3/4 and 1 chip. The rake instead
moves its capture lags with the sampling phase of the data.

The payload codec rebuilds the realigner's drift r from the tracker's
streams. It adds ``trk_drift_rate`` in every cycle, adds one sample for every
dropped sample and subtracts one for every repeated sample, so that a
positive rate, which makes the realigner repeat samples, and the slips it
causes cancel. The sum is kept in units of 2^-40 sample, modulo 256 samples.
Only differences of r are used, so its start value does not matter. For
every symbol committed to the preamble bank (``sfd_commit_vld`` with
``sfd_commit``) the codec adds r to a sum, and when the STS phase begins it
divides the sum by the count, one quotient bit a cycle, to get the phase c
of the CIR. The division takes 26 cycles and ends long before DATA.

At lag 0 of every data symbol the rake takes its position p = c - r, rounded
to 1/64 chip, and splits it into a whole offset o = floor(p) and a fraction
a = p - o in [0, 63/64]. Every finger captures the matched-filter outputs at
its lag plus o and plus o + 1, modulo 128, and two rake sums S0 and S1 are
formed from them with the same weights. The soft value is::

    y = S0 + a (S1 - S0)

rounded, shifted right by SHIFT and clipped as before. A soft bit leaves the
rake 26 cycles after the last lag of its symbol.

The position is sampled when the symbol's lag-0 mark reaches the rake. At that
time the samples leaving the realigner lie about 150 chips past the start of
the symbol, near the middle of the matched-filter windows of fingers around
the peak tap. A slip that falls inside those windows therefore moves the
fingers of its symbol either too early or too late, so one soft bit per slip
loses up to about half its size. At 80 ppm relative offset the drift reaches
one chip in 98 data symbols. A finger lag within one chip of either end of
the symbol takes a matched-filter output of the neighbouring window, so
fingers are valid from lag 1 to lag 125. The STS sums (STS start phase) take
the position at the lag 0 that opens their STS symbol as well. It then lies
within half an STS symbol and 150 chips of the middle of their windows,
which at 80 ppm moves them by under 0.06 chip.

TRACK (payload codec word 1) is sampled when a frame enters the STS phase and
holds for the frame. With TRACK low, or when no symbol was committed, o and a are
zero and the rake is the fixed rake. With SLIP_EN low the rate and the slips
are zero, so the position stays at zero as well. The sum, the count and c
are cleared while the receive is in IDLE or SEARCH, on an abort and on a
soft reset. Nothing is carried from one frame to the next.

Carrier phase loop
^^^^^^^^^^^^^^^^^^

The rake weights hold the carrier phase of the preamble CIR, and the STS and
data are derotated with the frequency that the NCO holds after SFD detection.
A residual frequency error therefore turns the data against the weights, by a
quarter turn over 900 coded bits at 0.17 ppm, and a phase left at the start of
the data turns them from the first symbol. The soft values then shrink, pass
through zero and change sign. A decision-directed loop in the rake follows the
carrier phase through the PHR and the payload.

The rake forms the imaginary parts of S0 and S1 with the same weights and
interpolates them as the real parts. The complex value y of a symbol is turned
by the loop phase theta (in turns)::

    z = y exp(-j 2 pi theta)

The soft bit is taken from Re z as before. The phase detector takes Im z,
rounded, shifted right by SHIFT and clipped to -7 to 7 exactly as the soft bit,
and negates it when Re z is negative, so it gives e = sign(Re z) Im z in soft
steps. After every data symbol the loop is updated::

    theta = theta + omega + KP e 2^-16
    omega = omega + KI e 2^-22

with omega in turns a symbol. Both are held in 24 bits of 2^-24 turn and wrap.
The error of a symbol moves the phase of the next one. At the first data
symbol of a frame omega is zero and theta holds the start phase that the rake
measured on the STS (STS start phase), or zero when it took none, in which
case the start is the phase of the preamble CIR that the weights hold. Both
are cleared on an abort and on a soft reset, and held at that start whenever
the phase is not DATA.

The rake has its own instance of the front end's quarter-wave table module
(8-bit phase, amplitude 127, entries at half-step offsets), addressed by the 8
high bits of theta. The products are shifted right by 7, so a turned value has
127/128 of the gain of the plain sum. Because the table never gives exactly 1
and 0, KP = 0 bypasses the turn, and the rake then gives the soft bits of the
plain rake bit for bit whatever KI holds. KI = 0 with KP set gives a
first-order loop, which follows a phase step but lags a frequency error. The
turn and the detector add 2 cycles to the rake. The update reaches theta in
the cycle after the soft bit and the table values one cycle later, long before
the next symbol is turned.

KP and KI are fields of payload codec word 1, sampled when a frame enters DATA.
The loop gain grows with the soft amplitude A, the size of a clean soft value
in soft steps before the clip. The proportional and integral gains a symbol
are::

    gp = 2 pi A KP 2^-16
    gi = 2 pi A KI 2^-22

and the loop has the natural frequency sqrt(gi) radians a symbol and the
damping gp / (2 sqrt(gi)). At the reset gains (KP 64, KI 64) the natural
frequency is 0.024 radians a symbol with damping 0.77 at A = 6, and 0.014 with
damping 0.44 at A = 2. A scales with the pulse amplitude and with SHIFT, and
the power of two that scales the weights moves it by up to a factor of 2. The
clean frames of +12 dB per pulse with 12 LSB pulses on the 6-bit converter
give soft bits of +-6 to 7 at the reset SHIFT, and the 4 LSB pulses of the
data_fer bench give A of 1 to 2.

The reach of the loop was computed in the model on synthetic rake sums of
127-byte frames (2,120 coded bits) through the bit-true loop and the decoder
(``make test-pay_loop`` with ``NPL_PAY_LOOP_FRAMES=20``, which prints the
figures). A residual error of f ppm also moves the data against the rake
position by f x 128e-6 chip a symbol, because the position follows the
tracker's drift rate and not the loop. The synthetic sums therefore lose
amplitude with that move as a single path does (Rake position). A frequency
or start phase counts as followed when every one of 20 frames decodes, at
both signs. The residual error was scanned from 1 ppm in steps of 0.25 ppm
with the start phase drawn within +-60 degrees, and the start phase from 60
degrees in steps of 5 degrees. At +12 dB per pulse (24 dB a coded bit):

.. list-table::
   :header-rows: 1

   * - Soft amplitude A
     - Residual error followed
     - Start phase followed at 0 ppm
     - Start phase followed at half the residual error
   * - 3
     - 3.00 ppm
     - 85 degrees
     - 80 degrees
   * - 4.5
     - 3.50 ppm
     - 85 degrees
     - 85 degrees
   * - 6
     - 3.50 ppm
     - 85 degrees
     - 85 degrees
   * - 7
     - 3.50 ppm
     - 85 degrees
     - 85 degrees

The reach of 3.5 ppm from A = 4.5 up is set by the move of the data against
the fingers, which comes to nearly a chip at the end of a frame, and not by
the loop.

At -10 dB per pulse (2 dB a coded bit), 100 frames a row with the start phase
drawn within +-45 degrees, the phase error is taken after the first 100
symbols, and a cycle slip is a phase error past a quarter turn:

.. list-table::
   :header-rows: 1

   * - Soft amplitude A
     - Residual error
     - Frames lost
     - Frames lost, loop off
     - Phase error rms
     - Frames with a slip
   * - 2
     - 0 ppm
     - 0
     - 7
     - 4.8 degrees
     - 0
   * - 2
     - 0.5 ppm
     - 0
     - 100
     - 5.5 degrees
     - 0
   * - 2
     - 1.0 ppm
     - 1
     - 100
     - 7.8 degrees
     - 0
   * - 2
     - 1.5 ppm
     - 36
     - 100
     - 46.4 degrees
     - 7
   * - 2
     - 2.0 ppm
     - 99
     - 100
     - 133.4 degrees
     - 84
   * - 6
     - 0 ppm
     - 0
     - 7
     - 5.6 degrees
     - 0
   * - 6
     - 0.5 ppm
     - 0
     - 100
     - 5.6 degrees
     - 0
   * - 6
     - 1.0 ppm
     - 0
     - 100
     - 5.8 degrees
     - 0

No frame slipped up to 1 ppm, so at those errors a frame slips with a
probability under 3 % at 95 % confidence. At A = 2 the loop slips from about
1.5 ppm, where the move of the data against the fingers adds to the loss. A
slip inverts every later coded bit, so the frame ends CRC_ERROR.

The detector resolves the carrier only to half a turn, and a frame whose loop
settles half a turn off decodes every bit inverted and ends PHR_ERROR. The
phase at the first data symbol is the one that the tracker leaves, its
residual slope r times the time from the centre of the committed symbols,
which spans the SFD, the STS and the gap. Over N_sts STS symbols alone that
is r N_sts CIR_TAPS / P, 7.4 rad for 127 STS symbols after a 32-symbol
preamble at P = 124 with r at its 99th percentile of 7.1 mrad a symbol
(Frequency error left for the STS and the data), far past the reach above,
so the loop starts from the phase measured on the STS.

The model's floating-point receiver runs the same loop on its complex rake
sums. Its soft step is its clean rake value (16 times the energy of the finger
taps over the number of code pulses) divided by the soft amplitude of the
RTL, which it takes as 0.33 sum \|h\|^2 / (K h_lead) for the 6-bit converter
at SHIFT 16 (h the finger taps, h_lead the larger rail of the first finger).
That puts it within the factor of 2 that the weights' power of two gives.
On the first three frames of the data_fer bench at +25 dB (``make
test-data_fer`` with ``NPL_DATA_FER_SNR=25`` and ``NPL_DATA_FER_FRAMES=3``)
the model took 1.4, 1.4 and 1.1 where the RTL gave mean soft magnitudes of
1.0, 1.9 and 1.0.
The model's receiver starts the loop at zero, because it derotates the data
with its own fit over the whole preamble.

STS start phase
^^^^^^^^^^^^^^^

The STS is known to the receiver, and the matched filter correlates every
STS symbol with its own pulses, so its outputs at the finger taps hold the
channel during the STS with no modulation. The STS bank pairs its tap t with
tap t of the preamble bank (First path, STS run), so the same taps hold the
same paths, and the rake sum of an STS symbol with the data weights has as
its angle the carrier phase of the STS against the preamble CIR, over a whole
turn. The rake measures that angle on each STS symbol, follows it with a
second-order filter and starts the carrier phase loop of the data from it.

STS symbols are counted from 0, the symbol that starts at the RMARKER, and
lag 0 of a symbol is the matched-filter output of the window that starts at
its first chip. In the STS and GAP phases every finger captures the outputs
of each STS symbol at its whole tap plus o and plus o + 1, with o sign
extended, and o and a sampled at the lag 0 that opens the symbol (Rake
position). The rake forms S0, S1 and their interpolation Y_n as for a data
symbol. Lag 0 of symbol n + 1 closes symbol n and starts its sum, while the
captures of symbol n + 1 go to the other bank, so those of symbol n are held
through the 16-cycle sum. The last STS symbol is never closed, because the
frame enters DATA when its lags end. A capture lag that no output of the
symbol carries, below 0 or past the last tap, leaves its finger out of S0 or
S1 of that symbol. The realigner keeps o within -2 to 1, so fingers are valid
in the STS from tap 2 to CIR_TAPS - 3. A finger of a path that wraps in the
preamble symbol (Peak tap and slip delay) meets no pulse of the same STS
symbol at its tap and adds only noise to Y_n.

Symbol n enters the filter only when the frame's fingers were loaded before
lag 0 of symbol n - 1. Its windows then begin after the load, and the load
follows the tracker's SFD correction by at least 20 cycles. The preamble run
takes at least 120 cycles from ``sfd_fp_start``, which follows the SFD
decision by 2 cycles, and the correction lands at most about 100 cycles after
the decision (Sample timing). The preamble run ends within 2 S cycles of
``sfd_fp_start`` for W up to 96 at 512 taps and every W at 1016 (First-path
latency), so STS symbol 3 and the later ones enter on every frame, and symbol 2 as well on the
default build when the run ends before lag 0 of symbol 1, as it does with the
reset WIN of 32. Symbols 2 or 3 to N_sts - 2 therefore enter.

The angle of Y_n comes from an instance of the tracker's binary-search
arctangent, on bits 30 to 7 of the 31-bit sums, as 16 bits of a turn. The 24
bits hold every sum. An STS symbol has S pulses against the 16 of a data
symbol, so its sum is about 8 A 2^SHIFT on the default build and 4 A 2^SHIFT
on the small one, with A the soft amplitude (Carrier phase loop). From A = 1
at the reset SHIFT the shifted sum is at least 2^11, where the truncation of
both rails moves the angle by under 0.1 degree. The tracker word keeps the
converter's most significant bit on top, so this holds for every converter
width.

The filter keeps theta_s in 2^-24 turn and omega_s in 2^-24 turn an STS
symbol, both zero at the start of the STS, which are the phase of the
preamble CIR and the NCO's frequency. For each symbol that enters::

    pred    = theta_s + omega_s
    e       = clip(wrap(angle - pred), -(2^21 - 1), 2^21 - 1)
    theta_s = pred + e / 4
    omega_s = omega_s + e / 64

with the angle moved up by 8 bits into 2^-24 turn, wrap to 24-bit two's
complement (half a turn is -2^23) and both divisions arithmetic right
shifts. A symbol whose wrapped difference is 2^21
(1/8 turn) or more in magnitude is a miss, and the clip limits the pull of
one bad symbol, such as one with a slip inside its windows, to 1/32 turn.
The update lands only in the STS and GAP phases, inside the symbol after the
one it measures. The filter follows a frequency error with no phase lag in
steady state. At +12 dB per pulse an STS symbol has about 33 dB of SNR on
the default build, so one angle is off by about 0.9 degree rms. At -10 dB it
has about 10 dB (7 dB on the small build), and the filter averages the noise
over about 8 symbols. theta_s, omega_s, the count of symbols and the miss
history are cleared whenever the phase is not STS, GAP or DATA, on an abort
and on a soft reset, and held in DATA.

When the frame enters DATA, the rake takes the STS result if at least 8
symbols entered and 16 m <= 3 w, with w the number of the last symbols
looked at (all that entered, at most 16) and m the misses among them. The
test looks at the last symbols only, so the misses of a filter that is still
pulling in from a large start phase are forgotten. The data loop then starts
at::

    theta = theta_s + 2 omega_s + omega_s / 2

The gap is one STS symbol (Frame format), so the middle of the first data
symbol, 64 chips in, lies 2.56 STS symbols (default build) or 2.63 (small
build) after the middle of the last symbol that entered, and the 2.5 leaves
0.06 or 0.13 omega_s. Otherwise theta starts at zero, as for a frame without
STS. A frame with N_sts under 11 (default build with the early preamble run)
or 12 therefore starts at the preamble CIR's phase. The frequency is not
carried into the data loop. The tracker's residual at the data is at most
0.41 ppm (99th percentile, table below), well inside the loop's reach. Bit 4
of payload codec status word 0 (STS_START) shows whether the data loop of
the last frame started from the STS.

A wrong STS (a bad key, or pulses that the receiver does not expect) gives
sums of random phase, and each angle falls within 1/8 turn of the prediction
with probability 1/4, whatever the filter holds. Such a frame passes the
test with probability 3.8e-4 with 8 symbols, 1.1e-4 with 9, 3.0e-5 with 10,
1.3e-4 with 11 (where two misses become allowed), under 4e-5 from 12 to 15
and 3.8e-6 from 16 on (``make test-pay_loop``, test_wrong_sts_rarely_taken,
checks the filter against these rates). Otherwise it starts at the preamble
CIR's phase exactly as without the STS start, and its STS check fails as
before. An early copy whose fingers also hold the genuine path takes part of
the genuine STS into Y_n, and its start phase is then not bounded here.

KP = 0 bypasses the turn, so the STS result then has no effect and the rake
gives the plain soft bits, and STS_START stays low. With TRACK low o and a
are zero for the STS sums as for the data.

The sum of an STS symbol takes the 16 cycles of the rake sum, 6 cycles to the
interpolated sum, 14 cycles of the arctangent and 3 of the filter, 39 cycles
that end inside the next STS symbol (64 cycles on the small build). The data
path keeps its latency. The unit gains the arctangent (two 26 by 18 bit
multipliers), the whole finger taps (3 more bits a finger), a validity flag
for each capture, and the filter (two 24-bit registers, a 16-bit miss
history and two counters).

The start phase error at the first data symbol was computed in the model
(``make test-pay_loop`` with ``NPL_PAY_LOOP_STS_TRIALS=1000``, which prints
the table, test_sts_start_bound). The tracker's residual slope and the
carrier phase at the RMARKER come from the model of the accumulation (Fine
stage) for every lock phase that occurs, 1,000 frames each. The phase is
taken from the signed gain of the preamble CIR, which overstates it where the
CIR is smeared. The STS angles are drawn at the per-pulse SNR with the rake
capturing 0.9 of the pulse energy, as for a single path, and at 80 ppm
relative offset (either sign) a slip every 12,500 chips leaves the STS
symbol holding it between 0.09 and 1 of its sum. The cells are NPRE 32 to 64
in steps of 4, N_sts 1 to 127, 0 and 80 ppm. Each figure is the largest 99th
percentile over the cells, with the largest single error after it. Refused
counts the frames with enough symbols whose test failed, and past 85 the
frames that the STS start left past 85 degrees:

.. list-table:: Start phase error of the data (degrees)
   :header-rows: 1

   * - Format, SNR per pulse
     - Build
     - N_sts under the STS start
     - From the STS
     - Same cells, start at zero
     - Refused, past 85
     - Residual (ppm)
   * - P = 124, +12 dB
     - default
     - 33.7, 76.4
     - 10.4, 20.6
     - 176.1, 180
     - 0, 0
     - 0.33
   * - P = 124, +12 dB
     - small
     - 24.8, 60.5
     - 6.5, 14.2
     - 153.0, 180
     - 0, 0
     - 0.33
   * - P = 248, +12 dB
     - default
     - 14.7, 28.2
     - 4.1, 12.6
     - 117.4, 179.9
     - 0, 0
     - 0.13
   * - P = 248, +12 dB
     - small
     - 11.1, 23.0
     - 3.2, 14.3
     - 57.8, 100.8
     - 0, 0
     - 0.13
   * - P = 508, +12 dB
     - default
     - 6.8, 12.6
     - 2.4, 10.7
     - 30.2, 56.9
     - 0, 0
     - 0.03
   * - P = 508, +12 dB
     - small
     - 7.3, 12.7
     - 2.6, 14.6
     - 16.9, 31.0
     - 0, 0
     - 0.03
   * - P = 1016, +12 dB
     - default
     - 6.7, 13.7
     - 2.4, 12.1
     - 16.4, 28.6
     - 0, 0
     - 0.02
   * - P = 508, -10 dB
     - default
     - 56.7, 168.8
     - 39.1, 173.6
     - 177.9, 180
     - 2e-4, under 1e-4
     - 0.40
   * - P = 508, -10 dB
     - small
     - 51.6, 178.2
     - 44.9, 177.8
     - 167.3, 180
     - 2.3e-3, under 1e-4
     - 0.41
   * - P = 1016, -10 dB
     - default
     - 51.9, 81.9
     - 23.0, 91.2
     - 165.2, 180
     - 1e-4, under 1e-4
     - 0.19

At +12 dB every start from the STS lies within 21 degrees, and every start
before it, under 11 or 12 STS symbols, within the 85 degrees that the loop
follows. At -10 dB the tracker leaves the STS up to about 60 degrees off the
CIR, as the first column shows, and the filter pulls in from there by at most
1/32 turn a symbol through STS symbols of 10 or 7 dB, so the cells just past
the start hold most of the error. The largest single errors are rare frames,
under 1 in 10,000 past 85 degrees. With the length-31 code at -10 dB per
pulse the tracker's residual is not bounded (Fine stage). It reaches 24 to
52 ppm and turns an STS symbol by up to several radians, and the STS start
bounds nothing there (3 to 7 % of those frames refused and 1 to 4 % past 85
degrees). At -15 dB per pulse the data is not decoded.

Transmit path
-------------

The round controller arms a transmission with the session, the STS counter and
the RMARKER time, or as an immediate transmission, and arms the STS unit in the
same cycle. The transmitter ignores the 7 sub-chip bits of the programmed time,
computes the start cycle and chip offset from the frame-format block and shifts
the whole chip stream by that offset, so the RMARKER is sent on the programmed
chip. The STS unit prefetches two AES blocks (or every block of a shorter STS)
while the transmitter waits for the start.

The arm is decided in the five cycles after the arm cycle, from the arm cycle
and the cycle of the frame's first chip only. The rules and their limits are
given with the transmitter block in the interface specification. In short, an
arm whose first chip is due less than MARGIN cycles after it, or whose
programmed time lies up to 2^20 cycles in the past, ends as TX_LATE, and a
frame-format block outside the generator's limits or a programmed time 2^29 or
more cycles ahead ends as CFG_ERR. Nothing is sent in either case. MARGIN
applies to delayed transmissions, and values below 10 act as 10, the cycles
that the decision and the generator pipeline take. An immediate transmission
has its first chip 10 cycles after the arm, or later when it waits for the STS
prefetch.

The chip generator starts three cycles before its first output cycle. In that
cycle the STS unit must hold its prefetched blocks. If it does not, a delayed
transmission ends as TX_LATE, or as KEY_NOT_READY when the STS unit has seen a
key error, and nothing is sent. An immediate transmission waits instead, one
cycle at a time, and its RMARKER time moves with it. A prefetch takes two block
times, and four after a frame that ended without a flush while it still had
requests at the key unit. Under KDF and round-controller load a block took 12
to 21 cycles from grant to answer (``make test-sts_key``,
test_flush_under_load). The reset value of MARGIN (48 cycles) covers two block
times of an idle key unit, and a delayed transmission whose first chip is
exactly MARGIN cycles after the arm is sent (``make test-top_review``,
tx_late_boundary_exact). The host sets MARGIN or the lead of a delayed
transmission to cover the key unit's load.

A frame that has started always ends with ``tx_done``. If the STS unit has no
pulse when an STS chip is due, or the payload codec no bit at a data symbol, the
frame ends at that chip with TX_UNDERRUN, or with KEY_NOT_READY if the STS unit
stopped on a key error. The transmitter gives the record status with
``tx_done`` and ``tx_late``, and the TX record carries the timestamp only with
OK. An abort, a zeroization or a soft reset cancels the transmitter in the same
cycle, with priority over an arm in that cycle, and it then raises neither
``tx_done`` nor ``tx_late``, because the round controller writes the ABORTED
record itself.

STS requests
~~~~~~~~~~~~

Every STS request carries the tag {client, sequence bit}. The key unit grants
no STS request in a flush cycle (abort, zeroization, soft reset) and answers
none of the STS requests that it holds at a flush. Every other granted request
is answered exactly once, in grant order, with the tag it was granted with.

The STS unit counts, for each value of the sequence bit, the requests granted
and not yet answered. A grant counts against the bit in its own tag and an
answer against the bit in its tag, and the counts saturate at zero. A flush
clears both counts and flips the sequence bit. A frame that ends without a
flush (an arm while busy or a key error) flips the bit if a request went out
under it, the grant in the arm cycle included. The requests of the old frame
are still owed, so if the count of the new bit is not zero (left by the frame
before), the new frame sends no request until it is. An answer is taken only
when its tag carries the current bit, the new frame is not waiting and one of
its own requests is outstanding. Every other answer is dropped and sets the
stale flag. The protection thus depends on the tags alone and holds whatever
the key unit's response time under KDF and round-controller load.

Timestamps
----------

Transmit timestamp. The programmed RMARKER time with its 7 low bits cleared,
plus the transmit antenna delay (tx register). For an immediate transmission
the RMARKER time is the one the transmitter chose. The round controller uses
this same value for Ra, Rb, Da and Db, because a sub-chip fraction that the
transmitter never applied would bias the time of flight by up to 45 cm.

Receive timestamp. The RMARKER arrival time of the first path in the
receiver's system time, less the receive antenna delay (sfd register). It is
the sum of these terms, all in ticks:

1. the boundary of the symbol after the last SFD symbol on the unslipped grid
   (system time less the slips since lock),
2. the first-path time 128 f + phi, from the joint search or the preamble
   run (below),
3. the mean slip count over the committed symbols times 128, computed as the
   sum of the slip count at each committed symbol times the 1/N constant of
   the least-squares table, so that a fraction of a chip is kept,
4. the drift term, the ppm estimate times the time from the centre of the
   committed symbols to the RMARKER,
5. minus the receive antenna delay.

Adding the slips since lock instead of their mean would count a slip after the
CIR centre twice and put up to 60 cm of error on most frames at 40 ppm. The
mean is exact when the fitted first path lies at the mean of the grid
positions that the preamble CIR holds, and Sample timing gives the bound of a
slip during accumulation. The arithmetic is pipelined with one 40-bit add per
stage.

The boundary in term 1 is taken from the correlator output. The tap 0 output of
the last SFD symbol leaves the matched filter (K - 1) L chips after its window
starts, so the boundary is L chips after that output, less the datapath
latency RX_LAT (sfd register, 16 cycles for this design). The unslipped grid
starts at the system time of the first accumulated beat less the samples that
the realigner held when it sent that word (``trk_fill``). The realignment at
lock leaves 0 to 7 samples in its buffer, and each of them delays the stream
by one chip.

First-path source. The first-path time of term 2 is added once, after the
last first-path run of the frame. For a frame with an STS (NSTS not zero) the
SFD unit waits for the STS run. When that run reports ``fp_joint`` high, the
timestamp takes its ``fp_tap`` and ``fp_frac`` (the joint first path, on the
preamble grid, with the preamble bank's fraction). When it reports
``fp_joint`` low, which means the search fell back to the preamble bank, the
timestamp takes the preamble run's first path. A frame without an STS takes
the preamble run's first path as soon as that run and the clock-offset
estimate are in. A joint first path one tap after the preamble run's with
the fraction -64, or one tap before it with the fraction +63, is the preamble
run's own path fitted at the wrong tap, and the timestamp takes the preamble
run's first path for it (Sample timing). ``sfd_ts_joint`` is valid with
``sfd_ts_vld`` and tells the
round controller which source was used, so the RX record's first-path word
and FP_JOINT always match the timestamp, and Ra, Rb, Da and Db take the same
timestamp.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - STS run result (``fp_done`` with ``fp_bank`` high)
     - F
   * - ``sfd_ts_vld``, ``sfd_ts``, ``sfd_ts_joint``
     - F + 9
   * - ``sfd_rx_end`` of a frame whose own end came earlier
     - F + 10
   * - RX record header word (``rrc_rec_push``)
     - F + 12

End of reception. The frame ends at the payload end, at a failed PHR check
or when the data phase overruns. The SFD unit then returns to IDLE, so the
receive units are free, but it gives ``sfd_rx_end`` only once the timestamp
of a frame whose SFD was matched is out. Until then ``sfd_end_wait`` is high
and holds the end status. The round controller counts the wait as part of the
frame and writes the record after ``sfd_rx_end`` as before. In particular it
gives no ``rrc_rx_stop`` while ``sfd_end_wait`` is high, so a window that
closes during the wait does not turn a received frame into NO_FRAME. An SFD
timeout has no timestamp and ends at once. An abort or a soft reset clears
the wait and gives no ``sfd_rx_end``, so the round controller's own ABORTED
record stays the only record of the receive.

Record bound. With E the cycle of the frame's own end (``pay_rx_done``, a PHR
check that fails, or the data-phase overrun) and S the cycle of
``sfd_fp_start`` for the STS bank, the RX record header is pushed no later than
max(E + 3, S + 1,212). The STS run's figure is the 1,200 cycles that the
first-path unit's checker allows every run (``make test-fp`` measured 501
cycles at 1016 taps and 438 at 512). A frame with a short PHR and no payload
ends about 960 cycles after its STS, so the STS run can be the later of the
two. The wait has a guard of its own, so the bound does not rest on the
first-path unit alone. When ``sfd_end_wait`` has been high for
END_WAIT = 1,024 cycles, the timestamp is started from the preamble run's
first path (``sfd_ts_joint`` low). ``sfd_ts_vld`` then comes at E + 1,033,
``sfd_rx_end`` at E + 1,034 and the record header at E + 1,036, whatever the
first-path unit does. The top checker should assert both bounds. A frame
whose timestamp came through the guard has no STS check result, and its
record gives STS_CHK UNVERIFIED with STS_FAIL. The round controller takes an
STS-bank result and a check result only after the preamble of its own receive
was detected, and the SFD unit takes the STS run only after starting it, so a
result that comes after the record cannot reach the next receive.

Ranging
-------

Sessions, blocks, rounds and slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each session has a role (initiator or responder), a block start time, index
and length, a number of rounds per block, a number of slots per round, a slot
length, a reply offset, a retry limit, a window margin, a drift shift and
enables for hopping, contention and REPORT. The host writes them into the
session table and issues SESS_START. The scheduler copies the words of every
enabled session at SESS_START and reads none of them later, so a write to a
running session takes effect at the next SESS_START.

All schedule times are system times in ticks, taken modulo 2^40, and every
comparison of two times uses the sign of their difference modulo 2^40. The
block that starts at BLK_START has the index BLK_INDEX, which the two ends of
a session agree on. Block b starts at
B(b) = BLK_START + (b - BLK_INDEX) x BLK_LEN x 1024, round r of the block at
B(b) + r x SLOTS x SLOT_LEN x 1024, and slot k of the round SLOT_LEN x 1024
ticks after slot k - 1. The scheduler steps these times by addition, and keeps
b as a 32-bit count. BLK_START must lie ahead of the SESS_START command by less
than 2^39 ticks, and BLK_LEN x 1024 must be less than 2^38 ticks, so that every
distance that is compared stays below 2^39.

A session uses one round of every block. Without hopping it is round 0. With
hopping, the block at BLK_START uses round 0 and the round of block b + 1 is
drawn during block b. A failed attempt is retried in the following round of
the same block, up to RETRY retries and while a round is left.

In hopping mode the round is drawn from an AES output under the session's
hopping key and reduced to the number of rounds by multiply-high. In the
contention phase each responder draws its slot in the same way under the
contention key, and the initiator arms one receive per contention slot. The
AES input blocks of the draws are numbered by position, not by how many draws
were made:

.. list-table::
   :header-rows: 1

   * - Draw
     - AES input block (byte 0 first)
     - Result
   * - hopping
     - 0x01, 11 zero bytes, block index b + 1 (32 bits, big-endian)
     - round = (Y[127:96] x rounds) >> 32
   * - contention
     - 0x02, 3 zero bytes, responder identifier (32 bits), block index b
       (32 bits), round index (16 bits), contention draw number in the round
       (16 bits, 0), all big-endian
     - slot = (Y[127:96] x contention slots) >> 32

Y[127:96] is the first four bytes of the AES output, read big-endian. The
responder identifier RESP_ID is a session-table field written by the host, and
it keeps two responders of one contention phase from drawing the same slot
sequence.

The hopping draw for block b + 1 is made when the session leaves block b, that
is after its RANGE record or the last failed attempt of block b, under the
hopping key that is active then. A draw that the key unit refuses (no keys)
gives round 0, and the operations of that block then end as KEY_NOT_READY.
The responder draws its contention slot c when it accepts the POLL of the
round, under the contention key active then, and a refused draw gives c = 0.
At the initiator a RESP receive that is not accepted moves on to the next
contention slot without ending the attempt, and the attempt fails only when
the receive of slot C' is not accepted either. A RESP with STS_FAIL ends the
exchange at once.

Slot plan
~~~~~~~~~

Within the round the messages take fixed slots. C is CSLOTS when CONT is set
and 0 otherwise, and C' is the larger of C and 1.

.. list-table::
   :header-rows: 1

   * - Slot
     - Message
     - Initiator
     - Responder
   * - 0
     - POLL
     - transmit
     - receive
   * - 1 to C'
     - RESP
     - one receive in each slot until a RESP is accepted
     - transmit in slot 1 without contention, in slot 1 + c with contention
   * - C' + 1
     - FINAL
     - transmit
     - receive
   * - C' + 2
     - REPORT, when REPORT is set
     - receive
     - transmit

The RMARKER of every frame lies REPLY ticks after the start of its slot, so a
reply follows its request by a whole number of slots. The lead of a frame is
the time from its first preamble chip to its RMARKER, (N_pre + N_sfd) x P
chips, and its tail is the time from the RMARKER to the end of its last data
symbol, (N_sts + 1) S + 16 (44 + 2 (8 n + 22)) cycles for a message of n
bytes. At SESS_START the scheduler computes both from the frame-format block
and refuses the session, with one ERR record of status CFG_ERR and no further
records, unless all of these hold at the system time of the command:

* ROUNDS is at least 1 and SLOTS is at least C' + 2 (C' + 3 with REPORT);
* BLK_LEN is at least ROUNDS x SLOTS x SLOT_LEN, and the distance limits above
  hold;
* REPLY is at least the lead plus the arm lead plus WIN_MARGIN;
* REPLY is at least the lead plus the arm lead plus 640 cycles, the end
  allowance of a receive in the slot before (below);
* REPLY plus WIN_MARGIN plus the tail of the longest message (FINAL) fits in
  the slot;
* N_sfd is 8 or 16 and entry N_sfd - 1 of the SFD table is -1 (interface
  manual, Configuration lock).

Every transmitted frame therefore lies inside its slot by construction.
``make formal-slot`` proves this for every transmission that the scheduler
hands over, at the shortest accepted slot (8,383 cycles, 3 slots) and at the
longest (16,777,215 cycles, 15 slots) (test plan, Formal proofs), under
conditions that the design does not enforce:

* the frame format is not written while a session runs, because the
  scheduler takes the lead and the tail from it in every cycle. The
  configuration lock now refuses such a write, and the proof still takes it
  as an assumption;
* the session table holds still after SESS_START, because the scheduler
  copies a session's words in the planner pass after the command;
* a run has one SESS_START, because a restart while an operation is held
  leaves a stale outcome that the proof does not describe.

The checks are taken alongside the session's first plan, from a copy of the
words made at the plan's first step, one addition or comparison a cycle. The
products ROUNDS x SLOTS x SLOT_LEN and (C' + 1) x SLOT_LEN are formed by shift
and add, two rows of partial products in each adder and the sums of those in
the following cycles. The round length SLOTS x SLOT_LEN and the FINAL offset
(C' + 1) x SLOT_LEN + REPLY are kept per session, so that later plans multiply
nothing. Cycles are counted from the first step of the plan:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Plan
     - Check
   * - 0
     - copy of the session's words
     - ROUNDS, SLOTS and the upper bits of BLK_LEN
   * - 1
     - planner loads the kept words
     - distance of BLK_START, REPLY against the lead plus 640 cycles,
       partial products
   * - 2
     - slot start
     - sums of the partial products, REPLY against the lead plus the arm lead
       plus WIN_MARGIN
   * - 3
     - expected RMARKER
     - round length and FINAL offset kept, slot fit, partial products of
       ROUNDS x round length
   * - 4
     - drift allowance, reads the round length
     - partial sum
   * - 5
     - window, reads the FINAL offset
     - ROUNDS x round length
   * - 6
     - clip to the slot
     - BLK_LEN against ROUNDS x round length, refusal taken
   * - 7
     - plan written, or the ERR operation of a refused session
     -

A plan bit is set only in cycle 7, so a session is never offered to the compare
tree before its check has ended, and a refused session is never armed with a
frame. The ERR operation of a refused session is planned 7 cycles after the
first step of its plan. The planner takes the sessions of one SESS_START one
after the other, lowest index first, in 9 cycles each. A session stopped by
ABORT before its ERR operation is armed writes no record.

A receive does not end with the last chip of its frame. The payload decoder
finishes the frame about 290 cycles later (a FINAL at 0 ppm in
``make ranging-long``, full_round_report_0ppm), and the sequencer then writes
the RX record and, after FINAL at the responder, waits for the tag, the time of
flight, the tag of REPORT and the RANGE record, about 160 cycles with an idle
AES engine. A transmission in the next slot is armed only after that. The end
allowance of 640 cycles covers both with room for KDF blocks on the engine, so
a REPORT or RESP that follows a receive in the slot before is armed in time.

A message is accepted only if its frame ends with status OK, its header names
the session identifier, the expected message type, the block index [7:0] and
the round index, and, for FINAL and REPORT, its tag checks. A responder
accepts FINAL only if the responder identifier in it is its own RESP_ID.

Receive windows and re-anchoring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A receive window is placed around the expected frame. With E the expected
RMARKER time, the window opens at E - lead - M - W and closes at E + M + W. M
is the session's window margin WIN_MARGIN and W the drift allowance, the time
from the last anchor to the expected RMARKER E, shifted right by DRIFT (0 turns
the widening off), at most one round. The window of RESP, FINAL and REPORT is
clipped to its slot, and it closes no later than the slot end less the tail
of its message, so a frame that is still received when the window closes ends
inside the slot. The responder's POLL window is not clipped at its opening,
because the session has no operation in the slot before it.

The sequencer takes the opening as RX_TIME and the whole cycles from the
opening to the close, (close - open) / 1024 rounded down and at least 1, as
RX_TIMEOUT. The window therefore opens in the first cycle whose system time is
at or after the opening, and a window that closes on the system time T of a
cycle is open last in the cycle of T - 1024.

The initiator anchors on its own POLL of the round. The responder anchors on
SESS_START until its first accepted POLL, and then on every accepted POLL: it
sets the start of the POLL's slot to RX(POLL) - REPLY and derives its block
start and every later slot from there. A POLL that fails the STS check is not
accepted, so it moves no schedule.

The new anchor is applied in three steps (taken, differences, sum and write),
so the session's block and round start move 3 cycles after ``anchor_vld``. The
outcome of the POLL follows the anchor by one cycle and the planner takes the
posted job one cycle later, so the next plan of the session reads the moved
starts. The sums of the next round and block start, which a retry and a block
change take, follow one cycle later still. That outcome is always NEXT, whose
step reads neither sum. A SESS_START whose copy falls in the cycle of the write
takes precedence over it.

Operations
~~~~~~~~~~

The scheduler hands each operation to the radio sequencer 64 cycles (the arm
lead) before its frame starts or its window opens. The compare tree
(``npl_rrc_pick``) chooses, among the sessions whose next operation has
reached its arm time, the one with the earliest arm time, and the lower
session index on a tie. When the chosen operation finds the sequencer busy, it
waits. It is armed when the sequencer becomes free if its frame start is still
at least the transmit setup margin ahead or its window has not closed, and a
window armed late opens at once. Otherwise it is not armed and ends in a
record of its own type: SKIPPED in a SKIP record when the sequencer was held by
another session or by a host operation, and SLOT_MISSED in an RX or TX record
when it was held by the same session. Either ends the attempt.

Before an operation is armed the round controller reserves the FIFO words of
every record that it can produce: 39 for a receive and 3 for a transmission,
and 8 more for a RANGE record, because every scheduled operation can end its
exchange. A SKIP, SLOT_MISSED or RANGE record of an operation that was not
armed is written only if its words are free (2 for SKIP and 1 for SLOT_MISSED,
each with the 8 for RANGE), and is otherwise counted as an overrun. An
operation whose words are not free is not armed and writes no record. It
counts as an overrun (OVERRUN and the NO_ROOM count) and its attempt fails.

The scheduler compares every session's arm time, frame start and window close
with the system time of the next cycle, and registers the results, so that
the choice in that cycle selects one-bit flags. Every comparison takes the sign
of the difference modulo 2^40. With t the system time of the cycle, an
operation is due once (t - arm) mod 2^40 is below 2^39. A transmission is in
time while (start - t) mod 2^40 lies between TX_MARGIN x 1024 and 2^39 - 1,
where start is the RMARKER time less the lead, and a receive while
(close - t) mod 2^40 lies between 1 and 2^39 - 1. The system time of the next
cycle is held in a register loaded with the counter value plus 2048. This
relies on the SFD unit's counter, which advances by exactly 1024 a cycle and
is cleared only by the reset of the whole block. The choice qualifies the flags
with the session's plan bit, its pending outcome and the planner's current
session as they are in the cycle of the arm, so an operation is armed once
and a session stopped in a cycle is not armed after it. A session whose plan
was written in the cycle before is not chosen, because its flags still
compare its old times. The compare tree cannot offer it that early in any
case.

The STS counter of every frame follows from its position (Counters). A key set
derived by the host for ranging names the block from which it is used
(ACT_BLOCK, key config word 3), agreed with the other end. The scheduler
signals the block boundary of every block with ``rrc_blk_bound`` and the block
index, at the arm time of the block's first operation, and the key unit makes
the pending set active at the first boundary whose block index is at least
ACT_BLOCK. A derivation that is still running at that boundary leaves the
session without keys for that block, so its operations end as KEY_NOT_READY
rather than use the old set.

Exchange outcome
~~~~~~~~~~~~~~~~

An exchange is in progress (``rrc_sess_active``) from the arm of POLL at the
initiator, and from the acceptance of POLL at the responder, until the end of
its attempt. The responder computes the time of flight once FINAL is accepted
and writes a RANGE record before it sends REPORT. The initiator writes a RANGE
record when REPORT is accepted, or after its FINAL transmission when REPORT is
not set. The initiator never retries after FINAL has been sent. An exchange
never crosses a block boundary: attempts are made in the following rounds of
the same block only, and a failure in the last round of a block ends with
RETRY_LIMIT even when retries are left.

.. list-table::
   :header-rows: 1

   * - Failure of an attempt
     - Outcome
   * - STS_FAIL on a frame of the exchange
     - RANGE record with STS_FAIL at once, no retry in that block
   * - tag mismatch on FINAL or REPORT
     - RANGE record with AUTH_FAIL at once, no retry in that block
   * - REPORT receive fails at the initiator
     - RANGE record with the status of that receive at once, no retry
   * - FINAL receive fails at the responder, and any other failure before
       FINAL (no frame, CRC or PHR error, late, skipped, missed slot, header
       mismatch, key not ready, collision, soft reset)
     - retry in the next round; after the last allowed attempt a RANGE record
       with RETRY_LIMIT
   * - REPORT transmission fails at the responder
     - its TX or SKIP record only, the RANGE record has already been written
   * - ABORT, ZEROIZE
     - the exchange of every stopped session ends at once. An armed
       operation ends with ABORTED, a tag check or time of flight in progress
       is dropped, and no RANGE record follows

The checks of a received message are taken in this order: the frame status
(PHR and CRC), the header fields and, for FINAL at the responder, the RESP_ID,
then the STS result, then the tag. A frame whose payload checks but which fails
the header or RESP_ID check is not part of the exchange and counts as NO_FRAME,
whatever its STS result. A frame with a PHR or CRC error counts as such even
when its STS check failed, because nothing is taken from it and a garbled frame
(also one of another session, whose STS never checks) must not end the
exchange. Its STS_FAIL flag still reaches the host in the RX record. The STS
check includes the consistency check between the STS and preamble first paths.

The responder retries after a failed FINAL receive because it cannot tell a
FINAL that was lost from one that was never sent. The initiator may not have
accepted its RESP, two responders may have collided in a contention slot, or
the initiator may have accepted the RESP of another responder. So both
responders of a collision draw again in the next round, and a responder whose
initiator has already ended keeps listening for POLL in the remaining rounds of
the block and ends with RETRY_LIMIT. At the responder a POLL is not part of an
exchange until it is accepted, so a POLL with STS_FAIL is an ordinary failure
before FINAL. A responder that has written its RANGE record does not listen
again in that block.

A soft reset ends the armed operation with ABORTED and keeps every session and
its attempt state. Before FINAL the attempt is then retried. An initiator whose
REPORT receive is ended by a soft reset writes a RANGE record with ABORTED.
ABORT and ZEROIZE write no RANGE record.

Round controller structure
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``npl_rrc``
     - command decode, FIFO reservation, choice between host and scheduled
       operations, session abort, SFD table check, status words
   * - ``npl_rrc_seq``
     - radio sequencer: one operation at a time, key check, STS counter from
       the block index and the active set's ACT_BLOCK, transmit and receive
       windows, frame results, record writer shared by host and scheduled
       operations
   * - ``npl_rrc_sched``
     - per-session schedule state, slot plan, windows, anchoring, retries,
       counters from position, draw requests
   * - ``npl_rrc_pick``
     - registered compare tree over the sessions' arm times
   * - ``npl_rrc_xchg``
     - per-session exchange state: timestamps and intervals, message bytes for
       the payload encoder, parsing of received messages, tag requests,
       RANGE records
   * - ``npl_rrc_tof``
     - shift-and-add products, and the shared divider ``npl_div``
   * - ``npl_rrc_aes``
     - the round controller's AES client: draws and AES-CMAC tags

The scheduler passes each operation to the sequencer as its session, kind
(transmit, receive or record only), message type, RMARKER time or window,
block index, round and slot, and reservation. The sequencer returns the
operation's status, its timestamp, the quality flags and the first six payload
words of a received frame. After the RX or TX record of a scheduled operation
the sequencer keeps the reservation until ``npl_rrc_xchg`` has decided whether
a RANGE record follows, and writes it from the same reservation, so that an
operation and its records are one reservation. The decision comes at once for
most operations. It waits for the tag of FINAL or REPORT and for the time of
flight, a few hundred cycles at most. The payload encoder takes the bytes of a
scheduled message from ``npl_rrc_xchg`` (``rrc_msg_sel``, ``rrc_msg_len``,
``rrc_msg_rdata``) and those of a host-armed transmission from the transmit
buffer.

Configuration lock
~~~~~~~~~~~~~~~~~~

The host interface refuses a write of the frame format, the code, SFD and STS
tables, tracker words 0 and 1 and SFD word 0 while the round controller may
be using them (interface manual, Configuration lock). The round controller
gives two levels. ``rrc_busy`` is the sequencer's state other than idle, as
before. ``rrc_sess_run`` is the OR over the sessions of the scheduler's run
bit, its start bit (a session of the last SESS_START not yet copied) and the
planner's copy step, so it is high without a gap from the cycle after
SESS_START until the session is stopped or its refusal is handed to the
sequencer, where ``rrc_busy`` takes over. Both are ORs of registers. The host
interface decodes the locked addresses and the refused values (FINE_D8 set,
ZK_WIN outside 2 to 4) in the setup phase and registers them. In the access
phase it ANDs the locked class with ``rrc_busy | rrc_sess_run`` into the
PSLVERR and write-enable terms, the same place as the older guards, so the
lock adds one OR gate and one AND gate to that path and no cycle of latency.

The SFD table check needs the table and N_sfd. ``npl_rrc`` takes
``hif_sfd_tbl``, tests N_sfd for 8 or 16 and entry 7 or 15 for -1, and
registers the result. A table write reaches the flag two cycles after its
access cycle, and the earliest arm that follows is decided five cycles after
it, so the flag always belongs to the table of the arm. The sequencer reads it
in ST_KEY, in the cycle of the key check, and ends the operation with CFG_ERR
before the key is looked at. The scheduler adds it to the checks of the copy
step at SESS_START, so a run never starts with a table that would fail every
one of its operations. Nothing is armed in the
radio units, the block boundary of the arm has already been pulsed, and the
record takes the reserved words like a KEY_NOT_READY record. An abort in
ST_KEY still wins and gives ABORTED. A soft reset does not touch the flag or
the lock. ZEROIZE and ABORT stop sessions, so the lock clears once the
operation in flight has written its record.

The refusal of FINE_D8 covers D = 8 only. At P = 992 and 1016 the tracker
halves the spacing (Fine stage), so every accepted setting reaches +-18.9 ppm
on channel 5 and no frame format needs a refusal of its own.

DS-TWR exchange
~~~~~~~~~~~~~~~

The initiator sends POLL, the responder answers RESP after its reply delay,
and the initiator sends FINAL after its own reply delay. An optional REPORT
returns the result to the initiator. With the transmit and receive timestamps
of each end:

.. list-table::
   :header-rows: 1

   * - Interval
     - Measured by
     - Definition
   * - Ra
     - initiator
     - RX(RESP) - TX(POLL)
   * - Da
     - initiator
     - TX(FINAL) - RX(RESP)
   * - Rb
     - responder
     - RX(FINAL) - TX(RESP)
   * - Db
     - responder
     - TX(RESP) - RX(POLL)

Each interval is the 40-bit difference taken modulo 2^40 and kept as a 32-bit
unsigned number of ticks (up to 67 ms). The responder computes

   ToF = (Ra x Rb - Da x Db) / (Ra + Rb + Da + Db)

as a signed number with 4 fractional bits (units of 1/16 tick), rounded toward
zero. The products are formed by shift and add and the quotient by a
non-restoring divider, one bit a cycle, once per exchange. The computation
(``npl_rrc_tof``) has a fixed latency of 53 cycles from start to done, which
``make test-rrc_tof`` checks on every run.

Messages
~~~~~~~~

Every ranging message starts with a 4-byte header. Multi-byte fields are
little-endian and are sent in byte order, byte 0 first.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - message type (1 POLL, 2 RESP, 3 FINAL, 4 REPORT)
   * - 1
     - session identifier
   * - 2
     - block index, bits [7:0]
   * - 3
     - round index

.. list-table::
   :header-rows: 1

   * - Message
     - Payload after the header
     - Length (bytes)
   * - POLL
     - none
     - 4
   * - RESP
     - responder identifier RESP_ID (bytes 4 to 7)
     - 8
   * - FINAL
     - Ra (bytes 4 to 7), Da (bytes 8 to 11), the RESP_ID of the RESP that
       Ra was measured on (bytes 12 to 15), tag (bytes 16 to 23)
     - 24
   * - REPORT
     - ToF (bytes 4 to 7, signed, 1/16 tick), tag (bytes 8 to 15)
     - 16

FINAL and REPORT carry a message-authentication tag because the STS only
authenticates the timing of a frame, not its PHR and payload. An attacker who
overpowers FINAL after a genuine preamble and STS could otherwise shorten Ra or
lengthen Da and so the range. The tag is bytes 0 to 7 (the 8 most significant
bytes) of AES-CMAC(K_msg, C \|\| m), sent byte 0 first, where C is the frame's
first STS counter (32 bits, big-endian) and m is the payload bytes after the
header and before the tag.
C \|\| m is one block for FINAL (16 bytes) and 8 bytes for REPORT. The header is
not in m because C and the session's key already fix its fields. A receiver computes no
time of flight from a FINAL, and an initiator accepts no ToF from a REPORT,
before the tag has been checked. A tag mismatch ends the exchange like an STS
failure.

Round controller arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three self-contained units of the round controller hold its arithmetic and
its AES traffic. ``npl_rrc`` instantiates the compare tree and the AES client,
and ``npl_rrc_xchg`` the time-of-flight unit.

Time of flight
^^^^^^^^^^^^^^

``npl_rrc_tof`` computes

   ToF = trunc(16 (Ra Rb - Da Db) / (Ra + Rb + Da + Db))

from four 32-bit unsigned intervals and gives it as a 32-bit signed number in
units of 1/16 tick. A result outside the 32-bit signed range is saturated to
0x7FFFFFFF or 0x80000000, and a zero denominator gives 0. The intervals are
captured in the cycle of ``tof_start``, so they can change afterwards.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tof_start``
     - in
     - 1
     - one-cycle start, ignored while ``tof_busy`` is high
   * - ``tof_ra``, ``tof_rb``, ``tof_da``, ``tof_db``
     - in
     - 32
     - Ra, Rb, Da and Db in ticks, unsigned
   * - ``tof_abort``
     - in
     - 1
     - returns the unit to idle in the next cycle, with no done. It takes
       priority over a start in the same cycle
   * - ``tof_busy``
     - out
     - 1
     - high from the cycle after the start to the cycle before done
   * - ``tof_done``
     - out
     - 1
     - one cycle at the end of a run that was not aborted
   * - ``tof_value``
     - out
     - 32
     - the ToF, valid with ``tof_done`` and held until the next done

The computation runs in fixed phases, each cycle with at most one adder of 38
bits or less on any path:

.. list-table::
   :header-rows: 1

   * - Cycles after start
     - Phase
     - Work
   * - 1
     - setup
     - 3 Ra and 3 Da (34 bits), Ra + Rb and Da + Db (33 bits)
   * - 2 to 17
     - multiply
     - both products at two bits a cycle (radix 4, the digit selects 0, a,
       2a or 3a into a 34-bit accumulator). The denominator (34 bits) is
       added in the same cycles
   * - 18, 19
     - subtract
     - Ra Rb - Da Db and Da Db - Ra Rb in two 33-bit halves. Cycle 18 forms
       the lower halves and the upper halves for either borrow, and cycle 19
       selects by the borrows. The sign of the first selects the 64-bit
       magnitude
   * - 20
     - range check
     - the magnitude shifted left by 4 is a 68-bit dividend. Its upper 37 bits
       are compared with the denominator, and a result at or above it means a
       quotient of 2^31 or more, which saturates. The compare is the first
       divider step, taken on bits 35 to 0 of the upper bits, and a set bit 36
       or 35 saturates at once because it lies above every denominator
   * - 21 to 51
     - divide
     - 31 quotient bits, one a cycle, by a non-restoring divider with a 36-bit
       signed partial remainder. A step adds the denominator or its negation,
       both held in registers, and forms the upper 18 bits for either carry of
       the lower 18
   * - 52
     - output
     - sign applied, saturation or zero selected, result registered

Because the range check leaves fewer than 2^31 for the quotient magnitude,
the negated quotient never overflows, and a true quotient of exactly -2^31
saturates to the value it already has. Synthesis of the unit alone at the
slow corner (``make synth-rrc_tof``) gives 4,420 cells and meets
16.0256 ns with 0.26 ns to spare by the layout estimate and 1.83 ns by the
static estimate. The longest paths are the lower difference of cycle 18 and
a radix-4 step of the products.

The divide and the range check of cycles 20 to 51 are the shared serial
divider ``npl_div`` (``rtl/common``), which the unit starts in cycle 19 with
the dividend and the denominator. The divider takes a NUM_W-bit numerator and a
DEN_W-bit denominator and gives QUO_W quotient bits, one a cycle,
non-restoring, with a (DEN_W + 2)-bit partial remainder. Its first step
compares the numerator's bits above the quotient bits with the denominator,
so NUM_W - QUO_W must be at least DEN_W + 2. A numerator of the denominator
times 2^QUO_W or more, or a zero denominator, sets ``div_over``, and the
quotient is then not meaningful. Otherwise ``div_quo`` is the numerator
divided by the denominator, rounded down. Each step adds the denominator or
its negation, both held from the start, and forms the upper half of the sum
for either carry of the lower half.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``div_start``
     - in
     - 1
     - one-cycle start, ignored while ``div_busy`` is high
   * - ``div_num``, ``div_den``
     - in
     - NUM_W, DEN_W
     - numerator and denominator, unsigned, taken in the cycle of the start
   * - ``div_abort``
     - in
     - 1
     - returns the divider to idle in the next cycle, with no done. It takes
       priority over a start in the same cycle
   * - ``div_busy``
     - out
     - 1
     - high from the cycle after the start to the cycle before done
   * - ``div_done``
     - out
     - 1
     - one cycle, QUO_W + 2 cycles after the start, at the end of a run that
       was not aborted
   * - ``div_over``, ``div_quo``
     - out
     - 1, QUO_W
     - the result, valid with ``div_done`` and held while the divider is idle

``make test-div`` (68, 34 and 31 bits, as the time-of-flight unit uses it) and
``make test-div_small`` (20, 8 and 10 bits) check quotients and the over flag
against Python integers, the latency, a start in the done cycle and an abort
in every cycle of a run. The payload unit's position divider and the tracker's
timing divider are separate designs and do not use it.

Scheduler choice
^^^^^^^^^^^^^^^^

``npl_rrc_pick`` finds the earliest valid session among SESSIONS (1 to 8)
next-event times. Session a is earlier than session b when
(t_a - t_b) mod 2^40 has bit 39 set, and of two equal times the lower index
wins. The unit is a tree of three registered levels. Level 1 compares the
pairs (0, 1), (2, 3), (4, 5) and (6, 7), and levels 2 and 3 compare the
winners of the level before in the same way. At each node the right entry
wins only when it is valid and strictly earlier than the left one, or when
the left one is not valid. Sessions at and above SESSIONS enter as invalid
leaves, so the latency is 3 cycles for every build. A new set of inputs is
taken in every cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``sess_valid``
     - in
     - SESSIONS
     - bit s is high when session s has a pending event
   * - ``sess_time``
     - in
     - 40 SESSIONS
     - event time of session s in bits ``[40*s +: 40]``, in ticks
   * - ``pick_any``
     - out
     - 1
     - some session of the inputs of 3 cycles before was valid
   * - ``pick_index``
     - out
     - 3
     - the earliest of them, meaningful with ``pick_any``
   * - ``pick_time``
     - out
     - 40
     - its event time, meaningful with ``pick_any``

The order is transitive only while all valid times lie within 2^39 - 1 ticks
of each other. Within that span the tree gives the earliest session, and the
lowest index among equal earliest times. Outside it the result is the one of
the tree as described, which the scheduler must not rely on. Each node takes
one 40-bit subtraction and a 44-bit select per cycle. Synthesis of the unit
alone with 8 sessions (``make synth-rrc_pick``) gives 1,699
cells and 2.06 ns to spare at 16.0256 ns by the layout estimate.

AES client
^^^^^^^^^^

``npl_rrc_aes`` carries the round controller's two kinds of AES work to the
key unit's round-controller port, one request at a time. A draw encrypts a
128-bit input block under the session's hopping or contention key and returns
(Y[127:96] x n) >> 32 for n of 1 to 31, so the result lies in [0, n). A tag
returns the 8 most significant bytes of AES-CMAC(K_msg, M) for a message M of
0 to 16 bytes under the session's message key (key kind 3). M is placed
left-aligned in ``aes_block`` (byte 0 in bits [127:120]), and the bytes past
its length are ignored.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``aes_start``
     - in
     - 1
     - one-cycle request, ignored while ``aes_busy`` is high
   * - ``aes_op``
     - in
     - 1
     - 0 draw, 1 tag
   * - ``aes_sess``
     - in
     - 3
     - session index
   * - ``aes_kind``
     - in
     - 2
     - key of a draw, NPL_KIND_HOP or NPL_KIND_CONT
   * - ``aes_count``
     - in
     - 5
     - n of a draw (rounds or contention slots)
   * - ``aes_block``
     - in
     - 128
     - input block of a draw, or the message of a tag
   * - ``aes_len``
     - in
     - 5
     - message length of a tag in bytes
   * - ``aes_flush``
     - in
     - 1
     - drops the request in flight and any key response owed to it
   * - ``key_ready``
     - in
     - SESSIONS
     - the key unit's ready bits
   * - ``aes_busy``
     - out
     - 1
     - high from the cycle after the start to the cycle before done
   * - ``aes_done``
     - out
     - 1
     - one cycle at the end of every request that was not flushed
   * - ``aes_error``
     - out
     - 1
     - with ``aes_done``, the request gave no result
   * - ``aes_draw``
     - out
     - 5
     - result of the last draw, held until the next one
   * - ``aes_tag``
     - out
     - 64
     - result of the last tag, held until the next one
   * - ``rrc_key_*``, ``key_rrc_*``
     - out, in
     - as ``npl_key``
     - the key unit's round-controller port

A tag takes two AES blocks. The first is L = AES(K_msg, 0). K1 and K2 are
obtained from L by doubling in GF(2^128) with the constant 0x87, and the
second block is M xor K1 for a 16-byte message, or M padded with 0x80 and
zero bytes xor K2 for a shorter one. The draw multiplies the 32-bit word by n
one bit of n a cycle, most significant first, in a 37-bit sum.

A request is answered at once with ``aes_error`` and no key request when the
session is not below SESSIONS, its ``key_ready`` bit is low, a draw names a
kind other than hopping or contention, or a tag is longer than 16 bytes. A
response with the key unit's error (a refused request, or a zeroization with
the request in flight) ends the request with ``aes_error``. With an idle
engine a draw takes 19 cycles from start to done and a tag 27
(``make test-rrc_aes``). STS requests take the engine first and lengthen both. Synthesis of the unit
alone (``make synth-rrc_aes``) gives 2,200 cells and 1.22 ns to
spare at 16.0256 ns by the layout estimate.

The key port answers every granted request exactly once and grants one
round-controller request at a time, but its responses carry no tag. A flush
therefore leaves the unit idle at once and, when a response is still owed,
marks it stale. A new request can start, but its key request is held until
the stale response has arrived and been dropped, so a late response is never
taken by the next request. A flush takes priority over a start in the same
cycle, and the round controller asserts it on an abort, a zeroization and a
soft reset.

Timing
^^^^^^

Each unit of the round controller is synthesized alone at the slow corner
against 16.0256 ns, default build (8 sessions), with the port budgets of the
unit constraints (``make synth-<unit>``, ``syn/npl_unit.sdc``). Every unit meets
the clock by the layout estimate, which is the figure that must be positive. The
static estimate, which times ideal clocks and unsized cells, is negative for the
exchange alone, on a carry of the time-of-flight accumulator.

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - Cells
     - Registers
     - Slack (ns)
     - Static slack (ns)
   * - ``npl_rrc_seq``
     - ``make synth-rrc_seq``
     - 4,304
     - 954
     - 0.11
     - 0.63
   * - ``npl_rrc_sched``
     - ``make synth-rrc_sched``
     - 46,672
     - 8,140
     - 0.07
     - 0.34
   * - ``npl_rrc_pick``
     - ``make synth-rrc_pick``
     - 1,699
     - 300
     - 2.06
     - 2.55
   * - ``npl_rrc_xchg``
     - ``make synth-rrc_xchg``
     - 19,375
     - 4,071
     - 0.80
     - -0.82
   * - ``npl_rrc_tof``
     - ``make synth-rrc_tof``
     - 4,420
     - 768
     - 0.26
     - 1.83
   * - ``npl_rrc_aes``
     - ``make synth-rrc_aes``
     - 2,200
     - 419
     - 1.22
     - 1.56
   * - ``npl_rrc`` (all of the above)
     - ``make synth-rrc``
     - 74,121
     - 13,670
     - 0.02
     - 0.31

Synthesis builds each path just fast enough for the clock and spends the rest
on area, so the layout estimate of a unit whose every path could be built
faster stays small, and the static estimate is the better measure of the
logic depth. Each cycle of the round controller holds at most one addition or
comparison after registers, with no session select and no other sum in front
of it. The register stages that give this keep every unit's ports and
cycle-level behaviour, except the later ERR operation of a refused session
(Slot plan):

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage
   * - ``npl_rrc_sched``
     - The SESS_START check and the products it keeps run beside the first
       plan (Slot plan).
   * - ``npl_rrc_sched``
     - The planner loads the planned session's kept words into its own
       registers at its first step. Its sums are formed in every cycle, each
       from registers, and a step takes the one it needs, so synthesis does
       not share one adder between steps behind a select.
   * - ``npl_rrc_sched``
     - The arm, transmit and window comparisons of every session are
       registered against the system time of the next cycle (Operations).
   * - ``npl_rrc_sched``
     - Re-anchoring takes three steps (Receive windows and re-anchoring). The
       next round and block start of every session are kept as sums, and a
       hopping draw steps the round start in a register of the planner, which
       writes it once.
   * - ``npl_rrc_xchg``
     - The current session's two stored timestamps are registered with the
       timestamp of the result, a cycle before the decision, and the FINAL
       stamp (FINAL time plus the transmitter's ANT_DELAY) once, in the cycle
       of the sequencer's end strobe, so the interval subtractions have no
       session select and no second sum in front.
   * - ``npl_rrc_seq``
     - The key-block compare takes the two 16-bit halves of the difference in
       the same cycle, the upper half checked against the borrow of the
       lower.
   * - ``npl_rrc_tof``
     - Carry-select subtraction and divider step (Time of flight).

Keys and counters
-----------------

Key derivation
~~~~~~~~~~~~~~

Keys are derived by NIST SP 800-108 in counter mode with AES-CMAC keyed by the
root key as the PRF. Output i is CMAC(root, M_i) with the 16-byte message

   M_i = [i]_8 \|\| "NPL-KDF" \|\| 0x00 \|\| session identifier (8 bits) \|\|
   key epoch (32 bits, big-endian) \|\| [512]_16

in which "NPL-KDF" is 7 ASCII bytes and [512]_16 is big-endian. M_i is exactly
one complete block, so CMAC(root, M_i) = AES(root, M_i xor K1) with K1 the CMAC
subkey obtained from AES(root, 0^128).

.. list-table::
   :header-rows: 1

   * - i
     - Output
   * - 1
     - STS key K_sts
   * - 2
     - hopping key
   * - 3
     - contention key
   * - 4
     - the 96 most significant bits are U, the upper part of the STS counter
       block
   * - 5
     - message key K_msg for the FINAL and REPORT tags

The length field stays [512]_16 for all five outputs, so that the first four
are unchanged by the message key. A derivation takes six AES blocks (the
subkey and five outputs). The round controller names the message key as key
kind 3.

The context is the session identifier and a host-written key epoch, both of
which the two ends of a session agree on. Within one root-key load the key unit
keeps the last accepted epoch of every session and refuses, with an error
status, a derivation whose epoch is not greater than it. A repeated (session
identifier, epoch) pair is therefore always refused, and so is an older epoch,
because one register a session is all the record needs. The hardware keeps no
record across a reset, a zeroization or a new root key, so the host must supply
a fresh epoch after any of them.

Key sets
~~~~~~~~

Each session has an active and a pending key set. A derivation writes the
pending set. The pending set becomes the active set at the session's next
block boundary (``rrc_blk_bound``) whose block index is at least the set's
ACT_BLOCK, so no block mixes keys, and an AES block in progress keeps the keys
it started with. An operation armed by the host counts as a block boundary of
its session at any ACT_BLOCK. Keys never leave the key unit, and
a client names a key by session and kind.

Counters
~~~~~~~~

The 32-bit lower counter of every STS block follows from the position of the
block in the schedule, so that both ends compute the same value even after one
of them skips an operation:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31:16]
     - block index b less the key set's ACT_BLOCK
   * - [15:11]
     - round index within the block
   * - [10:7]
     - slot index within the round
   * - [6:0]
     - AES block index within the frame

Every frame of a session lies in its own slot and no frame needs more than 127
AES blocks, so no counter value repeats under one key. When the block number
would pass 65535, counter allocation stops and the session's operations end as
KEY_NOT_READY until a new derivation. Host-armed operations take the counter
from an rrc config word.

The key unit enforces the rule as well. It keeps, for each session, the highest
counter served under the active key set (the counter floor). Once a counter
has been served under the active set, or the host has raised the floor with a
KDF command (OP 1), an STS request whose counter is not above the floor is
answered with an error, which the STS unit reports as a key error. A new key
set starts with no floor, so the first request under it is served. The later
blocks of a frame whose first block was refused can still be served and raise
the floor, so the host must move past the whole counter range of a refused
frame. A session whose floor reaches 2^32 - 1 is exhausted and loses
``key_ready``.

The floor also covers a restart. A SESS_START whose blocks go back to block
indices already used under the active set (a BLK_START or BLK_INDEX written
again) gets every STS request refused until a new key set is active, so its
operations end as KEY_NOT_READY and no counter is used twice.

AES engine
~~~~~~~~~~

One iterative AES-128 encryption engine serves three clients with fixed
priority: the STS unit first, then the round controller, then the KDF. Every
request carries a tag (client and a frame sequence bit). An abort, a
zeroization or a soft reset flushes the STS client port, and a response whose
tag no longer matches is dropped, so a block computed for an aborted frame is
never used by the next (see STS requests). The counter of a dropped block
stays consumed.

Zeroization
~~~~~~~~~~~

The ZEROIZE command clears the root key, both key sets of every session, the
used-epoch record, the counter floors and the AES engine state. The clear takes
effect in the cycle of the command, and ``key_zeroizing`` is high for the 4
cycles after it. In those cycles every request is refused and every root-key
write is ignored. The hardware reset clears the same state. A derivation in progress is
aborted with an error, every session loses ``key_ready``, and the round
controller aborts the operation in flight.

Crystal trim
~~~~~~~~~~~~

The crystal-trim code (``xtal_trim``) moves by the host's TRIM_LOAD or by
the tracker's own update. The update takes the estimate of one frame, only
when all of the following hold:

* TRIM_AUTO is set,
* the estimate came from a full fit (``trk_ppm_full``, at least FIT_MIN
  fitted z_k),
* the round controller marks the frame on ``rrc_trim_take``, which it does
  for a frame of the session's own exchange whose STS check passed.

The step is the estimate times TRIM_GAIN, rounded to the nearest code with
halves rounded up and limited to +-TRIM_STEP codes, and the new code is
clamped to [TRIM_MIN, TRIM_MAX], the crystal's pull range. The estimate is
kept from its fit until the strobe and is dropped when the next receive starts
its search, so a strobe never applies the estimate of another frame. A step taken while
another is held replaces it, and the held step is added to the code in force
when it is applied, so two frames of one exchange, both measured at the same
code, move the trim once. A third party's frame moves the trim only when its
STS check passes falsely, at the rate of the STS check (STS check), and then
by at most TRIM_STEP codes.

A change waits for the end of the frame being received and of every
exchange, because a change in the middle of a DS-TWR exchange scales one
end's reply time and biases the result. A TRIM_LOAD or an update is held
while the round controller asserts ``rrc_trim_hold`` and takes effect in the
first cycle in which the hold is low. The hold covers every exchange in
progress (``rrc_sess_active`` not zero) and every scheduled operation from its
arm until the exchange has decided on its frame, so a step taken on a
responder's POLL, whose record comes before the exchange starts, waits for the
end of that exchange. A TRIM_LOAD wins over an update pending in the same
cycle.

Convergence. With TRIM_GAIN set so that the estimate times TRIM_GAIN is the
code change that removes the measured offset, each qualifying frame removes
min(E, TRIM_STEP) codes of a trim error of E codes, so the error ends after
ceil(E / TRIM_STEP) frames within half a code plus the estimate's error times
TRIM_GAIN. The reset TRIM_STEP of 8 codes walks a pull range of 128 codes,
half of the code space, in 16 frames, so a trim loop on 64-symbol preambles
(full fits) converges within 20 frames from any start in the range, and one
wrong estimate moves the trim by at most 8 codes. This holds when every
qualifying frame comes from peers on one frequency. Sessions whose peers
differ by more than TRIM_STEP codes pull the trim back and forth between
them, so the host should set TRIM_AUTO only while one session's peer is the
reference.

Only a frame that the session's own exchange expects, and that passed the STS
check with a fitted estimate, may move the trim, because preamble-only frames
of a third party could otherwise walk the trim toward its limit. The round
controller pulses ``rrc_trim_take`` for one cycle, in the cycle in which the
last word of an RX record is pushed, when all of these hold:

- the receive was armed by the scheduler for a session (not a host RX_ARM),
- the record status is OK,
- STS_CHK is PASS,
- PPM_SRC is FIT and FIT_FULL is set.

The tracker takes the estimate of that frame, which it still holds because no
other receive can have started, and applies the step limit and the clamp.

Errors and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - no preamble detected in the receive window
     - NO_FRAME record at the end of the window
   * - SFD never comes
     - SFD_TIMEOUT record, a set number of symbols after lock (sfd register)
   * - PHR check fails
     - PHR_ERROR record with timestamp and first path
   * - payload CRC error
     - CRC_ERROR record with timestamp and first path
   * - STS inconsistent
     - STS_FAIL flag in the record, no time of flight from the exchange
   * - host abort, zeroization, soft reset
     - radio stopped within two cycles, ABORTED record
   * - transmit too late, or STS blocks missing at the start
     - not sent, TX_LATE record
   * - frame-format block out of range, or transmit time 2^29 or more cycles
       ahead
     - not sent, CFG_ERR record
   * - STS pulse or coded bit missing on air
     - frame ends at that chip, TX_UNDERRUN record
   * - FIFO lacks the words of every record an operation can produce
     - not armed, overrun count and sticky status, no record
   * - session conflict
     - lower-priority session skipped, SKIPPED record
   * - N_sfd other than 8 or 16, or an SFD table whose entry N_sfd - 1 is
       not -1, at an arm that found its FIFO words
     - operation not started, CFG_ERR record (checked after the FIFO room and
       before the keys)
   * - the same at SESS_START
     - every session started is refused, one ERR record each
   * - write of a locked setting while the configuration is locked, or of a
       refused FINE_D8 or ZK_WIN value
     - PSLVERR, no effect
   * - keys not ready
     - operation not started, KEY_NOT_READY record
   * - STS request of a receive refused by the key unit
     - receive stopped at once, KEY_NOT_READY record

The hardware reset ``rst_n`` is asserted asynchronously and released through
the two flip-flops of ``npl_rst_sync``. Every unit is reset from the
synchronizer output, and timing checks recovery and removal from there. The
soft reset resets the radio datapath and leaves the time base, registers, keys,
session table and FIFO. There is no second clock domain and no clock gate.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
   * - SESSIONS
     - 1 to 8
     - 8
   * - CIR_TAPS
     - 512 to 1016, a multiple of 8
     - 1016
   * - ADC_WIDTH
     - 5 to 8
     - 6

Three builds are linted and tested: default (8, 1016, 6), small (1, 512, 5)
and wide (8, 1016, 8).

Budgets
-------

Clock. 16.0256 ns (62.4 MHz) at the IHP SG13G2 slow corner. A register follows every
multiply, every 40-bit add and every two or three levels of an adder tree, and
every RAM access is registered on both sides. The AES round and the Viterbi
add-compare-select each take one cycle.

AES. The engine takes 12 cycles per block. The STS needs one block every 128
cycles and holds two blocks ahead, so the worst wait behind another client (one
block) costs nothing. A derivation of six blocks takes under 100 cycles.

Acquisition. At -15 dB per pulse a symbol of the default code, whose 127
chips are all nonzero, has 6 dB of correlator SNR, less 1 dB for the carrier
turning 0.26 turn within a symbol at 40 ppm and up to 0.9 dB for a pulse
halfway between two samples, which the two-tap window sums. Differential
detection alone over 15 symbol pairs reaches 99% only near -13 dB in that
sampling phase. The DFT reads at most 15 stored symbols, so the normal
statistic at the last pass of a 16-symbol preamble is about 40 times the bin
noise in the median and 18 at the 1% point. The candidate is the window with
the largest differential sum, which is drawn from the same samples, so on noise
alone the largest normal statistic of a 64-symbol window behaves like the
largest over many taps and bins: about 13 times the bin noise in the median,
18 at 1 window in 100 and 22 at 1 in 1,000 (``make acq-bound``). The reset
threshold of 22.5 (DTHR 360) lies just above that tail.

With plain stored values the model reached 99.18% (33 missed in 4,000 trials,
3 false alarms in 10,000 windows) and the RTL 99.05% (38 missed, 9 false
alarms), so both figures were met without margin, and a change of DTHR traded
one against the other. The margin lies in the 1 dB of the carrier turn within
a symbol, which the derotation of the stored values recovers (see Derotation
of the stored values). Both methods ran in the model on the same trials at
P = 508 on channel 5 (``make acq-bound``, test_derotated_search_in_model):

.. list-table::
   :header-rows: 1

   * - Method
     - +40 ppm
     - -40 ppm
     - Both
     - +80 ppm
     - -80 ppm
     - False alarms in 10,000 windows
   * - plain sums
     - 1,984 of 2,000
     - 1,983 of 2,000
     - 99.18%
     - 55 of 200
     - 57 of 200
     - 3
   * - derotated
     - 1,991 of 2,000
     - 1,994 of 2,000
     - 99.63%
     - 55 of 200
     - 55 of 200
     - 3

Each cell counts detections within 16 symbols at -15 dB per pulse. On the
same trials at 40 ppm the derotation declared earlier than the plain sums in
1,760 of 4,000 and later in 225. At 80 ppm, where neither method is held to
the target, the two differ by no more than two frames in 200. At 20 dB per
pulse the derotation declared none of 24 frames at +80 ppm and 24 at -80 ppm
later than the plain sums (test_derotation_at_80ppm_high_snr). The figures of
the table were taken with exact angles. The model now turns with the sector
rule, coefficients and rounding of the derotation section, bit-true to the
RTL, and derotates only up to P = 508, as the RTL does. At the full count it
gave 99.65% (14 missed of 4,000) and 3 false alarms in 10,000 windows
(``make acq-bound``, test_acquisition_target_in_model).

The RTL is measured on 2,000 trials at each offset sign and 10,000 noise-only
windows of 64 symbols per seed set. ``make acq-target`` passes when the lower
end of the two-sided 95% Clopper-Pearson interval of detection is at least 99%
and the upper end of that of the false-alarm rate is under 0.1%.

.. list-table::
   :header-rows: 1

   * - Run
     - Detection within 16 symbols, 40 ppm either way
     - Lower end of the 95% interval
     - False alarms in 10,000 windows
     - Upper end of the 95% interval
   * - ``make acq-target NPL_ACQ_TARGET_SEEDS=1``
     - 99.55% (18 missed of 4,000)
     - 99.29%
     - 3
     - 0.088%
   * - ``make acq-target NPL_ACQ_TARGET_SEEDS=2``
     - 99.68% (13 missed of 4,000)
     - 99.44%
     - 3
     - 0.088%

Detection is judged over both offset signs together. Both seed sets meet the
target at the reset values. The false-alarm rule allows at most 3 alarms in
10,000 windows (4 give an upper end of 0.102%), and both sets raised exactly
3, so a run with other seeds can fail it at the reset DTHR. The figures hold
for the length-127 code at P = 508 on channel 5. On channel 9 the turn at
40 ppm lies beyond 5/16 and is not applied, and P = 992 and 1016 keep the
plain sums. Channel 9 was not measured, and the other formats are in the
table below. The misses split 7 and 10
(+40 and -40 ppm) in the first set and 7 and 4 in the second, and the
largest normal statistic of a noise window lay at 18.2 and 18.5 times the bin
noise at the 99th percentile, against the threshold of 22.5.

Every preamble format that the frame-format block accepts was run once at
-15 dB per pulse and 40 ppm either way, on seed set 1 with 2,000 trials at each
offset sign and 10,000 noise-only windows, split over three simulations. The
P = 1016 run failed its reference case, with 3 of 16 decisions apart from the
integer reference:

.. list-table:: Acquisition at -15 dB per pulse, every format
   :header-rows: 1

   * - Run
     - Format
     - Detection within 16 symbols
     - False alarms in 10,000 windows
   * - ``make acq-target ACQ_LOG2L=2``
     - K = 127, P = 508
     - 99.55% (18 missed of 4,000)
     - 3
   * - ``make acq-target ACQ_LOG2L=3``
     - K = 127, P = 1016
     - 6.40% (3,744 missed of 4,000)
     - 2
   * - ``make acq-target-k31 ACQ_LOG2L=2``
     - K = 31, P = 124
     - 0.025% (3,999 missed of 4,000)
     - 0
   * - ``make acq-target-k31 ACQ_LOG2L=3``
     - K = 31, P = 248
     - 4.13% (3,835 missed of 4,000)
     - 1
   * - ``make acq-target-k31 ACQ_LOG2L=4``
     - K = 31, P = 496
     - 2.82% (3,887 missed of 4,000)
     - 1
   * - ``make acq-target-k31 ACQ_LOG2L=5``
     - K = 31, P = 992
     - 0% (4,000 missed of 4,000)
     - 3

The turn of a symbol depends on the carrier and on P:

.. list-table::
   :header-rows: 1

   * - P
     - Channel 5, 40 ppm
     - Channel 5, 80 ppm
     - Channel 9, 40 ppm
     - Channel 9, 80 ppm
   * - 124
     - 0.064
     - 0.129
     - 0.079
     - 0.159
   * - 248
     - 0.129
     - 0.258
     - 0.159
     - 0.317
   * - 496
     - 0.258
     - 0.516
     - 0.317
     - 0.635
   * - 508
     - 0.264
     - 0.528
     - 0.325
     - 0.650

A turn beyond 5/16 gives no turn, so on channel 9 at P = 496 and 508 the
derotation gives nothing at 40 ppm. At 80 ppm on channel 9 the turn of 0.65
is seen as -0.35, 0.04 turn from the edge of the applied range, where a noisy
s of -2 turns the symbol the wrong way. P = 992 and 1016 keep the plain
half-code sums and their loss. At 80 ppm, one end at +40 ppm and the other at
-40 ppm, the carrier turns 0.53 turn in a symbol at P = 508 and costs 4.5 dB,
and such frames are detected at high SNR by the strong test.

A length-31 code has 31 nonzero chips, 6 dB less energy a symbol than the
default code. Its bound is that of an ideal search, which correlates the
whole code coherently over the 16 symbols at the true tap, sample phase and
carrier. The ideal search tests every tap at every symbol boundary of a
64-symbol window at 16 independent frequencies, against a threshold that gives
one alarm in 1,000 noise-only windows. The cells are taken as independent,
which puts the threshold slightly high. The model gives the threshold in units
of the noise energy of a cell, the detection at -15 dB per pulse and the SNR
at which detection reaches 99% (``make test-acq_bound``,
test_ideal_detector_length31):

.. list-table:: Ideal search, length-31 code, 16 symbols
   :header-rows: 1

   * - P
     - Threshold
     - Detection at -15 dB
     - 99% at
   * - 124
     - 18.7
     - 33.6%
     - -11.5 dB
   * - 248
     - 19.4
     - 29.6%
     - -11.4 dB
   * - 496
     - 20.1
     - 25.9%
     - -11.3 dB
   * - 992
     - 20.7
     - 22.5%
     - -11.2 dB

No search reaches 99% at -15 dB per pulse with the length-31 code, so the
acquisition figure holds for the length-127 codes only. The RTL was measured at
P = 496 at -15 dB and at the SNR where the ideal search reaches 99%:

.. list-table:: RTL, length-31 code, P = 496, 40 ppm either way
   :header-rows: 1

   * - Run
     - SNR per pulse
     - Detection within 16 symbols
     - False alarms in 10,000 windows
   * - ``make acq-target-k31 ACQ_LOG2L=4``
     - -15 dB
     - 2.82% (3,887 missed of 4,000)
     - 1
   * - ``make acq-target-k31 ACQ_LOG2L=4 ACQ_SNR=-11.3``
     - -11.3 dB
     - 71.03% (1,159 missed of 4,000)
     - 2

The ideal search reaches 71% at -13.3 dB, so the RTL lies 2.0 dB from it. The
model of the search gives the same figure (68 of 100 at -11.3 dB,
test_length31_within_1db_of_ideal). Probes of the model, run outside the suite
and not kept as tests, show where the 2 dB go. One dB above the ideal's 99%
point (-10.3 dB, 200 trials) the search detects 89%, and its last stage-one
candidate lies at the code boundary on 87% of trials. With the candidate
forced to the boundary, the normal statistic of the last pass passes on 90%
of 60 trials (median 1.5 times the threshold), which the ideal reaches at
-12.4 dB, so stage two alone lies about 2.1 dB from the ideal on that pass,
and most misses fail stage two with a correct candidate. Its named parts are
the threshold of 22.5 bin-noise units against the ideal's 20.05 (0.37 dB at
99%), 15 stored symbols against 16 (0.28 dB) and a pulse between two samples
(up to 0.9 dB), at most 1.55 dB, and the rest was not traced. The quantizer is not the cause, because a shift of QSHIFT - 1 gave
56% and QSHIFT - 3 gave 84%, against 89% at QSHIFT - 2. Testing the four
largest stage-one windows of each symbol raised detection to 94.5%, and LEAK 4
in place of 3 to 93.5%, so no change of the candidate path alone brings the
search within 1 dB of the ideal (see Length-31 search).

Early detection of a short preamble. A strong ``acq_det`` must come early
enough that the tracker's strong lock phase still brings a 16-symbol preamble
to accumulation by its first SFD symbol: at most 137, 327, 639 and 1,383
cycles after the first preamble chip reaches the acquisition unit at P = 124,
248, 496 and 992 (149.5, 339, 651 and 1,395 cycles at the converter, less the
12 cycles of the front end and the tracker). A candidate reaches the
evaluator 6 cycles after its stored symbol closes, 9 with two segments. The
evaluation takes one cycle to set up, one read for each stored symbol read
(two for a window over two rows) and 4 cycles of latency, and then the DFT,
which takes the bins plus 20 steps: 33 cycles at P = 124, 43 at P = 248 and 52
from P = 496 on. A candidate that is read while a DFT runs waits for it, and
one that arrives while the reader waits is dropped. ``acq_det`` follows the
decision by 1 to P/8 + 3 cycles. Clean frames at +12 dB per pulse from random
grid phases, with the window opened 40 cycles before the first chip, gave:

.. list-table::
   :header-rows: 1

   * - P
     - Declared at the second filled stored symbol
     - Declared at the third
     - Deadline
   * - 124
     - 99 to 115 cycles
     - 146 cycles
     - 137 cycles
   * - 248
     - 161 cycles
     - 192 cycles
     - 327 cycles
   * - 496
     - 253 to 315 cycles
     - 253 cycles
     - 639 cycles
   * - 992
     - 499 cycles
     - 499 cycles
     - 1,383 cycles

The figures come from ``make test-acq`` and ``make test-acq_small``
(test_acq_short short_preamble_strong_p124 to _p992 and
small_short_preamble_strong_p124 to _p496, 6, 4, 3 and 2 frames a format on
each converter width). At P = 124 a frame whose second filled symbol is not
evaluated, because stage one moved its window there or the evaluator was
busy, is declared at the third, and ``acq_det`` then misses the deadline by
9 cycles (known issues).

Clock offset. At -10 dB per pulse a 127-pulse symbol has 11 dB of correlator
SNR, so one z_k has a phase error of about 0.2 rad rms, and the reduced bench
showed 0.25 rad with every other error of the chain included. A fit over N
consecutive symbols has a slope error of sigma sqrt(12 / (N (N^2 - 1))) rad a
symbol, and one radian a symbol is 24.1 ppm at P = 508 on channel 5. Over a
300 us reply, 0.1 ppm is 30 ps.

Bound of the method. At -10 dB per pulse the preamble is detected one to two
symbols after NMIN = 8 stored symbols (Preamble length), so at symbol 9 or 10
of a 64-symbol preamble, and the coarse step follows 1.3 symbols later. The
reset lock phase then takes 20 symbols when every fine pair is taken and 21
at its deadline. The fit holds the 8 fine-stage z_k of the ring and the
committed symbols. The z_k after the lock falls in the settle time of the
fine load, and the SFD unit commits from the third z_k after the lock
(ACC_SKIP = 2), so the first committed symbol lies 22 symbols after the
coarse step. The committed preamble symbols follow up to symbol 63, and the
+1 symbols of the SFD before its last one (2 of the default pattern) end the
fit. A detection at symbol 8, 9 or 10 therefore gives 42, 41 or 40 fitted
z_k, one fewer for a lock at the deadline, and the steps at 8, 16 and 32 leave
every one in the fit but a straddling z_k behind a large jump. At a sigma of
0.25 rad the slope error of those abscissas is 0.072 to 0.078 ppm rms, and
0.078 ppm for a lock at the deadline after a detection at symbol 9. A fit
under FIT_MIN = 40 z_k is not flagged full, so a detection after symbol 10,
or a lock at its deadline after a detection at symbol 10, gives no full fit.
Such a frame still reports the fit's estimate (PPM_SRC FIT) without
FIT_FULL, and the automatic trim does not take it.

The model of the fit over such frames (``make test-trk``,
fit_bound_at_minus_10_db) takes the length-127 code at P = 508 on channel 5,
the lock error of the reset pairs, the z_k noise of the two-tap window with
the pulse swept by the relative clock offset, the steps with their moved and
dropped z_k and the unwrapping of the tracker. Each row holds 2,000 frames,
their detection symbol set and drawn evenly from the symbols given.

.. list-table:: Fit of a 64-symbol preamble at -10 dB per pulse (model)
   :header-rows: 1

   * - Relative clock offset
     - Detection symbol
     - Fitted z_k
     - Full fits
     - Error of the full fits (ppm rms)
     - Error of every estimate (ppm rms)
   * - 0 ppm
     - 8, 9, 10
     - 39 to 42
     - 98.0 %
     - 0.082
     - 0.082
   * - 0 ppm
     - 11
     - 38, 39
     - none
     -
     - 0.089
   * - +80 ppm
     - 8, 9, 10
     - 39 to 42
     - 98.0 %
     - 0.080
     - 0.080
   * - -80 ppm
     - 8, 9, 10
     - 39 to 42
     - 98.3 %
     - 0.082
     - 0.082

A frame of 39 fitted z_k after a detection at symbol 8 to 10 is one whose
step after the lock dropped its straddling z_k, about 2 % of frames. The full
fits lie at 0.080 to 0.082 ppm rms against the specification's 0.1 ppm, and
the estimates of frames detected at symbol 11 or 12, which are not full, at
0.088 to 0.089 ppm.

Measured figure. ``make ppm-target`` reached 65 of its 200 trials before it
was stopped for time. The even trials, the receiver at 0 ppm, gave 0.071 ppm
rms over 32 frames, inside the bound above. The odd trials, one end at +40
ppm and the other at -40 ppm, lost two frames (NO_FRAME) and one frame ended
with the estimate 6.8 ppm off, so the target is missed at that corner (known
issues). The other 30 corner frames gave 0.070 ppm rms.

Frames lost at -10 dB. Three frames of earlier runs are replayed alone
(``make test-ppm_target``). Trial 18 of ``NPL_PPM_TARGET_SEED=100`` took two
fine pairs from before the timing correction and left the fine stage
4.45 ppm off. With the pairs taken after the last correction it reports the
offset 0.073 ppm off. Trial 85 of the seed-0 run ended NO_FRAME in a run of
every trial. Replayed alone it reaches its SFD on the design of the commit
that recorded that run, on
the design before this fine stage and on this one (0.010 ppm off), so its loss
came from the state that the frames before it left in the receiver, which a
replay does not rebuild. Trial 15 of seed 300 is still lost. Its lock comes
with the pulse about a third of a sample off the timing target, because the
second timing block corrects a quarter of what it measures, and a drift slip
inside the SFD then leaves the SFD symbols about a sample early in the
two-tap window.

First-path latency. The payload unit takes the rake fingers of the preamble
run whenever they come, also in the DATA phase, and it needs them when it
captures the first finger of the first PHR symbol. That capture follows the
start of the PHR by at least the 16 cycles of a data symbol window. The SFD is
detected at most 17 cycles after the RMARKER and the PHR starts (N_sts + 1) S
cycles after it, so the run on the preamble bank must end no later than
2 S cycles after ``sfd_fp_start`` for N_sts of 1, and every longer STS leaves
more time. The run takes 120 cycles at 512 taps and 183 at 1016 with W = 32,
and one more cycle for every further 8 taps of W when the peak is at least W
taps into the bank. The limit therefore holds for W up to 96 at 512 taps and
for every W at 1016. The start of the data from the STS takes only the STS
symbols whose windows begin after the load (STS start phase).

Preamble length. Accumulation must start while preamble symbols remain,
because the first classified symbol becomes the phase reference and the SFD
match needs N_sfd classified symbols. An empty SFD symbol never becomes the
reference, so with an SFD table whose first nonzero entry is +1, as in the
default table, the frame is still received when the first classified symbol
is the first SFD symbol. The CIR is then taken from the +1 symbols of the
SFD alone. The z_k of preamble symbol s (0 for the first) reaches the
tracker (s + 1) P/8 + 17 cycles after the first preamble chip or later
(17.8 to 20.9 cycles measured over the six formats, ``make
test-trk_timeline``), and the SFD unit classifies from the (ACC_SKIP + 1)-th
z_k that arrives in a later cycle than the lock pulse. The lock must
therefore come within

   L_max = (NPRE - ACC_SKIP + 1) P/8 + 17

cycles of the first preamble chip. From ``acq_det`` to the lock the tracker
takes the coarse step, waits for the first z_k kept after the coarse load
(P/8 + 12 cycles, P/8 rounded up, and up to a symbol more by the phase of the
z_k), and runs the lock phase. The table gives the longest time from the
cycle that takes ``acq_det`` to the lock pulse, over the phase of the z_k,
with every window clean and with one slipped window, for the one-block lock
phases with ZK_SKIP 0 (the short-preamble settings and every strong
detection), and the latest ``acq_det`` after the first preamble chip that a
16-symbol preamble then allows with ACC_SKIP 2. The figures come from the
model of the lock timeline (``make test-trk``, lock_timeline_bound), and the
unit bench holds the design to them with z_k at floor(phase + k P/8) cycles
(``make test-trk``, the lock_time tests). They hold on every build, because
the lock path does not depend on CIR_TAPS. Each further preamble symbol moves
the latest detection one symbol later.

.. list-table:: Lock time and latest detection on 16 symbols, ACC_SKIP 2
   :header-rows: 1

   * - Format
     - Lock, strong (cycles)
     - Lock, not strong (cycles)
     - Latest acq_det, strong (symbols)
     - Latest acq_det, not strong (symbols)
   * - K = 31, P = 124
     - 100, 132 with a slip
     - 116, 164 with a slip
     - 9.6, 7.6 with a slip
     - 8.6, 5.5 with a slip
   * - K = 31, P = 248
     - 145, 207
     - 176, 269
     - 10.9, 8.9
     - 9.9, 6.9
   * - K = 31, P = 496
     - 298, 422
     - 360, 546
     - 10.5, 8.5
     - 9.5, 6.5
   * - K = 31, P = 992
     - 484, 732
     - 492, 732
     - 11.2, 9.2
     - 11.2, 9.2
   * - K = 127, P = 508
     - 303, 430
     - 367, 557
     - 10.5, 8.5
     - 9.5, 6.5
   * - K = 127, P = 1016
     - 492, 746
     - 500, 746
     - 11.3, 9.3
     - 11.2, 9.3

The model takes the cycles of the sequencer. The coarse load comes 21 cycles
after the cycle that takes ``acq_det`` at P = 124 and 248 and 81 from P = 496
on, and a z_k is kept from P/8 + 14 cycles after the coarse load. A z_k is
decided 15 cycles after its take, measured or not, and the next take follows
one cycle after the decision. The lock pulse comes 2 cycles after the
decision on the last pair, and no sooner than 25 cycles after the take of the
block's last z_k. A slipped window is not taken
and clears the ring, which costs one or two symbols. At 80 ppm relative a
slip comes every 12,500 samples, so at most one falls into a one-block lock
phase on every format, and at P = 1016 about one strong lock phase in six
takes one.

A detection that is not strong comes at NMIN = 8 stored symbols or later,
so a 16-symbol preamble needs a strong detection, at an SNR at which the
strong test passes early enough for the strong column (see the acquisition
budget). The consecutive phase of a strong detection on a long preamble
takes up to 212 cycles at P = 124 (244 with a slip), 362 at P = 248, 732 at
P = 496, 1,352 at P = 992, 748 at P = 508 and 1,381 at P = 1016, which leaves
the latest detection 18.4 to 20.2 symbols after the first chip on a 32-symbol
length-31 preamble, 2 symbols less with a slip, and 35.5 to 36.3 on a
48-symbol length-127 preamble. With the reset values (the paired lock phase
and ZK_SKIP 2) and a detection that is not strong the lock phase takes up to
W = 21 symbols (Fine stage), which a 64-symbol preamble allows at P = 508 for
a detection up to about 40 symbols after the first chip.

The tracker drops every z_k that arrives within P/8 + 12 cycles of a coarse
or fine load, because its window began before the change and mixes two
frequencies. In the lock phase ZK_SKIP counts the z_k dropped after that. The
accumulation steps move such z_k instead (Sample timing). ACC_SKIP = 1 is
enough because the lock always comes within half a symbol after a z_k.

The drop also covers the cycle in which the new frequency is loaded, although
the settle count starts one cycle after the load. A z_k taken in that cycle
was formed wholly on the old grid, which at the coarse step is not yet on the
pulse, and without a timing measurement it would enter the ring as a
fine-stage angle (test zk_in_the_cycle_of_the_coarse_load, ``make
test-trk``).

Targets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
   * - acquisition
     - 99% detection within 16 symbols at -15 dB per-pulse SNR and up to
       40 ppm either way, under one false alarm in 1,000 noise-only windows
       of 64 symbols
   * - first path
     - within 10 cm on 95% of frames at 20 dB CIR peak-to-noise, within 30 cm
       on 90% of frames with the first path 10 dB under the strongest
   * - clock offset
     - under 0.1 ppm rms over a 64-symbol preamble at -10 dB per pulse
   * - transmit timing
     - every delayed transmit sends its RMARKER on the programmed chip

The per-pulse SNR of the targets is that of the channel model, Es/N0 at one
sample per chip. Es is the energy of one received pulse summed over the
paths, and N0 is the variance of the complex Gaussian noise of a sample (N0/2
a rail). The first-path target is given as the peak-to-noise ratio of a CIR
bank, which a bench turns into a per-pulse SNR from the pulses that the bank
accumulates (test plan, First path and STS check at the top level). The
model's reference pulse has unit energy and a root-raised-cosine spectrum of
rolloff 0.5 at the chip rate, flat to a quarter of the chip rate and cut at
half the chip rate, where it lies 3 dB down, by the converter's anti-alias
filter. It is tabulated over eight chips either side of its centre. The
acquisition figure at -15 dB was measured with this pulse, and the loss that
the acquisition budget counts for a pulse between samples depends on it.

A detection within 16 symbols is one whose decision confirms a candidate of a
search pass that holds the first chip of the 16th preamble symbol or an
earlier one, as the acquisition target bench counts it. That pass ends at most
16 P chips after the first preamble chip reaches the acquisition unit, and the
decision follows the end of its pass by 152 to 160 cycles at P = 508 (12
trials of ``NPL_ACQ_TARGET_TRIALS=6 NPL_ACQ_TARGET_WINDOWS=4 make
test-acq_target``). The figure therefore allows 16 P chips plus 160 cycles
from the first preamble chip to the decision, about 18.5 symbols at P = 508.
``acq_det`` follows the decision by up to one symbol (11 to 62 cycles in the
same run), and the receive phase (SFD status word 0) leaves SEARCH in the
cycle after ``acq_det``. The bench feeds the acquisition unit with tracker
words, so the front end and the tracker add 12 cycles on top, from a sample at
``adc_i`` and ``adc_q`` to the same sample at the acquisition unit's input,
7 registers in the front end and 5 in the tracker. No setting changes the
registers on that path, and the realigner holds no samples before lock, so the
figure holds through the whole search.

References
----------

The two-step carrier-offset estimation and the binary-search arctangent follow
section 2.3.2 of "A Dynamic Phase-Frequency Recovery Method for Wireless Body
Area Network" (NCTU master's thesis, 2007). The energy search over sampling
phase, used here for sub-chip first-path interpolation, follows its section
3.3, and the least-squares fit of phase against symbol index and the feedback
of the frequency estimate to the clock follow its section 3.4. The key
derivation follows NIST SP 800-108 and the message tag NIST SP 800-38B.
