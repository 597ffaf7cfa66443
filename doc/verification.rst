=====================================
Turtledove-DFE Verification Plan
=====================================

1 Approach
==========

The block is verified against one NumPy transaction-level model
(``dv/model/tdv_model.py``) with a fixed-point mode, bit-exact to the datapath
specification, and a floating-point mode. The model and every test are written
from the specification without reference to the RTL bodies. Expected values
come from the model or from the specification's own rules, never from the
design. Where the model and the RTL disagree, the specification decides which
is fixed.

A test case is a JSON file in ``dv/tests/cases/``. ``gen_vectors.py`` turns it
into the beats, register operations and settings that the module-based
SystemVerilog testbench (``dv/tb/``) plays into ``tdv_top``. The testbench
records every DAC transfer and the events it sees, and ``check_top.py``
compares the whole DAC stream sample by sample with the model, checks the
schedule rules, the marker count and the counters and status read at the end.
Every simulation runs with assertions on and from random initial state, with a
cycle watchdog.

2 Tests
=======

2.1 Unit tests
--------------

The units with the most state have testbenches of their own. They are listed
below with the make target that runs them.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Content
     - Target
   * - ``unit_intake``
     - Stored words, descriptors, early and late ``tlast``, invalid codes, no
       free buffer, TR pair port, reset with traffic
     - ``make test``
   * - ``unit_guard``
     - Prefix and body order, unaligned prefix, back-to-back symbols, underflow
       and restart, size change, stalls, time-base wrap, reset
     - ``make test``
   * - ``unit_interp``
     - Half-bands and limiter against an independent implementation of the
       datapath equations, with stalls and marker-timed settings, the latency
       against L_INTERP, and on a multitone to 0.425 of the symbol sample rate
       the ripple and image attenuation limits of the cascade
     - ``make test``
   * - ``unit_interp_short``
     - The same testbench and model on a test-only coefficient table of
       shorter stages (T = 10, 6 and 6), bit-exact and with the latency that
       the stage formula of the datapath specification, section 3.1, gives
       for that table
     - ``make test``
   * - ``unit_regs``
     - Reset values, access types, every PSLVERR case, wait states, locks,
       events, counters and interrupt, and every phase value in
       ``ADAPT_STATUS``
     - ``make test``
   * - ``unit_tr``
     - TR engine and step control bit-exact against the model on 140 symbols
       of 1K to 32K, wrap peaks, ties, early and deadline exits, skips, reset
       in a sweep
     - ``make test``
   * - ``unit_dpd_smoke``
     - Identity banks in every mode, identity-equivalent banks across a switch
     - ``make test``
   * - ``dpd``
     - Bit-exact against the model with random banks, switches, modes, stalls,
       timeouts and reset, and NMSE against the floating-point model
     - ``make dpd-figures``
   * - ``model``, ``filters``
     - Model self-tests, half-band ripple and attenuation with SciPy, filters
       against ``scipy.signal.lfilter``
     - ``make test``
   * - ``unit_align``
     - Capture and alignment against the reference of the alignment accuracy
       bounds: full 16K captures at d0 = 0 and 63, fractions
       across [0, 1), gain and phase, every rejection cause and the clip limit,
       correlation ties, replay under random back-pressure, reset in mid-capture,
       and the alignment flag raised for every accepted capture and for no
       rejected one
     - ``make test``
   * - ``unit_regress``
     - Loaded Gram and cross entries, block exponents, size, trained mask and
       knot rejection of each problem bit-exact against the fixed-point model
       and within the accuracy bound, 64 to 16384 samples, directed knot
       sequences, replay gaps, reset and abort, cycle counts (section 2.5)
     - ``make test``
   * - ``unit_solver``
     - 240 Hermitian matrices of 1 to 32 unknowns up to condition 1e4 against
       ``scipy.linalg.solve``, near-singular and constant-envelope matrices
       rejected with the solution unchanged, boundary cases, reset in mid-solve,
       an abort at eight points of every third solve with the abort rules of
       section 6.4 of the adaptation specification and the solve run again
     - ``make solver-figures``
   * - ``unit_adapt``
     - Sequencer against scripted stand-ins of its neighbours: rounds, final
       check, rollback and margin, rejected checks, knot extension, rejections
       without a write, ``STOP`` and a mode change in every state (mid-capture,
       mid-regression and mid-solve included) held to the 32-cycle exit, the
       abort pulse, the bank in use and a new sequence, a switch left
       outstanding by an exit, a capture of the other bank, switch timeouts of
       a round switch and a rollback, the watchdog on each of the four waits,
       reset, and the phase against the step and the stand-ins' handshakes in
       every cycle, every sequencer state and every phase value reached
     - ``make test``

2.2 Top-level tests
-------------------

The top-level cases are listed below. Each compares the full DAC stream with
the model.

