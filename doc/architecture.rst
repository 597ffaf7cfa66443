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
     - Post-inverse, column records, two accumulation lanes, solver load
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
one cycle), the pipelined integer square root ``tdv_isqrt``, the pipelined
divider ``tdv_div`` and the output buffer ``tdv_skid_fifo``, whose write grant
is registered one cycle ahead.

A unit whose logic passes about 600 lines is split into modules below its top
module. The solver and the sequencer are built from the modules in the table
below.

.. list-table:: Modules of the solver and the sequencer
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
   * - ``tdv_adapt_round``
     - ``tdv_adapt``
     - Round steps, settling count, outstanding switch, watchdog and events
   * - ``tdv_adapt_compare``
     - ``tdv_adapt``
     - E/P comparison against the rollback margin
   * - ``tdv_adapt_coef``
     - ``tdv_adapt``
     - Working coefficients, update and damping
   * - ``tdv_adapt_writer``
     - ``tdv_adapt``
     - Shadow bank write

``tdv_adapt`` itself takes the commands and keeps the stored E and P and the
regression results. The leading-one function of the solver, used by the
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

Each row bank has its own request registers (enable, write, row and data),
which drive the pins of its macros. A TR or drain request is decoded into these
registers in the cycle it is issued, against the roles of that cycle, so a
client can release its buffer on the edge of its last request. The request
reaches the macros one cycle later. The row and write data of a bank follow
the role of its buffer, and only the choice between the TR read and write rows
depends on the request itself. Banks of one buffer often decode the same row
or data, so the request registers carry a keep attribute and synthesis keeps
one copy per bank (section 10.3).

The read data passes two registers before the read muxes. The output register
of each macro wrapper loads only the bank's return register, so placement can
keep it beside its macro and the long clock-to-output of the macro is not
followed by a long wire. The return register then has a whole cycle to cross
the floorplan to the drain and TR read muxes. A TR read selects one buffer and one
pair parity, and that one decode both enables the two row banks and, delayed
with the request, selects the pair at the return. The mux outputs are
registered once more, and these read-data registers alone drive
``o_drain_rd_data`` and ``o_tr_rd_data``, because the muxes span the floorplan
and cannot share a cycle with the output delay of a port. The drain register
loads only on a drain return and so holds its word until the next one.

Fill writes are decoded in the same way from the write registers of the front
end, so a word reaches its macros three cycles after the edge that accepts the
beat completing it. That is still ahead of the buffer leaving FILL. The stream,
sideband, configuration and slot inputs are registered at the input of intake
(section 3.1 of the interface specification).

The descriptor registers and the configuration and slot input registers take
the reset through a register of their own, one cycle after the rest of the
unit, because the reset port reaches them across the floorplan. Nothing reads
them in that cycle: the first start after reset comes two cycles after reset
ends at the earliest, and a descriptor is read only while its buffer is out of
FREE.

The unit was placed by ``make place DESIGN=tdv_intake`` with the return
registers but before the read-data registers and the late descriptor reset
were added. Its figures are given below. The slow-corner slack is taken after
global placement and ``repair_design`` with estimated parasitics. The current
RTL synthesizes to 40,568 cells and has not been placed to the end.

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
registered. The read-data registers and the late reset address these paths.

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
the macros. The five-cycle store read, two cycles of the lane and two write
data registers make up L_RMW. The second write data register only makes the
distance odd, so the peak search takes the samples from the first. Samples are rotated onto the kernel banks
before the multipliers and rotated back before the write, so the multipliers
see no rotation mux. The peak of the written samples, with its index and
value, is found in the same sweep by a pipelined sixteen-lane reduction.

Each of the sixteen lanes (``tdv_tr_slot``) forms the complex product of the
step c = a + jb and the kernel sample p = c' + jd' with three multipliers, as
``a(c' + d') - d'(a + b)`` for the real part and ``a(c' + d') + c'(b - a)`` for
the imaginary part. The result is exactly that of the four-multiplier product.
The step sums are formed once for all lanes, and the kernel sum in each lane.
The kernel read of a pair is issued two cycles after its buffer read. The kernel
returns one cycle before the samples and spends that cycle in the kernel sum.
The peak search squares I and Q with squarers that form each cross product
once.

