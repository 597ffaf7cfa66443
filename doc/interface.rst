=====================================
Turtledove-DFE Interface Specification
=====================================

1 Block Summary
===============

Turtledove-DFE takes OFDM symbols as useful-part time samples at 64/7 Msps,
applies tone-reservation crest-factor reduction, adds the cyclic prefix,
interpolates by eight, limits peaks and predistorts the result for the DAC at
512/7 Msps. An observation receiver returns the amplifier output so that an
adaptation loop can train the predistorter.

The block runs on one clock, ``i_clk``, at 512/7 MHz (13.672 ns), with one
synchronous active-low reset, ``i_rst_n``. Every port is synchronous to
``i_clk``. The input sample rate is one sample per eight clock cycles on
average, and the DAC stream carries one sample per cycle while the DAC is
ready.

A complex sample is 32 bits wide. Bits 15:0 hold I and bits 31:16 hold Q,
each a signed two's complement number with 15 fraction bits (Q1.15).

2 Ports
=======

The top-level module is ``tdv_top``. Its ports are listed in the table below.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 512/7 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_in_tvalid``
     - in
     - 1
     - Modulator stream valid
   * - ``o_in_tready``
     - out
     - 1
     - Modulator stream ready
   * - ``i_in_tdata``
     - in
     - 32
     - Modulator sample
   * - ``i_in_tlast``
     - in
     - 1
     - Last useful sample of a symbol
   * - ``i_in_tuser``
     - in
     - 9
     - Symbol sideband, sampled on the first beat of a symbol
   * - ``o_dac_tvalid``
     - out
     - 1
     - DAC stream valid
   * - ``i_dac_tready``
     - in
     - 1
     - DAC stream ready
   * - ``o_dac_tdata``
     - out
     - 32
     - DAC sample
   * - ``o_dac_tuser``
     - out
     - 1
     - Symbol-start marker
   * - ``i_obs_tvalid``
     - in
     - 1
     - Observation stream valid
   * - ``o_obs_tready``
     - out
     - 1
     - Observation stream ready
   * - ``i_obs_tdata``
     - in
     - 32
     - Observed sample
   * - ``i_apb_psel``
     - in
     - 1
     - APB4 select
   * - ``i_apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``i_apb_pwrite``
     - in
     - 1
     - APB4 write
   * - ``i_apb_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_apb_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_apb_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_apb_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_apb_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_irq``
     - out
     - 1
     - Level interrupt

3 Modulator Stream
==================

3.1 Handshake
-------------

A beat transfers on every rising edge at which ``i_in_tvalid`` and
``o_in_tready`` are both high. The source must keep ``i_in_tdata``,
``i_in_tlast`` and ``i_in_tuser`` stable while ``i_in_tvalid`` is high and
``o_in_tready`` is low. ``o_in_tready`` never depends combinationally on
``i_in_tvalid``. Beats can be presented at up to one per cycle, and gaps of any
length are allowed inside a symbol.

``o_in_tready`` is high when the fill buffer is free or filling, and while the
beats of a discarded symbol after its first are being dropped. The first beat
of every symbol, valid or not, waits for a free buffer. ``o_in_tready`` is low
when no buffer is free, while the remaining words of a short symbol are
zero-filled (at most 1,024 cycles), in reset, and in the first cycle after
reset ends.

Every accepted beat, with its sideband and the configuration of the cycle that
accepted it, is registered at the input and handled one cycle later. For this
reason ``o_in_tready`` is also low in the cycle after a beat that can end a
symbol or a run of dropped beats, which is a beat with ``i_in_tlast`` high or
beat N of a symbol. Inside a symbol the stream takes one beat per cycle.

3.2 Sideband
------------

``i_in_tuser`` is sampled on the first beat of every symbol and ignored on
every other beat. The first beat after reset is the first beat of a symbol,
and so is the first beat after a beat with ``i_in_tlast`` high. The fields are
given in the following table.

.. list-table:: Input sideband fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``SIZE``
     - FFT size code, N = 1024 << SIZE for 0 to 5 (1K to 32K), 6 and 7 invalid
   * - 5:3
     - ``GUARD``
     - Guard code, see Table 3.2
   * - 7:6
     - ``TYPE``
     - Symbol type, selects the kernel slot with ``SIZE``
   * - 8
     - ``TR_EN``
     - Tone reservation wanted for this symbol

When ``CTRL.SB_OVERRIDE`` is set, ``SIZE`` and ``GUARD`` are taken from
``FRAME`` instead of the sideband. ``TYPE`` and ``TR_EN`` always come from the
sideband. Tone reservation runs on a symbol when its ``TR_EN`` and
``CTRL.TR_EN`` are both set at its first beat.

The guard length G is N times the fraction in the table below. Every guard
length is an even integer for N of 1K and above.

.. list-table:: Guard codes
   :header-rows: 1
   :widths: 15 20 20

   * - Code
     - Fraction
     - G at 1K
   * - 0
     - 1/128
     - 8
   * - 1
     - 1/32
     - 32
   * - 2
     - 1/16
     - 64
   * - 3
     - 19/256
     - 76
   * - 4
     - 1/8
     - 128
   * - 5
     - 19/128
     - 152
   * - 6
     - 1/4
     - 256
   * - 7
     - invalid
     - none