.. list-table:: Top-level cases
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Content
   * - ``basic_1k_sideband``
     - 1K symbols with the sideband
   * - ``size_guard_sideband``
     - every FFT size from 1K to 32K, sizes and guards from the sideband
   * - ``size_guard_override``
     - every FFT size with size and guard from ``FRAME``
   * - ``guards_1k_sideband``, ``guards_2k_override``
     - every guard code
   * - ``dac_backpressure``
     - random DAC back-pressure in mid-symbol
   * - ``dac_ready_drops``, ``dac_long_stalls``
     - DAC ready low on single random cycles across a size change, and for
       runs of 1 to 3,000 cycles, through the two-entry output buffer
   * - ``dac_ready_reset``, ``dac_ready_reset_first``
     - DAC ready low through a mid-traffic reset and in the first cycles
       after it, with random or constant ready otherwise
   * - ``input_gaps``
     - random gaps on the input stream
   * - ``realtime_underflow``
     - real-time paced input with a late symbol, underflow and schedule restart
   * - ``size_change_busy``
     - a size change with all three buffers busy
   * - ``input_errors``
     - early ``tlast``, late ``tlast``, invalid size and guard codes
   * - ``bank_switch``
     - random coefficients in both banks, switches at symbol boundaries,
       refused writes to the active and the locked bank
   * - ``mode_bypass_frozen``
     - bypass to frozen and back with no sample lost or repeated
   * - ``limiter_clip_bypass``
     - limiter clip level and bypass changes at markers
   * - ``interp_band_multitone``
     - 1K symbols with guard 1/4 carrying 20 equal tones from 0.012 to 0.414
       of the input rate, periodic across the guard, limiter and DPD
       bypassed, with the gain of every tone within the passband ripple and
       every image below the image attenuation of the half-band cascade
       (datapath specification, section 3.1), both measured on the DAC
       stream
   * - ``reset_mid_traffic``, ``reset_backpressure``
     - reset in mid-traffic, and an access on every port in the first cycle
       after reset ends
   * - ``mode_adaptive_timeout``
     - a switch request that times out, adaptive mode at a marker with bank
       writes and requests refused
   * - ``size_change_pairs``
     - 31 symbols whose sizes take every ordered pair of distinct sizes from
       1K to 32K once, with guard codes 0 to 6 in turn
   * - ``reg_reset_values``
     - every register, slot and bank word against the reset values of the
       register tables after power-on, and again after a reset in
       mid-traffic that follows a kernel load, a bank switch, frozen mode,
       symbol errors, a size change and an accepted capture, with every
       writable register written with its undefined bits set and read back
       (none above a range that covers the whole word)
   * - ``reg_access_errors``
     - every ``PSLVERR`` case that needs no traffic (unmapped and misaligned
       addresses, partial strobes, read-only registers, values outside and at
       the ends of each range, values with bits set above a range,
       ``KADDR`` above 65535, ``CORR_LEN`` against ``CAP_LEN``, ``START``
       outside adaptive mode), each followed by reads that show no change,
       then W1C clearing, ``IRQ_STATUS`` and ``o_irq`` under the mask during
       traffic
   * - ``reg_kernel_readback``
     - ``KDATA`` reads after queued writes on an idle kernel store, after a
       burst that wraps the store and while the TR passes of an 8K symbol
       hold it, with ``KADDR`` advanced by every read
   * - ``tr_8k_accuracy``
     - 8K, 1% of the active carriers reserved, 16 passes, with the
       data-carrier error and PAPR targets checked
   * - ``tr_single_tone``
     - a reserved set of a single tone
   * - ``tr_wrap_peak``
     - peaks at N - 1 and at 0, a tie across the wrap, 32 passes
   * - ``tr_kernel_reload``
     - refused kernel writes in mid-traffic, VALID cleared, reload and VALID set
   * - ``tr_size_change``
     - 16K to 32K with three buffers busy and a 32K kernel that wraps the store
   * - ``tr_deadline_reserve``
     - a small TR reserve, so TR stops at the deadline
   * - ``tr_early_exit``
     - the early-exit boundary, with DAC back-pressure and input gaps
   * - ``tr_passes_every_size``
     - 32 passes at every size with guard 1/128 within the TR reserve
   * - ``tr_realtime_first_off``
     - real-time source whose first symbol has TR off
   * - ``tr_reset_mid_traffic``
     - reset during TR and a kernel reload after it
   * - ``tr_review_realtime_8k``
     - one 8K symbol per period with guard 1/8, the first with TR off, 16
       passes with exit 0 read from ``TR_STAT0`` after every symbol
   * - ``tr_review_kernel_reload_8k``
     - 8K traffic on two slots, ``KDATA`` refused while a slot is valid and
       while it is busy, reload of that slot while the other slot's symbol
       runs TR, with at most 8 wait states per write
   * - ``tr_kernel_load_32k_sweep``
     - an 8K kernel loaded into a slot that is neither valid nor busy, with
       ``KDATA`` writes back to back while 32K symbols of another slot run TR
       sweeps, and at most 8 wait states per write
   * - ``tr_review_two_32k``
     - 16K to 32K with three buffers busy, then two 32K kernels that fill the
       store, TR on every symbol
   * - ``tr_review_passes_half_period``
     - 32 passes with exit 0 at every size from 32K to 1K with guard 1/128,
       each symbol started after an underflow so that its budget is its
       reserve
   * - ``loop_8rounds``
     - eight rounds against the testbench amplifier with observation noise at
       -55 dB, run by ``make adapt-figures``, with the three closed-loop
       figures measured as section 2.4 defines
   * - ``loop_a3_cubic``
     - cubic amplifier y = u (1 - 0.15 abs(u)^2), limiter at full scale and
       8 dB above rms, knot range 1.03, the same three figures and the
       sequencer log of section 2.6
   * - ``loop_a3_backoff``
     - the case above with the limiter clip and the rms at 0.75 of its own,
       so the DPD output stays below the DAC full scale, with the NMSE and
       floating-point figures judged
   * - ``loop_aclr_periodic``
     - the rounds, windows and amplifier of ``loop_8rounds`` on 8K symbols
       with guard 1/4 that all carry the same data on every fourth carrier,
       so the stream repeats every 2,048 input samples and has no step at a
       symbol boundary, limiter clip at full scale above its peak
   * - ``loop_scatter``
     - one bank near convergence loaded in frozen mode on the stimulus and
       amplifier of ``loop_8rounds``, 16 software captures, spread of E/P and
       of the fractional delay against the best delay of each capture
   * - ``loop_margin``
     - damping 1/16, observation noise raised by half of ``NMSE_MARGIN`` and
       then by twice it, bank kept after the first step and rolled back by
       the final check after the second
   * - ``loop_limiter_r2``
     - limiter at 0.7 of full scale with knot range 1.0, sparse knots held
       below the highest trained knot and extrapolated above it
   * - ``loop_knot_gap``
     - 1K OFDM symbols at 0.07 rms alternating with constant-envelope tones at
       0.55 of full scale, so that sparse knots lie between trained knots, one
       round holding them (marked long)
   * - ``loop_rollback_1k``, ``loop_rollback_32k``
     - a worse bank after an amplifier change, rolled back at 1K and 32K with
       guard 1/128
   * - ``loop_check_reject``
     - a worse bank whose first check capture is rejected by an observation
       gap, then rolled back without ``CHECK_FAILED``
   * - ``loop_last_round``
     - a worse last bank rolled back before ``ADAPT_DONE``
   * - ``loop_constant_envelope``, ``loop_clipped_capture``
     - a constant-envelope capture rejected by knot count and a clipped
       observation capture, both banks unchanged
   * - ``loop_sparse_knots``
     - a 2K OFDM capture under a ``KNOT_MIN_COUNT`` of 512, so knots are
       occupied but none is trained, rejected with ``KNOT_REJECT`` and both
       banks unchanged
   * - ``capture_full_d0_zero``, ``capture_full_d0_63``
     - 16K captures with ``CAPTURE`` in bypass and in frozen mode, the total
       delay placed 0.2 and 63.1 cycles past ``COARSE_DELAY``
   * - ``capture_sweep_quarter``, ``capture_sweep_half``,
       ``capture_sweep_three_quarter``
     - five captures of 2048 pairs each, ``COARSE_DELAY`` stepped so that d0
       runs from 0 to 62, amplifier delays with fractions 0.25, 0.5 and 0.75,
       gains from 0.6 to 1.3 and phases from -120 to 170 degrees
   * - ``capture_least_error``
     - 32 software captures each of 64 pairs with ``CORR_LEN`` 64, 256 pairs
       with 128 and 512 pairs with 111, in frozen mode with a bank near
       identity whose second filter taps are 1/16 in each part, on 1K QPSK
       symbols over 27/32 of the carriers at 0.15 rms, with the amplifier
       delay stepped across one sample between captures, so that delta is
       held to the delay of least error where the amplifier's distortion
       shapes the error. Each capture starts on a fixed cycle, so the
       captured samples do not depend on the alignment time
   * - ``capture_obs_gap``
     - observation gaps before, inside and after a capture and on its last
       observed sample
   * - ``capture_dac_stall``
     - DAC stalls outside the capture window, in the pairs and in the
       observed tail
   * - ``capture_clip_limit``, ``capture_clip_partial``
     - every observed sample clipped with ``CLIP_LIMIT`` one below and
       exactly at the count, and partial clipping with a zero and a high
       limit
   * - ``capture_bank_span``
     - a switch that lands inside a 16K capture, then a capture on the new
       bank
   * - ``capture_reset_mid``
     - reset in mid-capture with an access on every port in the first cycle
       after it, then an accepted capture
   * - ``capture_read_errors``
     - ``CAP_X``, ``CAP_U`` and ``CAP_Y`` while busy, at and past their limits,
       and after a new capture starts
   * - ``capture_read_adapt``
     - ``CAP_X``, ``CAP_U``, ``CAP_Y`` and ``CAP_ADDR`` read in bursts of 16
       indices every 600 cycles through a round and its final check at 64
       pairs, then the final capture dumped
   * - ``capture_align_time``
     - captures at d0 from 0 to 63 with ``STATUS`` polled every cycle, so that
       the end of each is held to the cycle counts of section 2.8 of the
       adaptation specification
   * - ``adapt_reactive_switch``
     - the testbench's reactive operations against switch requests, with
       bank dumps and scheduled gaps and stalls
   * - ``adapt_mode_changes``
     - adaptive to frozen, bypass and back in mid-round, and adaptive to
       bypass at the input-filter step, with captures of 1024 pairs
   * - ``adapt_stop_steps``
     - ``STOP`` in the settle, capture, knot, input-filter and switch steps,
       each followed by a new ``START``
   * - ``adapt_halt_bound``
     - ``STOP`` and a change to frozen mode in the settle, capture, check,
       knot, output-filter, input-filter, damping, write and switch steps, in
       mid-capture and mid-regression, each followed within 32 cycles by
       ``ADAPT_STATUS.BUSY`` and ``CAP_STATUS.BUSY`` read as zero, then a bank
       dump and a new ``START``
   * - ``adapt_reset_mid_round``
     - reset during the regression of a round with an access on every port
       in the first cycle after it, then one round and its final check
   * - ``adapt_stop_phases``
     - ``STOP`` in mid-regression and mid-solve of the knot, output-filter and
       input-filter problems at a 64-pair capture, each written once
       ``ADAPT_STATUS`` has shown the step and phase for a set time, with
       ``BUSY`` read as zero within 32 cycles of every ``STOP``, both banks
       read back unchanged across every stopped round, and a new ``START``
       whose round and final check end with ``ROUND_DONE`` and
       ``ADAPT_DONE`` and no rejection or rollback
   * - ``gate_tr_frozen``, ``gate_tr_frozen_one``
     - three 1K symbols, and one, with TR and the limiter on and the DPD
       frozen on a random bank, static registers and the DAC always ready,
       so that the same stimulus can also drive the whole-block netlist
       (``make gate DESIGN=tdv_top GATE_BLOCK=case``)

Every ``ADAPT_STATUS`` read of every case is also held to the phase rules of
section 5.1 of the adaptation specification. ``PHASE`` reads ``IDLE`` whenever
``BUSY`` reads zero, and otherwise a phase that the step read with it allows,
because both change in the same cycle. The table below gives the pairs.

.. list-table:: Step and phase pairs of a running sequence
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Phases
   * - ``SETTLE``
     - ``SETTLE``
   * - ``CAPTURE``
     - ``CAPTURE``, ``ALIGN``
   * - ``CHECK``, ``ROLLBACK``
     - ``CHECK``
   * - ``KNOTS``, ``HOUT``, ``HIN``
     - ``REGRESS``, ``SOLVE``, ``UPDATE``
   * - ``DAMP``, ``WRITE``, ``SWITCH``
     - ``WRITE``

``dv/tests/run_tr_review.sh`` runs the four ``tr_review`` cases and then
``check_tr_review.py``, which pairs every ``TR_STAT0`` read with the symbol
it follows and measures each symbol's TR budget and TR time from the logged
events. The budget runs from the closing beat plus D_F to the DAC marker less
L_TX. The TR time runs from the first ``BUF_STATE`` read that shows the
symbol's buffer in TR to the first that shows it in WAIT_OUT, with one read
every two cycles. The last run of ``tr_review_passes_half_period`` gave the
figures below, in cycles, with 32 passes and exit 0 on every symbol.

.. list-table:: Measured TR time with 32 passes and guard 1/128
   :header-rows: 1
   :widths: 16 16 16 16 36

   * - N
     - TR time
     - Budget
     - Half period
     - Specified, 32 (N/16 + 44)
   * - 32768
     - 66962
     - 132102
     - 132096
     - 66944
   * - 16384
     - 34194
     - 66054
     - 66048
     - 34176
   * - 8192
     - 17810
     - 33030
     - 33024
     - 17792
   * - 4096
     - 9618
     - 16518
     - 16512
     - 9600
   * - 2048
     - 5522
     - 8262
     - 8256
     - 5504
   * - 1024
     - 3474
     - 4134
     - 4128
     - 3456

