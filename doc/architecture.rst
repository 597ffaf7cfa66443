=======================================
Turtledove-DFE Architecture Specification
=======================================

1 Structure
===========

The block is built from eleven units under ``tdv_top``. Shared types and
constants are in ``tdv_pkg`` and shared building blocks in ``rtl/common``. The
port names of every unit are those connected in ``tdv_top``, and the sections
below give the rules that the units meet on.

.. list-table:: Units
   :header-rows: 1
   :widths: 22 20 58

   * - Unit
     - Module
     - Content
   * - Symbol intake
     - ``tdv_intake``
     - Input stream, descriptors, first peak, three buffers of 4096 x 256 bits
       and their role crossbar, slot busy counts
   * - TR pass engine
     - ``tdv_tr_engine``
     - Sixteen-lane sweep and the sixteen-bank kernel store
   * - TR step control
     - ``tdv_tr_step``
     - Step, early exit, pass count and deadline, statistics
   * - Guard insertion
     - ``tdv_guard``
     - Drain schedule, cyclic prefix, underflow, time base, TR deadline
   * - Interpolator
     - ``tdv_interp``
     - Three half-band stages and the peak limiter
   * - Predistorter datapath
     - ``tdv_dpd``
     - Input FIR, magnitude, PWL gain, output FIR, two banks
   * - Observation alignment
     - ``tdv_obs_align``
     - Capture RAMs, delay and gain estimation, replay
   * - Regression accumulator
     - ``tdv_regress``
     - Post-inverse, two column units and their lag store, column records,
       two accumulation lanes, solver load
   * - Solver
     - ``tdv_solver``
     - Complex Cholesky with Tikhonov term and pivot check
   * - Adaptation sequencer
     - ``tdv_adapt``
     - Rounds of alternating least squares, damping, rollback
   * - Registers
     - ``tdv_regs``
     - APB4 register file, kernel load path, status, counters, interrupt

The common blocks are the one-port RAM wrapper ``tdv_ram_1p`` (read data two
cycles after the request, registered straight out of the macro), the two-port
RAM wrapper ``tdv_ram_2p`` (one read port and one write port, read data
registered in the same way, and never a read and a write of one address in
one cycle, on 1024 x 32 macros or, for 256 words or fewer, 256 x 32 macros),
the pipelined integer square root ``tdv_isqrt``, the pipelined divider
``tdv_div`` and the output buffer ``tdv_skid_fifo``, whose write grant is
registered one cycle ahead.

A unit whose logic passes about 600 lines is split into modules below its top
module, and for layout every unit top is wiring between its modules. The
modules that hold a unit's own sequencing or that are laid out as parts are
given in the table below.

.. list-table:: Modules of the units
   :header-rows: 1
   :widths: 24 20 56

   * - Module
     - Parent
     - Content
   * - ``tdv_solver_ctrl``
     - ``tdv_solver``
     - Factor and substitution sequencing, store access and operand fetch
   * - ``tdv_solver_gather``
     - ``tdv_solver_ctrl``
     - Operands, initial value and tag of each multiply-accumulate term
   * - ``tdv_solver_pivot``
     - ``tdv_solver_ctrl``
     - Smallest and largest pivot, ratio check against ``PIVOT_MIN``
   * - ``tdv_solver_commit``
     - ``tdv_solver_ctrl``
     - Rounding of the solution to ``csolution_t`` and its write
   * - ``tdv_solver_store``
     - ``tdv_solver``
     - Matrix, factor and solution stores, load decode, and the abort clear
       of the arithmetic modules
   * - ``tdv_solver_prep``
     - ``tdv_solver``
     - Copy of the loaded diagonal, Tikhonov diagonal and column scaling
   * - ``tdv_solver_mac``
     - ``tdv_solver``
     - Complex multiply, align and subtract pipeline
   * - ``tdv_solver_recip``
     - ``tdv_solver``
     - Pivot reciprocal square root and result scaling on one shared
       multiplier
   * - ``tdv_adapt_control``
     - ``tdv_adapt``
     - Commands, stored E and P, regression results, knot scale of the
       working set and reported step
   * - ``tdv_adapt_round``
     - ``tdv_adapt_control``
     - Round steps, settling count, outstanding switch, watchdog and events
   * - ``tdv_adapt_compare``
     - ``tdv_adapt_control``
     - E/P comparison against the rollback margin
   * - ``tdv_adapt_coef_engine``
     - ``tdv_adapt_control``
     - Solution update and damping pipelines and their sequencing
   * - ``tdv_adapt_writer``
     - ``tdv_adapt_control``
     - Shadow bank write, word choice between the two planes and the scale
   * - ``tdv_adapt_coef``
     - ``tdv_adapt``
     - One plane (I or Q) of the working set as 48 entries, copy of the bank
       in use, entry write, knot extension, entry reads of the working and
       live banks with a copy of the read index for each read multiplexer,
       and the writer's word register, two instances
   * - ``tdv_intake_store_slice``
     - ``tdv_intake_store``
     - Bits 64c to 64c + 63 of every word of the three buffers, twelve
       macros, four instances
   * - ``tdv_tr_sweep``
     - ``tdv_tr_engine``
     - Sweep control, peak fetch, rotations, step registers, gather and
       scatter, write back
   * - ``tdv_hb_stage``
     - ``tdv_interp``
     - One half-band stage, its taps and period chosen by ``STAGE``
   * - ``tdv_dpd_fir_sum``
     - ``tdv_dpd_fir``
     - Final sum of the tap groups, rounding and saturation
   * - ``tdv_dpd_side``
     - ``tdv_dpd``
     - Sideband pipeline and the output register
   * - ``tdv_align_sequence``
     - ``tdv_obs_align``
     - Alignment state machine, trials, result and observation ready
   * - ``tdv_align_feed``
     - ``tdv_align_corr``
     - Correlator read sequencer, sample line and lane control
   * - ``tdv_align_stream_ctrl``
     - ``tdv_align_stream``
     - Stream reads, stage flags, replay FIFO and the pass end
   * - ``tdv_align_farrow``
     - ``tdv_align_stream``
     - Observation window and Farrow resampler
   * - ``tdv_align_error``
     - ``tdv_align_stream``
     - Stream products, gain, power and error sums
   * - ``tdv_regress_control``
     - ``tdv_regress``
     - Pass control, replay intake, load sequence and results
   * - ``tdv_regress_record``
     - ``tdv_regress_control``
     - Column record, target queue and rounding unit

``tdv_solver``, ``tdv_adapt``, ``tdv_tr_engine``, ``tdv_interp``,
``tdv_dpd``, ``tdv_obs_align``, ``tdv_align_stream`` and ``tdv_regress`` hold
no logic of their own, so each can be laid out as the set of its modules. The leading-one function of the solver, used by the
Tikhonov preparation and the pivot reciprocal square root, is in
``tdv_solver_pkg``.

2 Enable
========

The transmit path from guard insertion to the DAC advances only in enabled
cycles. ``tx_enable`` is the registered write grant of the two-entry DAC
output buffer (``u_dac_buffer``), set after every edge that leaves the buffer
with fewer than two samples. ``i_dac_tready`` therefore reaches only the buffer,
and the enable net starts at a flip-flop. Every enabled cycle pushes the DPD
output sample, its marker, its DPD input and its bank into the buffer, and the
buffer head drives ``o_dac_tdata``, ``o_dac_tuser`` and the capture taps. The
capture sees a DAC transfer as ``i_tap_valid``, so its pairs are those of the
DAC stream.

Every register of guard insertion, the interpolator and the DPD that carries
samples, markers, slot phases or the time base is written only when
``i_enable`` is high. Intake and the registers run on every cycle.

3 Symbol Store
==============

3.1 Buffers
-----------

Each buffer holds 4096 words of eight samples, sample 8w + j in bits
32j + 31 to 32j of word w. A buffer is four row banks selected by w mod 4, each
four ``RM_IHPSG13_1P_1024x64`` macros wide and addressed by w / 4. Word pair p
is words 2p and 2p + 1, in row banks 0 and 1 for even p and 2 and 3 for odd p.

3.2 States and rotation
-----------------------

A buffer moves FREE, FILL, WAIT_TR, TR, WAIT_OUT, DRAIN and back to FREE. The
fill, reduce and drain pointers each advance by one modulo three, so symbols
keep their order and each buffer has one owner at a time.

