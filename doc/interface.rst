Nopal-UWB interface
===================

This manual gives what can be seen at the ports of ``npl_top``: the signals,
the register map, the table and record formats, the resets, and the outcome of
every case where two requests meet on one address or resource. Numbers are
decimal unless written in hexadecimal with a 0x prefix. Bit fields are written
[msb:lsb].

Ports
-----

Every input is sampled on the rising edge of ``clk`` and every output changes
only after it. ``prdata``, ``pready`` and ``pslverr`` are valid in the access
phase of an APB transfer.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 62.4 MHz clock, the only clock
   * - ``rst_n``
     - in
     - 1
     - hardware reset, active low, asynchronous assertion, release
       synchronized inside
   * - ``adc_i``, ``adc_q``
     - in
     - 8 ADC_WIDTH
     - converter samples, two's complement. In the cycle where
       ``sfd_systime`` is X, lane j (bits ``[j*ADC_WIDTH +: ADC_WIDTH]``) is
       the sample taken at X + 128 j ticks
   * - ``rx_en``
     - out
     - 1
     - receiver enable to the analog part, high while a receive window is
       open (``rrc_rx_on``)
   * - ``rx_gain``
     - out
     - 6
     - gain code to the analog part, held from acquisition to the end of the
       frame
   * - ``tx_chip``
     - out
     - 16
     - 8 ternary chips, lane j at ``[2*j +: 2]`` sent at X + 128 j ticks in
       the cycle where ``sfd_systime`` is X. 2'b00 is no pulse, 2'b01 is +1,
       2'b11 is -1. Zero whenever ``tx_active`` is low
   * - ``tx_active``
     - out
     - 1
     - high from the first to the last chip of a frame
   * - ``xtal_trim``
     - out
     - 8
     - crystal-trim code, 128 (the reset TRIM_VALUE) after a hardware reset,
       changes only between exchanges
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 16
     - APB byte address, bits [1:0] ignored
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data, valid with ``pready`` in the access phase
   * - ``pready``
     - out
     - 1
     - high in the first access cycle for every access except a CIR read,
       which is extended by at most 8 cycles
   * - ``pslverr``
     - out
     - 1
     - transfer error, valid with ``pready``
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of IRQ_STATUS AND IRQ_MASK

The APB slave takes no byte strobes and no protection bits. A write that ends
with PSLVERR has no effect, and a read that ends with PSLVERR returns zero. A
register read returns the register as it was in the setup cycle of the
transfer, TIME_LO included.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Region
     - Access
   * - 0x0000 to 0x002C
     - global registers
     - see below
   * - 0x0100 + 0x40 u + 4 w
     - config word w (0 to 7) of unit u
     - read/write
   * - 0x0120 + 0x40 u + 4 w
     - status word w (0 to 3) of unit u
     - read only
   * - 0x0400 + 0x20 s + 4 w
     - session table, word w (0 to 7) of session s
     - read/write
   * - 0x0600 + 4 i
     - root key word i (0 to 3)
     - write only
   * - 0x0800 + 4 w
     - transmit buffer, word w (0 to 31)
     - read/write
   * - 0x0C00 + 4 w
     - code table, words 0 to 7
     - read/write
   * - 0x0C40
     - SFD table
     - read/write
   * - 0x0C80 + 4 w
     - STS bit-map table, words 0 to 27
     - read/write
   * - 0x4000 + 4 t
     - preamble CIR bank, tap t
     - read only
   * - 0x5000 + 4 t
     - STS CIR bank, tap t
     - read only

Any other address, a session s of SESSIONS or more, a tap t of CIR_TAPS or
more, and a write to a read-only location end with PSLVERR. Reads of CTRL and
of the root key return zero.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x0000
     - ID
     - RO
     - 0x4E504C31
     - block identifier ("NPL1")
   * - 0x0004
     - PARAM
     - RO
     - build
     - [3:0] SESSIONS, [14:4] CIR_TAPS, [19:16] ADC_WIDTH
   * - 0x0008
     - CTRL
     - WO
     - 0
     - writing 1 to bit n issues command n for one cycle (table below).
       Reads return zero
   * - 0x000C
     - STATUS
     - RO, W1C
     - 0x10
     - [0] SRST soft reset in progress, [1] BUSY radio operation armed,
       [2] ZEROIZE zeroization in progress, [3] OVERRUN sticky, cleared by
       writing 1, [4] EMPTY result FIFO empty, [5] LOCK configuration locked
       (Configuration lock)
   * - 0x0010
     - IRQ_STATUS
     - RW1C
     - 0
     - interrupt events (table below)
   * - 0x0014
     - IRQ_MASK
     - RW
     - 0
     - one enable per IRQ_STATUS bit
   * - 0x0018
     - TIME_LO
     - RO
     - 0
     - system time [31:0]. A read latches [39:32] into TIME_HI
   * - 0x001C
     - TIME_HI
     - RO
     - 0
     - [7:0] system time [39:32] latched by the last TIME_LO read
   * - 0x0020
     - FIFO_DATA
     - RO
     - 0
     - pops one word of the result FIFO
   * - 0x0024
     - FIFO_LEVEL
     - RO
     - 0x02000000
     - [9:0] words held, [25:16] words free (512 less held less reserved)
   * - 0x0028
     - OVERRUN
     - RW
     - 0
     - count of operations not armed for lack of FIFO room, saturating at
       2^32 - 1. Any write clears it
   * - 0x002C
     - CIR_EXP
     - RO
     - 0
     - [3:0] exponent of the preamble bank, [7:4] exponent of the STS bank

.. list-table::
   :header-rows: 1

   * - CTRL bit
     - Command
     - Effect
   * - 0
     - SRST
     - soft reset, ``hif_srst`` high for 16 cycles
   * - 1
     - ABORT
     - stop the radio and end the armed operation
   * - 2
     - ZEROIZE
     - clear every key and abort the armed operation
   * - 3
     - TX_ARM
     - arm a transmission from the rrc config words
   * - 4
     - RX_ARM
     - arm a receive from the rrc config words
   * - 5
     - KDF
     - start a derivation from the key config words
   * - 6
     - TRIM_LOAD
     - load the crystal trim, held while an exchange is in progress
   * - 7
     - SESS_START
     - start the enabled sessions of the session table

Several bits may be set in one write. SRST, ABORT and ZEROIZE take effect
before TX_ARM and RX_ARM of the same write, so such arms are refused.

.. list-table::
   :header-rows: 1

   * - IRQ bit
     - Name
     - Set by
   * - 0
     - RECORD
     - a record completed in the FIFO
   * - 1
     - OVERRUN
     - an operation not armed for lack of FIFO room
   * - 2
     - TX_DONE
     - the end of a transmit operation (any status)
   * - 3
     - RX_DONE
     - the end of a receive operation (any status)
   * - 4
     - KEY_DONE
     - a derivation completed
   * - 5
     - KEY_ERR
     - a derivation refused or aborted
   * - 6
     - CLIP
     - converter clipping
   * - 7
     - SRST_DONE
     - the end of a soft reset

Frame-format block
~~~~~~~~~~~~~~~~~~

The frame-format block is unit 11 (0x03C0). It has config words only, and its
status words read as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [6:0]
     - K
     - 127
     - code length, 31 or 127
   * - 0
     - [10:8]
     - LLOG2
     - 2
     - log2 of the chip spacing L
   * - 0
     - [23:16]
     - NPRE
     - 64
     - preamble symbols
   * - 0
     - [28:24]
     - NSFD
     - 8
     - SFD symbols, 8 or 16
   * - 1
     - [6:0]
     - NSTS
     - 16
     - STS symbols, 0 to 127, 0 for a frame without STS
   * - 2
     - [15:0]
     - RATIO
     - 5041
     - chip rate over carrier frequency, unsigned, 16 fractional bits

Unit register blocks
~~~~~~~~~~~~~~~~~~~~

Every unit u has eight read/write config words at 0x0100 + 0x40 u and four
read-only status words at 0x0120 + 0x40 u. Unused bits read as zero.