3.3 Symbol length and errors
----------------------------

A symbol is N beats long and its last beat carries ``i_in_tlast``. The
following cases are handled per symbol, and each sets a sticky status bit and
increments a counter.

.. list-table:: Input error handling
   :header-rows: 1
   :widths: 25 50 25

   * - Case
     - Behaviour
     - Status, counter
   * - ``tlast`` before beat N
     - The symbol is closed at the ``tlast`` beat. The remaining samples are
       zero-filled before the buffer leaves FILL, with ``o_in_tready`` low
       during the zero fill.
     - ``IN_EARLY_LAST``, ``CNT_EARLY_LAST``
   * - No ``tlast`` on beat N
     - The symbol is closed at beat N. Later beats up to and including the
       next ``tlast`` are accepted and discarded.
     - ``IN_LATE_LAST``, ``CNT_LATE_BEATS`` counts each discarded beat
   * - Invalid ``SIZE`` or ``GUARD``
     - All beats up to and including ``tlast`` are accepted and discarded, and
       no buffer is used.
     - ``IN_BAD_CODE``, ``CNT_BAD_CODE`` counts symbols

A symbol of a single beat with ``tlast`` is an early ``tlast`` case (for
N of 1K and above). An early ``tlast`` in the last word of the symbol needs no
zero-fill cycles. A discarded symbol never reaches the DAC.

4 DAC Stream
============

4.1 Handshake and enable
------------------------

A sample transfers on every rising edge at which ``o_dac_tvalid`` and
``i_dac_tready`` are both high. ``o_dac_tvalid`` is low in reset and in the
cycle that follows the first rising edge with ``i_rst_n`` high, and high in
every later cycle, so the DAC sees a continuous stream. It never depends
combinationally on ``i_dac_tready``. ``o_dac_tdata`` and ``o_dac_tuser`` are
stable while ``i_dac_tready`` is low, and ``o_dac_tuser`` is low while
``o_dac_tvalid`` is low.

The transmit path from guard insertion to the DAC ends in an output buffer of
two samples. The path advances only in enabled cycles, and every enabled cycle
writes one sample into the buffer. A cycle is enabled when the rising edge
before it sampled ``i_rst_n`` high and left fewer than two samples in the
buffer. With b(c) the samples in the buffer in cycle c, e(c) one in an enabled
cycle and x(c) one in a cycle with a transfer, b(c + 1) = b(c) + e(c) - x(c),
and b is zero in reset. The first enabled cycle is the one that follows the
first rising edge with ``i_rst_n`` high. While ``i_dac_tready`` is high the
stream carries one sample per cycle, and each sample is on ``o_dac_tdata`` in
the cycle after the one that wrote it. A low ``i_dac_tready`` stops the path
one cycle later with every sample held, and no sample is lost or repeated.
Sample k of the stream after reset, counted from 0, is the sample written in
the enabled cycle whose time base (section 10.1) is k.

Before the first symbol after reset, and between symbols, the DAC stream
carries the filtered response of zero input samples. After reset every filter
history in the transmit path is zero, so the stream is exactly zero until the
first symbol arrives.

4.2 Symbol-start marker
-----------------------

``o_dac_tuser[0]`` is high on exactly one DAC sample per transmitted symbol.
That sample is the image of the first cyclic-prefix sample of the symbol after
interpolation, as defined in the datapath specification (section 3.1). The
marker travels with its sample, so its position in the stream is fixed by the
drain schedule (section 10) and the transmit latency.

4.3 Latency
-----------

The transmit latency is counted in enabled cycles from the cycle in which guard
insertion emits an input-rate sample to the enabled cycle that writes its
direct image into the output buffer. It is fixed and does not depend on mode or
bank. Its value, L_TX, is given in Table 10.2. The sample then waits in the
buffer for its DAC transfer, one clock cycle while ``i_dac_tready`` is high.

5 Observation Stream
====================

``o_obs_tready`` is low in reset and high in every other cycle. The observation
ADC delivers one sample per cycle with ``i_obs_tvalid`` high. Samples are used
only while a capture is running. A cycle with ``i_obs_tvalid`` low during a
capture rejects that capture (``CAPTURE_REJECT``). Samples outside a capture are
accepted and dropped.

6 APB4 Register Interface
=========================

6.1 Transfers
-------------

The completer follows APB4. ``i_apb_paddr`` is a byte address, and bits 1:0
must be zero. Every register is 32 bits wide. ``i_apb_pprot`` is ignored.

``o_apb_pready`` is high in the access phase of every transfer except the ones
listed below, which insert wait states.

.. list-table:: Wait states
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Wait states
   * - Read of a DPD bank window word
     - exactly one
   * - Write of ``KDATA``
     - while the kernel write queue is full, at most 8
   * - Read of ``KDATA``
     - until the writes queued before it are applied and the sample returns,
       at most 15
   * - Read of ``CAP_X``, ``CAP_U`` or ``CAP_Y``
     - exactly three