The worst case is 1K, where 32 passes take 84% of half the period.

In ``tr_review_realtime_8k`` every reduced symbol had a budget of 36,871
cycles, seven more than half the period, and ran all 16 passes.
``tr_review_kernel_reload_8k`` and ``tr_review_two_32k`` carry no pass-count
rule and pass on the top-level checks alone.

The capture cases read the results and both capture memories back and compare
them with ``tdv_align_model.py``, which evaluates section 2 of the adaptation
specification on the words read. Its reference is the one that section 2.6 of
that specification names: the equations in double precision, with h_k(mu), yr
and z in the formats of section 2.7. The taps are formed from mu with 16
fraction bits in the order and with the truncations that section 2.7 gives,
and lie within 1.5 LSB of the cubic Lagrange polynomials for h_-1 and h_2 and
within 1 LSB for h_0 and h_1. yr and z are rounded to nearest, with ties
upward, at 15 fraction bits and saturated to 18 bits, and z is divided by the
unrounded gain. E is exact on the saturated differences.
The unit test ``unit_align`` and the alignment check of ``check_adapt.py`` use
the same reference.

d0, P, the clip count, the causes and the bank are compared exactly. Where the
E/P of the reference at its final delta is -20 dB or lower, delta, G and E are
held to the bounds of section 2.6 against that reference. Above that level
delta is not bounded, and G and E are held against the same evaluation at the
delta that the design reports. The unit test writes its expected values before
the run, so for such a capture its testbench evaluates h_k(mu), yr, G, z and E
at the reported delta itself, in the same formats. Every bound needs the gain
of the evaluation that it is held against to lie in the range of section 2.6.
A zero gain, for which G and every z(n) are zero by rule, is held to those
exact values. A capture outside these conditions is printed with the bounds
that it is not held to.
The delay of least error is found without the roundings of section 2.7, on a
grid of 0.002 samples over the whole range of delta, and refined to
5 10^-5 by golden sections. delta is held within 0.003 samples of it where
that section gives the bound. The checker also places each capture in the recorded
streams. u must be a run of consecutive DAC samples, x the model's DPD input
for the same samples, u(0) the DAC sample of cycle c0, and y_c(k) the
observation word of cycle c0 + ``COARSE_DELAY`` + k. The expected causes are
taken from the recorded gaps, stalls and switch markers, and the end of each
capture is compared with the cycle counts of section 2.8.

Every run is also held to the rules below, which need only the APB transfers
and the recorded streams.

* ``check_top.py`` follows ``CAP_ADDR``, ``KADDR`` and the ``KDATA`` words
  written through every transfer, dumps and polls included. A read of
  ``CAP_ADDR`` or ``KADDR`` must return the index so reached, and a ``KDATA``
  read the word last written at its address since the last reset.
* A capture read at or past its limit must be refused. A capture read that
  is refused between two ``CAP_STATUS`` reads that show ``BUSY`` clear and
  lie fewer than ``CAP_LEN`` cycles apart fails, because the memories are
  busy for at least ``CAP_LEN`` cycles at a time. A capture read that starts
  in the cycle after the transfer before it completes must take no wait
  state when refused and exactly three when answered.
* The capture words read between two signs of a busy memory (a refused read,
  ``BUSY`` read as set, or a pause of ``CAP_LEN`` cycles) must come from one
  capture, placed as above, and a later group must not return an earlier
  capture than the group before it. Groups read before the first sign of a
  busy memory after reset are not judged, because the memories hold no
  capture until one has run.
* The testbench logs every change of ``o_irq``. One or two cycles after
  every ``STATUS`` or ``IRQ_STATUS`` read the level must equal the OR of the
  value read under ``IRQ_MASK``.
* A write with a partial strobe must be refused, and a ``KDATA`` write so
  refused sets no ``KERNEL_REFUSED``. A ``CORR_LEN`` write is judged against
  the ``CAP_LEN`` written before it.
* A symbol closed by an early ``tlast`` that needs a zero fill may start up
  to 1,024 cycles later than D_F alone would place it, since section 3.1 of
  the interface specification bounds the zero fill but does not fix it.

The register cases take their expected values from the register tables of
the interface specification, typed into their generator
(``dv/tests/cases/gen_apb_cases.py``) rather than taken from the model.
``TIMESTAMP`` is left out of the reset reads, and so are ``TR_STAT0`` and
``TR_STAT1``, whose reset value the tables do not give. ``ADAPT_LAMBDA``,
``ADAPT_EPSILON``, ``NMSE_MARGIN``, ``CLIP_LIMIT``, ``KNOT_MIN_COUNT``,
``SETTLE`` and ``CAP_ADDR`` have no stated width, so they are written with
values of at most 15 bits and their undefined bits are not tested.

In adaptive mode the sequencer writes the shadow bank without APB traffic, so
the cases read both banks after every ``ROUND_DONE``, ``ROLLBACK`` and
``STOP``. The checker then decides at each marker whether the bank in use
stayed or was replaced by a content that a dump read back, taking the first
choice that reproduces the whole segment up to the next marker exactly. The
whole DAC stream is still compared sample by sample, and the switches found
must agree with ``CNT_SWITCH`` and ``DPD_SWITCH.ACTIVE``, with a switch at the
DAC ahead of every ``ROUND_DONE`` and ``ROLLBACK`` that a wait saw. A bank that
is switched in and replaced before any dump reads it cannot be found, and its
samples are reported as mismatches.

The last run of these cases on the integrated top passed all of them. The
captures matched the model with d0 from 0 to 63, delta within 2^-16, c0 four
cycles after the ``CAPTURE`` write and u(0) the DAC sample of cycle c0, and
``STATUS`` showed the end of every capture three cycles after the count of
section 2.8. The sequencer cases found six, two and one sequencer switches
(including rollbacks) and compared every DAC sample. The capture cases run
0.15 to 0.73 million cycles each and the sequencer cases 0.47 to 1.35 million,
about 50 minutes of simulation together on a loaded host, or about six
minutes of the suite on eight cores.

The closed-loop cases are kept in ``dv/tests/cases/loop/`` and run by
``dv/tests/run_loop.sh``, which is the top-level runner with its loop suite
selected. It builds the same testbench, compares the whole DAC stream with ``check_top.py`` and then runs
``check_adapt.py`` on the capture and bank dumps. After its settling time a
round at a 16K capture takes about 3.9 million cycles, of which the
alignment takes 283,527 and the three regression problems 3,641,122, so the
cost of a case is set by its rounds. Every capture needs DAC transfers, so
the stream of a long case must outlast its last capture. Each stream is sized
to last 10% past the closing operations of its case when every bank switch
and every wait for a symbol boundary takes its longest time and three banks
are rolled back, or one bank per check where the case has fewer than three
checks. The stream ends with the last sample of its last symbol at the DAC,
because the zero slots that follow it hold nothing to capture.
``check_adapt.py`` holds every run to this rule through
``check_closing.py``. Every status and register wait, write, amplifier
change, recorded window, scheduled gap and stall must end inside the stream,
a sequence that was started must be seen to end by ``ADAPT_DONE`` or a
``STOP`` write, and the lines of a sequencer log must fall inside it. Dumps
and reads of held state may follow the stream. The part of the stream left
after the last of these operations, as a share of the span from the first
status wait, must be 10% or more, because the longest waits and the extra
rollbacks of the rule can only shorten it. Where the simulation stops inside
the last symbol, that symbol's end is placed one cycle a sample after its
last logged transfer, which holds while the DAC ready is high. A case that
reads
a capture back while the sequencer runs sets ``SETTLE`` to 393,216 cycles,
because the readback takes about 246,000 cycles and the next capture would
otherwise overwrite the memory being read. Cases marked ``long`` in their
``loop_checks`` run only when named or with ``LOOP_LONG=1``, and ``make test``
runs the others.

The last run of each case is listed below with the RTL it ran on. Commit
62a8e68 holds the regression round of 3,641,122 cycles, and the long cases
listed with it ran there with the stream lengths given above. Each ran as
``run_loop.sh`` runs it, with the simulation and then ``check_top.py`` and
``check_adapt.py`` on the kept run folder, two cases at a time. Commit 905720e
holds the sample-major regression before the timing and area changes of its
front, and 6433f92 the RTL before the sequencer phase field of
``ADAPT_STATUS`` and the alignment flag were added. The five cases of ``make
test`` passed on 6433f92 in the clean-clone CI run of section 5. Commit
3fc5857 holds the later part cuts but the alignment stream's, and the five
long cases run on it gave the same figures and cycle counts as on 62a8e68.
``loop_a3_backoff`` gave the same figures and round ends as on 48dcebb, over
its present 647 symbols. Commit cb4b06c holds the intake's registered role
bits and reset staging, and ``loop_knot_gap`` and ``loop_margin`` gave the
same figures and cycle counts on it, with stream margins of 16.5% and 60.9%
after their closing operations.