.. list-table::
   :header-rows: 1

   * - u
     - Unit
     - Config base
     - Status base
   * - 0
     - fe
     - 0x0100
     - 0x0120
   * - 1
     - trk
     - 0x0140
     - 0x0160
   * - 2
     - acq
     - 0x0180
     - 0x01A0
   * - 3
     - cir
     - 0x01C0
     - 0x01E0
   * - 4
     - sfd
     - 0x0200
     - 0x0220
   * - 5
     - fp
     - 0x0240
     - 0x0260
   * - 6
     - sts
     - 0x0280
     - 0x02A0
   * - 7
     - pay
     - 0x02C0
     - 0x02E0
   * - 8
     - tx
     - 0x0300
     - 0x0320
   * - 9
     - rrc
     - 0x0340
     - 0x0360
   * - 10
     - key
     - 0x0380
     - 0x03A0
   * - 11
     - frm
     - 0x03C0
     - none

Front end block (unit 0)
""""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [0]
     - DC_EN
     - 1
     - DC removal on
   * - 0
     - [1]
     - NOTCH_EN
     - 0
     - tone canceller on
   * - 0
     - [2]
     - AGC_EN
     - 0
     - gain-code loop on
   * - 0
     - [7:4]
     - DC_BLOCK
     - 4
     - log2 of the DC averaging block, cycles
   * - 0
     - [11:8]
     - DC_LEAK
     - 3
     - right shift of the DC level update
   * - 0
     - [15:12]
     - NOTCH_BLOCK
     - 4
     - log2 of the canceller update block, cycles
   * - 0
     - [19:16]
     - NOTCH_MU
     - 1
     - extra right shift of the amplitude (LMS) step
   * - 0
     - [24:20]
     - NOTCH_KF
     - 7
     - right shift of the frequency-loop step, rounded to nearest with halves
       up, 0 to 17
   * - 0
     - [31:26]
     - NOTCH_MIN
     - 24
     - smallest error magnitude, as a bit position, at which the frequency
       loop steps
   * - 1
     - [19:0]
     - NOTCH_FREQ
     - 0
     - canceller start frequency, 2^-20 turn per sample
   * - 2
     - [3:0]
     - CLIP_WIN
     - 8
     - log2 of the clipping window, cycles
   * - 2
     - [31:16]
     - CLIP_THR
     - 8
     - clipped samples in a window above which a clip event is raised
   * - 3
     - [15:0]
     - PWR_HIGH
     - 1024
     - mean power per complex sample above which the gain code steps down.
       The power of PWR_HIGH, PWR_LOW and status word 1 is that of a sample
       taken as an 8-bit value (the sample shifted left by 8 - ADC_WIDTH), so
       at ADC_WIDTH 6 a power of one converter LSB squared reads 16
   * - 3
     - [31:16]
     - PWR_LOW
     - 256
     - mean power per complex sample below which the gain code steps up
   * - 4
     - [5:0]
     - GAIN_INIT
     - 32
     - gain code after reset and soft reset
   * - 4
     - [13:8]
     - GAIN_MIN
     - 0
     - lowest gain code
   * - 4
     - [21:16]
     - GAIN_MAX
     - 63
     - highest gain code
   * - 4
     - [27:24]
     - AGC_WIN
     - 10
     - log2 of the power window of the gain loop, cycles

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [15:0], [31:16]
     - clipped samples in the last window, windows over CLIP_THR (saturating)
   * - 1
     - [5:0], [31:16]
     - gain code, mean power of the last gain window
   * - 2
     - [15:0], [31:16]
     - DC level of I and of Q in the 10-bit sample word that the tracker
       takes (the sample shifted left by 10 - ADC_WIDTH), signed, 4
       fractional bits
   * - 3
     - [19:0], [31:24]
     - canceller frequency, canceller amplitude

Tracker block (unit 1)
""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [7:0]
     - FIT_MIN
     - 40
     - fitted z_k that make a full fit (``trk_ppm_full``, record flag
       FIT_FULL, automatic trim)
   * - 0
     - [16]
     - FINE_D8
     - 0
     - fine estimator spacing D, 0 for 4 symbols (2 at P = 992 and 1016)
       and 1 for 8. A write of 1 is refused (Configuration lock)
   * - 0
     - [19:18]
     - FINE_PAIRS
     - 2
     - log2 of the z_k pairs averaged by the fine estimator after a
       detection that is not strong. 0 takes the single lock phase, meant
       for short preambles
   * - 0
     - [23:20]
     - ZK_SKIP
     - 2
     - z_k dropped after an oscillator change before the fine estimate
   * - 0
     - [27:24]
     - LEAD
     - 1
     - symbols past the last fitted z_k at which the fitted phase is
       extrapolated
   * - 0
     - [28]
     - LS_EN
     - 1
     - the least-squares fit's frequency is the clock-offset estimate
       (``trk_ppm``, PPM_SRC FIT, automatic trim). The NCO takes the fit's
       corrections whatever LS_EN
   * - 0
     - [29]
     - SLIP_EN
     - 1
     - sample slips on
   * - 1
     - [23:0]
     - FREQ_INIT
     - 0
     - oscillator frequency outside a frame, 2^-32 turn per sample
   * - 2
     - [7:0]
     - TRIM_VALUE
     - 128
     - crystal-trim code loaded by TRIM_LOAD, clamped to [TRIM_MIN,
       TRIM_MAX]
   * - 2
     - [15:8]
     - TRIM_MIN
     - 0
     - lowest trim code
   * - 2
     - [23:16]
     - TRIM_MAX
     - 255
     - highest trim code
   * - 2
     - [24]
     - TRIM_AUTO
     - 0
     - trim stepped from the full-fit estimate of a frame that the round
       controller marks on ``rrc_trim_take``
   * - 3
     - [15:0]
     - TRIM_GAIN
     - 0
     - trim codes per ppm, signed, 2^-8 code per ppm
   * - 3
     - [23:16]
     - TRIM_STEP
     - 8
     - largest trim step of one update, in codes

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [15:0]
     - clock offset estimate (``trk_ppm``), signed, 2^-8 ppm, positive when
       the far end's clock is faster than this block's (+40 ppm reads 10,240)
   * - 0
     - [16], [17], [18], [19], [23:20], [31:24]
     - locked, lock phase done (by the fine estimate or at the deadline),
       realigner overflow, z_k missed, timing corrections applied since the
       last coarse step (saturating at 15), slips
   * - 1
     - [31:0]
     - oscillator frequency, signed, 2^-32 turn per sample
   * - 2
     - [31:0]
     - fitted phase slope
   * - 3
     - [8:0], [15:9], [23:16], [31:24]
     - fitted z_k, samples held in the realigner, crystal-trim code, last
       timing correction (signed, 2^-6 sample, rounded down)

The grid places the code boundary on a peak tap that the tracker derives
from the frame format, and the SFD unit delays slips by a derived SLIP_DELAY
(design manual, Peak tap and slip delay). Both are taken while the receiver
is idle, so a frame-format write during a receive takes effect at the next
arm. Neither has a register field.

A trim change, from TRIM_LOAD or from the automatic update, waits for the end
of the frame being received. The update rule, its limits and its convergence
are given in the design manual (Crystal trim).

Acquisition block (unit 2)
""""""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [2:0]
     - WIN
     - 2
     - taps in the sliding window of the first search stage, 1 to 4 (0 is
       taken as 1, more than 4 as 4)
   * - 0
     - [7:4]
     - QSHIFT
     - 10
     - right shift of a whole-symbol value of the length-127 code before it
       is quantized into the history, one less for its half codes and two
       less for the length-31 code, clipped at 0, taken when a search starts
   * - 0
     - [12:8]
     - NMIN
     - 8
     - stored symbols before the second stage tests a candidate
   * - 0
     - [25:16]
     - DTHR
     - 360
     - second-stage threshold over the expected noise energy of a bin, 4
       fractional bits
   * - 1
     - [27:0]
     - CTHR
     - 0
     - first-stage threshold on the window magnitude

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [9:0], [20:16], [28:24]
     - detected code boundary tap, DFT bin, stored symbols
   * - 1
     - [31:0]
     - best second-stage energy, 32 most significant bits
   * - 2
     - [19:0]
     - noise-floor sum
   * - 3
     - [15:0], [31]
     - second-stage evaluations, STS coefficients late (sticky)

CIR block (unit 3)
""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [3:0]
     - LEAK
     - 3
     - leak m of the differential sum, D = D - D/2^m + product
   * - 0
     - [11:8]
     - SEG_SHIFT
     - 2
     - right shift of a segment value before the differential product
   * - 0
     - [20:16]
     - PROD_SHIFT
     - 12
     - right shift of the differential product before it is added to D

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [7:0], [15:8]
     - symbols accumulated in the preamble bank, in the STS bank
   * - 0
     - [19:16], [23:20]
     - exponent of the preamble bank, of the STS bank
   * - 1
     - [15:0], [31:16]
     - saturated accumulator taps, saturated D values (saturating counts)

SFD block (unit 4)
""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [18:16]
     - ZK_WIN
     - 2
     - taps from the peak tap summed into the symbol value z_k, 2 to 4. A
       write of another value is refused (Configuration lock)
   * - 0
     - [27:24]
     - ACC_SKIP
     - 2
     - symbols after lock that are classified but not accumulated
   * - 1
     - [7:0]
     - TIMEOUT
     - 128
     - symbols in ACCUM without an SFD match before SFD_TIMEOUT
   * - 1
     - [11:8]
     - ZERO_SHIFT
     - 2
     - a symbol whose energy is below the running mean shifted right by this
       is classified 0
   * - 1
     - [13:12]
     - MAX_ERR
     - 0
     - SFD symbols that may differ from the pattern in a match by counting
   * - 1
     - [19:16]
     - SOFT_K
     - 12
     - SFD match by distance: the squared distance of the last N_sfd symbols
       from the pattern at most SOFT_K N_sfd / 32 times the reference energy
       (4 to 15, 0 turns the test off)
   * - 2
     - [19:0]
     - RX_LAT
     - 16384
     - receive datapath latency in ticks, subtracted from the timestamp
   * - 3
     - [15:0]
     - ANT_DELAY
     - 0
     - receive antenna delay in ticks

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [2:0], [7:4]
     - receive phase, status of the last reception
   * - 0
     - [15:8], [23:16], [31:24]
     - committed symbols, slip sum, accumulated symbols
   * - 1, 2
     - [31:0], [7:0]
     - last receive timestamp
   * - 3
     - [7:0], [15:8], [23:16]
     - symbols classified +1, -1 and 0 in the last reception

First-path block (unit 5)
"""""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [9:0]
     - NOISE_START
     - 256
     - first tap of the noise window
   * - 0
     - [15:12]
     - NOISE_LOG2
     - 8
     - log2 of the noise window length in taps, at most log2 of CIR_TAPS
   * - 0
     - [23:16]
     - WIN
     - 32
     - leading-edge window W in taps before the peak
   * - 0
     - [31:24]
     - PRESENT
     - 240
     - STS presence factor C, the least STS power over its residue floor at
       the reported first path and at the STS peak, 4 fractional bits
   * - 1
     - [7:0]
     - NF
     - 128
     - noise factor of the preamble bank, 4 fractional bits
   * - 1
     - [15:8]
     - PF
     - 13
     - peak factor of the preamble bank, 8 fractional bits
   * - 1
     - [23:16]
     - NF_STS
     - 96
     - noise factor of the STS bank's own search, over the residue floors,
       4 fractional bits
   * - 1
     - [31:24]
     - PF_STS
     - 13
     - peak factor of the STS bank's own search, 8 fractional bits
   * - 2
     - [7:0]
     - MP_FRAC
     - 64
     - multipath flag threshold as a fraction of the peak power, 8 fractional
       bits
   * - 2
     - [12:8]
     - MP_WIN
     - 31
     - last tap after the first path searched for a multipath component,
       the search starting two taps after the first path
   * - 2
     - [20:16]
     - NLOS_DB
     - 6
     - NLOS flag when the first path is more than this many dB under the peak
   * - 2
     - [31:24]
     - NF_JOINT
     - 208
     - threshold of the joint statistic, the sum of both banks' powers over
       their floors, 4 fractional bits
   * - 3
     - [4:0]
     - RAKE_N
     - 8
     - rake fingers, at most 16
   * - 3
     - [13:8]
     - RAKE_WIN
     - 32
     - taps from the first path in which fingers are chosen
   * - 3
     - [20:16]
     - FALLBACK
     - 3
     - largest amount in dB by which the STS bank's peak-to-noise may lie
       under the preamble bank's for the joint search, else the STS run
       takes the preamble run's first path

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [9:0], [16:10], [17]
     - first-path tap, fraction, bank of the last run
   * - 0
     - [18], [19], [24:20]
     - multipath flag, NLOS flag, rake fingers
   * - 1
     - [9:0]
     - peak tap
   * - 1
     - [19:10], [21:20], [22], [23]
     - STS bank's own first-path tap, shift d (two's complement), joint
       search used, presence test passed, of the last STS run
   * - 1
     - [24]
     - STS peak under PRESENT (weak flag) of the last STS run
   * - 2
     - [15:0], [31:16]
     - cycles of the last run, runs