``o_apb_pready`` is low in reset. An access may start in the first cycle after
reset ends.

6.2 Errors
----------

``o_apb_pslverr`` is high, together with ``o_apb_pready``, for the following
transfers. An erroring write changes no state.

* an address that is not mapped, or with bits 1:0 not zero
* a write with ``i_apb_pstrb`` other than ``4'b1111``
* a write to a register with no writable field
* a write of a value outside a field's legal range (given in the register
  tables)
* a write to a DPD bank word while that bank is locked (section 9.3), or while
  ``CTRL.DPD_MODE`` selects adaptive
* a write of ``DPD_SWITCH.REQ`` as 1 while a switch is pending or in transition,
  or while ``CTRL.DPD_MODE`` selects adaptive
* a write of ``KDATA`` whose address falls in a slot that is valid or busy
  (section 9.4)
* a write to ``SLOT[s]`` that changes ``BASE`` while the slot refuses it
  (section 7.5), judged on the state before the write, so also when the same
  write clears ``VALID``
* a read of ``CAP_X``, ``CAP_U`` or ``CAP_Y`` while the capture memories are
  busy (``CAP_STATUS.BUSY``)
* a read of ``CAP_X`` or ``CAP_U`` with ``CAP_ADDR`` at or above ``CAP_LEN``, or of
  ``CAP_Y`` with ``CAP_ADDR`` at or above ``CAP_LEN`` + 72
* a write of ``ADAPT_CTRL.START`` while ``CTRL.DPD_MODE`` does not select adaptive

Apart from the capture reads above, a read never errors at a mapped address,
and an erroring capture read has no wait state and does not change
``CAP_ADDR``. Bits of a register that are not defined read as zero and are
ignored on write. A range given for a register of one field applies to the whole
written word, so for example a write of 0x101 to ``ADAPT_ROUNDS`` or of
0x0001_0000 to ``KADDR`` errors. In a register of several fields, a range
applies to the bits of its field. Read-only fields of a register
that also has writable fields are ignored on write.

6.3 Interrupt
-------------

``o_irq`` is a level output, registered, equal to the OR of
``STATUS & IRQ_MASK``. It follows a change of either register on the next
cycle.

7 Register Map
==============

7.1 Overview
------------

The register map is listed below. Access types are RW (read and write), RO
(read only), W1 (write one to act, reads zero), W1C (sticky, write one to
clear). Offsets are byte addresses.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 22 10 54

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - Block identification, reads 0x5444_5631
   * - 0x004
     - ``CTRL``
     - RW
     - Modes and enables
   * - 0x008
     - ``FRAME``
     - RW
     - Size and guard used when the sideband is overridden
   * - 0x00C
     - ``TR_CFG``
     - RW
     - Pass count, TR reserve and step gain
   * - 0x010
     - ``TR_CLIP``
     - RW
     - TR clip level
   * - 0x014
     - ``LIM_CLIP``
     - RW
     - Peak limiter clip level
   * - 0x018
     - ``DPD_SWITCH``
     - W1, RO
     - Bank switch request and bank state
   * - 0x01C
     - ``SWITCH_TIMEOUT``
     - RW
     - Cycles a switch request waits for a marker
   * - 0x020
     - ``STATUS``
     - W1C
     - Sticky status
   * - 0x024
     - ``IRQ_MASK``
     - RW
     - Interrupt enables
   * - 0x028
     - ``IRQ_STATUS``
     - RO
     - ``STATUS & IRQ_MASK``
   * - 0x02C
     - ``BUF_STATE``
     - RO
     - Buffer states and rotation pointers
   * - 0x030
     - ``TIMESTAMP``
     - RO
     - Enabled-cycle time base
   * - 0x040
     - ``CNT_SYM_IN``
     - RO
     - Symbols closed into a buffer
   * - 0x044
     - ``CNT_SYM_OUT``
     - RO
     - Symbols started at the DAC side (markers emitted by guard insertion)
   * - 0x048
     - ``CNT_EARLY_LAST``
     - RO
     - Symbols closed by an early ``tlast``
   * - 0x04C
     - ``CNT_LATE_BEATS``
     - RO
     - Beats discarded after beat N
   * - 0x050
     - ``CNT_BAD_CODE``
     - RO
     - Symbols discarded for an invalid code
   * - 0x054
     - ``CNT_UNDERFLOW``
     - RO
     - Underflow events
   * - 0x058
     - ``CNT_SWITCH``
     - RO
     - Completed bank switches
   * - 0x060
     - ``TR_STAT0``
     - RO
     - Last reduced symbol: passes run and exit reason
   * - 0x064
     - ``TR_STAT1``
     - RO
     - Last reduced symbol: peak magnitude before and after
   * - 0x080
     - ``KADDR``
     - RW
     - Kernel sample address
   * - 0x084
     - ``KDATA``
     - W
     - Kernel sample data, auto-incrementing ``KADDR``
   * - 0x088
     - ``KSTATUS``
     - RO
     - Kernel write queue state
   * - 0x100 to 0x15C
     - ``SLOT[0:23]``
     - RW, RO
     - Kernel slot table
   * - 0x200 to 0x26C
     - adaptation
     - various
     - Adaptation settings and results, section 7.6
   * - 0x400 to 0x580
     - ``BANK0[0:96]``
     - RW
     - DPD coefficient bank 0
   * - 0x600 to 0x780
     - ``BANK1[0:96]``
     - RW
     - DPD coefficient bank 1