.. list-table:: Buffer transitions
   :header-rows: 1
   :widths: 22 22 56

   * - From
     - To
     - Condition
   * - FREE
     - FILL
     - first beat of a valid symbol at the fill pointer
   * - FILL
     - WAIT_TR
     - symbol closed and zero fill complete; fill pointer advances
   * - WAIT_TR
     - TR
     - at the reduce pointer, TR wanted, ``i_tr_take``
   * - WAIT_TR
     - WAIT_OUT
     - at the reduce pointer, TR not wanted or no engine; reduce pointer
       advances
   * - TR
     - WAIT_OUT
     - ``i_tr_done``; reduce pointer advances
   * - WAIT_OUT
     - DRAIN
     - at the drain pointer, ``i_drain_start``
   * - DRAIN
     - FREE
     - ``i_drain_done``; drain pointer advances

TR is wanted when the descriptor's ``tr_en`` and ``kernel_valid`` are set. A
symbol whose ``tr_en`` is set and whose slot is not valid raises
``o_evt_kernel_invalid`` as it leaves FILL.

3.3 Ports of the store
----------------------

The drain port reads one word per request with ``i_drain_rd_en`` and
``i_drain_rd_addr``, and ``o_drain_rd_data`` holds the word five cycles later
until the next read returns. The TR port reads a word pair with ``i_tr_rd_en``
and ``i_tr_rd_pair`` (data five cycles later on ``o_tr_rd_data``, word 2p in
the low half) and writes a pair with ``i_tr_wr_en``. The engine never reads and
writes the same row bank in one cycle. Each port reaches only the buffer in its
own role.

The store is built from four identical bit slices (``tdv_intake_store_slice``).
Slice c holds bits 64c to 64c + 63 of every word of all three buffers, one
macro per row bank, twelve macros in all, and registers the roles and decodes
the requests for itself. The store module contains only the four slices and their wiring,
so a slice can be laid out once and placed four times.

The buffer manager gives three role bits per buffer for the next cycle,
decoded from its next state and pointers, as the table below shows.

.. list-table:: Role bits of buffer b
   :header-rows: 1
   :widths: 25 75

   * - Bit
     - Set when, in the next cycle
   * - ``o_fill_role_nxt[b]``
     - buffer b is in FILL
   * - ``o_tr_role_nxt[b]``
     - buffer b is in TR and the reduce pointer is b
   * - ``o_drain_role_nxt[b]``
     - buffer b is in WAIT_OUT or DRAIN and the drain pointer is b

Each row bank of a slice registers the three bits of its own buffer (reset
to zero), so the role registers hold the decode of the present state in every
cycle. An assertion in the buffer manager checks this against a registered
copy, and the buffer rotation proof checks it as well. The decode thus stays
out of the request paths, which start at these registers.

Each row bank also has its own request registers (enable, write, row and
data), which drive the pins of its macro. A TR or drain request is decoded
into these registers in the cycle it is issued, against the role registers of
that cycle, so a client can release its buffer on the edge of its last
request. The request reaches the macros one cycle later. The row and write
data of a bank follow its role registers, and only the choice between the TR
read and write rows depends on the request itself. Banks of one buffer, and
the four slices, often decode the same row or data, so the role and request
registers carry a keep attribute and synthesis keeps one copy per bank and
slice (section 10.3).

The read data passes two registers before the read muxes. The output register
of each macro wrapper loads only the bank's return register, so placement can
keep it beside its macro and the long clock-to-output of the macro is not
followed by a long wire. The return register then has a whole cycle to cross
the slice to its drain and TR read muxes. A TR read enables the two row banks of one buffer and one
pair parity, and the decode of the even bank, delayed with the request,
selects the pair at the return. The mux outputs are
registered once more in each slice, and these read-data registers alone
drive ``o_drain_rd_data`` and ``o_tr_rd_data``, because the muxes span the
height of the slice and cannot share a cycle with the output delay of a port. The drain register
loads only on a drain return and so holds its word until the next one.

Fill writes are decoded in the same way from the write registers of the front
end, so a word reaches its macros three cycles after the edge that accepts the
beat completing it. That is still ahead of the buffer leaving FILL. The stream,
sideband, configuration and slot inputs are registered at the input of intake
(section 3.1 of the interface specification).

Reset reaches every part of the intake through one register inside that
part: the control logic of ``tdv_intake``, the buffer manager, the peak
tracker and each store slice. Every part therefore enters and leaves reset
one cycle after the port, on the same edges as the others, and the port reset
drives only these seven flip-flops. The state outputs (``o_buf_state``, the
three pointers, ``o_slot_busy`` and the events) are forced to their reset
values while the control register is low, so the other units see the intake
in reset from the edge that samples ``i_rst_n`` low, as before, even after a
reset of one cycle. ``o_in_tready`` is forced low in the same way, and rises
no earlier than the second cycle after reset ends (section 3.1 of the
interface specification). The descriptors are not forced, because a
descriptor is read only while its buffer is out of FREE.

The unit was placed by ``make place DESIGN=tdv_intake`` with the return
registers but before the read-data registers and the registered resets
were added. Its figures are given below. The slow-corner slack is taken after
global placement and ``repair_design`` with estimated parasitics. The RTL
before the role and reset registers synthesized to 40,568 cells and was not
placed to the end.

.. list-table:: Placement of the intake
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Make target
     - Synthesis cells
     - Placed cells
     - Worst slack (ns)
     - TNS (ns)
     - Worst register to register (ns)
   * - ``make place DESIGN=tdv_intake``
     - 39,988
     - 83,041
     - -1.983
     - -30.615
     - +0.25

No path from a macro to its wrapper's output register is among the 20 worst
endpoints, which before the return registers were added held the worst path
(-2.079 ns). Every one of the 20 is a port path. The drain and TR read data
fail from the select registers through the read muxes to ``o_drain_rd_data``
and ``o_tr_rd_data`` (-1.983 ns), with the 4.102 ns output delay of the
constraints. The descriptor registers of ``u_buffers`` and the input
configuration register fail by up to 1.170 ns on paths that do not start at a
register, since the worst path between registers in the flow's
detailed-placement report has +0.25 ns. The only inputs that reach both
groups are the reset and, for ``fill_done``, the time base, and the reset is
the one with a net across the floorplan, so it is the one that was
registered. The read-data registers and the registered resets address these paths.

3.4 Descriptor
--------------

``sym_desc_t`` holds what every later unit needs, all sampled at the first beat
except the error flags, the first peak and ``fill_done``. ``fill_done`` is the
time base value in the cycle the buffer leaves FILL.

4 Internal Events
=================

Events are one-cycle pulses to the registers, which count them and set status
bits. ``o_evt_early_last``, ``o_evt_late_last`` and ``o_evt_symbol_in`` pulse
once per symbol as its buffer leaves FILL, ``o_evt_bad_code`` once per
discarded symbol at its first beat, and ``o_evt_late_beat`` once per discarded
late beat. Guard insertion pulses ``o_evt_symbol_out`` in the slot that carries
a marker, ``o_evt_underflow`` in the first zero slot of an underflow and
``o_evt_size_change`` with the marker slot of a symbol whose size changed.

5 Tone Reservation
==================

5.1 Pass engine
---------------

The pass engine sweeps a symbol two words (sixteen samples) a cycle as a
read-modify-write on the row banks of the buffer in TR. It reads pair p while
it writes the pair nine behind (L_RMW = 9, odd), so a read and a write never
meet in one row bank. The store delays reads and writes alike, so this holds at
the macros. L_RMW is made up of the five-cycle store read, the gather
register of the sweep, one cycle of the lane and two write data registers.
The second write data register only makes the distance odd, so the peak
search takes the samples from the first. Samples are rotated into the order
of the kernel banks before the lanes and rotated back before the write, so the
multipliers see no rotation mux. The peak of the written samples, with its index and
value, is found in the same sweep by a pipelined sixteen-lane reduction.

The gather register holds the rotated samples at the sweep, before the wires
to the lanes. In the engine's floorplan those wires run up to about 7 mm, and
the store's read data is constrained to arrive 4.1 ns into the cycle, so the
rotation and the wires cannot share one cycle. The lane registers the sample once, beside its
correction, and has no other sample stage.

Each of the sixteen lanes (``tdv_tr_slot``) forms the complex product of the
step c = a + jb and the kernel sample p = c' + jd' with three multipliers, as
``a(c' + d') - d'(a + b)`` for the real part and ``a(c' + d') + c'(b - a)`` for
the imaginary part. The result is exactly that of the four-multiplier product.
The step sums are formed once for all lanes, and the kernel sum in each lane.
The kernel read of a pair is issued with its buffer read, and the store
returns it four cycles later from a lane register beside its macro. The
kernel reaches the lane two cycles before the samples and spends them in the
kernel sum and the multipliers, whose products meet the samples at the
subtract.
The peak search squares I and Q with squarers that form each cross product
once.