STS block (unit 6)
""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [15:0]
     - DELTA_MAX
     - 256
     - largest STS minus preamble first-path time that passes, ticks
   * - 0
     - [19:16]
     - R
     - 2
     - power-ratio margin of the STS check, as 2^-R

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [0], [1], [2], [3]
     - busy, transmit direction, key error, coefficients late
   * - 0
     - [4], [5], [6], [7]
     - check done, STS_FAIL, failed on delta, failed on power ratio
   * - 0
     - [8], [9], [10], [11]
     - stale AES block dropped, request sequence bit, STS result without a
       preamble result, failed on presence
   * - 0
     - [12]
     - outcome UNVERIFIED
   * - 1
     - [15:0]
     - STS minus preamble first-path time, signed ticks
   * - 2
     - [31:0]
     - counter of the next AES request

The flags of status word 0 are sticky and cleared by the next
``rrc_sts_arm``. An operation that ends on a key error or ZEROIZE withdraws
its coefficients before the matched filter leaves STS mode. A take in those
cycles sets neither this coefficients-late flag nor the one of the
acquisition block.

Payload codec block (unit 7)
""""""""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [6:0]
     - TXLEN
     - 0
     - payload length of the next transmission in bytes
   * - 1
     - [4:0]
     - SHIFT
     - 16
     - right shift of the rake sum before the soft bit is clipped
   * - 1
     - [8]
     - TRACK
     - 1
     - rake follows the sampling phase of the data (sampled when a frame
       enters the STS phase)
   * - 1
     - [16:9]
     - KP
     - 64
     - proportional gain of the rake's carrier phase loop, 0 turns the loop
       and its start from the STS off (sampled when a frame enters DATA)
   * - 1
     - [24:17]
     - KI
     - 64
     - integral gain of the rake's carrier phase loop (sampled when a frame
       enters DATA)

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [0], [1], [2], [3]
     - encoder busy, decoder busy, PHR check passed, CRC passed
   * - 0
     - [4]
     - STS_START: the data loop of the last frame started from the phase
       measured on its STS
   * - 0
     - [14:8], [31:16]
     - received payload length, received PHR
   * - 1
     - [15:0], [31:16]
     - decoded frames, CRC failures
   * - 2
     - [15:0]
     - PHR failures

Transmitter block (unit 8)
""""""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [15:0]
     - ANT_DELAY
     - 0
     - transmit antenna delay in ticks
   * - 1
     - [9:0]
     - MARGIN
     - 48
     - setup margin of a delayed transmission in cycles, values below 10
       act as 10

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [0], [1], [2], [3]
     - busy, sending, TX_LATE, STS pulses late
   * - 0
     - [4], [5], [6], [7], [10:8]
     - payload bits late, armed while busy, aborted, CFG_ERR, chip offset of
       the RMARKER within its cycle
   * - 1, 2
     - [31:0], [7:0]
     - transmit timestamp
   * - 3
     - [29:0]
     - cycle in which the chip generator started the last frame,
       ceil((NPRE + NSFD) K L / 8) + 3 cycles before the cycle of its RMARKER