7.2 Control registers
---------------------

The fields of the control registers are listed below. A field marked
"symbol" is sampled into the symbol's descriptor at its first beat, and a field
marked "marker" takes effect with the next symbol-start marker at the unit
named.

.. list-table:: Control register fields
   :header-rows: 1
   :widths: 16 8 18 8 12 38

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``CTRL``
     - 1:0
     - ``DPD_MODE``
     - RW
     - 0
     - 0 bypass, 1 frozen, 2 adaptive, 3 illegal. Marker, at the DPD input.
   * - ``CTRL``
     - 2
     - ``TR_EN``
     - RW
     - 1
     - Tone reservation enable. Symbol.
   * - ``CTRL``
     - 3
     - ``SB_OVERRIDE``
     - RW
     - 0
     - Take size and guard from ``FRAME``. Symbol.
   * - ``CTRL``
     - 4
     - ``LIM_BYPASS``
     - RW
     - 0
     - Peak limiter bypass. Marker, at the limiter input.
   * - ``FRAME``
     - 2:0
     - ``SIZE``
     - RW
     - 3
     - FFT size code, 0 to 5 legal. Symbol.
   * - ``FRAME``
     - 6:4
     - ``GUARD``
     - RW
     - 4
     - Guard code, 0 to 6 legal. Symbol.
   * - ``TR_CFG``
     - 5:0
     - ``PASSES``
     - RW
     - 16
     - TR pass count, 1 to 32 legal. Symbol.
   * - ``TR_CFG``
     - 12:8
     - ``RESERVE``
     - RW
     - 8
     - TR reserve in sixteenths of the symbol period, 0 to 16 legal. Symbol.
   * - ``TR_CFG``
     - 31:16
     - ``STEP_GAIN``
     - RW
     - 0x8000
     - TR step gain mu, unsigned with 15 fraction bits. Symbol.
   * - ``TR_CLIP``
     - 15:0
     - ``LEVEL``
     - RW
     - 0x4000
     - TR clip magnitude A, unsigned with 15 fraction bits. Symbol.
   * - ``LIM_CLIP``
     - 15:0
     - ``LEVEL``
     - RW
     - 0x7FFF
     - Limiter clip magnitude, unsigned with 15 fraction bits. Marker, at
       the limiter input.
   * - ``DPD_SWITCH``
     - 0
     - ``REQ``
     - W1
     - 0
     - Request a switch to the other bank at the next marker
   * - ``DPD_SWITCH``
     - 4
     - ``PENDING``
     - RO
     - 0
     - A request waits for a marker
   * - ``DPD_SWITCH``
     - 5
     - ``TRANSITION``
     - RO
     - 0
     - Samples of the previous bank are still in the DPD (both banks locked
       and no request pending)
   * - ``DPD_SWITCH``
     - 8
     - ``ACTIVE``
     - RO
     - 0
     - Bank selected at the DPD input
   * - ``DPD_SWITCH``
     - 13:12
     - ``LOCKED``
     - RO
     - 1
     - Bit b set when bank b refuses writes
   * - ``DPD_SWITCH``
     - 17:16
     - ``MODE``
     - RO
     - 0
     - Mode in effect at the DPD input
   * - ``SWITCH_TIMEOUT``
     - 31:0
     - ``CYCLES``
     - RW
     - 0x0008_0000
     - Clock cycles a request waits for a marker, 0 legal (times out at once)
   * - ``IRQ_MASK``
     - 31:0
     - ``MASK``
     - RW
     - 0
     - Bit set enables the matching ``STATUS`` bit onto ``o_irq``
   * - ``BUF_STATE``
     - 2:0, 6:4, 10:8
     - ``STATE0..2``
     - RO
     - 0
     - Buffer states, 0 FREE, 1 FILL, 2 WAIT_TR, 3 TR, 4 WAIT_OUT, 5 DRAIN
   * - ``BUF_STATE``
     - 17:16, 21:20, 25:24
     - ``FILL``, ``REDUCE``, ``DRAIN``
     - RO
     - 0
     - Rotation pointers
   * - ``TIMESTAMP``
     - 31:0
     - ``TIME``
     - RO
     - 0
     - Count of enabled cycles since reset, wrapping

The counters at 0x040 to 0x058 are 32 bits, count up, wrap, and are cleared
only by reset.

7.3 Status
----------

``STATUS`` bits are set by the events below and cleared by writing one. An
event in the same cycle as a clearing write leaves the bit set.