.. list-table:: Closed-loop runs
   :header-rows: 1
   :widths: 24 20 12 44

   * - Case
     - Run by
     - RTL
     - Result
   * - ``loop_constant_envelope``
     - ``make test``
     - 6433f92
     - pass
   * - ``loop_clipped_capture``
     - ``make test``
     - 6433f92
     - pass
   * - ``loop_check_reject``
     - ``make test``
     - 6433f92
     - pass
   * - ``loop_rollback_1k``
     - ``make test``
     - 6433f92
     - pass, final E/P -41.01 dB
   * - ``loop_last_round``
     - ``make test``
     - 6433f92
     - pass
   * - ``loop_knot_gap``
     - ``LOOP_LONG=1``
     - cb4b06c
     - known failing, fractional delay of two captures off the delay of
       least error, sparse knots held
   * - ``loop_limiter_r2``
     - ``LOOP_LONG=1``
     - 3fc5857
     - pass, final E/P -52.50 dB
   * - ``loop_rollback_32k``
     - ``LOOP_LONG=1``
     - 62a8e68
     - pass, final E/P -45.03 dB
   * - ``loop_8rounds``
     - ``make adapt-figures``
     - 62a8e68
     - known failing on the adjacent-channel figure, figures below
   * - ``loop_a3_cubic``
     - ``LOOP_LONG=1``
     - 3fc5857
     - known failing on the adjacent-channel figure, figures below and in
       section 2.6
   * - ``loop_a3_backoff``
     - ``LOOP_LONG=1``
     - 3fc5857
     - pass, final check E/P -56.47 dB, figures below
   * - ``loop_aclr_periodic``
     - ``LOOP_LONG=1``
     - 3fc5857
     - pass, figures below
   * - ``loop_scatter``
     - ``LOOP_LONG=1``
     - 62a8e68
     - pass, figures below
   * - ``loop_margin``
     - ``LOOP_LONG=1``
     - cb4b06c
     - known failing, figures below

The runs on commit 62a8e68 are listed below, with the cycles to the last DAC
transfer. The testbench passed in every one with no design assertion, and
``check_top.py`` found every DAC sample equal to the model and, except in
``loop_knot_gap`` and ``loop_margin``, every capture within its bounds. On 8K
symbols with guard 1/8 a round after its settling time took 3,882,913
cycles, and a round that ended in a rollback 589,840 cycles. The rollbacks
include that of the final check. The stream margin is the part of the stream
left after the done of the last capture, as a share of the span from the
first wait of the case to that done. Wall times are from the shared 8-core
host at a load average of 16 to 23, with three layouts running.

.. list-table:: Long closed-loop runs on commit 62a8e68
   :header-rows: 1
   :widths: 20 12 10 10 12 12 12 12

   * - Case
     - Cycles
     - Rollbacks
     - Stream margin
     - Sequencer switches
     - Simulation
     - ``check_top.py``, peak memory
     - ``check_adapt.py``, peak memory
   * - ``loop_8rounds``
     - 47,767,702
     - 4
     - 13.2%
     - 12
     - 2,927 s
     - 230 s, 2.31 GB
     - 20 s, 0.12 GB
   * - ``loop_a3_cubic``
     - 47,767,702
     - 3
     - 14.8%
     - 11
     - 2,931 s
     - 275 s, 2.31 GB
     - 28 s, 0.16 GB
   * - ``loop_limiter_r2``
     - 18,055,318
     - none
     - 28.9%
     - 3
     - 1,509 s
     - 157 s, 0.91 GB
     - 3 s, 0.05 GB
   * - ``loop_rollback_32k``
     - 16,133,700
     - 1
     - 70.0%
     - 3
     - 1,719 s
     - 148 s, 0.80 GB
     - 2 s, 0.06 GB
   * - ``loop_aclr_periodic``
     - 48,050,326
     - none
     - 19.8%
     - 8
     - 5,712 s
     - 701 s, 2.34 GB
     - 38 s, 0.12 GB
   * - ``loop_knot_gap``
     - 6,145,110
     - none
     - 16.2%
     - 1
     - 1,095 s
     - 136 s, 0.40 GB, fails
     - 2 s, 0.07 GB
   * - ``loop_margin``
     - 5,300,518
     - 1
     - 60.4%
     - 3
     - 1,029 s
     - 88 s, 0.36 GB, fails
     - 3 s, 0.04 GB
   * - ``loop_scatter``
     - 11,862,334
     - none
     - 74.5%
     - none
     - 2,165 s
     - 145 s, 0.65 GB
     - 14 s, 0.06 GB

In every window of ``loop_8rounds`` and ``loop_a3_cubic`` the fixed-point
DPD model with the RTL's final bank was bit-exact to the DAC words, and the
Python amplifier matched the recorded output to -295.6 dB of its rms or
better. ``loop_a3_backoff`` ran 41.35 million cycles on the RTL of commit
48dcebb, and ``check_top.py`` found all 41,353,356 DAC samples equal to the
model and the eight sequencer switches. At 647 symbols on commit 3fc5857 it
ran 47.77 million cycles, again with every DAC sample equal to the model.
The final E/P of ``loop_rollback_1k`` is from a run with the sequencer log
on, from a copy of the case with ``record_adapt`` set, which passed in 490 s
of simulation.

In ``loop_knot_gap`` the alignment of the RTL equals that of the model on
every capture, but d0 moves from 7 to 8 to 10 over its three captures, and
the fractional delay of the round and check captures lies 0.004 and 0.016 of
a sample from the delay of least error, beyond the 0.003 that
``check_top.py`` allows. On the RTL of commit 905720e d0 went from 7 to 6 to
9, and the two captures lay 0.004 and 0.247 from it. The loop checks of the
case pass, with 9 knots trained, the highest at 18 and the sparse knots 7 to
16 held.

Note that the E/P of one capture follows the content of that capture as well
as the bank, so the on-chip E/P is a noisy measure of a bank.
``loop_scatter`` measures that spread (figures below), and the closed-loop
figures are taken by the procedure of section 2.4 instead.

``make adapt-figures`` runs ``loop_8rounds`` and prints the three closed-loop
figures of the requirements with their mean and spread, and the bound of
section 2.4 beside them. The other cases of the table below were run by
``LOOP_LONG=1 dv/tests/run_loop.sh``. Each column names the RTL it ran on,
and a figure that the run did not print is marked as not recorded.

.. list-table:: Closed-loop figures, mean over four windows and spread
   :header-rows: 1
   :widths: 22 12 17 17 16 16

   * - Figure
     - Target
     - ``loop_8rounds``, 62a8e68
     - ``loop_aclr_periodic``, 3fc5857
     - ``loop_a3_cubic``, 3fc5857
     - ``loop_a3_backoff``, 3fc5857
   * - Output NMSE after eight rounds
     - -40 dB or less
     - -68.59 dB, spread 1.71 dB, pass
     - -59.32 dB, pass
     - -44.57 dB, spread 6.51 dB, pass
     - -68.06 dB, spread 1.87 dB, pass
   * - Floating-point ALS, same chain
     - within 1.5 dB
     - +0.21 dB, pass
     - +0.05 dB, pass
     - +0.00 dB, pass
     - +0.14 dB, pass
   * - Adjacent-channel power below bypass
     - 20 dB or more
     - 8.02 dB, fail
     - 25.14 dB, pass
     - 1.72 dB, fail
     - 0.95 dB, not judged
   * - Bound, bypass ratio less the ratio of x
     - none
     - 8.02 dB
     - 45.14 dB
     - 1.87 dB
     - 0.96 dB
   * - Ratio of the DPD input x
     - none
     - -47.85 dB
     - -85.45 dB
     - -31.81 dB
     - -33.76 dB
   * - Gain over the three windows inside a symbol
     - none
     - 40.73 dB
     - 25.15 dB
     - 8.34 dB
     - 5.75 dB
   * - E/P of the final check capture
     - none
     - -49.64 dB
     - -54.75 dB
     - -45.76 dB
     - -56.47 dB
   * - Banks rolled back
     - none
     - 4 (rounds 3, 6, 7 and 8)
     - none
     - 3 (rounds 3, 6 and 8)
     - none

The adjacent-channel figure of ``loop_8rounds`` and ``loop_a3_cubic`` is set
by the stimulus, not by the predistorter. The DPD input itself holds adjacent
power from every symbol boundary and from the limiter wherever it acts. The
predistorter cannot remove power that its input carries, so in
``loop_8rounds``, where x holds -47.85 dB over the windows, no bank can gain
more than 8.02 dB and the figure reaches that bound, while over the three
windows inside a symbol the gain is 40.73 dB. The window that holds a symbol
boundary sets the mean, because its ratio (-41.83 dB, equal to that of x) lies
about 39 dB above the ratio of the other three. ``loop_a3_backoff`` has the same kind of
stimulus, so its adjacent-channel figure is printed and not judged. The cubic
amplifier at full scale is the subject of section 2.6. The cases that miss a
target are listed in ``dv/tests/known_failing.txt``.

``loop_aclr_periodic`` keeps the amplifier, noise, registers, rounds and
windows of ``loop_8rounds`` and changes only the stimulus, so that the bound
lies well above the target. Every 8K symbol carries the same data on every
fourth carrier, so with guard 1/4 the guard continues the waveform and the
stream repeats every 2,048 input samples with no step at a symbol boundary.
The limiter clip is at full scale, above the peak of the stream. The DPD
input then holds so little adjacent power that the bound is 45.14 dB, and
the predistorter meets all three targets with an adjacent-channel gain of
25.14 dB. Every window holds the same period of the stream,
so the range of each figure is zero and the four windows measure one period
rather than four independent ones. The generator ``gen_loop_cases.py aclr``
writes the case from ``loop_8rounds``. Its run on commit 905720e wrote an
``NMSE_MARGIN`` of 0x800, which in the present format is a factor of 2, and
gave an adjacent-channel gain of 25.23 dB. The case now writes 0x80, the
value of ``loop_8rounds``, and its run on commit 62a8e68 wrote eight rounds
with no rollback.

