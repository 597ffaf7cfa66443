# Turtledove-DFE

Turtledove-DFE is a transmit digital front end for terrestrial broadcast TV
exciters, written in SystemVerilog for one clock at 512/7 MHz in IHP SG13G2.
It takes OFDM symbols of 1K to 32K points from the modulator, stores them in
three rotating SRAM buffers, adds the cyclic prefix on a fixed drain schedule,
interpolates by eight in three half-band stages, limits peaks with a windowed
gain and predistorts the result with a Wiener-Hammerstein model (8-tap complex
input and output filters around a 32-knot complex gain curve) before the DAC.

```
                 +------------+   +-------+   +--------------+   +---------+   +-------+
 modulator  ---->| intake     |-->| guard |-->| interpolator |-->| limiter |-->| DPD   |---> DAC
 AXI4-Stream     | 3 x 32K    |   | CP,   |   | 3 half-bands |   | window  |   | 2     |   AXI4-Stream
                 | buffers    |   | sched.|   | 8x           |   | max     |   | banks |
                 +------------+   +-------+   +--------------+   +---------+   +-------+
                    ^      |          | deadline                                 ^    | x, u taps
                    |      v          v                               shadow bank |    v
                 +------------+   +------------+   +-----------+   +--------+   +-----------+
                 | TR pass    |<->| TR step    |   | sequencer |<->| solver |   | capture,  |<-- observation
                 | engine,    |   | control    |   | rounds,   |   | Chol-  |   | alignment,|    ADC
                 | 16 kernel  |   +------------+   | rollback  |<->| esky   |   | replay    |
                 | banks      |                    +-----------+   +--------+   +-----------+
                 +------------+                          ^             ^              |
                    ^ kernel                             |         +------------+     |
                    |                                    +-------->| regression |<----+
 APB4 ----> registers, kernel load, status, counters, interrupt    +------------+
```

## Features in this build

The features below are built and tested at the top level.

| Feature | State |
| --- | --- |
| AXI4-Stream input with per-symbol sideband or register override | built |
| Input error handling (early and late `tlast`, invalid codes) | built |
| Three rotating 32K-sample buffers in 48 SRAM macros | built |
| Cyclic prefix, fixed drain schedule, underflow and size-change reporting | built |
| 8x half-band interpolation and windowed peak limiter | built |
| Predistorter datapath, two banks, switch at a symbol boundary | built |
| APB4 registers, status, counters, interrupt and kernel read-back | built |
| TR pass engine, step control and sixteen-bank kernel store | built |
| Observation capture of up to 16K samples, integer and fractional delay, complex gain, replay | built |
| Regression accumulator for the knot, output-filter and input-filter problems in block floating point | built |
| Complex Cholesky solver with Tikhonov term and pivot check, up to 32 unknowns | built |
| Adaptation sequencer with damping, per-bank E/P check, rollback and final check | built |
| STOP and mode change within 32 cycles, abort of capture, regression and solve, sequencer watchdog | built |
| DAC output buffer with a registered transmit enable, one sample per clock under random ready | built |

## Ports and modes

The block has one clock and one synchronous active-low reset. Its ports are
listed below; the interface specification gives every field and rule.

| Port group | Direction | Protocol | Use |
| --- | --- | --- | --- |
| `i_clk`, `i_rst_n` | in | | 512/7 MHz clock, synchronous active-low reset |
| `i_in_*`, `o_in_tready` | in | AXI4-Stream | modulator samples, one symbol per packet, size, guard, type and TR enable in `tuser` |
| `o_dac_*`, `i_dac_tready` | out | AXI4-Stream | predistorted samples at the DAC rate, symbol-start marker in `tuser` |
| `i_obs_*`, `o_obs_tready` | in | AXI4-Stream | observation receiver samples for capture and alignment |
| `i_apb_*`, `o_apb_*` | in/out | APB4 | register file, kernel load, status and counters |
| `o_irq` | out | level | interrupt, the OR of the status bits enabled in `IRQ_MASK` |

The predistorter mode is set by `CTRL.DPD_MODE` and applied at a symbol-start
marker, as the table below shows.

| Mode | Value | Behaviour |
| --- | --- | --- |
| Bypass | 0 | the DAC stream is the limiter output, and software can write the shadow bank |
| Frozen | 1 | the bank in use predistorts, software writes the shadow bank and requests switches; `ADAPT_CTRL.CAPTURE` takes one aligned capture |
| Adaptive | 2 | the sequencer runs rounds of capture, regression, solve, damping, switch and check, with rollback of a worse bank; STOP or a mode change ends it within 32 cycles |

Tone reservation runs on a symbol when `CTRL.TR_EN` and the symbol's own
enable are both set, and the limiter is bypassed by `CTRL.LIM_BYPASS`.