.. list-table:: Status bits
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``IN_EARLY_LAST``
     - a symbol is closed by an early ``tlast``
   * - 1
     - ``IN_LATE_LAST``
     - a symbol reaches N beats without ``tlast``
   * - 2
     - ``IN_BAD_CODE``
     - a symbol is discarded for an invalid code
   * - 3
     - ``UNDERFLOW``
     - guard insertion starts a zero slot because the next symbol is not ready
   * - 4
     - ``SIZE_CHANGE``
     - a symbol starts draining with a size other than the previous symbol's
   * - 5
     - ``SWITCH_DONE``
     - the marker sample of a switch is first presented on ``o_dac_tdata``
   * - 6
     - ``SWITCH_TIMEOUT``
     - a switch request saw no marker within ``SWITCH_TIMEOUT``
   * - 7
     - ``KERNEL_INVALID``
     - a symbol with TR wanted finds its kernel slot not valid at its first beat
   * - 8
     - ``TR_DEADLINE``
     - TR stops a symbol at its deadline
   * - 9
     - ``KERNEL_REFUSED``
     - a ``KDATA`` write is refused
   * - 16
     - ``CAPTURE_DONE``
     - a capture completes and is accepted
   * - 17
     - ``CAPTURE_REJECT``
     - a capture is rejected (gap, stall, clipping or bank change)
   * - 18
     - ``KNOT_REJECT``
     - a capture has fewer trained knots than ``KNOT_MIN_OCCUPIED``
   * - 19
     - ``SOLVER_REJECT``
     - the pivot ratio is below ``PIVOT_MIN``
   * - 20
     - ``ROUND_DONE``
     - an adaptation round ends with a switch
   * - 21
     - ``ROLLBACK``
     - the sequencer switches back to the previous bank
   * - 22
     - ``ADAPT_DONE``
     - the sequencer stops after its final check
   * - 23
     - ``CHECK_FAILED``
     - a new bank could not be judged within ``CHECK_REJECT_LIMIT`` captures
   * - 24
     - ``ADAPT_TIMEOUT``
     - a capture, regression or solve of the sequencer did not end within the
       watchdog bound

``CAPTURE_DONE`` or ``CAPTURE_REJECT`` is set three cycles after the done pulse
of the capture (adaptation specification, sections 2.1 and 2.8).

7.4 TR statistics
-----------------

``TR_STAT0`` and ``TR_STAT1`` describe the last symbol that left WAIT_TR or TR,
including a symbol that skipped TR (exit 3). For a symbol that skipped TR both
fields of ``TR_STAT1`` hold the peak found at intake.

.. list-table:: TR statistics fields
   :header-rows: 1
   :widths: 16 10 20 54

   * - Register
     - Bits
     - Field
     - Description
   * - ``TR_STAT0``
     - 5:0
     - ``PASSES``
     - Passes run
   * - ``TR_STAT0``
     - 9:8
     - ``EXIT``
     - 0 count reached, 1 no sample above the clip, 2 deadline, 3 skipped
   * - ``TR_STAT1``
     - 15:0
     - ``PEAK_BEFORE``
     - floor(sqrt(I^2 + Q^2)) of the first peak
   * - ``TR_STAT1``
     - 31:16
     - ``PEAK_AFTER``
     - the same for the largest sample after the last pass

7.5 Kernel load registers
-------------------------

Kernel samples are complex with I in bits 15:0 and Q in bits 31:16, each
signed with 14 fraction bits (Q2.14), so unity is 0x4000.

.. list-table:: Kernel load fields
   :header-rows: 1
   :widths: 16 10 16 10 10 38

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``KADDR``
     - 15:0
     - ``ADDR``
     - RW
     - 0
     - Kernel store sample address, 0 to 65535
   * - ``KDATA``
     - 31:0
     - ``DATA``
     - W
     - none
     - A write stores the sample at ``KADDR`` and increments ``KADDR`` by one
       (wrapping). A refused write does not increment. A read returns the
       sample at ``KADDR``, after every queued write, and increments ``KADDR``.
   * - ``KSTATUS``
     - 0
     - ``EMPTY``
     - RO
     - 1
     - The kernel write queue is empty
   * - ``SLOT[s]``
     - 5:0
     - ``BASE``
     - RW
     - 0
     - Kernel base in units of 1024 samples
   * - ``SLOT[s]``
     - 30
     - ``BUSY``
     - RO
     - 0
     - A symbol in FILL, WAIT_TR or TR uses this slot
   * - ``SLOT[s]``
     - 31
     - ``VALID``
     - RW
     - 0
     - The slot holds a loaded kernel

Slot s = 6 TYPE + SIZE serves symbols of that type and size, and its kernel
occupies samples BASE x 1024 to BASE x 1024 + N - 1 of the store, modulo
65536. A write to ``SLOT[s]`` that changes ``BASE`` while ``VALID`` or
``BUSY`` is set, or while a set ``VALID`` is waiting, is refused. Setting
``VALID`` takes effect on the completing edge when the kernel write queue is
empty, and otherwise in the first cycle it is empty. ``VALID`` reads as set
only from then on, but the slot refuses kernel writes into its range from the
write that sets it.

7.6 Adaptation registers
------------------------

The adaptation registers are listed below.