``loop_scatter`` took 16 captures of one frozen bank on the stimulus and
amplifier of ``loop_8rounds``. The runs on the RTL of commits 905720e and
62a8e68 gave the same figures, and the spread of one capture is listed below. The
delay offset, in samples, is d0 + delta of the alignment less the delay that
minimizes the error of the same capture.

.. list-table:: Spread of one capture, 16 captures of one bank
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity
     - Mean
     - Standard deviation
     - Range
   * - E/P as reported
     - -51.53 dB
     - 4.37 dB
     - 11.57 dB
   * - E/P at the best delay
     - -51.54 dB
     - 4.37 dB
     - 11.58 dB
   * - Delay offset
     - -0.0001
     - 0.0000
     - 0.0000

With the fractional delay placed on the capture's own error (section 2.3 of
the adaptation specification) the delay offset is within 0.0001 of a sample
on every capture, where the parabolic estimate alone was 0.0365 off on
average. The E/P at the best delay still varies by 11.6 dB from capture to
capture, so the spread comes from the content of each capture and not from
the alignment. Three times the standard deviation of the reported E/P is
13.1 dB, and the reset value of ``NMSE_MARGIN`` is set above it at 0xA000
(13.22 dB), as section 5.9 of the adaptation specification states. The three
captures that hold a limiter event are the highest, at -45.9 to -44.5 dB.

``loop_margin`` was run at the reset value of ``NMSE_MARGIN``, written by
``gen_loop_cases.py``. The E/P rise of each step, measured on the stored E and
P of the two captures, is listed below against the margin.

.. list-table:: Rollback margin case
   :header-rows: 1
   :widths: 22 26 26 26

   * - ``NMSE_MARGIN``
     - Step of half the margin
     - Step of twice the margin
     - Result
   * - 0xA000 (13.22 dB)
     - +6.97 dB, kept
     - +26.41 dB, rolled back
     - margin rule met

The figures are from the run on the RTL of commit 62a8e68, where the run on
commit 905720e gave +6.63 and +26.95 dB. The case is known failing because
``check_top.py`` finds the second round's capture (4096 pairs, noise at
-36.4 dB) with delta at +0.29726, 0.0094 samples from the delay of least
error (+0.30662), against the bound of 0.003 in section 2.6 of the
adaptation specification. The RTL matches the model on that capture and lies
within 0.003 of the amplifier's delay, so the delay of least error is the one
moved by the noise. At the earlier reset value, 0x80 in the format of
section 5.9 of the adaptation specification (0.26 dB), the step of half the
margin measured +0.34 dB and was rolled back, because one capture scatters by
up to 0.3 dB at that noise level.

2.3 Coverage
------------

``make coverage`` builds the top-level testbench and every unit testbench
listed in ``dv/coverage/builds.txt``, ``unit_align``, ``unit_regress``,
``unit_solver`` and ``unit_adapt`` included, with Verilator line and branch
coverage, merges the passing runs and counts ``rtl/`` only. The pass rule of
each unit test, and a final check that compares the runs of one build, are
written only in the build list. The coverage runner and the unit's own run
script both read them through ``dv/coverage/build_list.sh``, so a unit gives
the same verdict either way. These instrumented runs are also the
unit and top-level tests of ``make test``, so in ``make ci`` every simulation
runs once and its result serves both steps. Every top-level case runs, the
short closed-loop cases included, except the closed-loop cases marked long,
which CI does not run. A run named with its reason in
``dv/coverage/skipped_cases.txt`` still runs as a test but adds no coverage,
and the list is empty. A case in ``dv/tests/known_failing.txt`` adds no
coverage and is reported as known failing.

Exclusions are listed in ``dv/coverage/exclusions.txt``, each keyed by a marker
in the source (an assertion block, a synthesis-only branch, a function or a
unique line) and given a reason. Saturation branches that end in ``return`` are
among them, because Verilator does not count them, so saturation of the
filters and of TR is not measured by coverage.

The test plan's cover points are bound into the top level
(``dv/coverage/cover_points.sv``) and into every ``tdv_adapt`` instance
(``dv/coverage/cover_points_adapt.sv``), so the sequencer's unit test counts
as well, and are read from the coverage database. They cover every FFT size
and guard, the input errors, the schedule, the bank switch and modes, the
limiter and TR exits, and on the adaptation path the accepted capture and each
rejection cause, each problem, knot and solver rejection, rollback, failed
check, round and sequence done, every sequencer phase, and ``STOP``, mode
changes and reset in mid-round and in the solve. A cover point that no test reaches yet is listed with its reason in
``dv/coverage/known_missed.txt`` and reported as known failing. The run fails
below 90% of lines or of branches, on any other missed cover point, on an
exclusion that does not resolve, and on a failed build or run.

The last run, inside ``make ci`` on a clean clone, gave the results below.

.. list-table:: Coverage results
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Result
   * - Lines of ``rtl/``
     - 5,638 of 5,673 (99.4%)
   * - Branches of ``rtl/``
     - 1,975 of 2,028 (97.4%)
   * - Cover points
     - 58 of 58
   * - Runs
     - 92 passed in 12 builds
   * - Wall time
     - 573 s on 8 cores, beside the other CI suites

The lowest branch figures are in ``tdv_solver_gather`` (17 of 22), the
regression's ``tdv_regress_round`` (8 of 10) and ``tdv_align_stream`` (before
its cut into parts, 47 of 53). The lines and branches that no test reaches are
listed in the run's ``gaps.txt``. Every cover point was hit,
``c_adapt_capture_other_bank`` and the exit and watchdog points
(``c_adapt_abort_capture``, ``c_adapt_abort_problem``,
``c_adapt_round_after_exit`` and ``c_adapt_watchdog``) included.

2.4 Closed-loop measurement
---------------------------

The closed-loop figures of the requirements are measured on the amplifier
output before the observation noise, so that they rate the predistorter and
not one noisy capture. The testbench amplifier writes that output, with the
DAC word, its valid flag and the symbol-start marker, into ``amp.txt`` of the
run folder for a given number of cycles when the case's ``amplifier``
operation sets ``record``. A window is one software capture
(``ADAPT_CTRL.CAPTURE``) taken in that time. Its u is placed in the recorded
DAC words, and its x, which ``check_top.py`` holds to the model's DPD input,
is the reference. Every cycle of a window must carry a DAC transfer.

The procedure is the same for every figure and both chains:

1. Take at least four disjoint windows of 16,384 samples after the last
   round, with ``CTRL.DPD_MODE`` frozen. One window in four holds a
   symbol-start marker and the others lie inside one symbol, so that
   boundaries appear at about the rate of the stimulus (one per 73,728
   samples for 8K symbols with guard 1/8). The case waits for a change of
   ``CNT_SYM_OUT`` and then an idle time before each ``CAPTURE`` to place
   them.
2. Leave out the first 64 samples of each window, which fill the filter
   histories of the model chain.
3. Delay x by the amplifier's known delay with the amplifier's own four-tap
   Lagrange interpolator, fit the least-squares complex gain G of the output
   y against it, and take the normalized output NMSE as the sum of
   abs(y / G - x_d)^2 over the sum of abs(x_d)^2.
4. Take the adjacent-channel ratio of y as the adjacent power over the
   channel power. The channel is the occupied band of the stimulus, centred
   on DC, of width w equal to the occupied fraction over eight in units of
   the DAC rate. The two adjacent bands cover 0.55 w to 1.55 w on either
   side. The spectrum is the sum of Blackman-windowed 4,096-point periodograms
   at half overlap.
5. Report the mean over the windows in linear power and the spread as the
   range of the per-window values in dB.

The bypass reference is measured on the same windows. In bypass the DAC
carries x unchanged, so the Python amplifier copy driven by x gives the output
that the testbench amplifier would give. The adjacent-channel gain is the
bypass ratio less the adapted ratio. The case also records the same number of
windows, placed the same way, with ``CTRL.DPD_MODE`` at bypass before the
first round. Their ratio is printed beside the figure, with the ratio of x
itself and the gain over the windows that lie inside a symbol.

The DPD input x carries adjacent power of its own wherever the stimulus has a
step at a symbol boundary or the limiter acts. An output exactly proportional
to x has the ratio of x, so no bank can gain more than the bypass ratio less
the ratio of x on the same windows. ``check_adapt.py`` prints that bound
beside the figure. For a case without windows it prints the bound on the x of
the last capture, with the Python amplifier at the case's starting settings
in bypass. A figure is rated against the target whatever its bound.

The floating-point ALS repeats every round on the captures the RTL took and
starts each round from the floating-point bank of the round whose bank the
RTL had in use, so it follows the RTL's rollbacks. Its final bank is rounded
to the bank format and run through the fixed-point DPD model and the Python
copy of the testbench amplifier on the x of the same windows. The DAC
saturation and the amplifier are therefore the same in both chains, and only
the ALS arithmetic differs. The checker holds the fixed-point DPD model with
the RTL's final bank bit-exact to the recorded DAC words of every window, and
the Python amplifier on the recorded DAC words of every record to within
-120 dB of the output rms. The E/P of the sequencer's final check capture is
printed beside the figures and is not one of them.