The kernel store has sixteen banks of one 2048 x 64 macro each, two samples per
row, 64K samples in all. Bank j holds the store addresses congruent to j modulo
16, and lane b of pair p reads kernel index (16p + b - m) mod N from bank
(b - m) mod 16. Kernel writes from the registers pass through a queue of four
entries and are written one sample per cycle in cycles with no sweep read.
Writes still queued at a reset are dropped, which is harmless because reset
clears every slot.

The store chooses each queued write or register read one cycle ahead, from the
engine's next-cycle sweep state, and loads it into request registers that are
replicated per bank. Every macro's enable, row, mask and data pins are driven
by that bank's own registers, and only the sweep address is formed in the
access cycle. The registers carry a keep attribute, so synthesis keeps all
sixteen copies (section 10.3).

The register read port takes one request at a time. ``i_kern_rd_en`` is a
one-cycle request with ``i_kern_rd_addr``, and ``o_kern_rd_valid`` is a
one-cycle pulse with the sample on ``o_kern_rd_data``. A read returns the
sample as it stands after every write accepted before the request or on the
same edge. It waits for those writes to leave the queue and then takes the
next free kernel-store cycle, ahead of any later write. The pulse comes at
least 5 cycles after the request and at most N/16 + 9 cycles after it (2,057
at 32K), because a sweep holds every bank for N/16 cycles and leaves at least
six free cycles before the next sweep, enough for four queued writes and the
read. A write that finds the queue full waits for the end of the sweep in the
same way, up to N/16 + 2 cycles.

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

The engine is synthesized whole with the operator mapping of section 10.1. It
is far above the size at which a unit is placed whole, so it is placed in
parts from the same configuration and constraints: one lane
(``tdv_tr_slot``, of which the engine holds sixteen), the peak search
(``tdv_tr_peak``) and the kernel store (``tdv_tr_kernel_store``). The table
below gives each figure with the make target that measured it. Synthesis cells
include the buffers that ABC inserts, which placement removes and rebuilds.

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
     - ``make synth DESIGN=tdv_tr_engine``
     - 358,776
     - 11,244,503
     - not placed
     - -2.574 after synthesis
   * - ``tdv_tr_slot``
     - ``make place DESIGN=tdv_tr_slot``
     - 8,180
     - 91,035
     - 8,337
     - 3.906
   * - ``tdv_tr_peak``
     - ``make place DESIGN=tdv_tr_peak``
     - 73,980
     - 1,059,660
     - 43,248
     - 2.851
   * - ``tdv_tr_kernel_store``
     - ``make place DESIGN=tdv_tr_kernel_store``
     - 9,527
     - 8,001,970
     - 18,465
     - 1.475

The areas of the engine and the kernel store each hold 7,866,148 um2 of SRAM
macros, and 183,130 of the engine's synthesis cells are ABC buffers.

The rotations, step sums and sweep control of the engine lie between the parts
and are timed only on the synthesized engine. Its three failing paths each
start at a register that drives several hundred loads without buffers: the
byte-mask pins of the kernel macros (-2.574 ns, 512 loads), the register read
return of the kernel store (-1.624 ns) and the rotation selects (-0.340 ns).
In those runs synthesis merged the per-bank request registers of the kernel
store into one register per signal. They are now kept per bank (section 10.3),
so each mask bit drives the 32 mask pins of one half of one macro. With them,
``make synth DESIGN=tdv_tr_kernel_store`` gives 10,297 cells and
8,035,558 um2, with a worst slack of +3.999 ns before placement, on a path
from a macro's read data to its wrapper's output register. The table above and
the engine's failing paths were measured before that change.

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
     - 119
     - from the slot to the direct image at the limiter output
   * - L_DPD
     - 35
     - DPD input to ``o_dac_tdata``
   * - L_TX
     - 154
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
block runs out of memory. Unit runs are incremental, so a unit whose sources
and configuration have not changed is not mapped again. The unit netlists and
the glue are then read together into OpenSTA, which times the whole block at
the slow corner and lists the worst slack between every pair of units.

Cells and area of every unit and of the whole block are printed by
``make area`` from the synthesis reports. The area of the SRAM macros is given
apart from the logic.