The kernel store has sixteen banks of one 2048 x 64 macro each, two samples per
row, 64K samples in all. Bank j holds the store addresses congruent to j modulo
16, and lane b of pair p reads kernel index (16p + b - m) mod N from bank
(b - m) mod 16. Kernel writes from the registers pass through a queue of four
entries and are written one sample per cycle, each in a cycle that the sweep
leaves free in the bank of its sample. Writes still queued at a reset are
dropped, which is harmless because reset clears every slot.

A bank's kernel index rises by one in every sweep cycle, so a row read for its
low half is wanted for its high half in the next cycle. The bank reads the
macro only for the low half. In the next cycle the lane takes the high half
from a register that holds it for one cycle after the RAM wrapper's read
data, and the macro is free for a queued write or a register read. During a
sweep every bank is therefore free in at least one cycle of any two, or of any
three at the start of a sweep whose first index is odd. The rule relies on the
engine's sweep order, so assertions check that a reused row is the one its
bank read in the cycle before, and that no write applied during a sweep falls
inside the kernel that the sweep reads. The register file refuses writes into
a slot that is valid or busy, and a sweep reads only its own slot's kernel,
so a write never changes a row that a sweep is using.

The store chooses each queued write or register read one cycle ahead, from the
engine's sweep request and the half that each bank reads in the current cycle,
and loads it into request registers that are replicated per bank. The sweep
request and its row are registered in each bank in the same way. Every macro's
enable, row, mask and data pins are driven by that bank's own registers
through at most the row select. The registers carry a keep attribute where the
banks would otherwise share one, so synthesis keeps all sixteen copies
(section 10.3). A register read selects its half in the bank that holds the
sample, and the sixteen banks' results are merged by an OR, so no select fans
out across the array.

The register read port takes one request at a time. ``i_kern_rd_en`` is a
one-cycle request with ``i_kern_rd_addr``, and ``o_kern_rd_valid`` is a
one-cycle pulse with the sample on ``o_kern_rd_data``. A read returns the
sample as it stands after every write accepted before the request or on the
same edge. It waits for those writes to leave the queue and then takes the
next free cycle of its bank, ahead of any later write. Each queued write and
the read wait at most one cycle for their bank, or two at the start of a
sweep, which happens at most once in that time because a sweep lasts 64 or
more cycles. The pulse therefore comes at least 5 and at most 15 cycles after
the request, the latter with four writes queued ahead. A write that finds the
queue full is accepted at most 3 cycles later when no register read is
pending. A ``KDATA`` write never waits behind a read from the register file,
so it has at most 3 wait states.

5.2 Step control
----------------

Step control takes a buffer in WAIT_TR at the reduce pointer when its symbol
wants TR, fetches the first peak's sample, and then decides before every pass,
in this order: the pass count is reached (exit 0), the peak is at or below the
clip (exit 1), or the pass would end after the deadline (exit 2). The deadline
test is ``timestamp + N/16 + 54 <= deadline``, which covers the sweep, the next
peak's square root, the hand-over and the eight-cycle lead of guard insertion.
``tr_done`` follows the final decision by one cycle, so the peak after the last
pass is known for the statistics. A symbol that skips TR is reported with exit
3 as intake releases it.

The latency from the last read of one pass to the first write of the next is
L = 54 cycles, and a pass takes N/16 + 44 cycles from one first read to the
next. 32 passes at 1K take 3,474 cycles against the 4,128 of half the symbol
period with guard 1/128.

5.3 Size and timing
-------------------

The pass engine contains 48 multipliers and 32 squarers, and a sweep of
sixteen samples a cycle uses each of them in every cycle. They cannot be
shared within the pass budget. With eight lanes a pass would take N/8 + 44
cycles, and 32 passes at 1K would need 5,504 cycles against the 4,128 of half
the symbol period. The three-multiplier lanes and the squarers of the peak
search give the same results as a four-multiplier product and a general
multiplier.

The engine is synthesized with the operator mapping of section 10.1, flat and
with its modules kept (``SYNTH_HIERARCHICAL=1``), and is placed whole from the
kept-module netlist. Its parts were placed before from the same configuration
and constraints: one lane (``tdv_tr_slot``, of which the engine holds
sixteen), the peak search (``tdv_tr_peak``) and the kernel store
(``tdv_tr_kernel_store``). The table below gives each figure with the make
target that measured it. Synthesis cells include the buffers that ABC inserts,
which placement removes and rebuilds.

.. list-table:: TR pass engine size and slow-corner slack
   :header-rows: 1
   :widths: 22 30 12 12 12 12

   * - Module
     - Make target
     - Synthesis cells
     - Area (um2)
     - Placed cells
     - Slack (ns)
   * - ``tdv_tr_engine``
     - ``make place DESIGN=tdv_tr_engine SYNTH_HIERARCHICAL=1``
     - 225,962
     - 10,668,979
     - 209,157
     - -3.108
   * - ``tdv_tr_engine``, flat
     - ``make synth DESIGN=tdv_tr_engine``
     - 358,776
     - 11,244,503
     - not placed
     - -2.574 after synthesis
   * - ``tdv_tr_slot``
     - ``make place DESIGN=tdv_tr_slot``
     - 8,148
     - 89,467
     - 8,276
     - 3.428
   * - ``tdv_tr_peak``
     - ``make place DESIGN=tdv_tr_peak``
     - 73,980
     - 1,059,660
     - 43,248
     - 2.851
   * - ``tdv_tr_kernel_store``
     - ``make place DESIGN=tdv_tr_kernel_store``
     - 10,881
     - 8,102,678
     - 17,673
     - 2.205

The areas of the engine and the kernel store each hold 7,866,148 um2 of SRAM
macros. The placement of the whole engine reached 3.1 GB and took 1 hour and
43 minutes with six threads, most of it in timing-driven global placement.

Every path between the parts meets the clock after placement. The 13 failing
endpoints (TNS -23.673 ns) all lie inside the RAM wrapper of kernel bank 8,
from the macro's read data (9.075 ns clock-to-output at the slow corner) to
the wrapper's read data register. The automatic macro placer put that macro
far from its wrapper, so the path crosses 23 repeaters (5.4 ns of wire) and
arrives at the register's load-enable mux with a 1.7 ns slew. The register
already follows the macro directly, so another pipeline stage in the RTL
would not shorten the wire. Bank 13 passes by 0.5 ns on the same kind of
path. Placing the 16 macros by hand beside the request and read registers
(``MACRO_PLACEMENT_TCL``), as the layout of the kernel store also needs, is
the fix that remains. It was not run.

The rotations, step sums and sweep control that lie between the parts were
timed before only on the synthesized engine. Its three failing paths each
started at a register that drives several hundred loads without buffers: the
byte-mask pins of the kernel macros (-2.574 ns, 512 loads), the register read
return of the kernel store (-1.624 ns) and the rotation selects (-0.340 ns).
In those runs synthesis merged the per-bank request registers of the kernel
store into one register per signal. They are now kept per bank (section 10.3),
so each mask bit drives the 32 mask pins of one half of one macro. The kernel
store row of the table above is measured on this RTL, with the kept registers
and the held high halves of section 5.1. Its worst path after placement runs
from a bank's register read select through the OR merge into the read return
register. The flat engine row and the row of the peak search were measured
before the kept registers.

The rotations, step sums and sweep control now form a part of their own,
``tdv_tr_sweep``, so ``tdv_tr_engine`` is wiring between the kernel store,
the sixteen lanes, the peak search and the sweep. With the gather register,
``make place DESIGN=tdv_tr_sweep`` gives 12,601 cells after synthesis,
17,544 placed cells and +6.848 ns, on a path from the store's read data into
the gather register. Before the register it gave 16,492 placed cells and
+2.882 ns. The lane row of the table above is from the RTL with the gather
register, and its worst path runs from the step difference into a
multiplier, which the register does not touch.

6 Guard Insertion
=================

Guard insertion owns the time base ``o_timestamp``, which counts enabled cycles
from zero after reset. ``o_valid`` is high in every enabled cycle whose time
base is a multiple of 8, and ``o_sample`` and ``o_marker`` hold the slot's
sample in that cycle. It prefetches words through the drain port, so a prefix
that starts inside a word (G = 76 at 1K, for example) costs nothing. It asserts
``o_drain_start`` in the cycle it takes a buffer and ``o_drain_done`` once the
last word of that buffer has been read.