The spread of a single capture is measured by ``loop_scatter``, which loads
one bank in frozen mode and takes 16 software captures of the loop stimulus.
The checker prints E/P and the fractional delay of each capture next to the
delay that minimizes that capture's error, found by a grid and golden-section
search of the alignment of section 2.5 of the adaptation specification.
``loop_margin`` shows the rollback rule of section 5.1 of that specification
at one ``NMSE_MARGIN``. With damping at 1/16 every round writes a bank within
a few LSBs of the bank in use, and on a nearly linear amplifier the
observation noise sets E, so the noise is raised by half the margin after the
first round and by twice the margin after the second. The noise starts at
-30 dB, or lower where a wide margin would otherwise end the second step above
-10 dB. A bank equal to the
bank in use word for word would hide its switch from ``check_top.py``, which
finds sequencer switches in the DAC stream. The bank of the second round must be kept and
the final check must roll back. ``gen_loop_cases.py margin`` in the case folder
writes the case for the reset value of ``NMSE_MARGIN`` in the register header
or for a value given.

2.5 Regression accumulator cases
--------------------------------

The regression has a fixed-point model of its own
(``dv/model/tdv_regress_model.py``), written from sections 3.1 to 3.5 of the
adaptation specification on top of the datapath functions of the project
model. It gives the knot counts, the trained mask and the rejection, the
block exponents, the column record of every summed sample, the integer sums M
and m, and the step sequence of each lane. ``regress_ref.py records CASE``
writes the records, exponents and sums of a case as text, and with
``--steps`` every entry update of each lane cycle by cycle.

``unit_regress`` plays each case into ``tdv_regress`` from random initial
state, RAM contents included. The replay source offers the first triple of a
pass 17 cycles after the request, as the replay of section 2.5 of the
adaptation specification does. Every case is checked as follows:

* every loaded entry of M and m equal to the model, each loaded once, and
  nothing loaded after a rejection
* the column and target exponents, ``o_size``, ``o_trained`` and
  ``o_knot_reject`` equal to the model
* every loaded entry within the accuracy bound of section 3.6 of that
  specification against a double-precision evaluation
* two replay passes, or one for a rejected problem
* within a pass, each triple taken T cycles after the one before plus the
  cycles in which ready was high without valid
* no replay request before the last triple of the pass before, no ready in
  reset, outside a pass or from the cycle after an abort, and busy held from
  start to done
* after an abort, busy low within 16 cycles, no done, load or replay request
  until the next start, a start in the first cycle after busy falls taken and
  its first replay request in the next cycle

The assertion of the two-port RAM wrapper that no read and write of one
address meet in one cycle runs in every case, on the entry stores of both
lanes and on the lag store of the column units.

The cases are listed below.

.. list-table:: Regression accumulator cases
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Content
   * - ``knots_16k``, ``hout_16k``, ``hin_16k``
     - each problem at 16384 samples with no replay gap, timed against the
       cycle formula
   * - ``knots_64``, ``hout_64``, ``hin_64``
     - each problem at the minimum capture length with no replay gap, timed
       against the cycle formula
   * - ``knots_2k``, ``hout_2k``, ``hin_2k``
     - each problem at 2048 samples with replay valid low on 20% of cycles
   * - ``knots_limiter``, ``knots_extrap``
     - limited drive with empty top knots, and six isolated peaks above the
       limit
   * - ``hin_clamp``
     - input-filter problem with magnitudes beyond the knot range
   * - ``knots_reset_ram``
     - a knot problem with sparse knots straight after reset, RAM holding
       random values
   * - ``knots_abort``
     - aborts in the scan pass, the accumulation pass and the load, an abort
       while idle and one that meets a start, each restart bit-exact
   * - ``hout_reset_pass``
     - reset in the accumulation pass and a start in the first cycle after it
   * - ``knots_six_sparse``
     - six knots with 340 samples each under a count minimum of 512, rejected
   * - ``const_envelope``, ``const_env_hin``
     - constant-envelope captures, rejected at the knot and input-filter
       problems
   * - ``knots_recurrence``
     - a directed knot sequence with directed replay gaps that makes one
       entry recur in a lane after every gap from 2 to 8 cycles
   * - ``knots_window16``
     - segments 0, 2, 4 and so on to 30 in turn, so every record names 16
       distinct trained knots

The cycle counts of the timed cases give O of the cycle formula of section
3.5 of the adaptation specification, as the cycles from the start to done
less (16 + T) ``CAP_LEN``. The test fails when O differs between the two
lengths of a problem or from the specification's table.

In ``knots_recurrence`` the testbench records the cycle of every transfer of
the accumulation pass. The model places each record's steps from its
transfer cycle, finds the cycles between successive updates of each entry in
each lane and prints how often each gap occurred. The step sequence allows
every gap from 2 cycles up, the gap of 2 being entry (k, k) at the last
Gram step of one record and the first of the lane's next. Gaps of 3 and 4
need a replay gap between the two records. The test fails when any gap from 2
to 8 is missing.

2.6 Sequencer log and the cubic amplifier
-----------------------------------------

A closed-loop case with ``record_adapt`` set has the testbench log the
sequencer into ``adapt.txt`` of its run folder. The monitor
(``tdv_tb_adapt_monitor.sv``) reads the design through hierarchical
references only. It writes every step change with the round count, the
unchecked flag and both bank numbers, every status event and every capture
result (causes, bank, d0, delta, G, E and P). From each capture's start pulse
it also writes the capture taps and the observation words for ``CAP_LEN`` +
``COARSE_DELAY`` + 128 cycles. ``check_adapt.py`` places the taps by the
captures that a dump read back, which must all give the same offsets, and
rebuilds from them every capture of the sequence, including those that no
dump reads, such as the capture that rolls a bank back. For each capture it
prints a ``SEQUENCER`` line with the following content:

* the decision (round written, rolled back, no write after a rejection,
  kept by the final check) and its reason, read from the events after the
  capture
* the E/P stored by the RTL and the E/P of the model's alignment (section 2
  of the adaptation specification in double precision) on the same words
* the rule of step 3 applied to the E and P stored by the RTL and to the
  model's
* both banks run on the capture's x through the fixed-point DPD model, the
  DAC saturation and the model amplifier at the case's starting settings,
  so that a decision can be told apart from the content of the capture
* the DAC words at full scale and the share of E within -4 to +11 samples
  of them
* for a written bank, the largest coefficient difference from the model's
  fixed-point round on the same capture

A decision that differs from the rule of step 3 on the E and P stored by the
RTL fails the case. ``check_adapt.py --model CASE`` runs the model's own
closed loop on the stimulus, amplifier, registers and knot range of a case,
in floating point by default, with ``--saturate`` for the DAC saturation of
the floating-point DPD output and ``--fixed`` for the fixed-point loop.

``loop_a3_cubic`` drives the cubic amplifier with the limiter clip at full
scale and the rms 8 dB below it. The amplifier gives 0.85 at an input of full
scale and at most 0.994, at an input of 1.49. Its inverse at unit gain
therefore needs a DPD output above full scale wherever x exceeds 0.85 of full
scale (1.24 times full scale at 0.95) and has no value above 0.994, while the
DPD output saturates each part at the 16-bit DAC code range. Its run
on the RTL of commit 6433f92 logged the captures below. The bank column is
the bank in use during the capture, and the E/P change is that of step 3,
against the stored E/P of the previous bank.

.. list-table:: Sequencer log of loop_a3_cubic
   :header-rows: 1
   :widths: 7 6 21 10 10 10 14 10 12

   * - Capture
     - Bank
     - Decision
     - E/P RTL
     - E/P model
     - Change
     - Same x, in use and other bank
     - Words at full scale
     - E next to them
   * - 1
     - 1
     - round 1 written, no check
     - -29.33 dB
     - -29.33 dB
     -
     - -29.32, -29.32 dB
     - 0
     - 0.0%
   * - 2
     - 0
     - round 2 written
     - -39.83 dB
     - -39.83 dB
     - -10.50 dB
     - -39.84, -30.33 dB
     - 16
     - 44.4%
   * - 3
     - 1
     - round 3 written
     - -40.53 dB
     - -40.53 dB
     - -0.71 dB
     - -40.50, -37.86 dB
     - 49
     - 85.3%
   * - 4
     - 0
     - round 4 written
     - -42.53 dB
     - -42.53 dB
     - -2.00 dB
     - -42.46, -42.13 dB
     - 56
     - 94.1%
   * - 5
     - 1
     - round 5 written
     - -42.35 dB
     - -42.35 dB
     - +0.18 dB
     - -42.28, -42.21 dB
     - 42
     - 94.5%
   * - 6
     - 0
     - rolled back
     - -41.71 dB
     - -41.71 dB
     - +0.64 dB
     - -41.70, -41.66 dB
     - 55
     - 94.6%
   * - 7
     - 1
     - round 6 written, no check
     - -49.24 dB
     - -49.24 dB
     -
     - -49.25, -49.61 dB
     - 15
     - 61.8%
   * - 8
     - 0
     - rolled back
     - -48.14 dB
     - -48.14 dB
     - +1.10 dB
     - -48.10, -48.01 dB
     - 31
     - 84.0%
   * - 9
     - 1
     - round 7 written, no check
     - -41.86 dB
     - -41.86 dB
     -
     - -41.80, -41.74 dB
     - 40
     - 94.5%
   * - 10
     - 0
     - rolled back
     - -41.19 dB
     - -41.19 dB
     - +0.67 dB
     - -41.18, -41.14 dB
     - 47
     - 95.3%
   * - 11
     - 1
     - round 8 written, no check
     - -42.43 dB
     - -42.43 dB
     -
     - -42.40, -42.47 dB
     - 51
     - 92.9%
   * - 12
     - 0
     - kept by the final check
     - -42.20 dB
     - -42.20 dB
     - +0.24 dB
     - -42.16, -42.10 dB
     - 59
     - 95.0%