## Documents

The specification is in `doc/`: the interface and register map
(`doc/interface.rst`), the datapath numerics (`doc/datapath.rst`), the
architecture (`doc/architecture.rst`), the adaptation rules
(`doc/adaptation.rst`), the verification plan (`doc/verification.rst`) and
the design review (`doc/design_review.rst`). The C
register header is `sw/tdv_regs.h`, generated from the register tables by
`sw/gen_regs_header.py`.

## Building and testing

The test command is `make ci`, which runs lint, elaboration, every test,
coverage and the formal proofs and closes with a line `N passed, N failed`.
CI calls it through `.ci/run`, which installs NumPy and SciPy first. The
machine must provide Verilator, slang, Yosys with `read_slang`, SymbiYosys,
Verible and the IHP SG13G2 kit under `PDK_ROOT`, and the OpenROAD flow under
`FLOW_HOME` for the synthesis and layout targets.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and macro builds |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, filter checks, unit tests, DPD testbench, top-level tests, the short closed-loop cases and mutants |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | SymbiYosys proofs of buffer rotation, bank locks and the sequencer's ownership, settling, progress and exit rules, and the same properties as SVA |
| `make mutants` | the mutant table, each row against its unit test |
| `make dpd-figures` | DPD bit-exactness and NMSE against the floating-point model |
| `make solver-figures` | solver relative error against SciPy and cycle count |
| `make adapt-figures` | the eight-round closed-loop case and its three figures by the windowed procedure of the verification plan |
| `make mapping` | cells and slack of three arithmetic test designs under each operator mapping |
| `make synth DESIGN=tdv_dpd` | OpenROAD flow synthesis of one module and its slow-corner timing before placement; `DESIGN=tdv_top` maps unit by unit and times the netlists together |
| `make area` | cells and area of every unit and the whole block from their synthesis reports |
| `make place DESIGN=tdv_guard` | OpenROAD flow to global placement and `repair_design` of one module, then its setup slack with estimated parasitics |
| `make pnr DESIGN=tdv_guard` | OpenROAD flow from synthesis to the routed, extracted layout of one module at the slow and fast corners |
| `make pnr-report` | stage, setup and hold slack, DRC count, area, cells and power of every layout in the build folder |
| `make gate DESIGN=tdv_guard` | the unit test on the routed netlist and a reset check from X in Icarus |

The closed-loop cases marked long (`loop_8rounds`, `loop_a3_cubic`,
`loop_limiter_r2`, `loop_rollback_32k`, `loop_knot_gap`, `loop_scatter` and
`loop_margin`) are left out of `make test` to keep CI inside its time budget.
They run with `LOOP_LONG=1 dv/tests/run_loop.sh` and, for the requirement's
case, with `make adapt-figures`. Layout (`make pnr`), the gate-level run and
synthesis are not part of CI either.

## Measured results

The figures below were measured by the make target named with each.

| Figure | Make target | Result | Required |
| --- | --- | --- | --- |
| DPD bit-exact to the fixed-point model (four tests, 40K samples with switches, stalls and reset) | `make dpd-figures` | bit-exact | bit-exact |
| DPD NMSE against the floating-point model | `make dpd-figures` | -80.6 dB | -65 dB or better |
| Whole DAC stream bit-exact to the model, top-level cases including random DAC ready and adaptive mode | `make test` | 52 of 52 | bit-exact |
| TR data-carrier error, 8K, 1% reserved, 16 passes (`tr_8k_accuracy`) | `make test` | -74.6 dB | -55 dB or lower |
| TR PAPR at CCDF 1e-3 against the floating-point model, same case | `make test` | 0.0002 dB | within 0.1 dB |
| TR time for 32 passes at 1K, guard 1/128 (`tr_review_passes_half_period`) | `make test` | 3,442 cycles | 4,128 (half the symbol period) |
| Closed-loop output NMSE after eight rounds, noise -55 dB, mean of four 16K windows (`loop_8rounds`) | `make adapt-figures` | -49.49 dB | -40 dB or lower |
| Same figure for the floating-point ALS bank on the same captures and windows | `make adapt-figures` | +0.01 dB apart | within 1.5 dB |
| Adjacent-channel power against bypass, same windows | `make adapt-figures` | 0.82 dB lower | at least 20 dB lower |
| Fractional-delay error against the delay of least capture error, 16 delays across a sample (unit test) | `make test` | 0.00037 samples | 0.003 samples |
| Same error on 16 captures of one frozen bank at the top level (`loop_scatter`) | `LOOP_LONG=1 dv/tests/run_loop.sh loop_scatter` | 0.0001 samples | 0.003 samples |
| Sequencer exit after STOP or a mode change, every sequencer state (unit test) | `make test` | 11 cycles worst | 32 cycles |
| Solver relative error against SciPy, 240 matrices up to condition 1e4 | `make solver-figures` | 2^-26.9 | 2^-18 or better |
| Solver cycles for 32 unknowns | `make solver-figures` | 30,553 | 50,000 or fewer |
| Regression Gram and cross-vector error, worst case (unit test) | `make test` | 0.264 of the bound | 1 |
| Regression cycles for the three problems at a 16K capture | `dv/unit/regress/run.sh` with `REGRESS_GAP=0` | 3,277,620 | 4,000,000 or fewer |
| Line coverage of `rtl/`, unit and top-level tests, after listed exclusions | `make coverage` | 99.0% (4,713 of 4,761), on the RTL before the current alignment, regression, solver, sequencer and intake changes | 90% |
| Branch coverage of `rtl/`, same runs | `make coverage` | 96.5% (1,595 of 1,653), same RTL | 90% |
| Test-plan cover points hit | `make coverage` | 53 of 54, same RTL | all |
| Mutants killed or proved equivalent | `make mutants` | 54 rows, 52 killed, 2 waived | all, at most two waived |
| Formal proofs (k-induction, depth 3 or 4) and cover tasks | `make formal` | 6 of 6 tasks pass | all |
| Half-band passband ripple, cascade | `make test` | 0.00023 dB p-p | 0.01 dB or less |
| Half-band image attenuation, cascade | `make test` | 101.9 dB | 85 dB or more |