.. list-table:: Cells and area after synthesis (``make area``)
   :header-rows: 1
   :widths: 30 20 25 25

   * - Module
     - Cells
     - Logic (mm2)
     - Macros (mm2)
   * - ``tdv_tr_step``
     - 13,757
     - 0.187
     - 0
   * - ``tdv_guard``
     - 8,501
     - 0.112
     - 0
   * - ``tdv_regs``
     - 8,052
     - 0.114
     - 0

The other units and the whole block have not yet been synthesized with this
mapping, so ``make area`` reports them as missing.

10.3 Register Copies
--------------------

The request registers of the symbol store and the kernel store are replicated
per bank, and several banks decode the same row, mask or data. Synthesis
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
   * - ``tdv_intake``
     - ``en_r``
     - 12
     - 1
     - 12
   * - ``tdv_intake``
     - ``wr_r``
     - 12
     - 1
     - 12
   * - ``tdv_intake``
     - ``addr_r``
     - 12
     - 10
     - 120
   * - ``tdv_intake``
     - ``wdata_r``
     - 12
     - 256
     - 3,072

``make synth DESIGN=tdv_tr_kernel_store`` and ``make place DESIGN=tdv_intake``
found every count of the table in their netlists.

11 Layout
=========

``make pnr DESIGN=<module>`` takes one module through the stock OpenROAD flow
from synthesis to the final report: floorplan with the SRAM macros, power
grid, placement, clock tree, global and detailed route, and extraction. Every
unit uses the same configuration and constraints, given below. Setup is
signed off at the slow corner and hold at the fast corner, both after
extraction of the routed design. ``make pnr-report`` prints the stage reached
and the figures of every layout in the build folder, and fails on a missing
report, a negative slack or a router DRC violation.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Value
   * - Platform
     - IHP SG13G2, ``sg13g2_stdcell``, ``RM_IHPSG13_1P`` and ``RM_IHPSG13_2P``
       SRAM macros
   * - Clock
     - ``i_clk``, 13.672 ns, uncertainty 0.3 ns
   * - Port delays
     - maximum 4.102 ns (30 % of the period), minimum 0.5 ns, on every
       input but the clock and on every output
   * - Corners
     - slow (1.08 V, 125 C) for setup, fast (1.32 V, -40 C) for hold
   * - Hold margin
     - 0.2 ns (``HOLD_SLACK_MARGIN``)
   * - Core utilization
     - 40 %, placement density 0.6
   * - Core margin
     - 20 um between die and core, for the power ring
   * - Macro halo
     - 20 um at placement, 2 um in the power grid
   * - Routing layers
     - Metal2 to Metal5
   * - Power grid
     - TopMetal1 and TopMetal2 ring and stripes at 75.6 um pitch, Metal1
       rails, Metal5 stripes at 20 um pitch over the macros joined to their
       Metal4 ``VDD!``, ``VDDARRAY!`` and ``VSS!`` bars

A unit of more than about 40,000 cells is routed at reduced size or not at
all, because the route takes about an hour per 30,000 cells on one machine.
The table below gives the routed units, as printed by ``make pnr-report``
after ``make pnr``. Power is vectorless at the slow corner, with the default
input activity of the timer.

.. list-table:: Routed units
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Module
     - Setup WNS, slow (ns)
     - Hold WNS, fast (ns)
     - Router DRC
     - Die (mm2)
     - Cells
     - Power (mW)
   * - ``tdv_guard``
     - 0.744
     - 0.192
     - 0
     - 0.324
     - 10,561
     - 6.24
   * - ``tdv_tr_step``
     - 1.985
     - 0.175
     - 0
     - 0.523
     - 17,021
     - 11.93
   * - ``tdv_regs``
     - 0.330
     - 0.193
     - 0
     - 0.328
     - 10,696
     - 5.31

Setup and hold TNS are zero at both corners. The core of ``tdv_guard``
(0.278 mm2) is 48.4 % utilized and that of ``tdv_regs`` (0.282 mm2) 49.0 %.
The register file was routed from its RTL before the adaptation timeout
status bit and the wider ``GAIN`` field were added.

The routed netlist of ``tdv_guard`` is checked by ``make gate`` in two runs.
The unit testbench runs on the netlist in Verilator from random register
values, with the cells taken as their Liberty functions, and leaves out only
the time base wrap, because the netlist has no register to deposit into. The
same netlist then runs in Icarus with the Verilog cell models of the PDK and
their timing checks off. Every register starts at X, and every control output
must be known in every cycle after reset.