The flags of status word 0 are sticky and cleared by the next arm.

The transmitter decides an arm from two cycles of the system time (bits
[39:10]): C_arm, the cycle in which ``rrc_tx_arm`` is high, and C_first, the
cycle in which ``tx_chip`` carries the first chip of the frame (the first cycle
with ``tx_active`` high). For a delayed transmission let C_rm and o be the
cycle and chip (TX_TIME bits [39:10] and [9:7]) of the RMARKER, and P =
(NPRE + NSFD) K L the chips before it. The first chip is chip 8 C_rm + o - P,
and C_first is that chip divided by 8, rounded down. E = (C_rm - C_arm) mod
2^30 is how far ahead the programmed time lies. The first row that applies
decides, and an arm that ends with ``tx_late`` sends nothing.

.. list-table::
   :header-rows: 1

   * - Condition
     - End
   * - LLOG2 outside 2 to 5, K L/4 outside 1 to 254, NSFD above 16, or
       NPRE + NSFD zero
     - ``tx_late``, CFG_ERR
   * - delayed, E from 2^29 to 2^30 - 2^20 - 1
     - ``tx_late``, CFG_ERR
   * - delayed, E of 2^30 - 2^20 or more (the time is past)
     - ``tx_late``, TX_LATE
   * - delayed, C_first - C_arm below MARGIN, taken as a signed number
       (E less the cycles from C_first to C_rm)
     - ``tx_late``, TX_LATE
   * - delayed, otherwise
     - the frame is sent with its RMARKER on chip 8 C_rm + o
   * - immediate
     - the frame is sent with o = 0 and C_first = C_arm + 10, or later (see
       below)

These rows are decided within six cycles of C_arm. The chip generator starts three
cycles before the first output cycle, which is C_first or, when the frame
starts on lane 4 of the generator and o is 4 to 7, C_first - 1. In that cycle
the STS unit must hold the blocks that start its STS (``sts_tx_primed``), unless
NSTS is zero. If it has seen a key error (``sts_tx_key_err``) the arm ends with
``tx_late`` and KEY_NOT_READY. If it is not primed, a delayed arm ends with
``tx_late`` and TX_LATE, and an immediate one moves its start, C_first and its
RMARKER time one cycle later and checks again.