.. list-table:: Adaptation registers
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x200
     - ``ADAPT_CTRL``
     - W1
     - 0
     - Bit 0 ``START`` (adaptive mode only), bit 1 ``STOP``, bit 2 ``CAPTURE``
       (one capture and alignment, in any mode, while the sequencer is idle).
       The commands are described in section 5.5 of the adaptation
       specification.
   * - 0x204
     - ``ADAPT_STATUS``
     - RO
     - 0
     - Bits 3:0 step, 15:8 round count, 16 busy, 17 unchecked switch, 18
       previous bank
   * - 0x208
     - ``ADAPT_ROUNDS``
     - RW
     - 8
     - Rounds to run, 1 to 255
   * - 0x20C
     - ``ADAPT_ITERS``
     - RW
     - 1
     - Inner iterations per problem, 1 to 15
   * - 0x210
     - ``ADAPT_DAMPING``
     - RW
     - 0x6000
     - Damping factor, unsigned with 15 fraction bits, up to 0x8000
   * - 0x214
     - ``ADAPT_LAMBDA``
     - RW
     - 0x0010
     - Bits 15:0 Tikhonov lambda, unsigned with 16 fraction bits
   * - 0x218
     - ``ADAPT_EPSILON``
     - RW
     - 0x0100
     - Bits 15:0 diagonal floor epsilon, unsigned with 16 fraction bits
   * - 0x21C
     - ``PIVOT_MIN``
     - RW
     - 0x0000_0040
     - Bits 31:0 pivot ratio threshold times 2^32
   * - 0x220
     - ``NMSE_MARGIN``
     - RW
     - 0xA000
     - Bits 15:0 relative rollback margin, unsigned with 11 fraction bits
   * - 0x224
     - ``CAP_LEN``
     - RW
     - 16384
     - Capture length, 64 to 16384
   * - 0x228
     - ``CORR_LEN``
     - RW
     - 4096
     - Correlation length, 64 to ``CAP_LEN``, checked when ``CORR_LEN`` is
       written. A later ``CAP_LEN`` below it is accepted.
   * - 0x22C
     - ``COARSE_DELAY``
     - RW
     - 16
     - Coarse observation delay D_coarse in cycles, 4 to 65535
   * - 0x230
     - ``CLIP_LIMIT``
     - RW
     - 0
     - Bits 14:0 clipped observation samples allowed per capture
   * - 0x234
     - ``KNOT_MIN_COUNT``
     - RW
     - 16
     - Bits 14:0 samples a knot needs to be trained
   * - 0x238
     - ``KNOT_MIN_OCCUPIED``
     - RW
     - 8
     - Trained knots a capture needs, 2 to 32
   * - 0x23C
     - ``CHECK_REJECT_LIMIT``
     - RW
     - 2
     - Rejected check captures before a rollback, 1 to 15
   * - 0x240
     - ``SETTLE``
     - RW
     - 0
     - Bits 31:0 extra settling cycles after switch-done
   * - 0x244, 0x248
     - ``ERR_LO``, ``ERR_HI``
     - RO
     - 0
     - Error sum E of the last accepted capture, 48 bits
   * - 0x24C, 0x250
     - ``PWR_LO``, ``PWR_HI``
     - RO
     - 0
     - Power P of the last accepted capture, 48 bits
   * - 0x254
     - ``ALIGN``
     - RO
     - 0
     - Bits 5:0 integer delay d0, bits 31:16 fractional delay delta, signed
       with 16 fraction bits
   * - 0x258
     - ``GAIN``
     - RO
     - 0
     - Complex gain G of the last accepted capture, I in bits 15:0 and Q in
       bits 31:16, signed with 14 fraction bits, saturated
   * - 0x25C
     - ``CAP_STATUS``
     - RO
     - 0
     - Bits 3:0 rejection causes of the last capture (adaptation specification,
       section 2.1), bit 7 ``BUSY``, bit 8 bank of the last capture, bits
       30:16 clipped observation samples of the last capture
   * - 0x260
     - ``CAP_ADDR``
     - RW
     - 0
     - Bits 14:0 capture readback index
   * - 0x264
     - ``CAP_X``
     - RO
     - 0
     - Captured DPD input at ``CAP_ADDR``
   * - 0x268
     - ``CAP_U``
     - RO
     - 0
     - Captured DPD output at ``CAP_ADDR``
   * - 0x26C
     - ``CAP_Y``
     - RO
     - 0
     - Captured observation at ``CAP_ADDR``, reading increments ``CAP_ADDR``

The fields of the adaptation registers that hold more than one value are
listed below.