A buffer is taken in the slot before its first sample. The first word is read
in the next cycle and must be queued by the load cycle of that slot, seven
cycles after the take, so the store read may take at most
SLOT_CYCLES - 3 = 5 cycles. It takes exactly five, with no cycle to spare, and
guard insertion fails to elaborate with a longer read. Later words are read a
queue of two words ahead.

7 Interpolator
==============

Stage 1 takes a sample when ``i_valid`` is high. Each stage time-shares its
multipliers over the enabled cycles between its input samples, with the
pre-add of symmetric samples, the multiply and the accumulate in separate
register stages. The limiter takes one sample per enabled cycle, and the
interpolator delivers one sample and marker per enabled cycle on ``o_sample``
and ``o_marker``. ``i_lim_clip`` and ``i_lim_bypass`` are sampled with each
marker at the limiter input.

8 Predistorter
==============

8.1 Datapath
------------

The DPD takes one sample per enabled cycle. Every multiplier output is
registered, and no stage holds both a multiply and an add. Each sample carries
its bank and mode bits down the pipeline, and every stage reads its
coefficients from the bank that its sample carries. The bypass output is the
input delayed by the datapath latency. ``o_tap_x`` and ``o_tap_u`` present the
input and output of the same sample together, in the cycle that sample leaves.

8.2 Banks
---------

Both banks are held in flops. The registers write one word at a time with
``i_coef_wr_en``, only to a bank that ``o_bank_locked`` shows unlocked in that
cycle. ``i_coef_rd_en`` returns the word on ``o_coef_rd_data`` one cycle later.
``i_switch_req`` is a one-cycle pulse. ``o_switch_done`` and
``o_switch_timeout`` are one-cycle pulses. ``i_mode`` is the programmed mode,
which the DPD applies with the next marker, and ``o_active_mode`` is the mode
at its input.

9 Timing Constants
==================

The constants below complete Table 10.2 of the interface specification.

.. list-table:: Timing constants of this design
   :header-rows: 1
   :widths: 20 30 50

   * - Name
     - Value
     - Note
   * - D_F
     - 5
     - intake, clock cycles, with the input register
   * - STORE_RD_LATENCY
     - 5
     - symbol store read, request to data, clock cycles
   * - L
     - 54
     - TR, last read of one pass to the first write of the next
   * - L_INTERP
     - 249
     - from the slot to the direct image at the limiter output
   * - L_DPD
     - 35
     - DPD input to ``o_dac_tdata``
   * - L_TX
     - 284
     - L_INTERP plus L_DPD, enabled cycles, to the write into the DAC output
       buffer

10 Implementation
=================

10.1 Operator Mapping
---------------------

The block is synthesized by the OpenROAD flow with the slang front end, and
multipliers are mapped as Booth-encoded arrays (``-booth``). Chains of adders
and the sums of the multiply-accumulate cells are mapped as carry-save trees
(``-arith_tree``), and ABC maps the logic with its area script
(``ABC_AREA = 1``). A non-empty ``SYNTH_OPERATIONS_ARGS`` also removes the
Kogge-Stone carry map that the flow adds by default, so adders keep the
carry-lookahead of Yosys.

The settings were chosen on three test designs, each between registers: a
16 x 16 signed multiplier, the 42 x 42 solver multiplier built from four
registered 22 x 22 partial products, and a 48-bit accumulator. The table below
gives their cells and slow-corner setup slack at 13.672 ns on the synthesized
netlist, measured by ``make mapping``. The chosen setting is the last row.

.. list-table:: Cells and worst slack of the test designs by mapping setting
   :header-rows: 1
   :widths: 34 10 14 14 14 14

   * - ``SYNTH_OPERATIONS_ARGS``
     - ``ABC_AREA``
     - 16 x 16
     - 42 x 42
     - 48-bit accumulator
     - Worst slack (ns)
   * - empty (Kogge-Stone map)
     - 0
     - 2,609
     - 15,507
     - 875
     - 5.776
   * - ``-noabc``
     - 0
     - 2,455
     - 16,420
     - 703
     - 5.893
   * - ``-arith_tree``
     - 0
     - 2,455
     - 15,958
     - 703
     - 5.434
   * - ``-arith_tree`` and Kogge-Stone map
     - 0
     - 2,609
     - 16,139
     - 875
     - 6.036
   * - ``-booth``
     - 0
     - 2,381
     - 16,294
     - 703
     - 5.896
   * - ``-booth`` and Kogge-Stone map
     - 0
     - 2,384
     - 16,532
     - 875
     - 6.047
   * - ``-booth -arith_tree``
     - 0
     - 2,381
     - 16,181
     - 703
     - 5.057
   * - ``-booth -arith_tree`` and Kogge-Stone map
     - 0
     - 2,384
     - 16,743
     - 875
     - 5.980
   * - empty (Kogge-Stone map)
     - 1
     - 3,025
     - 19,459
     - 1,080
     - 8.110
   * - ``-noabc``
     - 1
     - 2,656
     - 17,355
     - 560
     - 7.877
   * - ``-booth``
     - 1
     - 1,780
     - 13,673
     - 560
     - 7.913
   * - ``-booth -arith_tree``
     - 1
     - 1,780
     - 13,432
     - 560
     - 7.980

An empty argument list makes the flow add its Kogge-Stone carry map. The
``-noabc`` rows repeat a flag that the flow already passes, only to leave that
map out. Every setting meets the clock on all three designs, so the choice is
made on cells alone. The cells include the buffers that ABC inserts, which
placement removes and rebuilds. In the chosen setting a 16 x 16 multiplier
with its input and output registers takes 1,780 cells and the 42 x 42 solver
multiplier 13,432 cells.

The choice was made on arithmetic. On control logic the area script can give
slightly more cells: the register file maps to 8,052 cells against 7,871 with
the flow defaults, in 4 % less area.

10.2 Whole-Block Synthesis
--------------------------

``make synth DESIGN=tdv_top`` maps every unit in a flow run of its own and
then the top level with the units as black boxes, because ABC on the flat
block runs out of memory. Two units are mapped at a time. The interpolator,
TR pass engine, DPD, alignment, regression, solver and sequencer keep their
modules (``SYNTH_HIERARCHICAL=1``), so that ABC maps each module alone,
because ABC on the largest of them flat runs for hours. The registers,
guard insertion, TR step control and intake are mapped flat. A unit is mapped
again only when the hash of its sources, the configuration, the constraints
and its flow variables differs from that of its last run, and the commit of
its sources is kept beside its netlist.

The unit netlists are then read together with the glue. Module names of the
kept hierarchy take their unit's name as a prefix, so that no two netlists
declare the same module. The synthesized netlist leaves many nets unbuffered,
so OpenROAD first removes the ABC buffers of each unit, buffers its ports and
runs ``repair_design -pre_placement``. OpenSTA then times the whole block at
the slow corner and reports the worst path through every port of every unit,
which is a path between units or to a block port. Reset paths are left out,
because the reset net is buffered only at placement.

The table below gives the cells and area of every unit after synthesis, as
printed by ``make area`` after ``make synth DESIGN=tdv_top`` on the RTL of
commit cb4b06c. The area of the SRAM macros is given apart from the logic.

.. list-table:: Cells and area after synthesis (``make area``)
   :header-rows: 1
   :widths: 24 14 12 16 16 18

   * - Module
     - Cells
     - Macros
     - Logic (mm2)
     - Macros (mm2)
     - Mapping
   * - ``tdv_intake``
     - 48,452
     - 48
     - 0.915
     - 12.700
     - flat
   * - ``tdv_tr_engine``
     - 228,656
     - 16
     - 2.883
     - 7.870
     - modules kept
   * - ``tdv_tr_step``
     - 13,861
     - 0
     - 0.187
     - 0
     - flat
   * - ``tdv_guard``
     - 8,539
     - 0
     - 0.112
     - 0
     - flat
   * - ``tdv_interp``
     - 52,313
     - 0
     - 0.680
     - 0
     - modules kept
   * - ``tdv_dpd``
     - 234,497
     - 0
     - 2.659
     - 0
     - modules kept
   * - ``tdv_obs_align``
     - 166,951
     - 13
     - 2.024
     - 6.164
     - modules kept
   * - ``tdv_regress``
     - 140,429
     - 9
     - 1.778
     - 1.879
     - modules kept
   * - ``tdv_solver``
     - 109,393
     - 4
     - 1.518
     - 1.060
     - modules kept
   * - ``tdv_adapt``
     - 54,359
     - 0
     - 0.654
     - 0
     - modules kept
   * - ``tdv_regs``
     - 7,964
     - 0
     - 0.113
     - 0
     - flat
   * - top-level glue
     - 931
     - 0
     - 0.013
     - 0
     - flat
   * - whole block
     - 1,066,345
     - 90
     - 13.535
     - 29.673
     -