The RTL and the model agree on every capture. The E/P of the RTL equals that
of the model's alignment on the same words to 0.01 dB, every decision follows
the rule of step 3 on the stored E and P, and every written bank lies within 8
to 41 LSB of the model's fixed-point round on the same capture and gives the
same E/P on its x to 0.01 dB. Round 5's bank is rolled back, and rounds 6, 7
and 8 each start again from round 4's bank. Rounds 6 and 7 are rolled back in
turn, and the final check keeps round 8's bank.

The stall comes from the saturation of the DPD output at the DAC full scale.
From capture 3 on, 15 to 59 words of each capture sit at full scale, and
the samples from 4 before to 11 after them carry 62 to 95% of E (84 to 95%
in every capture but the one with 15 such words). From capture 4 on the
other samples give -53.4 to -56.1 dB. The E/P of a capture is therefore set
by how many peaks it holds. Over captures 4 to 12 it lies between -41.19 and -49.24 dB,
whereas the bank in use and the other bank differ by 0.04 to 0.36 dB on the
same x. With this case's ``NMSE_MARGIN`` of 0x80 (0.26 dB), step 3 compares
the content of two captures rather than two banks, and rolls back rounds 5,
6 and 7 with rises of +0.64, +1.10 and +0.67 dB between captures whose banks
are within 0.09 dB of each other. The final software capture holds 104 words
at full scale, 95.7% of its E lies next to them, and its E/P of -39.78 dB
misses -40 dB, while the rest of its samples give -53.45 dB.

The model's floating-point loop shows the same. ``check_adapt.py --model``
ran it on the case's stimulus settings, registers and knot range of 1.03, and
gave the results below (seed 1, and seeds 2 to 4 where listed).

.. list-table:: Model loop on the settings of loop_a3_cubic
   :header-rows: 1
   :widths: 30 16 18 36

   * - Loop
     - DAC saturation
     - Rollbacks, seed 1
     - Final E/P
   * - floating point
     - no
     - none
     - -56.43 dB, -56.43 dB with seed 2
   * - floating point
     - yes
     - 3
     - -42.37 dB, -42.86, -44.26 and -47.15 dB with seeds 2 to 4
   * - fixed point
     - yes
     - 3
     - -42.38 dB
   * - floating point, ``NMSE_MARGIN`` 0xA000
     - yes
     - none
     - -40.66 dB, -42.29 dB with seed 2

With the saturation the floating-point loop follows the fixed-point loop
capture by capture and stalls with captures between -39.7 and -48.7 dB, and
without it the loop reaches -56.4 dB. With the reset margin no bank is
rolled back, but the captures still lie between -39.7 and -48.7 dB. The
``ROUND`` lines of ``check_adapt.py`` run the floating-point ALS bank of each
round on the RTL's capture, once without and once with the DAC saturation.
From round 4 on that bank gives -52.08 to -55.87 dB without it (-52.83 dB at
round 8) and -42.15 to -49.25 dB with it, within 0.07 dB of the RTL bank on
every capture. The stall therefore belongs to the amplifier and the drive of this case, and the
rule of step 3 adds the rollbacks because the case's margin lies below the
scatter that the saturation causes.

The case ran again on the RTL of commit 62a8e68 with its stream lengthened
to 647 symbols, without the sequencer log. Its captures fall at other points
of the stream, so the rounds see other peaks. The round captures went from
-29.33 dB on the starting bank to -44.60 dB at round 5 and -51.63 dB at
round 6, and the capture of round 7 fell to -39.50 dB. Step 3 rolled back
rounds 3 and 6, and the final check rolled back round 8, which left round
7's bank in use. On every capture the floating-point ALS bank with the DAC
saturation gave the E/P of the RTL bank to 0.01 dB, and without the
saturation it gave -55.01 to -56.30 dB from round 6 on. The final capture
gave -46.45 dB and the windowed NMSE was -44.57 dB, so both now meet -40 dB.
The adjacent-channel figure of 1.72 dB against a bound of 1.87 dB keeps the
case known failing.

``loop_a3_backoff`` is ``loop_a3_cubic`` with the limiter clip and the rms
lowered to 0.75 of their values (``LIM_CLIP`` 0x6000, rms 0.2986), with the
same amplifier, knot range, registers, stream seed and stream length
(647 symbols), and the noise reference of its own bypass output.
``gen_loop_cases.py backoff`` writes it from ``loop_a3_cubic``. The inverse
of the amplifier then peaks at 0.84 of full scale. In the model's loop the
DPD output peaks at 0.81 and no word reaches full scale, and the final E/P
is -56.48 dB in floating point and -56.46 dB in fixed point. Its run on the RTL of commit 6433f92 wrote eight rounds
with no rollback, and no DAC word of any capture reached full scale. The E/P
of the RTL went from -34.53 dB on the starting bank to -56.16 dB at the fourth capture
and stayed within -56.17 and -56.59 dB after it, within 0.02 dB of the
model's alignment on every capture, and every written bank lay within 4 to 18
LSB of the model's fixed-point round. The final check kept round 8's bank at
-56.28 dB, and the final capture gave -56.15 dB. Over the four windows the
output NMSE was -75.95 dB against -40 dB, and the floating-point ALS bank
-76.92 dB, 0.97 dB apart. The adjacent-channel figure is printed and not
judged in this case, because the DPD input's own adjacent power sets its
bound at 1.39 dB, and the adapted output reaches that bound.

The case ran again on the RTL of commit 48dcebb, whose regression round is
longer, so its captures fall later in the stream. The E/P went from
-34.53 dB to -56.42 dB at the fourth capture and stayed within -56.22 and
-56.50 dB after it, with the reported E/P within 0.01 dB of the checker's, and the final check
kept round 8's bank at -56.47 dB. Over the four windows the output NMSE was
-68.06 dB and the floating-point ALS bank 0.14 dB better, both passing. The
adjacent-channel figure on these windows was 0.95 dB against a bound of
0.96 dB, and the table above gives the figures of this run.

3 Correctness Properties
========================

The three properties that carry the design are covered as follows.

.. list-table:: Correctness properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Coverage
   * - TR changes only reserved tones
     - numpy.fft of the TR output against the input on every data carrier of
       every TR case, within the bound of the datapath specification (section
       2.3), and the change on the reserved tones against the exact kernel
   * - A bank in use is never written
     - Assertions in the predistorter and registers, refused writes in
       ``unit_regs``, ``dpd`` and ``bank_switch``
   * - No sample lost or repeated
     - Whole-stream comparison in every top-level case, including mode, size
       and reset changes

4 Formal Proofs
===============

SymbiYosys proves the properties below on the buffer rotation of intake, on
the bank switch and lock logic of the predistorter and on the adaptation
sequencer, at small sizes (a 4-bit switch timer held constant after reset, a
4-stage model of the sample sideband in place of the 34-stage datapath, and
``COARSE_DELAY`` and ``SETTLE`` of at most 3). The same properties run as
concurrent SVA in Verilator under random stimulus, for 200,000 cycles on
intake and the predistorter and 400,000 cycles on the sequencer. ``make
formal`` runs both.

The sequencer proof takes ``tdv_adapt`` with its round control and writer. Capture, regression,
solver and the DPD switch are free inputs, constrained only by the handshakes
of section 6 of the adaptation specification, and software writes and switch
requests happen only outside adaptive mode. The E/P comparison and the
coefficient arithmetic are replaced by free verdicts and free working
coefficients with the same start and done pulses. The simulation run keeps the
real comparison and coefficient modules and fails unless shadow writes,
sequencer captures, rounds, rollbacks and ``ADAPT_DONE`` all occur.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 52 18 10 20

   * - Property
     - Kind
     - Depth
     - Result
   * - Buffer states, exclusivity, legal edges, path to DRAIN
     - k-induction
     - 3
     - proved
   * - Symbol order through the rotation
     - k-induction
     - 3
     - proved
   * - No symbol lost or duplicated
     - k-induction
     - 3
     - proved
   * - Slot busy counts exact
     - k-induction
     - 3
     - proved
   * - Bank locks (active bank, pending or in transition, shadow)
     - k-induction
     - 4
     - proved
   * - Switch and mode change only on a marker
     - k-induction
     - 4
     - proved
   * - Switch-done at the switch marker's exit
     - k-induction
     - 4
     - proved
   * - A pending request ends within the timeout bound
     - k-induction
     - 4
     - proved
   * - A bank in use is never written
     - k-induction
     - 4
     - proved
   * - Reachability of drain, switch and switch-done
     - cover
     - 24 and 30
     - all reached
   * - Sequencer writes only an unlocked bank that is not in use, only in
       adaptive mode without ``STOP``, and never while the unchecked flag is
       set
     - k-induction
     - 4
     - proved
   * - No capture while a sequencer switch is pending or in transition, and
       no sequencer capture until the settling time of section 5.1 of the
       adaptation specification has passed since its switch-done or
       ``START``
     - k-induction
     - 4
     - proved
   * - Switch, capture, regression and solver starts only while the unit is
       free
     - k-induction
     - 4
     - proved
   * - Every sequencer state ends within its bound when each neighbour
       answers within 3 cycles
     - k-induction
     - 4
     - proved
   * - ``STOP`` or a mode change ends a running sequence within 3 cycles in
       every state, and the abort pulse comes only with that exit or a
       timeout
     - k-induction
     - 4
     - proved
   * - The sequencer phase is ``IDLE`` exactly when the sequencer is idle,
       and each phase value appears only in the steps that allow it
     - k-induction
     - 4
     - proved