.. list-table:: Adaptation register fields
   :header-rows: 1
   :widths: 16 10 16 10 10 38

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ``ADAPT_CTRL``
     - 0
     - ``START``
     - W1
     - 0
     - Start a sequence
   * - ``ADAPT_CTRL``
     - 1
     - ``STOP``
     - W1
     - 0
     - End the sequence within 32 cycles
   * - ``ADAPT_CTRL``
     - 2
     - ``CAPTURE``
     - W1
     - 0
     - One capture while the sequencer is idle
   * - ``ADAPT_STATUS``
     - 3:0
     - ``STEP``
     - RO
     - 0
     - Sequencer step (adaptation specification, section 5.1)
   * - ``ADAPT_STATUS``
     - 7:4
     - ``PHASE``
     - RO
     - 0
     - Sequencer phase within its step (adaptation specification, section 5.1)
   * - ``ADAPT_STATUS``
     - 15:8
     - ``ROUNDS``
     - RO
     - 0
     - Rounds counted since ``START``
   * - ``ADAPT_STATUS``
     - 16
     - ``BUSY``
     - RO
     - 0
     - A sequence runs
   * - ``ADAPT_STATUS``
     - 17
     - ``UNCHECKED``
     - RO
     - 0
     - The bank in use was written by the sequencer and not yet judged
   * - ``ADAPT_STATUS``
     - 18
     - ``PREV_BANK``
     - RO
     - 0
     - Bank that a rollback returns to
   * - ``ALIGN``
     - 5:0
     - ``DELAY``
     - RO
     - 0
     - Integer delay d0
   * - ``ALIGN``
     - 31:16
     - ``FRAC``
     - RO
     - 0
     - Fractional delay, signed with 16 fraction bits
   * - ``GAIN``
     - 15:0
     - ``I``
     - RO
     - 0
     - Real part of G, signed with 14 fraction bits
   * - ``GAIN``
     - 31:16
     - ``Q``
     - RO
     - 0
     - Imaginary part of G, signed with 14 fraction bits
   * - ``CAP_STATUS``
     - 3:0
     - ``CAUSE``
     - RO
     - 0
     - Rejection causes of the last capture
   * - ``CAP_STATUS``
     - 7
     - ``BUSY``
     - RO
     - 0
     - The capture memories are busy
   * - ``CAP_STATUS``
     - 8
     - ``BANK``
     - RO
     - 0
     - Bank of the last capture
   * - ``CAP_STATUS``
     - 30:16
     - ``CLIPPED``
     - RO
     - 0
     - Clipped observation samples of the last capture

A ``CAP_X``, ``CAP_U`` or ``CAP_Y`` read asks the capture memories for the
word at ``CAP_ADDR`` in its setup cycle and completes with the word three
cycles later. A capture may start in the setup cycle of such a read, which
then returns the word of the earlier capture, but in none of the read's later
cycles. A ``KDATA`` read asks the kernel store for the sample at ``KADDR`` in
its setup cycle, holds ``o_apb_pready`` low until the sample returns and then
increments ``KADDR``.

7.7 DPD bank windows
--------------------

Each bank occupies 97 words. Word i of bank b is at offset 0x400 + 0x200 b +
4 i. Coefficients are signed with 16 fraction bits in bits 17:0, sign-extended
on read, and bits 31:18 are ignored on write. The knot scale is unsigned with
12 fraction bits in bits 19:0.

.. list-table:: Bank word layout
   :header-rows: 1
   :widths: 20 30 50

   * - Word
     - Content
     - Reset value
   * - 2t, 2t + 1
     - h_in tap t, I then Q (t = 0 to 7)
     - tap 0 is 0x10000, others 0
   * - 16 + 2k, 17 + 2k
     - knot k gain, I then Q (k = 0 to 31)
     - I 0x10000, Q 0
   * - 80 + 2t, 81 + 2t
     - h_out tap t, I then Q
     - tap 0 is 0x10000, others 0
   * - 96
     - knot scale S = 31 / R, R the knot range
     - 0x1F000 (R = 1.0)

8 Reset
=======

``i_rst_n`` is synchronous and active low. Every port described here refuses
transfers from the first rising edge at which ``i_rst_n`` is sampled low until
the first rising edge at which it is sampled high: ``o_in_tready``,
``o_obs_tready``, ``o_apb_pready`` and ``o_dac_tvalid`` are low in that time.
They may be high from the cycle that follows the first rising edge with
``i_rst_n`` high, except ``o_in_tready`` and ``o_dac_tvalid``, which rise one
cycle later (sections 3.1 and 4.1). Reset empties the DAC output buffer.

Reset returns every buffer to FREE and discards every symbol in flight,
clears the kernel slot valid bits, loads identity coefficients into both banks,
selects bank 0 and bypass, stops adaptation, zeroes every filter history of the
transmit path, clears every counter and status bit, and restarts the time base.
RAM contents are not cleared and no control state depends on them. The first
input beat after reset is the first beat of a symbol. A reset is the only way
to abandon a partly received symbol.

9 Ordering Rules
================

9.1 Register changes against symbols in flight
----------------------------------------------

A field marked "symbol" in Table 7.2 is sampled at a symbol's first beat and
held in its descriptor, so a later write affects only later symbols. Fields
marked "marker" take their reset values until the first marker after reset.

The checks that decide ``PSLVERR`` on a write (bank locks, a pending switch,
slot ``VALID`` and ``BUSY``) use the state in the setup cycle of the transfer.
A change of that state during the access phase does not change the outcome.
No symbol can be harmed by this, because a symbol latches its slot's base and
valid bit at its first beat and skips TR when the slot was not valid. A field
marked "marker" is sampled when a symbol-start marker reaches the unit named,
and holds for every sample from that marker up to the next. A write and a
first beat or marker in the same cycle: the write takes effect first only if
it completed on an earlier edge, so the order is the APB access's completing
edge against the beat's edge.