Its worst slack at the slow corner is +1.693 ns before placement, with zero
TNS. The worst path enters at ``i_apb_paddr`` with the 4.102 ns input delay
and crosses the register decode into the capture window register of the
alignment store. The worst path from a register of one unit to a register of
another has +4.479 ns, from the intake's configuration register through
``o_slot_busy`` into the same alignment register. The outputs that reach no
register and ``i_apb_pprot`` have no timed path.

The unit boundaries that pass logic without a register on either side are
timed by name. The table below gives the worst path through each of them, as
printed by ``make synth DESIGN=tdv_top``. These figures carry the buffering
of ``repair_design`` but no wires, so placement will lower them.

.. list-table:: Worst slack through the combinational unit boundaries, slow corner, before placement
   :header-rows: 1
   :widths: 30 12 58

   * - Boundary
     - Slack (ns)
     - Worst path
   * - ``tdv_tr_step`` ``o_tr_take``
     - +9.464
     - intake reset register, through the take, to ``o_in_tready`` of intake
   * - ``tdv_guard`` ``o_drain_start``
     - +7.648
     - guard time base to ``o_in_tready`` of intake
   * - ``tdv_intake`` ``o_drain_rd_data``
     - +12.539
     - drain data register to the guard's fetch queue
   * - ``tdv_intake`` ``o_tr_rd_data``
     - +11.944
     - TR data register to a lane input register
   * - ``tdv_intake`` ``o_slot_busy``
     - +4.479
     - intake configuration register to an alignment capture window register
   * - ``tdv_guard`` ``o_valid``
     - +11.099
     - guard time base to the first half-band history
   * - ``tdv_guard`` ``o_marker``
     - +11.678
     - guard time base to the first half-band marker history
   * - ``tdv_adapt`` ``i_cmd_stop`` to ``o_coef_wr_en``
     - +3.227
     - ``i_apb_paddr``, through the register decode and the sequencer, to a DPD bank register
   * - ``tdv_intake`` TR read request (``i_tr_rd_en``, ``i_tr_rd_pair``)
     - +11.461
     - pass engine sweep register to a row-bank request register
   * - ``tdv_intake`` TR write request (``i_tr_wr_en``, ``i_tr_wr_pair``)
     - +11.659
     - pass engine stage register to a row-bank request register
   * - ``tdv_intake`` drain request (``i_drain_rd_en``, ``i_drain_rd_addr``)
     - +10.299
     - guard fetch register to a row-bank request register

10.3 Register Copies
--------------------

The request registers of the symbol store and the kernel store are replicated
per bank, and several banks decode the same row, mask or data. The regression
and the sequencer keep copies of registers with a large fan-out in the same
way (valids, clears, selects and read indices), one copy per group of loads. Synthesis
would merge such registers into one flip-flop per bit that drives the pins of
every macro sharing it. The registers are therefore declared with a keep
attribute. The slang front end leaves the attribute on the register's wire,
where it does not stop the merge, so the configuration adds one command to
the flow's canonicalize step (``SYNTH_CANONICALIZE_TCL``) that copies keep from
each wire to the cell that drives it.

``make synth`` and ``make place`` count the flip-flops of each kept register in
the synthesized netlist with ``syn/check_copies.py`` and fail on any count that
differs from the table below, which is the bank count times the register
width.

.. list-table:: Kept request registers
   :header-rows: 1
   :widths: 28 18 12 12 14

   * - Module
     - Register
     - Banks
     - Width
     - Flip-flops
   * - ``tdv_tr_kernel_store``
     - ``write_r``
     - 16
     - 1
     - 16
   * - ``tdv_tr_kernel_store``
     - ``read_r``
     - 16
     - 1
     - 16
   * - ``tdv_tr_kernel_store``
     - ``row_r``
     - 16
     - 11
     - 176
   * - ``tdv_tr_kernel_store``
     - ``half_r``
     - 16
     - 2
     - 32
   * - ``tdv_tr_kernel_store``
     - ``data_r``
     - 16
     - 32
     - 512
   * - ``tdv_tr_kernel_store``
     - ``sweep_r``
     - 16
     - 1
     - 16
   * - ``tdv_intake_store_slice``
     - ``en_r``
     - 12
     - 1
     - 12
   * - ``tdv_intake_store_slice``
     - ``wr_r``
     - 12
     - 1
     - 12
   * - ``tdv_intake_store_slice``
     - ``addr_r``
     - 12
     - 10
     - 120
   * - ``tdv_intake_store_slice``
     - ``wdata_r``
     - 12
     - 64
     - 768
   * - ``tdv_intake``
     - ``en_r``
     - 48
     - 1
     - 48
   * - ``tdv_intake``
     - ``wr_r``
     - 48
     - 1
     - 48
   * - ``tdv_intake``
     - ``addr_r``
     - 48
     - 10
     - 480
   * - ``tdv_intake``
     - ``wdata_r``
     - 48
     - 64
     - 3,072
   * - ``tdv_regress_control``
     - ``sample_shift_r``
     - 8
     - 1
     - 8
   * - ``tdv_regress_post``
     - ``w_shift_r``
     - 8
     - 1
     - 8
   * - ``tdv_regress_post``
     - ``in_clear_r``
     - 8
     - 1
     - 8
   * - ``tdv_regress_post``
     - ``out_clear_r``
     - 8
     - 1
     - 8
   * - ``tdv_regress_post``
     - ``even_pair_r``
     - 2
     - 4
     - 8
   * - ``tdv_regress_post``
     - ``odd_pair_r``
     - 2
     - 4
     - 8
   * - ``tdv_regress_bounds``
     - ``entry_r``
     - 4
     - 4
     - 16
   * - ``tdv_regress_lane``
     - ``row_r``
     - 3
     - 4
     - 12
   * - ``tdv_regress_lane``
     - ``col_r``
     - 3
     - 4
     - 12
   * - ``tdv_adapt_coef``
     - ``live_index_r``
     - 2
     - 6
     - 12

``make synth DESIGN=tdv_tr_kernel_store`` and ``make place DESIGN=tdv_intake``
found every count of the table in their netlists, the intake before it was cut
into slices. The slice counts were found by ``make place
DESIGN=tdv_intake_store_slice``. The intake counts are those of its four
slices and have not yet been counted on an intake netlist after the cut. The
regression and sequencer rows are checked by the same script at every ``make
synth`` and ``make place`` of their parts.

11 Layout
=========

11.1 Flow and settings
----------------------

``make pnr DESIGN=<module>`` takes one module through the stock OpenROAD flow
from synthesis to the final report: floorplan with the SRAM macros, power
grid, placement, clock tree, global and detailed route, and extraction. Every
unit uses the same configuration and constraints, given below, and a few
modules have settings of their own in the same configuration. Setup and hold
are both checked at the slow and the fast corner after extraction of the
routed design. ``make pnr-report`` prints the stage reached and the figures of
every layout in the build folder, and fails on a missing report section, an
unparsed line, an unfinished layout, a negative slack or a router DRC
violation.