The closed-loop figures are measured by one procedure, given in the
verification plan, on the amplifier output before the observation noise over
four disjoint 16K windows after the last round. The floating-point bank is
measured on the same windows through the fixed-point DPD model and the
amplifier copy. The closed-loop figures of `loop_8rounds` and
`loop_a3_cubic` were measured on the RTL before the fine-delay refinement and
the smaller regression accumulator, and have not been measured again.

Synthesis uses Booth-encoded multipliers, carry-save adder trees and the ABC
area script (`make mapping`, architecture specification section 10). Cells
and setup slack at 13.672 ns are listed below for each unit after global
placement and `repair_design` (`make place`) or after routing (`make pnr`).
Figures marked "default mapping" were taken before the mapping was chosen.
Where a unit was placed in parts from the same configuration and constraints,
the parts are named.

| Unit | Cells | Placed or routed setup slack | Source |
| --- | --- | --- | --- |
| `tdv_guard` | 10,561 routed | +0.744 ns routed, hold +0.192 ns at the fast corner | `make pnr` |
| `tdv_tr_step` | 17,021 routed | +1.985 ns routed, hold +0.175 ns at the fast corner | `make pnr` |
| `tdv_regs` | 10,696 routed | +0.330 ns routed, hold +0.193 ns at the fast corner | `make pnr` |
| `tdv_interp` | 63,677, default mapping | +2.286 ns placed, default mapping | `make place` |
| `tdv_dpd_gain` | 44,510, default mapping | +0.792 ns placed, default mapping, before the gain stage became the shared `tdv_pwl_gain` | `make place` |
| `tdv_adapt` | 115,726 synthesized, 73,344 placed | +1.503 ns placed | `make place` |
| `tdv_intake` | 77,980, default mapping | -4.799 ns placed | `make place` |
| `tdv_obs_align` parts: fit, gain solution, shared multiplier | 7,038, 4,845, 6,722, default mapping | +3.746, +3.864, +4.841 ns placed | `make place DESIGN=<part>` |
| `tdv_solver` parts: multiply-accumulate, shared multiplier, scaling, reciprocal square root, preparation | 16,695, 8,420, 10,700, 3,924, 16,696 | +3.901, +2.718, +2.235, +5.496, +1.058 ns placed, default mapping | `make place DESIGN=<part>` |
| `tdv_solver_ctrl` | 37,899 | +3.692 ns before placement, not placed | `make synth` |
| `tdv_regress` | not synthesized | not measured | |
| `tdv_tr_engine`, `tdv_dpd` | about 600,000 and 490,000, default mapping, before the shared gain stage | not placed | `make synth` |

The routed layout of `tdv_guard` (`make pnr-report`) has no router DRC
violation, zero setup and hold TNS at both corners, a 0.324 mm2 die with its
core 48.4% utilized, and 6.24 mW of vectorless power at the slow corner. Its
routed netlist passes `make gate`: the unit test runs on the netlist in
Verilator from random register values, and the same netlist leaves reset in
Icarus from X with every control output known.