Round controller block (unit 9)
"""""""""""""""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [2:0]
     - SESS
     - 0
     - session of a host-armed operation
   * - 0
     - [8]
     - TX_IMM
     - 0
     - transmit at once instead of at TX_TIME
   * - 0
     - [9]
     - RX_IMM
     - 0
     - open the receive window at once instead of at RX_TIME
   * - 1, 2
     - [31:0], [7:0]
     - TX_TIME
     - 0
     - RMARKER time of a delayed transmission, ticks
   * - 3, 4
     - [31:0], [7:0]
     - RX_TIME
     - 0
     - start of the receive window, ticks (the window opens in the first
       cycle whose system time is at or after it)
   * - 5
     - [31:0]
     - RX_TIMEOUT
     - 0
     - length of the receive window in cycles, 0 is taken as 1
   * - 6
     - [31:0]
     - STS_CTR
     - 0
     - lower STS counter of the operation's first AES block
   * - 7
     - [2:0]
     - ABORT_SESS
     - 0
     - session stopped by ABORT when ABORT_ONE is set
   * - 7
     - [8]
     - ABORT_ONE
     - 0
     - ABORT stops only session ABORT_SESS

The RX_TIME comparison is made on the difference RX_TIME - system time taken
modulo 2^40. A difference of 2^39 or more counts as past, and the window then
opens as early as it can (four cycles after the command).

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Field
     - Content
   * - 0
     - [2:0]
     - STATE
     - sequencer state: 0 idle, 1 transmit, 2 receive wait, 3 receive
       window, 4 frame, 5 record, 6 key check, 7 waiting for the exchange
       to decide on a RANGE record
   * - 0
     - [4]
     - BUSY
     - an operation is armed
   * - 0
     - [5]
     - RX_ON
     - receive window open
   * - 0
     - [11:8]
     - LAST_STATUS
     - status of the last record written
   * - 0
     - [15:12]
     - LAST_TYPE
     - type of the last record written
   * - 0
     - [23:16]
     - RSV
     - FIFO words reserved at the arm of the operation in flight, zero when
       idle
   * - 1
     - [15:0]
     - REFUSED
     - host arms refused, saturating. An arm is refused when an operation is
       armed, a soft reset is in progress, or an SRST, ABORT or ZEROIZE comes
       in the same write, and an RX_ARM also when a TX_ARM comes in the same
       write
   * - 1
     - [31:16]
     - NO_ROOM
     - arms refused for lack of FIFO room, saturating
   * - 2
     - [31:0]
     - RECORDS
     - records written, wrapping
   * - 3
     - [15:0]
     - ABORTS
     - operations ended as ABORTED, saturating

Key block (unit 10)
"""""""""""""""""""

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Reset
     - Content
   * - 0
     - [2:0]
     - SESS
     - 0
     - session of the KDF command
   * - 0
     - [8]
     - OP
     - 0
     - 0 derive the pending key set, 1 raise the counter floor
   * - 1
     - [31:0]
     - EPOCH
     - 0
     - key epoch of the derivation
   * - 2
     - [31:0]
     - FLOOR
     - 0
     - counter floor for OP 1
   * - 3
     - [31:0]
     - ACT_BLOCK
     - 0
     - block index from which a derived set is used by scheduled operations

.. list-table::
   :header-rows: 1

   * - Status word
     - Bits
     - Content
   * - 0
     - [0], [1], [2], [3], [4]
     - derivation busy, last command done, last command failed,
       zeroizing, root key loaded
   * - 0
     - [11:8], [18:16]
     - error cause (table below) of the last failed command or refused
       request, kept after a command that succeeds, and session of the last
       command
   * - 1
     - [7:0], [15:8], [23:16]
     - per session: keys ready, pending set valid, active set valid
   * - 2
     - [7:0]
     - per session: counter exhausted
   * - 3
     - [15:0], [31:16]
     - refused STS requests, refused round controller requests

.. list-table::
   :header-rows: 1

   * - Cause
     - Meaning
   * - 1
     - (session, epoch) pair already used under this root key
   * - 2
     - derivation already running
   * - 3
     - no root key loaded
   * - 4
     - session index out of range
   * - 5
     - zeroized
   * - 6
     - root key written during the derivation
   * - 7
     - floor command for a session without an active set
   * - 8
     - STS request for a session without keys
   * - 9
     - STS request whose counter is not above the floor
   * - 10
     - round controller request for a session without keys

Session table
~~~~~~~~~~~~~

Each session s has eight words at 0x0400 + 0x20 s. They are read by the
scheduler of the round controller.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Content
   * - 0
     - [0]
     - ENABLE
     - the session runs after SESS_START
   * - 0
     - [1]
     - ROLE
     - 0 initiator, 1 responder
   * - 0
     - [2]
     - HOP
     - hopping mode
   * - 0
     - [3]
     - CONT
     - contention phase in every round
   * - 0
     - [4]
     - REPORT
     - the responder sends REPORT
   * - 0
     - [11:8]
     - RETRY
     - retry limit
   * - 0
     - [20:16]
     - DRIFT
     - drift shift for window widening (13 for 122 ppm)
   * - 0
     - [31:24]
     - ID
     - session identifier used by the KDF and in message headers
   * - 1, 2
     - [31:0], [7:0]
     - BLK_START
     - start time of block 0, ticks
   * - 2
     - [12:8]
     - ROUNDS
     - rounds per block, 1 to 31
   * - 2
     - [19:16]
     - SLOTS
     - slots per round, 1 to 15
   * - 2
     - [27:24]
     - CSLOTS
     - contention slots per round, 0 to 15
   * - 3
     - [31:0]
     - BLK_LEN
     - block length in cycles
   * - 4
     - [23:0]
     - SLOT_LEN
     - slot length in cycles
   * - 5
     - [31:0]
     - REPLY
     - RMARKER offset within a slot, ticks
   * - 6
     - [31:0]
     - RESP_ID
     - responder identifier, in contention draws and in RESP and FINAL
   * - 7
     - [15:0]
     - WIN_MARGIN
     - receive window margin M, cycles
   * - 7
     - [31:16]
     - BLK_INDEX
     - index of the block that starts at BLK_START

All words reset to zero.

Root key and transmit buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The root key is written as four words, word 0 holding key bytes 0 to 3 with
byte 0 in bits [31:24]. A write of any word unloads the key: "root key loaded"
(key status word 0) clears, and a KDF fails with cause 3 until all four words
have been written again. The bit sets in the second cycle after the access
cycle of the fourth write, and a KDF command written after that write uses the
new key. The transmit buffer holds the payload of the next transmission, byte
4 w + b in bits [8 b + 7 : 8 b] of word w. The payload length is the TXLEN
field of the payload codec block.

Tables
~~~~~~

The tables are bit vectors packed into consecutive words, bit 32 w + k of the
vector being bit k of word w.

.. list-table::
   :header-rows: 1

   * - Table
     - Vector
     - Entry i
     - Reset
   * - code
     - 254 bits, words 0 to 7
     - ternary chip i at bits [2 i + 1 : 2 i], i = 0 to 126, only the first K
       used
     - the default m-sequence
   * - SFD
     - 32 bits, word 0
     - ternary multiplier of SFD symbol i at [2 i + 1 : 2 i], i = 0 to 15,
       entry 0 sent first
     - 0x0000C1C4
   * - STS bit map
     - 896 bits, words 0 to 27
     - map[i] at [7 i + 6 : 7 i], i = 0 to 127 (entries straddle word
       boundaries)
     - map[i] = i

Ternary entries are 2'b00 for 0, 2'b01 for +1 and 2'b11 for -1. The value
2'b10 is taken as 0.

The default code is the m-sequence of x^7 + x^6 + 1. A 7-bit state starts at
all ones, and each step outputs state[6] and shifts left with
state[6] xor state[5] entering at bit 0. An output bit 0 gives chip +1 and a 1
gives chip -1, chip 0 first. The default SFD pattern is 0, +1, 0, -1, +1, 0,
0, -1 for entries 0 to 7, and entries 8 to 15 are zero.

CIR readback
~~~~~~~~~~~~

Tap t of a bank reads as I in bits [15:0] and Q in bits [31:16], two's
complement. The tap value is the word times 2 to the power of the bank's
exponent in CIR_EXP.

Configuration lock
~~~~~~~~~~~~~~~~~~

The settings that fix the frame and its timing are locked while the round
controller uses them. A write to a locked location while the lock is set ends
with PSLVERR and changes nothing, so a read afterwards returns the value from
before the write. Reads are not affected.

.. list-table::
   :header-rows: 1

   * - Locked location
     - Address
   * - code table
     - 0x0C00 to 0x0C1C
   * - SFD table
     - 0x0C40
   * - STS bit-map table
     - 0x0C80 to 0x0CEC
   * - frame-format block, config words 0 to 7
     - 0x03C0 to 0x03DC
   * - tracker config words 0 and 1 (estimator settings and FREQ_INIT)
     - 0x0140, 0x0144
   * - SFD config word 0 (ZK_WIN and ACC_SKIP)
     - 0x0200

The lock is set while a radio operation is armed (STATUS.BUSY) or any session
runs, and STATUS.LOCK shows it. A session runs from the SESS_START that starts
it until an ABORT or ZEROIZE stops it, or until the ERR record of its refusal
has been written. The transmit buffer is refused only while an operation is
armed, because scheduled messages do not use it. Tracker words 2 and 3 (the
crystal trim) and SFD words 1 to 3 (ANT_DELAY among them) stay writable while
sessions run.

A write is refused when the lock is set in its access cycle, the cycle in
which PREADY is high. A command takes effect in the cycle after the access
of its CTRL write, and the lock follows one cycle later, which is the earliest
access cycle of the next transfer. So a write that follows a TX_ARM, RX_ARM or
SESS_START that is accepted is always refused. A write that follows an ABORT
or ZEROIZE that stops the last session is taken when no operation is armed in
the cycle in which the command takes effect. A scheduled operation handed to
the sequencer in that cycle is armed first (Where requests meet), and the lock
then holds until its ABORTED record has been written. An arm that is refused,
or a SESS_START with no enabled session, sets no lock. With no session
running, the lock clears with STATUS.BUSY, in the cycle in which the last word
of the operation's last record is pushed. A soft reset ends the
armed operation and leaves the sessions running, so the lock stays set while
any of them runs. A read of STATUS therefore shows the lock one cycle before
the access cycle in which a write at that place would be decided. The lock
does not depend on STATUS.ZEROIZE.

Some values cannot work and are refused whenever they are written, locked or
not, with PSLVERR and no change to any field of the word.

.. list-table::
   :header-rows: 1

   * - Field
     - Refused
     - Reason
   * - FINE_D8 (tracker word 0)
     - 1
     - With D = 8 the fine estimate is unambiguous over only +-9.5 ppm at
       P = 508 and +-4.7 ppm at P = 1016, and a coarse error of 11 ppm has
       been seen at high SNR near 80 ppm, so the fine estimate would be a
       whole turn off on such frames. D = 4 reaches +-18.9 ppm at P = 508.
   * - ZK_WIN (SFD word 0)
     - 0, 1, 5, 6, 7
     - A window of 0 taps gives no symbol value. A window of 1 tap has no
       halves, so the sample-timing loop corrects nothing and frames at
       +40 against -40 ppm are lost. Windows over 4 taps are
       wider than the acquisition window (WIN, at most 4) and have no stated
       timing gain.

The SFD table is checked at every arm and at SESS_START instead, because its
last entry depends on N_sfd. N_sfd must be 8 or 16, and entry N_sfd - 1 must
be -1. The last SFD symbol is classified 4 cycles before the distance match is
decided, so an entry of +1 is committed to the preamble CIR, and an entry of 0
is committed whenever noise classifies it +1. A symbol of -1 is never
committed. The table and N_sfd are taken as last written before the command,
and the lock holds them until the operation ends or the sessions stop.

An arm, host or scheduled, that fails the check is neither sent nor received.
The arm first reserves its FIFO words, and one that finds too few ends as an
overrun with no record before the table is looked at. Otherwise it ends in a
record of its own type (RX or TX) with status CFG_ERR and LEN 0, in the cycle
in which a KEY_NOT_READY record would start, and releases the unused reserved
words in the cycle after that word like every record. The table is checked
before the key, so CFG_ERR wins over KEY_NOT_READY. A SESS_START that finds
the check failing refuses every session that it starts, each with one ERR
record of status CFG_ERR, as for the other SESS_START checks. The reset table
passes the check at the reset N_sfd.

Result records
--------------

The round controller writes records into the 512-word result FIFO. A record is
a header word followed by LEN words.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - [31:28]
     - TYPE: 1 RX, 2 TX, 3 RANGE, 4 SKIP, 5 ERR
   * - [27:24]
     - STATUS (table below)
   * - [23:16]
     - session index
   * - [15:8]
     - sequence number, one more than the previous record's, wrapping
   * - [7:0]
     - LEN, words after the header

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Used in
   * - 0
     - OK
     - RX, TX, RANGE
   * - 1
     - NO_FRAME
     - RX, RANGE
   * - 2
     - SFD_TIMEOUT
     - RX, RANGE
   * - 3
     - CRC_ERROR
     - RX, RANGE
   * - 4
     - STS_FAIL
     - RX, RANGE
   * - 5
     - ABORTED
     - RX, TX, RANGE
   * - 6
     - TX_LATE
     - TX
   * - 7
     - KEY_NOT_READY
     - RX, TX, ERR, RANGE
   * - 8
     - SKIPPED
     - SKIP, RANGE
   * - 9
     - PHR_ERROR
     - RX, RANGE
   * - 10
     - TX_UNDERRUN
     - TX
   * - 11
     - CFG_ERR
     - RX, TX, ERR, RANGE
   * - 12
     - AUTH_FAIL
     - RANGE
   * - 13
     - SLOT_MISSED
     - RX, TX, RANGE
   * - 14
     - RETRY_LIMIT
     - RANGE

RX record
~~~~~~~~~

An RX record with status OK, STS_FAIL or CRC_ERROR has the six fixed words
followed by the payload words. PHR_ERROR has the six fixed words only.
NO_FRAME, SFD_TIMEOUT, ABORTED, KEY_NOT_READY and CFG_ERR have LEN 0. The status is
PHR_ERROR if the PHR check failed, else CRC_ERROR if the CRC failed, else
STS_FAIL if the STS check failed, else OK. The flags in word 1 report each
condition on its own. The tag of FINAL and REPORT is checked after the RX
record has been written, so it never changes the RX status. A tag mismatch
gives the RX record of the frame (normally OK) and then a RANGE record with
AUTH_FAIL.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [31:0]
     - receive timestamp [31:0]
   * - 1
     - [7:0]
     - receive timestamp [39:32]
   * - 1
     - [8], [9], [10], [11], [12], [13], [14]
     - flags STS_FAIL, CRC_ERR, NLOS, MPATH, CLIP, PHR_ERR, FIT_FULL
   * - 1
     - [31:16]
     - clock offset estimate (``trk_ppm``, as in tracker status word 0)
   * - 2
     - [9:0], [16:10], [26:17]
     - first-path tap, fraction (signed, 1/128 chip), peak tap
   * - 2
     - [27]
     - FP_JOINT, the timestamp and the first-path fields come from the joint
       search of both banks
   * - 2
     - [29:28]
     - STS_CHK, outcome of the STS check (table below)
   * - 2
     - [31:30]
     - PPM_SRC, source of the clock-offset estimate (table below)
   * - 3
     - [15:0], [31:16]
     - first-path power, peak power
   * - 4
     - [15:0], [31:16]
     - noise floor, STS minus preamble first path (signed ticks)
   * - 5
     - [15:0], [22:16]
     - PHR, payload length in bytes
   * - 6 onward
     - [31:0]
     - payload, ceil(length / 4) words, byte 4 w + b in bits [8 b + 7 : 8 b]
       of word 6 + w

FIT_FULL is set when the clock-offset estimate in [31:16] comes from the
least-squares fit of at least FIT_MIN z_k (tracker register), and clear for
the coarse or fine estimate and for a shorter fit. The round controller takes
``trk_ppm`` and ``trk_ppm_full`` together on every ``trk_ppm_vld`` of the
operation and clears both when it is idle, so the flag always belongs to the
estimate beside it. With LS_EN high and a fit of 3 z_k or more the fit at SFD
detection gives the last ``trk_ppm_vld`` of a receive, and otherwise the lock
does. Only an estimate with FIT_FULL is held to the specification's
clock-offset figure. Frames with a 16-symbol preamble never reach FIT_MIN with the reset
settings, so their records never have the flag. No other record is computed
from the estimate.

.. list-table::
   :header-rows: 1

   * - STS_CHK
     - Outcome
     - PPM_SRC
     - Estimate
   * - 0
     - NONE, the frame has no STS
     - 0
     - COARSE, the coarse stage
   * - 1
     - PASS
     - 1
     - FINE, the fine stage
   * - 2
     - FAIL
     - 2
     - FIT, the least-squares fit
   * - 3
     - UNVERIFIED, flagged, the STS bank is too weak for the check
     - 3
     - reserved

The STS_FAIL flag and the STS_FAIL status are given for FAIL and for
UNVERIFIED, and STS_CHK tells the two apart. A frame with an STS (NSTS not
zero) whose timestamp came without a check result is recorded UNVERIFIED.

The receive timestamp and the first-path tap, fraction, first-path power and
NLOS flag come from the STS run when the timestamp takes its joint first path
(FP_JOINT set), and from the preamble run otherwise, which includes a joint
path next to the preamble run's with its fraction clipped toward it (design
manual, Timestamps). The peak tap, peak power, noise floor and
MPATH flag always come from the preamble run. The record of a frame with an
STS waits for the STS run (design manual, Timestamps). The CRC is not part of
the payload words. An RX record is at most NPL_RX_MAX_WORDS = 38 words after
its header.

A record qualifies the frame for a crystal-trim update (``rrc_trim_take``)
only when the receive was scheduled for a session, its status is OK, STS_CHK
is PASS, PPM_SRC is FIT and FIT_FULL is set. Host software that trims the
crystal itself should apply the same rule.

Other records
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - LEN
     - Words
   * - TX, status OK
     - 2
     - transmit timestamp [31:0], then [7:0] timestamp [39:32]
   * - TX, any other status
     - 0
     - none
   * - RANGE
     - 7
     - ToF (signed, 1/16 tick), Ra, Rb, Da, Db (ticks), exchange word, peer
       RESP_ID
   * - SKIP
     - 1
     - [15:0] block number, [20:16] round, [27:24] slot
   * - ERR
     - 1
     - same layout as SKIP

The exchange word of a RANGE record holds [15:0] the block index b [15:0],
[20:16] the round, [24] NLOS, [25] MPATH and [26] CLIP (each the OR over the
frames that this end received in the attempt that the record ends), [27] the
role (1 responder) and [31:28] the attempt, 0 for the first. The initiator's Rb and Db are zero,
and its ToF is the one that REPORT carried, or zero without REPORT. The peer
RESP_ID is the responder identifier of the accepted RESP at the initiator and
the session's own RESP_ID at the responder.

A RANGE record with any other status carries no time of flight and no value
taken from a message that was not accepted. Its status is STS_FAIL, AUTH_FAIL,
RETRY_LIMIT, or the status of the REPORT receive that ended the exchange at the
initiator (any RX status other than OK, or SKIPPED or SLOT_MISSED when that
receive could not be armed). It holds the intervals that this end measured
itself in the attempt that ended:

.. list-table::
   :header-rows: 1

   * - Word
     - Initiator
     - Responder
   * - ToF, Rb
     - 0
     - 0
   * - Ra
     - kept once RESP was accepted, else 0
     - 0
   * - Da
     - kept once FINAL was sent, else 0
     - 0
   * - Db
     - 0
     - kept once RESP was sent, else 0
   * - exchange word
     - as for OK
     - as for OK
   * - peer RESP_ID
     - the RESP_ID of the RESP accepted in the attempt, else 0
     - the session's own RESP_ID

The flags of the exchange word are local measurements. Every frame of the
attempt that has an RX record with its fixed words contributes, whether it was
accepted or not, so the flags of the frame that ended the exchange with
STS_FAIL are kept.

Reservation
~~~~~~~~~~~

Before an operation is armed, the round controller reserves the FIFO words of
every record that the operation can produce: 39 for a receive (38 words and
the header) and 3 for a transmission. The words free, seen on FIFO_LEVEL and
``hif_fifo_free``, are 512 less the words held and the words reserved. Every
word pushed takes one reserved word, so a record never finds the FIFO full. In
the cycle after the last word of its record, the round controller releases the
reserved words that the record did not use (``rrc_fifo_rel_words``, zero for a
receive record of 38 words). An arm that finds fewer free
words than it needs is not armed, writes no record, increments OVERRUN and the
NO_ROOM count, sets STATUS.OVERRUN and IRQ OVERRUN.

A scheduled operation reserves 8 more words for a RANGE record, and a record
of an operation that could not be armed in time reserves 2 (SKIP) or 1
(SLOT_MISSED) words and the same 8. The reservation is held after the RX, TX,
SKIP or SLOT_MISSED record until the round controller has decided whether a
RANGE record follows. The release follows the last record of the operation,
and ``rrc_fifo_rel_words`` is then the reservation less every word pushed for
the operation. A scheduled operation that finds too few free words writes no
record, not even the RANGE record of its exchange's last attempt, so the
overrun is its only trace.

Radio operations
----------------

The host arms one radio operation at a time with TX_ARM or RX_ARM. The
operation uses SESS, TX_TIME or RX_TIME, RX_TIMEOUT and STS_CTR from the rrc
config words as they are in the cycle of the command. A host-armed operation
is a block boundary of its session, so the round controller pulses
``rrc_blk_bound`` for the session and a pending key set becomes active before
the operation starts. Every arm produces
exactly one record, unless it is refused with no record for one of the causes
of the REFUSED count (round controller status word 1).

.. list-table::
   :header-rows: 1

   * - Step
     - Transmit
     - Receive
   * - arm
     - reserve 3 words, block boundary, then STS arm with the session and
       counter, transmitter armed
     - reserve 39 words, block boundary, then STS arm with the session and
       counter
   * - SFD table check fails
     - TX record, CFG_ERR
     - RX record, CFG_ERR
   * - key not ready
     - TX record, KEY_NOT_READY
     - RX record, KEY_NOT_READY
   * - run
     - until the transmitter reports done or late
     - window opens at RX_TIME (or at once) and closes RX_TIMEOUT cycles
       later, unless a preamble has been detected, in which case the frame
       runs to its end
   * - end
     - TX record with the status given by the transmitter, and the transmit
       timestamp only with OK
     - RX record from the receive result, or NO_FRAME when the window
       closes with no detection

A preamble counts as detected once the receive phase has left SEARCH. When the
window closes in the same cycle as a detection, the window end wins and the
record is NO_FRAME. After the window has closed, a frame whose receive phase
returns to IDLE or SEARCH for two cycles without ``sfd_rx_end`` and with
``sfd_end_wait`` low also ends as NO_FRAME. While ``sfd_end_wait`` is high the
frame has ended and its ``sfd_rx_end`` is still to come.

A receive also ends when the key unit refuses one of its STS requests (session
without keys, or a counter at or below the session's counter floor). The STS
unit then raises ``sts_key_err``, which stays high until the next
``rrc_sts_arm``. The round controller reads it from the second cycle after
``rrc_sts_arm`` (the flag of the operation before is still visible in the
first) until the end event of the receive. With ``sts_key_err`` seen in cycle s
the receive has ended in cycle s. An ABORT, ZEROIZE or soft reset command in
cycle s wins and gives ABORTED, and an ``sfd_rx_end`` in cycle s wins and gives
the frame's record. Otherwise ``rrc_rx_on`` is low and ``rrc_abort`` pulses in
cycle s + 1, which stops every receive unit and flushes the STS port of the key
unit, and the RX record has status KEY_NOT_READY and LEN 0. A window that had
not opened never opens. Results of the receive units in cycle s + 1 and later
are ignored, the abort count is not incremented, and a scheduled receive so
ended fails its attempt as key not ready. The STS unit takes an answer to a
request of the previous frame, and a refusal in the cycle of
``rrc_sts_arm``, as stale, so they never set ``sts_key_err`` for the new
receive.

A host-armed operation whose SESS is SESSIONS or more ends as KEY_NOT_READY
with LEN 0, and the header's session field holds SESS as written. Its arm sets
no bit of ``rrc_blk_bound``, because no session has that index, and its record
releases its reservation like any other. ABORT with ABORT_ONE set for such a
session stops no session.

.. list-table::
   :header-rows: 1

   * - Event, with the command in cycle t
     - Cycle
   * - ``rrc_fifo_rsv`` and ``rrc_blk_bound`` of the session (or
       ``rrc_overrun``)
     - t + 1
   * - SFD table and ``key_ready`` of the session checked
     - t + 2
   * - ``rrc_sts_arm`` and ``rrc_tx_arm``, or the CFG_ERR or KEY_NOT_READY
       record started
     - t + 3
   * - ``rrc_rx_on`` and ``rrc_rx_arm`` of an immediate or past window
     - t + 4
   * - ``rrc_rx_on`` and ``rrc_rx_arm`` of a later window
     - the first cycle whose system time is at or after RX_TIME
   * - ``rrc_rx_stop`` and ``rrc_rx_on`` low at the window end
     - the cycle after the last window cycle
   * - record header
     - two cycles after the end event, one word a cycle after it
   * - ``rrc_fifo_rel``, ``rrc_evt_tx_done`` or ``rrc_evt_rx_done``
     - the cycle after the last record word

The received payload is read from the payload codec with ``rrc_pay_raddr``,
and ``pay_rx_rdata`` holds the addressed word in the same cycle. The
receive results are taken from their strobes while the operation runs
(``sfd_ts_vld`` with ``sfd_ts_joint``, ``trk_ppm_vld``, ``fp_done`` for each
bank, ``sts_chk_done``, ``pay_rx_phr_vld``, ``pay_rx_done``) and must all come
before ``sfd_rx_end``. The STS run's first path is taken into the record only
when ``sfd_ts_joint`` says that the timestamp used it.

The transmitter ends every arm that it accepts with one pulse, ``tx_done``
after the last chip of a frame that has started, or ``tx_late`` for an arm
that sends nothing. ``tx_status`` holds the status of the TX record in
that cycle.

.. list-table::
   :header-rows: 1

   * - End
     - ``tx_status``
     - Cause
   * - ``tx_done``
     - OK
     - the frame was sent in full
   * - ``tx_done``
     - TX_UNDERRUN
     - the STS unit had no pulse or the payload codec no bit when one was
       due, and the frame ended with that chip
   * - ``tx_done``
     - KEY_NOT_READY
     - as TX_UNDERRUN, after the STS unit stopped on a key error
   * - ``tx_late``
     - TX_LATE, CFG_ERR, KEY_NOT_READY
     - the arm checks of the transmitter block

Aborts
~~~~~~

The ABORT command, the ZEROIZE command and the start of a soft reset each
stop the radio. The round controller pulses ``rrc_abort`` in the cycle after
the command, and ``rx_en`` is low from that cycle on. ABORT with ABORT_ONE set
stops the radio only when it ends the armed operation, that is when the
operation belongs to session ABORT_SESS. Otherwise ``rrc_abort`` does not
pulse, an open receive window runs on, and the abort count stays. ``rrc_abort`` also pulses
for a receive that a refused STS key ends (Radio operations), which writes
KEY_NOT_READY and not ABORTED. ``tx_active`` is low and
``tx_chip`` zero within two cycles of the command. An operation that is armed
and has not yet started its record ends with one record of its own type and
status ABORTED. An operation whose record has already started has ended, so the
record completes and no ABORTED record follows.

ABORT with ABORT_ONE clear ends the armed operation with ABORTED and stops
every session. With ABORT_ONE set it stops only session ABORT_SESS, and ends
the armed operation with ABORTED only if it belongs to that session. A stopped
session writes no further record until the next SESS_START, except the record
of an operation that was armed when it stopped. ZEROIZE stops every session. A
soft reset ends the armed operation with ABORTED and leaves the sessions
running, so the attempt fails and is retried.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Resets
     - Leaves
   * - hardware (``rst_n``)
     - everything: registers, tables, session table, FIFO, time base, keys,
       all units
     - nothing
   * - soft (CTRL.SRST)
     - the radio datapath: fe, trk, acq, cir, sfd receive timeline, fp, sts,
       pay, tx, and the operation in flight (ABORTED record)
     - time base, registers, tables, session table, root and derived keys,
       FIFO and its reservations

``rst_n`` is asserted asynchronously and released through two flip-flops, so
the block leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. During a hardware reset the APB slave answers no transfer (``pready``
low). In the first cycle after either reset ends every port accepts a transfer
normally. A CIR read is judged in its setup cycle and every other transfer in
its access cycle, so a CIR read set up in the last soft-reset cycle ends with
PSLVERR. After a hardware reset, a transfer whose setup phase fell in a reset
cycle is taken as starting in the first cycle after the reset and gets one
wait state.

The soft reset lasts 16 cycles from the CTRL write, and IRQ SRST_DONE is set
in its last cycle. A CTRL write with SRST during a soft reset starts the 16
cycles again. While it is in progress the global registers, the tables,
the session table, the root key, the round controller and key blocks and the
FIFO answer APB accesses normally. Accesses to the datapath resources end with
PSLVERR: the CIR windows, the transmit buffer and the config and status words
of units 0 to 8. TX_ARM and RX_ARM are refused, and no unit of the radio
datapath accepts a request.

The soft reset alone acts on the ports as follows. Its first cycle is the
cycle after the access phase of the CTRL write, the first with STATUS.SRST
set.

.. list-table::
   :header-rows: 1

   * - Port
     - During the soft reset
     - After it
   * - ``adc_i``, ``adc_q``
     - ignored, the receive datapath holds no sample
     - sampled again once a receive window opens
   * - ``rx_en``
     - low from the second cycle, the receive window is closed
     - low until the next receive window
   * - ``rx_gain``
     - GAIN_INIT of the front end from the second cycle
     - GAIN_INIT until the AGC runs again
   * - ``tx_chip``, ``tx_active``
     - zero and low from the second cycle, the frame is cut
     - idle until the next transmission
   * - ``xtal_trim``
     - kept, a pending trim change is dropped
     - kept
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``,
       ``prdata``, ``pready``, ``pslverr``
     - Every transfer is answered without wait states except a CIR read,
       which ends at once with PSLVERR. A transfer to a datapath resource ends
       with PSLVERR, read data zero and no effect. Other transfers act
       normally, and FIFO_DATA reads pop the FIFO in order.
     - normal from the first cycle after the last soft-reset cycle
   * - ``irq``
     - IRQ_STATUS kept, SRST_DONE set in the last cycle, and the event of the
       ABORTED record of the operation in flight set when that record ends
     - normal

The time base, the FIFO with its reservations, every register and table and
the keys are kept, so the FIFO_LEVEL seen after a soft reset is the level
before it plus the ABORTED record of the operation in flight.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - host CIR read while that bank accumulates or the first-path unit
       reads it
     - PSLVERR, read data zero
   * - host write to a locked location while the configuration is locked
       (Configuration lock)
     - PSLVERR, no effect
   * - host write to the transmit buffer while a radio operation is armed
       (STATUS.BUSY)
     - PSLVERR, no effect
   * - host write to a locked location in the access cycle after the cycle
       in which an arm or SESS_START takes effect
     - the lock is already set, PSLVERR, no effect
   * - host write to a locked location in the access cycle after the cycle
       in which ABORT or ZEROIZE stops the last session, with no operation
       armed in that cycle
     - the lock is already clear, the write is taken
   * - as above, with a scheduled operation handed to the sequencer in the
       cycle in which the ABORT or ZEROIZE takes effect
     - the operation is armed and ends with ABORTED, and writes to locked
       locations end with PSLVERR until that record has been written
   * - host write to a locked location in the cycle in which the record of
       the last armed operation completes, with no session running
     - refused while STATUS.BUSY is still set in the access cycle, taken from
       the first access cycle in which it is clear
   * - host write to the session table words of a session with an exchange
       in progress
     - PSLVERR, no effect
   * - host write to a unit config word that is not locked, during an
       operation
     - The write completes. Which frame first sees the new value is free.
   * - host abort against a record being written
     - A record that has started completes and is the only record of its
       operation. An abort that arrives no later than the end of the
       operation (the cycle of ``sfd_rx_end``, ``tx_done`` or ``tx_late``)
       ends it as ABORTED and its result is dropped.
   * - ABORT, ZEROIZE and soft reset in the same cycle or in successive
       cycles
     - one ABORTED record for the operation in flight
   * - arm while an operation is armed, or during a soft reset
     - refused, REFUSED count, no record
   * - ``rrc_abort`` or soft reset in the cycle of ``rrc_tx_arm`` and
       ``rrc_sts_arm``
     - The abort wins. Neither unit is armed, and the transmitter raises
       neither ``tx_done`` nor ``tx_late``.
   * - ``rrc_tx_arm`` while the transmitter is busy
     - Cannot come from the round controller, which arms one operation at a
       time. The transmitter ignores it and sets its armed-while-busy flag.
   * - flush (abort, zeroization, soft reset) against an STS request or answer
       in the same cycle
     - The key unit grants no STS request in that cycle and answers none of
       those it holds. The STS unit ignores an answer in that cycle.
   * - TX_ARM and RX_ARM in the same cycle
     - the transmission is armed and the receive is refused
   * - arm with fewer free FIFO words than its records need
     - not armed, overrun, no record
   * - FIFO push and pop in one cycle
     - Both succeed. A pop of an empty FIFO does not see a word pushed in
       the same cycle and ends with PSLVERR.
   * - FIFO reservation and host pop in one cycle
     - both take effect, the free count includes both in the next cycle
   * - zeroization against a KDF derivation
     - the derivation is aborted, KEY_ERR is raised and the key status shows
       the abort
   * - zeroization against an STS request
     - The request is answered with an error and the operation ends as
       ABORTED, because the zeroization also aborts it. Later operations of
       the session end as KEY_NOT_READY until a new derivation.
   * - root key write while a derivation runs
     - PSLVERR, no effect
   * - root key write in the cycle of a KDF command
     - the command is refused with cause 6
   * - KDF command while a derivation runs
     - refused, KEY_ERR
   * - soft reset against an APB access
     - PSLVERR for datapath resources, normal for registers
   * - IRQ_STATUS write of 1 in the cycle of a new event on that bit
     - the event wins and the bit stays set
   * - OVERRUN write in the cycle of an overrun
     - the count restarts at 1
   * - CIR read that gets no tap word within 8 wait cycles
     - PSLVERR, read data zero
   * - two sessions due at the same time
     - the lower session index wins, the other gets a SKIPPED record
   * - two AES clients in one cycle
     - fixed priority: STS, then round controller, then KDF
   * - key change against a block boundary
     - the pending key set becomes active exactly at the boundary, a block in
       progress keeps its keys
   * - TRIM_LOAD while an exchange is in progress
     - held, issued in the first cycle with no exchange in progress
   * - receive window end against a preamble detection in the same cycle
     - the window end wins, NO_FRAME
   * - host arm in the cycle in which a scheduled operation is armed (handed
       to the sequencer)
     - the scheduled operation is armed, the host arm is refused
   * - host arm in the cycle before, in which the scheduler would choose its
       operation
     - the host arm is taken, and the scheduled operation waits as below
   * - scheduled operation due while a host operation is armed
     - it waits, and ends as SKIPPED if it can no longer be armed in time
   * - two sessions due in one cycle
     - the earlier arm time wins, then the lower session index. The other
       waits and ends as SKIPPED if it can no longer be armed in time
   * - ABORT or ZEROIZE in the cycle in which a scheduled operation is armed
     - the arm takes effect first, and the abort then ends that operation
       with ABORTED, which writes its one record
   * - ABORT in the cycle in which a record completes
     - the record that has started is the only record of its operation
   * - session table write to a running session with no exchange in progress
     - accepted, used from the next SESS_START
   * - SESS_START for a session that runs
     - The session restarts from the words copied again. An exchange in
       progress ends without its RANGE record, and a restart whose BLK_START
       has passed ends the session with an ERR record of status CFG_ERR.
       Every armed operation still writes its one record.
   * - SESS_START and ABORT in one write
     - the sessions that the ABORT stops do not start, and the other enabled
       sessions start
   * - ABORT with ABORT_ONE in the cycle in which another session is planned,
       handed over or ends an operation
     - the other session is not affected
   * - ABORT of a session that SESS_START refuses, before its ERR record
     - the session stops and writes no record. The refusal is taken 7 cycles
       after the scheduler copies the session's words
   * - ANT_DELAY write during an initiator's exchange
     - the Da of FINAL takes the value of the cycle after the cycle of the
       ``sfd_rx_end`` that ends the RESP receive