The settings are listed in the table below.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Value
   * - Platform
     - IHP SG13G2, ``sg13g2_stdcell``, ``RM_IHPSG13_1P`` and ``RM_IHPSG13_2P``
       SRAM macros
   * - Clock
     - ``i_clk``, 13.672 ns, uncertainty 0.3 ns for setup and for hold
   * - Port delays
     - maximum 4.102 ns (30 % of the period) on every input but the clock
       and on every output, minimum 0.5 ns on those inputs and -0.5 ns on
       every output, so every output holds for the 0.5 ns that the inputs
       assume
   * - Corners
     - slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
   * - Hold repair
     - 0.35 ns above the uncertainty (``HOLD_SLACK_MARGIN``), with up to 60 %
       of the instances in buffers (``HOLD_BUFFER_PERCENT``, 100 % for
       ``tdv_align_sequence``)
   * - Core utilization
     - 40 %, placement density 0.6, unless the module's own settings say
       otherwise (30 % with density 0.5 for ``tdv_dpd_gain``,
       ``tdv_dpd_bank``, ``tdv_dpd_fir_group``, ``tdv_align_error``,
       ``tdv_align_farrow`` and ``tdv_regress_post``, 25 % for
       ``tdv_align_sequence``, whose hold buffers add three quarters of its
       logic area, and a die of 0.9 mm for ``tdv_adapt_coef``, set by its
       2,727 pins)
   * - Cell padding
     - one site on each side in detailed placement, two in global placement
       (none in the intake assembly, whose control band is dense)
   * - Global-route reserve
     - 40 % of Metal2 and 20 % of Metal3, 5 % above, for the vias to the
       cells' Metal1 pins (``syn/fastroute.tcl``)
   * - Macro-bearing modules
     - die and macros placed by hand (section 11.2)
   * - Core margin
     - 20 um between die and core, for the power ring
   * - Macro halo
     - 20 um at automatic placement, 2 um in the power grid
   * - Routing layers
     - Metal2 to Metal5, and to TopMetal1 in ``tdv_tr_kernel_store`` and
       ``tdv_intake_store_slice``
   * - Power grid
     - TopMetal1 and TopMetal2 ring and stripes at 75.6 um pitch, Metal1
       rails, Metal5 stripes at 20 um pitch over the macros joined to their
       Metal4 ``VDD!``, ``VDDARRAY!`` and ``VSS!`` bars; a module laid out
       as a block (``PDN_AS_BLOCK``) has no ring, and its TopMetal1 stripes
       are its power pins

Settings of a single module are kept in ``syn/designs/<module>.mk``, which
``syn/config.mk`` includes. A unit of more than about 50,000 placed cells is
laid out in parts of under that size, because the route takes several hours
per 30,000 cells on one machine. A part is a module of the unit, laid out
with the parameters of its instance (``VERILOG_TOP_PARAMS``), and identical
instances are laid out once. Where a unit's own logic would be left outside
its parts, the unit is assembled over its routed parts with the flow's
``BLOCKS`` mechanism (the intake over its four store slices, section 11.2).

11.2 Macro floorplans
---------------------

Every module with SRAM macros has its macros placed by hand in a compact
array beside its logic, with the read-data registers in the channel at the
macro pins, a placement blockage over each group of macros that reaches 4 um
past it, and pin regions at the channel ends. The automatic macro placer had
spread the kernel store's sixteen macros over a core of 4.47 mm, and global
route failed on them. A mirrored row (MX) turns its pins up, so two rows can
face one channel.

The floorplans are listed in the table below.

.. list-table:: Macro floorplans
   :header-rows: 1
   :widths: 22 18 60

   * - Module
     - Die (um)
     - Arrangement
   * - ``tdv_tr_kernel_store`` (16 macros)
     - 6,786 x 1,543
     - two rows of eight, bank j in row j/8 and column j%8, row 0 in R0 with
       its pins down and row 1 in MX with its pins up, so each row faces a
       channel at a die edge; a corridor of 61 um in every column gap (101 um
       between columns 3 and 4) for the 543 nets between the channels,
       because Metal2 to Metal4 are blocked over the macros and Metal5 runs
       horizontally; the 32 pins of lane j on the die edge in the span of
       bank j, the other pins on the lower edge from 3,182 to 3,602;
       TopMetal1 is a signal layer of this module, so that nets between the
       channels can cross over the macros (placement found 72 % of the
       routing tiles over capacity without it and 11 % with it)
   * - ``tdv_intake_store_slice`` (12 macros)
     - 1,105.44 x 5,138
     - one column of twelve at x = 300.66, rows paired back to back (even
       row MX, odd row R0) around 150 um channels, the column at the right
       edge of the core and a 280 um corridor on its left for the logic that
       joins banks and every vertical wire; a placement blockage over the
       middle of each channel leaves 18.9 um of rows along each row of pins;
       TopMetal1 is a signal layer;
       every pin on the lower edge from 20 to 296; no ring, its TopMetal1
       stripes are its power pins (``PDN_AS_BLOCK``)
   * - ``tdv_intake`` (over four slice blocks)
     - 4,478 x 5,890
     - slice c at x = 21.84 + 1,109.64c, y = 728.16, on the Metal2 and
       Metal3 track pitches, and the control in a band of 0.7 mm below
       them; slice c's data pins below its corridor, the other pins from
       1,440 to 2,250; placement density 0.85 without routability inflation
       or cell padding
   * - ``tdv_solver_store`` (4 macros)
     - 1,612 x 1,032
     - two rows of two facing one 305 um channel, matrix stores MX below and
       factor stores R0 above; inputs and the two unregistered outputs on the
       left edge, registered outputs on the right
   * - ``tdv_align_store`` (13 macros)
     - 5,537 x 1,502
     - two rows of seven slots facing one 201 um channel, the lower row MX,
       banks 2k and 2k + 1 of each memory facing each other, the upper slot
       of column 3 left for the capture logic; x and u ports at the left end
       of the channel, the host read port above the empty slot, the rest at
       the right end
   * - ``tdv_regress_lane`` (3 macros)
     - 2,100 x 671.6
     - one row of three 1024x32 macros in R0 along the upper edge of the
       core, pins down, logic in the channel below, every signal pin on the
       lower edge
   * - ``tdv_regress_filter`` (3 macros)
     - 2,152 x 734.6
     - the same arrangement with three 256x32 macros
   * - ``tdv_interp`` (over four part blocks)
     - 3,272.64 x 1,233.12
     - stages 1 to 3 and the limiter in one row at y = 151.2, 40 um apart,
       above a routing channel; sample in at the left, limiter settings
       below it, output above it
   * - ``tdv_solver`` (over five part blocks)
     - 3,215.52 x 2,604
     - control, multiply-accumulate and reciprocal at y = 151.2, store and
       the prep (MY) at y = 1,512; load port at the left, regularization
       settings and solution at the top
   * - ``tdv_adapt`` (over three part blocks)
     - 3,380.16 x 1,202.4
     - I plane at (151.2, 151.2), control at (1,301.16, 151.2) and Q plane
       (MY) at (2,328.9, 151.2) in one row, 250 um apart, with 151 um
       channels to the die edges; each port on the die edge facing the part
       pin that it reaches, clock, reset and active bank on the lower edge
       below the control

The intake is laid out over its four store slices as blocks. ``make pnr
DESIGN=tdv_intake`` first lays out ``syn/tdv_intake_store_slice/config.mk``
to its final stage and abstract, then synthesizes the intake with the slice
as a Liberty black box and places, routes and times the control and the paths
into the slices. The first slice layout placed the logic that joins banks
under the pins of each bit in every channel, and global route kept an
overflow over the macros, where Metal2 to Metal4 are blocked. The channel
blockage keeps that logic in the corridor.

The interpolator and the solver are laid out over their routed parts as
blocks, without laying the parts out again. ``syn/part_abstract.sh`` makes a
LEF abstract, Liberty timing models at the slow, fast and typical corners and
the layout of each part from its final database, under the cell name
``<module>_block``, and ``make pnr DESIGN=tdv_interp INTERP_PARTS=<folder>``
(or ``DESIGN=tdv_solver SOLVER_PARTS=<folder>``, ``DESIGN=tdv_adapt
ADAPT_PARTS=<folder>``) places, routes and times the unit with those blocks. A part keeps its own ring and stripes. Its TopMetal1
ring sides and stripes are its power pins, and the unit's TopMetal2 stripes
run over it and land on them. Each part is therefore placed at a multiple of
the 75.6 um stripe pitch in y and mirrored only about the vertical axis, so
that the unit's stripes lie on the part's own, and ``syn/part_power.tcl``
checks this after the power grid. A part origin must therefore lie on a
multiple of 151.2 um in y, where the Metal3 pitch and the stripe pitch meet,
because the placer moves it onto the Metal3 pitch. The solver and the
sequencer repair hold after their clock tree with a larger buffer cap
(``syn/part_cts.tcl``), because the solver's load port needs 442 delay cells,
and their global placement is not routability driven.

The sequencer's two planes have 2,727 pins each, on all four sides, so the
unit's ports are not placed by hand. Each port bit is placed on the die edge
facing the part pin that drives it or, for an input, the part pin with the
least setup slack in the part models, over the span of that part side. A
span hidden by another part is cut out, and bits left with no span go to the
upper edge above the control. The final report of a unit over parts gives
its worst setup slack at the slow corner and hold slack at the fast corner
on paths from one part's output to another part's input
(``setup_parts_slow``, ``hold_parts_fast``), and both paths in full in
``6_parts.rpt``.