The intake proof assumes two start rules of the front end (a first beat only
at the fill pointer or the one after it, and no start in the first cycle after
reset ends), which are checked in simulation but not proved. The second holds
because the first beat passes the input register, and the descriptors take
their reset one cycle late, which the proof also shows cannot clear a buffer
out of FREE. The predistorter proof does not cover the wiring of the full 34-stage
datapath.

The sequencer proof runs the watchdog at 4 bits, so its timeout is reached,
and an aborted neighbour is idle in the cycle after the pulse, which is
inside the 16 cycles of the abort rules. The sequencer progress proof leaves
out software captures and switch requests,
and its free coefficient and comparison steps also answer within 3 cycles. It
shows that every state ends, not that a sequence ends, since rounds repeat by
design after a rejection. Its induction rests on lemmas about the sequencer's own
states and counters, so a change to the state machine can leave the proof
undecided, which counts as a failure, even where the properties still hold.
The comparison and the coefficient arithmetic are checked by ``unit_adapt``,
not by the proof.

5 Continuous Integration
========================

CI runs ``.ci/run`` on a clean clone. It installs NumPy and SciPy, fails when
a tool is missing and then runs ``make ci``, which closes with one line
``N passed, N failed``. The suites of ``make ci`` run side by side, each with
its own log in ``build/logs``, and their results are printed in a fixed order
when the last one ends. Job counts follow the core count (``nproc``), so the
same run takes longer on a smaller machine instead of failing. ``JOBS``
overrides the count.

The suites are listed below in the order in which they start.

.. list-table:: CI suites
   :header-rows: 1
   :widths: 16 54 30

   * - Suite
     - Content
     - Start and jobs
   * - ``formal``
     - SymbiYosys tasks of section 4, one after the other
     - at once, one job
   * - ``formal_sva``
     - The same properties as SVA in Verilator
     - at once, three harnesses
   * - ``lint``, ``elab``
     - Verilator and slang lint, Yosys elaboration
     - at once, one job each
   * - ``sim``
     - Every build and run of ``dv/coverage/builds.txt``, instrumented,
       reported run by run and merged for coverage (section 2.3)
     - after the formal suites, ``nproc`` builds and runs at once
   * - ``model``, ``filters``
     - Model self-tests and filter checks
     - at once, one job each
   * - ``unit_<name>``
     - The run script of a unit folder that ``builds.txt`` does not list
     - at once, one job each
   * - ``tr_review``
     - Pass counts and budgets of the TR review cases, read from the runs of
       ``sim``
     - after ``sim``
   * - ``mutants``
     - Every row of the mutant table for every unit of
       ``dv/mutants/units.txt``
     - after the formal suites, ``nproc`` rows at once, at most one per
       3 GiB of free memory

The formal tasks run first, because each has a wall-clock limit of 900 s. The
top-level build and the closed-loop cases after it set the wall time of the
run, so that build starts first on every core, the unit builds run at a
lower priority, and the closed-loop cases start first among the runs. The
mutants run at a lower priority again (nice 10) and take the cores that the
simulations leave. A suite that runs past two hours fails.

A new unit folder, top-level case or closed-loop case joins CI without a
change to the scripts. A case is run unless it is marked long, and a unit
folder runs through ``builds.txt`` when it has an entry there, or through its
own ``run.sh`` otherwise.

The last run of ``.ci/run`` on a clean clone with an empty home folder took
978 s on an 8-core host and ended with 219 passed and 0 failed. The wall time
of each suite in that run is given below.

.. list-table:: CI suite wall times
   :header-rows: 1
   :widths: 30 20 50

   * - Suite
     - Wall time
     - Note
   * - ``formal``, ``formal_sva``
     - 34 s, 13 s
     -
   * - ``lint``, ``elab``
     - 12 s, 15 s
     -
   * - ``sim``
     - 573 s
     - 12 builds and 92 runs
   * - ``tr_review``
     - 3 s
     -
   * - ``mutants``
     - 942 s
     - 63 rows on 7 jobs (at most one per 3 GiB of free memory), ends the run

6 Netlist Checks
================

6.1 Signed selects
------------------

slang, and with it the Yosys ``read_slang`` front end that synthesis uses,
types a bit, part or element select of a variable of a named signed type as
signed. This covers a typedef such as ``sample_t``, a port or struct member
of such a type and an element of an unpacked array of one. The language
makes every such select unsigned, and Verilator and Icarus follow it. Where
the select is widened, the netlist sign-extends it and the simulation
zero-extends it. The forms below were compared on small designs outside the
RTL, with Verilator against a ``sat`` evaluation of the ``read_slang``
netlist.

.. list-table:: Select forms under both readings
   :header-rows: 1
   :widths: 60 20 20

   * - Form
     - Verilator
     - ``read_slang``
   * - ``t[7:4]``, ``t[4+:4]`` or ``t[7]`` of a named signed type, assigned
       to a wider target, size-cast or given to a wider signed expression,
       a signed compare, ``>>>`` or a product
     - zero-extends
     - sign-extends
   * - The same of a struct member or array element of a named signed type
     - zero-extends
     - sign-extends
   * - ``m[1]`` of a named signed multi-dimensional packed type
     - zero-extends
     - sign-extends
   * - Selects of ``logic signed`` variables, of ``logic signed`` struct
       members, of signed packed structs and of ``int``, ``shortint`` or
       ``byte``
     - zero-extends
     - zero-extends
   * - Any select under ``$unsigned()`` or ``$signed()``, in a concatenation,
       into a target of its own width, as a condition or under a logical
       operator
     - agree
     - agree

``make lint`` elaborates every module of ``rtl/tdv_top.f`` as a top in the
macro build, so that each unit is seen with the default parameters of its own
synthesis, writes slang's AST and runs ``scripts/signed_select.py`` on it.
The check fails on every select that slang types signed where the language
does not, unless it sits in one of the places of the last row. It also lists
a select widened in an unsigned expression, where both readings agree, so
that such a select is cast as well. The lint suite fails when the check does
not report, and the check fails when slang or its AST is missing.

The search of the RTL of this build found no occurrence. Seven selects are
typed signed by slang, all in places where the sign is lost: the accumulator
selects into the saturation of ``tdv_hb_stage`` (same width), the L-RAM
write data of ``tdv_solver`` (concatenations), three selects in
``tdv_solver_rsqrt`` (a concatenation, one bit under a logical or, a
same-width argument) and the sign bit used as a condition in
``tdv_solver_scale``. On a copy of the RTL with three planted occurrences (a
full-width part-select of ``u_relay_r[3].i`` in ``tdv_regress_post``, a size
cast of ``l_wdata.q[...]`` in ``tdv_solver`` and a narrower accumulator
select in ``tdv_hb_stage``), the check failed on all three.

6.2 Gate-level unit tests
-------------------------

``make gate DESIGN=<unit> GATE_STAGE=synth`` runs the unit test of a unit
with its synthesized netlist in place of the unit's RTL, behind a shell with
the RTL ports, and the rest of the unit from the RTL. Verilator runs the
netlist as the Liberty functions of its cells from random register values.
The SRAM macros run on the project's own behavioural models, which return X
for a read of an unwritten word and for a read that meets a write of the
other port on the same address. The bench's own checks and the model's
comparison decide the result, as in the RTL run. A reset check then starts
the netlist from X in Icarus with the PDK cell models and fails on any
unknown control output after reset. The gain stage has no control output,
so its check fails on any unknown output one latency after reset. The
results on the netlists of this build's RTL are given below.

.. list-table:: Gate-level unit tests on the synthesized netlists
   :header-rows: 1
   :widths: 16 24 44 16

   * - Unit
     - Netlist
     - Unit test on the netlist
     - Reset from X
   * - ``tdv_dpd_gain``
     - 40,649 cells, flat
     - ``dpd`` tests ``bitexact``, ``corners``, ``timeout`` and ``nmse`` in
       ``tdv_dpd``, 34 of 34 checks, bit-exact, NMSE -80.59 dB
     - pass
   * - ``tdv_solver``
     - 201,856 cells and 4 one-port macros, flat
     - ``unit_solver``, 255 cases with 80 aborts, worst relative error
       2^-26.9 against SciPy, worst cycle count 30,553, as on the RTL
     - pass
   * - ``tdv_regress``
     - 6 two-port macros, ``SYNTH_HIERARCHICAL=1``
     - ``unit_regress``, 20 of 20 cases bit-exact against the fixed-point
       model (the cycle formula check is left out)
     - pass
   * - ``tdv_solver_store``
     - 4 one-port macros and the store logic
     - ``unit_solver`` with the store netlist in place of its RTL, worst
       relative error 2^-26.9, worst cycle count 30,553, as on the RTL
     - pass, every store read back
   * - ``tdv_tr_kernel_store``
     - 9,688 cells and 16 macros, flat
     - ``unit_tr``, 1,935 checks
     - pass

Each row was measured with ``make gate DESIGN=<unit> GATE_STAGE=synth`` after
``make synth DESIGN=<unit>``. On a copy of the gain stage's netlist with one
XNOR cell changed to an XOR, the ``bitexact`` test failed on 27,398 samples.
The regression ran on its hierarchical netlist only, and no netlist of these
units was placed or routed for these runs.