`tdv_tr_step` was routed with setup +1.985 ns at the slow corner, hold +0.175 ns at the fast corner, no router DRC violation, a 0.523 mm2 die, 17,021 cells and 11.93 mW. The register file `tdv_regs` was routed from the RTL before the adaptation timeout status bit and the wider `GAIN` field: setup +0.330 ns at the slow corner, hold +0.193 ns at the fast corner, no router DRC violation, a 0.328 mm2 die, 10,696 cells and 5.31 mW.

## Known issues

The list below gives every known failing test, missed target and feature not
yet built.

| Item | Reason |
| --- | --- |
| Adjacent-channel target missed (`loop_8rounds`, known failing) | by the windowed procedure the adjacent-channel power falls only 0.82 dB against bypass, because the DPD input itself holds adjacent power from symbol boundaries and limiter events (-32.6 dB over the windows); the NMSE of -49.49 dB and the floating-point comparison (+0.01 dB) pass |
| Adjacent-channel target missed (`loop_a3_cubic`, known failing) | 5.39 dB against 20 dB, for the same reason, with the limiter at full scale; NMSE -44.05 dB and the floating-point comparison (0.00 dB) pass |
| Long closed-loop cases not measured on this RTL | `loop_8rounds` and `loop_a3_cubic` were last run before the fine-delay refinement and the smaller regression accumulator; `loop_limiter_r2` and `loop_rollback_32k` were not run again. The regression round is now about 3.3 million cycles at a 16K capture and the alignment about 185,000, so their input streams, sized for the old round, may end before the last round. Three short loop cases and `adapt_mode_changes` needed longer streams for the same reason |
| Alignment bound on a noisy short capture (`loop_margin`, known failing) | at the new `NMSE_MARGIN` reset value of 0xA000 (13.22 dB, three times the 4.37 dB capture scatter) the case keeps the bank after +6.72 dB and rolls back after +26.50 dB, but its round-2 capture of 4096 pairs at -36.4 dB noise puts delta 0.0078 samples from the delay of least error, against the 0.003 bound of the adaptation specification, which was derived for -55 dB noise |
| Regression accumulator above its area target | the lane filters are shared and the input filter is solved by pairs, which brings the round to 3,277,620 cycles at a 16K capture, but its cells were not measured; an estimate from the multiplier sizes gives about three times `tdv_dpd`. Reaching the target needs the whole datapath time-shared, which the input-filter pass count does not allow inside 4,000,000 cycles. Its timing fixes are in the RTL but were not timed |
| Intake fails timing after placement | -4.799 ns (`make place DESIGN=tdv_intake`) from the buffer state register through the fill-role decode and write-data select to a macro data pin, mostly wire buffers across the 48-macro floorplan; the input paths of the last figure (-7.254 ns) now start at registers. Request registers per row bank ahead of the macros, with one more write cycle in D_F, are the next fix |
| Units not placed or synthesized with the chosen mapping | `tdv_tr_engine`, `tdv_dpd`, `tdv_obs_align` and `tdv_solver` as wholes, `tdv_regress`, and the whole block; `make synth DESIGN=tdv_top` and `make area` are written but were not run to the end, so no whole-block figure exists |
| Layout of the other units | `make pnr` routed `tdv_guard`, `tdv_tr_step` and `tdv_regs` (the last from the RTL before its last two register changes); `tdv_dpd_gain` and `tdv_interp` were not started, and the large units need a reduced size or parts |
| Gate-level unit test runs in Verilator | Icarus 13 cannot compile the guard testbench (associative arrays, queues of structs), so the unit test runs on the netlist in Verilator with the cells' Liberty functions, and Icarus runs a reset check from X on the same netlist; the unit test leaves out the time-base wrap phase, which forces an internal register |
| TR pass latency above the architecture's 32 cycles | L is 51 with the registered intake store port (47 before), so a pass takes N/16 + 43 cycles; 32 passes still fit in half the symbol period at every size and guard (3,442 of 4,128 cycles at 1K with guard 1/128) |
| Unit boundaries left combinational | `o_tr_take`, `o_drain_start`, the intake's read-data selects after the RAM registers, `o_slot_busy` and the guard's valid and marker outputs pass logic between units without a register, because a register there would move a buffer hand-over or add a read cycle |
| Top-level mutant rows run a short case set | the two top-level rows run six top-level cases (`dv/tests/run_top_mutant.sh`), not the whole suite, to keep CI inside its time budget; the top level has two rows, not three |
| Coverage not measured on the current RTL | the last local `make ci` stopped the coverage step at its time limit, because it also ran the two long scatter and margin cases, which are now left out; the coverage figures above are from the RTL before the current unit changes |
| Solver mid-solve STOP shown at unit level only | the registers cannot tell a regression from a solve, so `adapt_halt_bound` stops in mid-solve only by chance; `dv/unit/adapt` and `dv/unit/solver` abort in every state |