The sequencer is cut so that the banks and the working set stay with the
plane that holds their I or Q half, and about 200 nets join the control and
the planes. Three paths cross the control without a register. The update's
new value is formed in the control from the plane's registered read and
written to the plane's working register in the same cycle, so that path
leaves a plane, crosses the control and returns. With the 4.102 ns port
budget at each crossing, the control's share (an add and a saturation) has
+0.582 ns of setup after placement (``make place
DESIGN=tdv_adapt_control``). The writer's hold reaches the planes' word
registers from ``i_cmd_stop``, ``i_mode`` and ``i_bank_locked`` in the same
cycle, and the shadow bank's write data is a select in the control between
the two planes' word registers and the knot scale. These paths are timed
whole only in the unit's layout over its routed parts, which has not been
run on this cut.

11.3 Results
------------

The table below gives the routed modules, as printed by ``make pnr-report``
after ``make pnr DESIGN=<module>``. Power is vectorless at the slow corner,
with the default input activity of the timer.

.. list-table:: Routed modules
   :header-rows: 1
   :widths: 18 8 9 9 9 9 6 6 8 9 9

   * - Module
     - Stage
     - Setup WNS, slow (ns)
     - Setup WNS, fast (ns)
     - Hold WNS, fast (ns)
     - Hold WNS, slow (ns)
     - TNS (ns)
     - Router DRC
     - Die (mm2)
     - Cells
     - Power (mW)
   * - ``tdv_guard``
     - final
     - 0.744
     - not recorded
     - 0.192
     - not recorded
     - 0
     - 0
     - 0.324
     - 10,561
     - 6.24
   * - ``tdv_tr_step``
     - final
     - 1.985
     - not recorded
     - 0.175
     - not recorded
     - 0
     - 0
     - 0.523
     - 17,021
     - 11.93
   * - ``tdv_regs``
     - final
     - 0.387
     - not recorded
     - 0.192
     - not recorded
     - 0
     - 0
     - 0.328
     - 10,663
     - 5.34
   * - ``tdv_tr_slot`` (one of the 16 TR lanes)
     - final
     - 3.590
     - 6.993
     - 0.241
     - 0.254
     - 0
     - 0
     - 0.267
     - 8,440
     - 11.46
   * - ``tdv_dpd_switch``
     - final
     - 3.543
     - 4.530
     - 0.214
     - 0.456
     - 0
     - 0
     - 0.022
     - 463
     - 0.17
   * - ``tdv_skid_fifo`` (the DAC output buffer, ``WIDTH`` 66, ``DEPTH`` 2)
     - final
     - 6.871
     - 8.328
     - 0.192
     - 0.224
     - 0
     - 0
     - 0.050
     - 1,336
     - 1.40
   * - ``tdv_intake_buffers``
     - final
     - 3.262
     - 4.416
     - 0.211
     - 0.344
     - 0
     - 0
     - 0.148
     - 4,510
     - 2.78
   * - ``tdv_intake_peak``
     - final
     - 7.342
     - 8.675
     - 0.193
     - 0.305
     - 0
     - 0
     - 0.164
     - 4,907
     - 5.06
   * - ``tdv_align_lane`` (one of 8)
     - final
     - 2.980
     - 6.840
     - 0.190
     - 0.459
     - 0
     - 0
     - 0.273
     - 8,700
     - 7.23
   * - ``tdv_solver_store`` (4 macros)
     - final
     - 1.766
     - 3.827
     - 0.193
     - 0.280
     - 0
     - 0
     - 1.664
     - 16,968
     - 19.36
   * - ``tdv_regress_jacobian``
     - final
     - 4.454
     - 7.376
     - 0.182
     - 0.345
     - 0
     - 0
     - 0.424
     - 12,564
     - 25.62
   * - ``tdv_solver_mac``
     - final
     - 4.879
     - 8.034
     - 0.144
     - 0.315
     - 0
     - 0
     - 0.575
     - 19,107
     - 32.86
   * - ``tdv_solver_recip``
     - final
     - 2.646
     - 6.708
     - 0.184
     - 0.393
     - 0
     - 0
     - 0.798
     - 26,954
     - 67.36
   * - ``tdv_solver_prep``
     - final
     - 3.451
     - 7.061
     - 0.175
     - 0.432
     - 0
     - 0
     - 0.882
     - 28,542
     - 30.28
   * - ``tdv_solver_ctrl``
     - final
     - 1.634
     - 3.716
     - 0.168
     - 0.356
     - 0
     - 0
     - 1.399
     - 40,845
     - 39.76
   * - ``tdv_hb_stage`` (stage 1)
     - final
     - 5.611
     - 7.942
     - 0.190
     - 0.302
     - 0
     - 0
     - 0.279
     - 8,674
     - 4.04
   * - ``tdv_hb_stage`` (stage 2)
     - final
     - 5.112
     - 8.067
     - 0.195
     - 0.324
     - 0
     - 0
     - 0.227
     - 7,015
     - 2.97
   * - ``tdv_hb_stage`` (stage 3)
     - final
     - 6.001
     - 8.077
     - 0.196
     - 0.304
     - 0
     - 0
     - 0.299
     - 9,161
     - 3.18
   * - ``tdv_limiter``
     - final
     - 3.707
     - 7.128
     - 0.179
     - 0.436
     - 0
     - 0
     - 1.044
     - 32,717
     - 27.36
   * - ``tdv_align_sequence``
     - final
     - 3.770
     - 4.615
     - 0.192
     - 0.259
     - 0
     - 0
     - 0.093
     - 2,541
     - 2.15
   * - ``tdv_align_feed``
     - final
     - 4.666
     - 4.964
     - 0.197
     - 0.311
     - 0
     - 0
     - 0.093
     - 2,334
     - 1.64
   * - ``tdv_tr_sweep``
     - final
     - 2.710
     - 4.186
     - 0.171
     - 0.298
     - 0
     - 0
     - 0.453
     - 17,340
     - 9.94
   * - ``tdv_tr_peak``
     - final
     - 2.728
     - 6.733
     - 0.155
     - 0.378
     - 0
     - 0
     - 2.781
     - 45,289
     - 51.78
   * - ``tdv_adapt_control``
     - final
     - 2.882
     - 4.280
     - 0.190
     - 0.334
     - 0
     - 0
     - 0.432
     - 16,431
     - 6.13
   * - ``tdv_dpd_side``
     - final
     - 5.482
     - 7.801
     - 0.185
     - 0.317
     - 0
     - 0
     - 0.277
     - 7,188
     - 5.97
   * - ``tdv_dpd_fir_sum`` (first filter)
     - final
     - 1.429
     - 3.696
     - 1.284
     - 1.703
     - 0
     - 0
     - 0.064
     - 2,296
     - 0.00
   * - ``tdv_dpd_fir_sum`` (second filter)
     - final
     - 0.926
     - 3.489
     - 1.287
     - 1.709
     - 0
     - 0
     - 0.060
     - 2,081
     - 0.00
   * - ``tdv_dpd_fir_group`` (first filter, one of four)
     - final
     - 2.395
     - 6.618
     - 0.192
     - 0.463
     - 0
     - 0
     - 0.737
     - 19,621
     - 20.74
   * - ``tdv_dpd_fir_group`` (second filter, one of four)
     - final
     - 2.018
     - 6.466
     - 0.191
     - 0.461
     - 0
     - 0
     - 0.749
     - 19,860
     - 21.73
   * - ``tdv_interp`` (over its four routed parts)
     - final
     - 5.061
     - 7.551
     - 0.632
     - 0.651
     - 0
     - 0
     - 3.470
     - 164
     - 0.00
   * - ``tdv_solver`` (over its five routed parts)
     - final
     - 1.873
     - 5.222
     - 0.664
     - 0.730
     - 0
     - 0
     - 8.373
     - 1,003
     - 0.00
   * - ``tdv_align_error``
     - final
     - 2.707
     - 6.741
     - 0.182
     - 0.461
     - 0
     - 0
     - 0.901
     - 21,985
     - 67.59
   * - ``tdv_align_farrow``
     - final
     - 3.226
     - 6.952
     - 0.195
     - 0.334
     - 0
     - 0
     - 0.749
     - 18,969
     - 33.57