9.2 DPD bank switch
-------------------

A write of ``DPD_SWITCH.REQ`` sets ``PENDING``. The next symbol-start marker
that enters the DPD datapath selects the other bank for itself and every later
sample, clears ``PENDING`` and sets ``TRANSITION``. Every DPD output sample is
computed entirely with the bank and mode that its input sample carried, so
samples already inside the datapath finish with the previous bank. When the
marker sample leaves the DPD datapath for the DAC output buffer, so every
sample of the previous bank has been computed, ``TRANSITION`` clears,
``SWITCH_DONE`` is set and ``CNT_SWITCH`` increments. This happens no later
than the cycle in which the marker sample is first presented on
``o_dac_tdata``. A request that sees no marker within ``SWITCH_TIMEOUT`` clock
cycles is withdrawn and sets ``SWITCH_TIMEOUT``.

Two cases are left open by one or two cycles, and a test must accept either
outcome. A request whose write completes within two cycles of a marker entering
the DPD may take that marker or the next one. A timeout is signalled between
``SWITCH_TIMEOUT`` and ``SWITCH_TIMEOUT + 2`` cycles after the write completes.

A ``CTRL.DPD_MODE`` change is applied by the next marker in the same way,
whether or not a switch is pending.

9.3 Bank locks
--------------

The bank selected at the DPD input is always locked. While a switch is pending
or in transition, both banks are locked. Otherwise the other bank, the shadow,
can be written. A write and a switch request never meet on one bank: a write
completing on the same edge as a request is applied first, and from the next
cycle the shadow is locked. In adaptive mode only the adaptation sequencer
writes the shadow.

9.4 Kernel writes against slots
-------------------------------

A ``KDATA`` write whose address lies inside the range of a slot that is valid,
waiting to become valid, or busy is refused with ``PSLVERR`` and sets
``KERNEL_REFUSED``. A ``KDATA`` write refused for another reason (address
alignment or strobes) sets only ``PSLVERR``. Any other
write enters the kernel write queue and is applied in a free kernel-store cycle.
To replace a kernel, software clears ``VALID``, waits for ``BUSY`` to clear,
loads the kernel and sets ``VALID``. A symbol latches its slot, base and valid
bit at its first beat, and a symbol whose slot is not valid passes TR untouched.

9.5 Capture readback
--------------------

Capture readback is refused while a capture is running. Between captures it
returns the stored values of the last capture, and a capture started during a
readback sequence makes later reads error.

10 Transmit Schedule
====================

10.1 Drain schedule
-------------------

The time base t is ``TIMESTAMP``, the number of enabled cycles since reset.
Guard insertion emits one input-rate sample in every enabled cycle whose t is
a multiple of 8, called a slot. A symbol of size N and guard G occupies N + G
consecutive slots, so its period is T = 8 (N + G) enabled cycles. Its slots
carry samples N - G to N - 1 (the cyclic prefix) and then samples 0 to N - 1.
The first of them carries the symbol-start marker.

For each symbol, F is the value of t in the cycle its buffer leaves FILL, and
R = ``RESERVE`` x (N + G) / 2 is its TR reserve in enabled cycles, taken from
its descriptor. Symbols drain in the order they arrived. The scheduled start S
of a symbol is found as follows.

* The first symbol after reset, and the first symbol after an underflow, starts
  in the first slot at or after F + R in which it is ready.
* Every other symbol is scheduled for the slot that follows the last slot of
  the symbol before it. If it is ready then, it starts there.
* If it is not ready then, that slot and every later one carries a zero sample
  until the symbol starts under the first rule. This is an underflow.

A symbol is ready for slot S when its buffer is in WAIT_OUT in the enabled
cycle at t = S - 8. The first zero slot of each
underflow sets ``UNDERFLOW`` and increments ``CNT_UNDERFLOW`` once, including
the case where no further symbol has arrived at all. Zero slots before the first
symbol after reset are not an underflow.

A symbol whose size differs from that of the symbol drained before it sets
``SIZE_CHANGE`` as it starts. The first symbol after reset does not.

The TR deadline of the symbol being reduced is its scheduled start, computed
from the symbols ahead of it (the remaining slots of the symbol draining plus
the periods of the symbols waiting in WAIT_OUT). TR checks before each pass
that the pass will end before the deadline.

10.2 Timing constants
---------------------

The fixed latencies that place events in time are listed below, in cycles.

.. list-table:: Timing constants
   :header-rows: 1
   :widths: 15 60 25

   * - Name
     - Definition
     - Value
   * - D_F
     - For a symbol not zero-filled, F is t in cycle D_F, counting the cycle
       that begins at the edge that accepts the closing beat as cycle 1 (clock
       cycles)
     - 5
   * - L_TX
     - From the slot that emits a sample to the enabled cycle that writes its
       direct image into the DAC output buffer (enabled cycles)
     - 284