Every row was measured by ``make pnr DESIGN=<module>`` and printed by
``make pnr-report``. ``tdv_regs`` was routed from the RTL before the
``NMSE_MARGIN`` reset value changed to 0xA000, and ``tdv_guard`` and
``tdv_tr_step`` from RTL that this build keeps unchanged. The three
``tdv_hb_stage`` rows and the interpolator over its parts were routed with
the earlier half-band table, whose band reached 0.21 of the symbol sample
rate, and have not been routed with the table of the datapath specification,
section 3.1. Every other row is from this build's RTL. ``tdv_hb_stage`` is
laid out once for each stage number. ``tdv_dpd_fir_sum`` has no clock, so its
setup figure is the path from input to output within the port budget and its
power is zero. The two
units laid out over their parts count their own cells only, and their power
leaves out the parts, whose timing models carry none. The worst path between
parts has +6.652 ns of setup in the interpolator (stage 3 to the limiter),
and in the solver it runs from ``i_load_col`` through the store's
unregistered ``o_diag_wr`` into the prep. Before the cell padding and the Metal2 and Metal3 reserve of section
11.1, the DPD gain stage and bank and the whole interpolator started detailed
route with 10,000 to 41,000 violations and did not converge in the hours they
had. With them, every part converged in four to eight iterations, but for
the kernel store with its sixteen macros, which took fourteen.

The half-band stages of this build's RTL were placed with ``make place
DESIGN=tdv_hb_stage HB_STAGE=<s>``, which gives the results below. The die is
that of the floorplan at 40 % utilization, and the interpolator's floorplan in
section 11.2 spaces the parts by these sizes.

.. list-table:: Half-band stages placed on this build's RTL, slow corner
   :header-rows: 1
   :widths: 25 25 25 25

   * - Stage
     - Placed cells
     - Die (um)
     - Setup WNS (ns)
   * - 1
     - 24,088
     - 880.775 x 880.775
     - +3.597
   * - 2
     - 11,200
     - 602.380 x 602.380
     - +5.122
   * - 3
     - 8,463
     - 526.650 x 526.650
     - +5.119

The layouts in the next table reached their final stage with a figure that
misses, or had not finished when the build was recorded.

.. list-table:: Layouts not finished
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Furthest stage and figure
   * - ``tdv_tr_kernel_store`` (16 macros, TopMetal1 as a signal layer)
     - final stage with every net routed and no DRC violation, setup 1.428
       ns slow and 6.210 ns fast, but hold -0.401 ns slow and -0.184 ns fast
       (total -29.709 and -3.339 ns) on the macros' data and address pins,
       whose hold time is 1.01 ns at the slow corner; hold repair after
       global route with the 0.2 ns margin added 19 buffers, and detailed
       route moved these paths by about 0.6 ns
   * - ``tdv_intake_store_slice`` (one of 4, 12 macros, TopMetal1 as a signal
       layer), from the RTL before its role registers
     - final stage with every net routed and no DRC violation, but setup
       -1.019 ns slow and 5.296 ns fast from ``i_buf_state`` through the
       role decode and write multiplexers into the write-data registers, and
       hold -0.402 ns slow and -0.135 ns fast from those registers into the
       macros' data pins

11.4 Units and their layouts
----------------------------

Every unit top but the intake is wiring between its parts, apart from the
assertions, and the intake's control is laid out in its assembly over the
store slices. The table below says for every unit which parts cover it and which of them are
routed. The placed figures of the parts are in the README's Layout section.

.. list-table:: Layout coverage by unit
   :header-rows: 1
   :widths: 18 34 48

   * - Unit
     - Routed
     - Parts not routed
   * - Symbol intake
     - ``tdv_intake_buffers``, ``tdv_intake_peak``
     - ``tdv_intake_store_slice`` (four instances), and the intake assembled
       over the four slice blocks
   * - TR pass engine
     - one of the sixteen lanes (``tdv_tr_slot``), ``tdv_tr_peak`` and
       ``tdv_tr_sweep``
     - ``tdv_tr_kernel_store`` (final stage, hold missed)
   * - TR step control
     - the whole unit
     - none
   * - Guard insertion
     - the whole unit
     - none
   * - Interpolator
     - the three half-band stages (``tdv_hb_stage``, stage 1 to 3) and
       ``tdv_limiter``, and the unit over them
     - none
   * - Predistorter datapath
     - the bank switch (``tdv_dpd_switch``), ``tdv_dpd_fir_group`` for both
       filters (four instances in each), ``tdv_dpd_fir_sum`` for both
       filters and ``tdv_dpd_side``
     - ``tdv_dpd_gain`` and ``tdv_dpd_bank``
   * - Observation alignment
     - one of the eight correlator lanes (``tdv_align_lane``),
       ``tdv_align_sequence``, ``tdv_align_feed``, and the stream's
       ``tdv_align_farrow`` and ``tdv_align_error``
     - ``tdv_align_store``, ``tdv_align_solve``, ``tdv_align_peak`` and the
       stream's read control ``tdv_align_stream_ctrl``
   * - Regression accumulator
     - ``tdv_regress_jacobian``
     - ``tdv_regress_filter`` with the lag store, ``tdv_regress_lane`` (two
       instances), ``tdv_regress_bounds``, ``tdv_regress_post`` and
       ``tdv_regress_control``
   * - Solver
     - ``tdv_solver_store``, ``tdv_solver_prep``, ``tdv_solver_mac``,
       ``tdv_solver_recip`` and ``tdv_solver_ctrl``, every part, and the
       unit over them
     - none
   * - Adaptation sequencer
     - none on this RTL (the control's layout in section 11.3 is from the
       RTL before it took the update engine)
     - ``tdv_adapt_control``, ``tdv_adapt_coef`` (two instances, the I and
       Q planes), and the unit assembled over them
   * - Registers
     - the whole unit, from the RTL before the last ``NMSE_MARGIN`` change
     - none
   * - Top level
     - the DAC output buffer (``tdv_skid_fifo``)
     - two AND gates; the rest is wiring

The interpolator and the solver are laid out over their routed parts
(section 11.2), so every wire between their parts is routed and timed. The
other units are not, so the wires between their parts (the kernel store's
lanes to the TR slots, say) have no placed figure. The intake's assembly over
the slices was placed at -1.662 ns, on the reset input of the slices, whose
model asked 6.91 ns of setup there, before every part of the intake took the
reset through a register of its own (section 3.3). It has not been placed
since and has no layout.

The post-inverse registers the pass clear into eight copies for each filter
history, one cycle after the pass start and at least one cycle ahead of the
first sample. The other large input nets of the regression parts are
buffered at placement. The lane's record valid (686 loads) must load the
record in the cycle the column filter finishes, because a register there
would add a cycle to every record and to the cycle table, and resets and
aborts act in the cycle they are asserted.

11.5 Gate-level runs
--------------------

The routed netlists of ``tdv_guard`` and ``tdv_solver_store`` are checked by
``make gate`` in two runs. The unit testbench runs on the netlist in
Verilator from random register values, with the cells taken as their Liberty
functions and the macros on the project's own macro models. The guard's test
leaves out only the time base wrap, because the netlist has no register to
deposit into. The solver store's netlist, with its four macros, gives the
solver's unit test the same results as the RTL (relative error 2^-26.9 and
30,553 cycles). The same netlists then run in Icarus with the Verilog cell
models of the PDK and their timing checks off. Every register starts at X,
and every control output must be known in every cycle after reset.

The routed netlist of ``tdv_tr_kernel_store``, with its sixteen macros,
passes the TR unit test (1,935 checks) and the reset check in the same way.
These runs are zero-delay, so they say nothing of its hold figure in section
11.3. The synthesized netlist of ``tdv_intake_store_slice`` passes the unit
test with its macros (``make gate DESIGN=<module> GATE_STAGE=synth``).

The whole block is checked by ``make gate DESIGN=tdv_top`` on the netlists of
``make synth DESIGN=tdv_top``, the glue and every unit under its own module
prefix, with the project's own models of the SRAM macros. The reset check on
the netlists of the final RTL (commit cb4b06c) builds in 2.1 minutes and
10.0 GB, runs in 2.7 minutes and 3.5 GB, and passes with every control output
known in every cycle after reset. The top-level case runs in Icarus on the same netlists, driven by
a plain testbench (``tdv_tb_gate_top``). The testbench plays the case's beats
and APB transfers and compares every DAC sample with the model's stream
(``gen_vectors.py --gate``). It places the first marker from the first closing
beat by the drain schedule and checks PSLVERR, read data and wait states, and
``check_top.py`` then judges its logs. On the RTL, in Verilator, it passes
``gate_tr_frozen`` with logs identical to the RTL testbench's. On the netlist,
Icarus runs at 0.5 to 5 cycles per second, slowest while TR passes run.
``gate_tr_frozen_one`` reached about 8,000 of its 16,414 cycles within its
time limit, bit-exact to the model and cycle-identical to the RTL up to that
point.
