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

## Release state

This build is not yet a release. Every feature below is built and tested at
the top level, and no data corruption or hang is known. What a release still
needs is a routed layout of every unit, whole or in parts, with setup and hold
met at both corners under the present constraints. These now hold a hold
uncertainty of 0.3 ns and a minimum delay of -0.5 ns on every output, so
every layout made before them is signed off for setup, routing and DRC only.
Under the present constraints the three half-band stages, the alignment
sequence and solve parts, guard insertion and TR step control are routed with setup and
hold met at both corners. The registers and the kernel store miss setup and
the solver store did not place (see Layout and known issues). Every other
part, and the assemblies of the interpolator and the solver over their parts,
must be laid out again. The
whole-block netlist of commit cb4b06c is mapped, meets setup before placement
and leaves reset from X with every control output known; the RTL has changed
since, and no whole-block netlist has finished a top-level case. The
regression misses its area target. These, the other missed targets and the
skipped checks are listed under known issues with their reasons.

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
| Regression accumulator for the knot, output-filter and input-filter problems in block floating point, sample-major with its entries in two-port SRAM | built |
| Complex Cholesky solver with Tikhonov term and pivot check, up to 32 unknowns | built |
| Adaptation sequencer with damping, per-bank E/P check, rollback and final check | built |
| STOP and mode change within 32 cycles, abort of capture, regression and solve, sequencer watchdog | built |
| Sequencer step and phase in `ADAPT_STATUS`, so software can follow a round through capture, alignment, each problem's regression, solve and update, write and check | built |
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
Every unit and top-level test runs once, instrumented, and the coverage step
merges the databases of the runs that passed. Independent suites run side by
side with job counts taken from `nproc`, so a smaller machine takes longer
rather than failing.
CI calls it through `.ci/run`, which installs NumPy and SciPy first. The
machine must provide Verilator, slang, Yosys with `read_slang`, SymbiYosys,
Verible and the IHP SG13G2 kit under `PDK_ROOT`, and the OpenROAD flow under
`FLOW_HOME` for the synthesis and layout targets.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and macro builds, and a check on slang's syntax tree for selects of signed typed variables that Yosys `read_slang` would sign-extend |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, filter checks, unit and top-level tests (the instrumented runs that `make coverage` merges), the short closed-loop cases, the TR review and mutants |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | SymbiYosys proofs of buffer rotation, bank locks and the sequencer's ownership, settling, progress and exit rules, and the same properties as SVA |
| `make equiv DESIGN=tdv_adapt EQUIV_BASE=<commit>` | sequential equivalence of one unit at its ports against the same unit at another commit (`EQUIV_GATE=<commit>`, or else the working tree), with the RAM wrappers as matched black boxes; registers are matched by name or by path suffix, then a one-step proof, a bounded run from reset with a trace and an induction; anything open, unmatched or timed out fails |
| `make mutants` | the mutant table, each row against its unit test |
| `make dpd-figures` | DPD bit-exactness and NMSE against the floating-point model |
| `make solver-figures` | solver relative error against SciPy and cycle count |
| `make adapt-figures` | the eight-round closed-loop case and its three figures by the windowed procedure of the verification plan |
| `make mapping` | cells and slack of three arithmetic test designs under each operator mapping |
| `make synth DESIGN=tdv_dpd` | OpenROAD flow synthesis of one module and its slow-corner timing before placement; `DESIGN=tdv_top` maps unit by unit and times the netlists together |
| `make area` | cells and area of every unit and the whole block from the synthesis reports, and the placed cells and area where the unit was placed |
| `make place DESIGN=tdv_guard` | OpenROAD flow to global placement and `repair_design` of one module, then its setup slack with estimated parasitics, in the synthesis run's folder |
| `make pnr DESIGN=tdv_guard` | OpenROAD flow from synthesis to the routed, extracted layout of one module at the slow and fast corners |
| `make pnr-report` | stage, setup and hold slack, DRC count, area, cells and power of every layout in the build folder |
| `make gate DESIGN=tdv_guard` | the unit test on the routed netlist and a reset check from X in Icarus; `GATE_STAGE=synth` takes the synthesized netlist, and units with SRAM macros run on the project's own macro models; `DESIGN=tdv_top` runs the whole-block netlist of `make synth DESIGN=tdv_top` (`GATE_BLOCK=reset` or `case` selects one check, and `rtl` runs the case bench on the RTL) |
| `make gate-top` | one top-level case for each unit with that unit's netlist in place of its RTL and the rest of the block in RTL, in Verilator; `GATE_UNITS=tdv_dpd` picks units and `GATE_CASE=<case>` runs another case |

The closed-loop cases marked long (`loop_8rounds`, `loop_a3_cubic`,
`loop_a3_backoff`, `loop_aclr_periodic`, `loop_limiter_r2`, `loop_rollback_32k`, `loop_knot_gap`,
`loop_scatter` and `loop_margin`) are left out of `make test` to keep CI
inside its time budget. They run with `LOOP_LONG=1 dv/tests/run_loop.sh
<case>` and, for the requirement's case, with `make adapt-figures`; their last
results are in the tables below. Every closed-loop run, short or long, also
fails when an operation that waits on the stream or acts on it ends after the
last sample of the last symbol at the DAC, or leaves less than 10% of the
stream after it (verification plan, section 2.2). Layout (`make pnr`),
placement, the gate-level runs (`make gate` and `make gate-top`) and synthesis
are not part of CI either.

## Measured results

The figures below were measured by the make target named with each, on the
RTL of this build unless the row says otherwise.

| Figure | Make target | Result | Required |
| --- | --- | --- | --- |
| DPD bit-exact to the fixed-point model (four tests, 40K samples with switches, stalls and reset) | `make dpd-figures` | bit-exact | bit-exact |
| DPD NMSE against the floating-point model | `make dpd-figures` | -80.6 dB | -65 dB or better |
| Whole DAC stream bit-exact to the model, top-level cases including random DAC ready, adaptive mode and the six short closed-loop cases | `make test` | 69 of 69 on commit 236bc90 (`.ci/run`) | bit-exact |
| Register map, APB error responses, kernel and capture readback during adaptation, interrupt, every ordered pair of FFT sizes (`reg_reset_values`, `reg_access_errors`, `reg_kernel_readback`, `capture_read_adapt`, `size_change_pairs`) | `make test` | 5 of 5 on commit 236bc90, every DAC sample and read compared | pass |
| TR data-carrier error, 8K, 1% reserved, 16 passes (`tr_8k_accuracy`) | `make test` | -74.55 dB | -55 dB or lower |
| TR PAPR at CCDF 1e-3 against the floating-point model, same case | `make test` | 7.688 dB for both | within 0.1 dB |
| TR time for 32 passes at 1K, guard 1/128 (`tr_review_passes_half_period`) | `make test` | 3,474 cycles | 4,128 (half the symbol period) |
| Closed-loop output NMSE after eight rounds, noise -55 dB, mean of four 16K windows (`loop_8rounds`) | `make adapt-figures` | -48.81 dB (window spread 9.76 dB) on the final RTL (commit 72f2dc7) | -40 dB or lower |
| Same figure for the floating-point ALS bank on the same captures and windows | `make adapt-figures` | -0.00 dB apart on the final RTL | within 1.5 dB |
| Adjacent-channel power against bypass, same windows | `make adapt-figures` | 3.89 dB lower, bound 4.20 dB, on the final RTL | at least 20 dB lower |
| The three figures on a periodic stimulus without symbol steps (`loop_aclr_periodic`) | `LOOP_LONG=1 dv/tests/run_loop.sh loop_aclr_periodic` | -59.23 dB, +0.02 dB, 26.46 dB lower (bound 44.82 dB) on the final RTL | as above |
| Fractional-delay error against the delay of least capture error, 16 delays across a sample and 48 short OFDM captures of 64 to 512 pairs (unit test) | `make test` | 0.00015 samples | 0.003 samples |
| Same error on 96 software captures of 64, 256 and 512 pairs through the testbench amplifier, 89 of them inside the bound's conditions (`capture_least_error`) | `make test` | 0.00024 samples, and delta within 0.63 x 2^-10 of the reference of adaptation specification section 2.6 | 0.003 samples, 2^-10 |
| Alignment time of a 16K capture with the reset settings (unit test) | `make test` | 283,527 cycles | exactly `COARSE_DELAY` + 15 `CAP_LEN` + 9 `CORR_LEN` + 887 (adaptation specification, section 2.8) |
| Same error on 16 captures of one frozen bank at the top level (`loop_scatter`) | `LOOP_LONG=1 dv/tests/run_loop.sh loop_scatter` | 0.0001 samples on commit 7852a1b | 0.003 samples |
| E/P scatter of one frozen bank over 16 captures, and the rollback margin's reset value (`loop_scatter`) | `LOOP_LONG=1 dv/tests/run_loop.sh loop_scatter` | 4.15 dB standard deviation on commit 7852a1b, `NMSE_MARGIN` reset 0xA000 (13.22 dB) | margin above three times the scatter |
| Sequencer exit after STOP or a mode change, every sequencer state (unit test) | `make test` | 11 cycles worst | 32 cycles |
| STOP at the top level found by `ADAPT_STATUS` in mid-regression of each problem and in mid-solve, six stops (`adapt_stop_phases`) | `make test` | `BUSY` zero 2 cycles after each STOP, both banks unchanged, next round clean and DAC stream bit-exact | 32 cycles |
| Solver relative error against SciPy, 240 matrices up to condition 1e4 | `make solver-figures` | 2^-26.9 | 2^-18 or better |
| Solver cycles for 32 unknowns | `make solver-figures` | 30,553 | 50,000 or fewer |
| Regression loads, block exponents and knot classing bit-exact to the fixed-point model, 20 cases (unit test) | `make test` | 20 of 20 exact | bit-exact |
| Regression Gram and cross-vector error, worst case (unit test) | `make test` | 0.580 of the bound | 1 |
| Regression cycles for the three problems at a 16K capture | `dv/unit/regress/run.sh` | 3,641,122 | 4,000,000 or fewer |
| Regression multipliers, each with a registered output | adaptation specification, section 3.8 | 22 | 64 or fewer |
| Line coverage of `rtl/`, unit and top-level tests, after listed exclusions | `make coverage` | 99.4% (5,907 of 5,940) on commit 236bc90 | 90% |
| Branch coverage of `rtl/`, same runs | `make coverage` | 97.5% (2,073 of 2,127) on commit 236bc90 | 90% |
| Test-plan cover points hit | `make coverage` | 68 of 68 on commit 236bc90 | all |
| Mutants killed or proved equivalent | `make mutants` | 63 rows on commit 236bc90: 61 killed and 2 waived | all, at most two waived |
| Formal proofs (k-induction, depth 3 or 4) and cover tasks | `make formal` | 6 of 6 tasks pass | all |
| CI wall time, clean clone with an empty home folder | `.ci/run` (`make ci`) | 1,338 s on commit 236bc90 on an otherwise idle machine, 242 passed and 0 failed | 30 minutes |
| Half-band passband ripple, cascade, up to 0.425 of the input rate | `make test` | 0.00055 dB p-p | 0.01 dB or less |
| Gain flatness and images of 20 tones from 0.012 to 0.414 of the input rate, measured on the DAC stream (`interp_band_multitone`) | `make test` | 0.00054 dB, images 93.3 dB down | 0.01 dB, 85 dB |
| Half-band image attenuation, cascade, up to 0.425 of the input rate | `make test` | 93.4 dB | 85 dB or more |
| `KDATA` wait states, writes and reads in mid-sweep at 32K (TR unit test, `tr_kernel_load_32k_sweep`) | `make test` | write 3 worst, read 13 worst in the unit test, no write wait at the top level | write 8, read 15 |

The closed-loop figures are measured by one procedure, given in the
verification plan, on the amplifier output before the observation noise over
four disjoint 16K windows after the last round. The floating-point bank is
measured on the same windows through the fixed-point DPD model and the
amplifier copy. The adjacent-channel bound is the bypass output's adjacent
power over the DPD input's own, which no bank can exceed.

All nine long cases ran on the final RTL (commits 72f2dc7 and 7852a1b, whose
RTL is the same) in two groups of four and five, beside three layouts and
CI, with the closing-operation check and every DAC sample equal to the
model. The first group was judged by the checker before its alignment
reference took the section 2.7 roundings. All nine were judged before the
checker held G and E at the reported delta for captures above -20 dB of E/P
(commit 8c87532), and none has run with that checker. Wall times are of the
simulation alone. The stream margin is the part of the stream left after the closing
operations, as the loop checker prints it.

| Case | Command | Commit | Result | Stream margin | Wall time |
| --- | --- | --- | --- | --- | --- |
| `loop_8rounds` | `make adapt-figures` | 72f2dc7 | NMSE (-48.81 dB) and floating-point (-0.00 dB) figures pass, adjacent-channel figure fails (known failing, 3.89 dB, bound 4.20 dB), final check E/P -52.76 dB; the stream margin fell below 10%, so the case now plays 677 symbols, not yet run | 6.6% | 11,223 s |
| `loop_aclr_periodic` | `LOOP_LONG=1 dv/tests/run_loop.sh loop_aclr_periodic` | 72f2dc7 | pass, with all three figures and the DAC stream compared to the end | 13.8% | 11,274 s |
| `loop_limiter_r2` | same runner | 7852a1b | pass, final E/P -55.71 dB, 21 knots trained | 25.6% | 6,310 s |
| `loop_rollback_32k` | same runner | 7852a1b | pass, final E/P -45.02 dB | 67.1% | 5,837 s |
| `loop_scatter` | same runner | 7852a1b | pass, E/P standard deviation 4.15 dB, delay offset +0.0001 samples | 43.0% | 4,293 s |
| `loop_margin` | same runner | 7852a1b | pass: round-2 capture at +0.30734 against a delay of least error of +0.30739, margin rule holds (+6.50 dB kept, +25.96 dB rolled back) | 57.3% | 1,370 s |
| `loop_knot_gap` | same runner | 7852a1b | pass: round capture +0.16125 against +0.16129, 10 knots trained, highest 18, sparse knots held | 10.2% | 1,581 s |
| `loop_a3_cubic` | same runner | 72f2dc7 | known failing on the adjacent-channel figure: windowed NMSE -43.22 dB, floating-point +0.00 dB and final capture E/P -46.74 dB pass, adjacent-channel power 6.52 dB lower against a bound of 7.94 dB; the DPD output saturates at the DAC full scale (verification plan, section 2.6); the stream margin fell below 10%, so the case now plays 677 symbols, not yet run | 7.3% | 11,233 s |
| `loop_a3_backoff` | same runner | 72f2dc7 | pass: NMSE -67.96 dB, floating-point +0.38 dB, final check E/P -56.11 dB; adjacent-channel figure printed, not judged (0.74 dB, bound 0.75 dB) | 14.5% | 11,258 s |

The short closed-loop cases of `make test` passed with the check on commit
5e7f930, the RTL before the intake change, with stream margins of 46.7%
(`loop_check_reject`), 23.9% (`loop_constant_envelope`), 16.1%
(`loop_rollback_1k`) and 639% (`loop_sparse_knots`).
`loop_clipped_capture` and `loop_last_round` left only 4.4% and 5.5% of their
streams after their closing operations, so they now play 14 and 123 symbols
(22.4% and 12.9%), with unchanged cycles up to their closing operations.
These short cases were not run on commit cb4b06c.

## Implementation

Synthesis uses Booth-encoded multipliers, carry-save adder trees and the ABC
area script (`make mapping`, architecture specification section 10). The
tables give each unit's cells after synthesis, which include the buffers of
timing-driven mapping that the floorplan removes, and its cells and setup
slack at 13.672 ns at the slow corner after global placement and
`repair_design` (`make place`) or after routing (`make pnr`). A unit too large
to place here was placed in parts from the same configuration and
constraints, and the parts are named. `make area` prints the same columns
from the synthesis and placement reports in one build folder.

| Unit | Synthesized cells | Placed cells | Setup slack | Make target |
| --- | --- | --- | --- | --- |
| `tdv_intake` | 48,452 (48 macros) | not placed on this RTL; 83,041 before its read-data registers | -1.983 ns at its ports before its read-data registers | `make place DESIGN=tdv_intake` |
| `tdv_tr_engine` | 228,656 with modules kept (16 macros) | 209,157, placed whole from commit 06e1d79 | -3.108 ns, from kernel bank 8's macro to its read register across 5.4 ns of repeated wire; every path between the parts meets the clock | `make place DESIGN=tdv_tr_engine` with `SYNTH_HIERARCHICAL=1` |
| parts: one of 16 lanes `tdv_tr_slot`, `tdv_tr_sweep`, `tdv_tr_peak`, `tdv_tr_kernel_store` | 8,148, 12,601, 73,980, 10,881 (request registers kept per bank) | 8,276, 17,544, 43,248, 17,673 | +3.428, +6.848, +2.851, +2.205 ns | `make place DESIGN=<part>` |
| `tdv_tr_step` | 13,861; 17,021 routed | | +1.985 ns routed, hold +0.175 ns | `make pnr` |
| `tdv_guard` | 8,539; 10,561 routed | | +0.744 ns routed, hold +0.192 ns | `make pnr` |
| `tdv_interp` | 52,313 with modules kept, on the earlier half-band table | not placed whole on this RTL | | `make synth DESIGN=tdv_interp` |
| parts: `tdv_hb_stage` with `HB_STAGE` 1, 2 and 3 | | 24,088, 11,200, 8,463 | +3.597, +5.122, +5.119 ns | `make place DESIGN=tdv_hb_stage HB_STAGE=<s>` |
| `tdv_dpd` | 234,497 with modules kept; 333,408 flat on earlier RTL | not placed whole | | `make synth DESIGN=tdv_dpd` |
| parts: `tdv_dpd_fir` (input filter widths), `tdv_dpd_gain`, `tdv_dpd_bank`, `tdv_dpd_switch` | 148,683, 40,649, 21,970, 361 | 79,849, 39,539, 29,841, 451 | +0.267, +2.093, +1.780, +3.488 ns | `make place DESIGN=<part>` |
| `tdv_obs_align` | 166,951 with modules kept (13 macros), on earlier RTL | not placed | +4.040 ns before placement with modules kept, on macro read paths, on earlier RTL | `make synth DESIGN=tdv_obs_align` with `SYNTH_HIERARCHICAL=1` |
| parts changed by the second delay refinement: `tdv_align_sequence`, `tdv_align_solve` | | 2,637, 26,754 placed; 4,351, 30,521 routed | +3.912, +2.248 ns placed; +0.043, +0.679 ns routed (table under Layout) | `make place`, `make pnr` |
| `tdv_regress` (6 two-port macros of 1024x32, 3 of 256x32) | 140,429 with modules kept; 229,590 flat on earlier RTL (121,212 of them buffers) | not placed on this RTL | -6.956 ns flat before placement on an unbuffered register of 596 loads, +4.751 ns with modules kept, both on earlier RTL | `make synth DESIGN=tdv_regress` |
| `tdv_solver` | 109,393 with modules kept (4 macros); 201,856 flat on earlier RTL | 114,883 on earlier RTL | +1.745 ns on earlier RTL; -2.306 ns flat before placement on this RTL | `make place DESIGN=tdv_solver` |
| `tdv_solver_ctrl`, with its gather, pivot check and commit | 37,939 | not placed | +3.777 ns before placement | `make synth DESIGN=tdv_solver_ctrl` |
| parts: `tdv_solver_gather`, `tdv_solver_pivot`, `tdv_solver_commit` | 5,788, 4,256, 2,037 | not placed | +4.891, +5.850, +6.390 ns before placement | `make synth DESIGN=<part>` |
| `tdv_adapt` | 54,359 with modules kept | 73,344 | +1.503 ns | `make place DESIGN=tdv_adapt` |
| `tdv_regs` | 7,964 on earlier RTL | 10,072 | +0.245 ns | `make place DESIGN=tdv_regs` |

The parts that cover each unit for layout, with their placed and routed
figures on this build's RTL, are given under Layout. The first figure of
each unit's synthesized cells is from `make synth DESIGN=tdv_top` on the final
RTL of this build (commit cb4b06c), which keeps the modules of the large
units and maps the intake, TR step control, guard insertion and registers
flat. The flat DPD, regression and solver figures and the slack of the
synthesis-only rows are from earlier RTL. The TR pass engine was placed whole from
commit 06e1d79, before a later longer store read, which adds a cycle in
the engine's sweep and leaves its kernel store unchanged. The TR parts, the
DPD parts, the interpolator, the solver's placement and `tdv_adapt` were
measured on earlier RTL, and `tdv_adapt` has since gained the phase register.

`make synth DESIGN=tdv_top` maps every unit in a run of its own, two at a
time, with the large units' modules kept, and times the units' netlists
together. On the RTL of the previous build (commit 3b4b7bd), before the
interpolator, alignment, kernel store and register changes of this build, it gives
1,063,911 cells and 90 macros, 13.491 mm2 of logic and 29.673 mm2 of macros,
and a worst setup slack of +1.581 ns before placement at the slow corner, with
zero TNS. The TR step control, TR engine, alignment and regression were mapped
on that commit; the other units' netlists were kept by their source stamps
from commit a042346, whose sources for those units are the same. The worst
path and the figures between units were not read out of this run.

On commit cb4b06c, before the sequencer's new cut and the TR sweep register,
every unit and the top-level glue were mapped afresh and gave 1,066,345 cells,
13.535 mm2 of logic and +1.693 ns, with zero TNS, from `i_apb_paddr` through
the register decode into the capture window register of the alignment store.
The worst path between registers of two units had +4.479 ns (the intake's
configuration register through `o_slot_busy` into the same alignment
register). Every unit boundary that passes logic without a register met the
clock, the worst being the sequencer's path from `i_cmd_stop` to
`o_coef_wr_en` at +3.227 ns and the guard's `o_drain_start` at +7.648 ns. The
reset check (`make gate DESIGN=tdv_top GATE_BLOCK=reset`) ran on the
netlist of cb4b06c; on that of 3b4b7bd it was not run, because its 10 GB
build would have left less than 6 GiB free beside the layouts.

The synthesized netlists of `tdv_dpd_gain`, `tdv_solver` (with its four
macros) and `tdv_regress` (with its modules kept and its six two-port macros,
from the RTL before the last area changes) pass their unit tests at gate
level, `make gate DESIGN=<unit> GATE_STAGE=synth`, bit-exact where the RTL
test is, and leave reset from X in Icarus with every control output known.
So does the synthesized netlist of the solver's new store part
`tdv_solver_store` with its four macros (2^-26.9 and 30,553 cycles, as on the
RTL, and every store read back after reset, commit 51b888d). The whole-block
netlist of the final RTL (`make synth DESIGN=tdv_top` on commit cb4b06c),
read in Icarus from X by `make gate DESIGN=tdv_top GATE_BLOCK=reset` (build
2.1 minutes and 10.0 GB, run 2.7 minutes and 3.5 GB), leaves reset with every
control output known, `o_dac_tuser` included.

`make gate DESIGN=tdv_top GATE_BLOCK=case` runs a plain testbench that Icarus
compiles (`dv/tb/tdv_tb_gate_top.sv`) on the whole-block netlist. It plays a
case's beats and APB transfers into the ports, compares every DAC sample with
the model's stream (`gen_vectors.py --gate`), checks read data, PSLVERR,
wait states and the port rules, and writes the logs that `check_top.py` then
judges. On the RTL (`GATE_BLOCK=rtl`, in Verilator) it passes `gate_tr_frozen`
with logs identical to the RTL testbench's. On the netlist Icarus runs at 0.5
to 5 cycles a second, slowest while TR passes run, so the one-symbol case
`gate_tr_frozen_one` (16,414 cycles) did not finish in its time limit (see the
known issues).

`make gate-top` runs one top-level case for each unit with that unit's
netlist in place of its RTL and the rest of the block in RTL, in the
Verilator testbench of `make test`. It takes the routed netlist where the
build folder holds one, and otherwise the netlist of `make synth
DESIGN=<unit>`, which must carry the stamp of the present sources. Yosys
flattens the netlist onto the cells' Liberty functions as `make gate` does,
and the SRAM macros run on the project's own models. The netlist's ports are
compared by name, direction and width with the unit's RTL as the synthesis
front end elaborates it, and a port or width warning at the unit's instance
fails the run, because the top-level runner builds with `-Wno-fatal`. The
units with unpacked array ports (intake, TR step control, guard, regression,
sequencer and registers), the solver and the DAC output buffer sit behind a
shell in `syn/gate/` that has the RTL ports. The case is judged as in `make
test`, with every DAC sample and every register read compared with the model,
and the closed-loop case also by the loop checker.

The table below gives the runs of this build. The build folder held no routed
unit netlist, so every run took the synthesized one. The large units kept
their modules (`SYNTH_HIERARCHICAL=1` for the TR pass engine, interpolator,
DPD, alignment, regression, solver and sequencer) as in `make synth
DESIGN=tdv_top`, and the DAC output buffer was built with `WIDTH` 66 and
`DEPTH` 2. Wall time covers the Verilator build and the case on a machine
shared with three layouts, and the simulation alone is given in parentheses.
The whole set takes about three hours with two units at a time, so it is not
part of CI.

| Unit | Netlist cells | RTL of the netlist | Case | Result | Wall time |
| --- | --- | --- | --- | --- | --- |
| Symbol intake (`tdv_intake`) | 48,500 flat, 48 macros | cb4b06c | `tr_wrap_peak` | pass | 1,038 s (26 s) |
| TR pass engine (`tdv_tr_engine`) | 228,672, 16 macros | cb4b06c | `tr_wrap_peak` | pass | 2,106 s (68 s) |
| TR step control (`tdv_tr_step`) | 13,861 flat | 5e7f930 | `tr_wrap_peak` | pass | 102 s (2 s) |
| Guard insertion (`tdv_guard`) | 8,539 flat | 5e7f930 | `mode_bypass_frozen` | pass | 314 s (10 s) |
| Interpolator and limiter (`tdv_interp`) | 52,313 | 5e7f930 | `mode_bypass_frozen` | pass | 1,021 s (28 s) |
| Predistorter (`tdv_dpd`) | 234,497 | 5e7f930 | `mode_bypass_frozen` | pass | 1,999 s (102 s) |
| DAC output buffer (`tdv_skid_fifo`) | 963 flat | 5e7f930 | `dac_ready_drops` | pass | 69 s (4 s) |
| Registers (`tdv_regs`) | 7,964 flat | 5e7f930 | `reg_kernel_readback` | pass | 345 s (35 s) |
| Observation alignment (`tdv_obs_align`) | 166,964, 13 macros | 5e7f930 | `loop_rollback_1k` | pass | 4,436 s (2,772 s) |
| Regression accumulator (`tdv_regress`) | 140,438, 9 macros | 5e7f930 | `loop_rollback_1k` | pass | 3,968 s (2,414 s) |
| Solver (`tdv_solver`) | 109,397, 4 macros | 5e7f930 | `loop_rollback_1k` | pass | 3,795 s (2,058 s) |
| Adaptation sequencer (`tdv_adapt`) | 54,359 | 5e7f930 | `loop_rollback_1k` | pass | 2,719 s (2,144 s) |

Between commits 5e7f930 and cb4b06c the RTL changed only in the intake and the
RAM wrappers. The netlists of the units without macros are identical at both
commits, so their runs stand for either. The netlists of the units with
macros differ only in the macro test inputs, which the RAM wrappers now tie
to the functional nets beside them and which the macros ignore while their
test enable is low. The alignment, regression and solver were not run on
their netlists of commit cb4b06c.

After these runs the sequencer's cut and the TR sweep and lane changed, so the
netlists of `tdv_adapt` and `tdv_tr_engine` in the table are from the RTL
before those changes. A run of `make gate-top GATE_UNITS=tdv_adapt` on the
sequencer's netlist of the new cut was in its simulation when this build was
recorded, and the TR engine's new netlist has not run.

## Layout

`make pnr` runs the stock OpenROAD flow from `syn/config.mk` and
`syn/constraint.sdc` through floorplan with the SRAM macros, placement, clock
tree, repair, global and detailed route and the final report at the slow and
fast corners. Settings of single modules (die, floorplan scripts, utilization,
parameters) are in `syn/designs/<module>.mk`. Every cell is padded by one site
on each side in detailed placement and two in global placement, and global
route keeps 40% of Metal2 and 20% of Metal3 free for the vias to the cell pins
(`syn/fastroute.tcl`). Without these settings the dense arithmetic parts
started detailed route with 10,000 to 41,000 violations, nearly all Metal2
spacing and shorts, and did not converge in the time they had. With them
every part routed in the last two builds converged in four to eight
iterations, but for the kernel store with its 16 macros, which took fourteen.

The constraints give a clock uncertainty of 0.3 ns for setup and for hold,
and every output has a minimum delay of -0.5 ns, so it holds for the 0.5 ns
that every input assumes (architecture specification, section 11.1). The
hold repairs after the clock tree and after global route aim 0.35 ns above
that (`HOLD_SLACK_MARGIN`) and may add buffers up to 60% of the instances
(`syn/hold_repair.tcl`). A part with SRAM macros can set `MACRO_HOLD_MARGIN`
(ns), which replaces the clock's hold uncertainty on the macro clock pins
while each repair runs, so the extra delay lands on the paths into the macro
inputs alone. `tdv_align_store`, `tdv_regress_lane`, `tdv_regress_filter`,
`tdv_intake_store_slice` and `tdv_tr_kernel_store` set 0.8 ns.

The layouts made under these constraints are listed in the table below, as
`make pnr-report` prints them (setup and hold at both corners, DRC count,
cells). The runs with a repair margin of 0.1 ns missed hold on output and
register paths, which lost 0.12 to 0.21 ns between the repair's estimate
after global route and the routed report, so the margin is now 0.35 ns, with
which guard insertion and TR step control were laid out again and meet both
checks at both corners. The registers and the kernel store miss setup for a
reason the constraints themselves hold: every input's minimum delay is
measured from the ideal clock at the port, while the unit's own clock tree
reaches its registers later, so the hold repair delays every input by about
that latency, and on the APB address into the read-data registers (registers)
and on the sweep base into the row registers (kernel store, 6.8 mm wide) those
delay cells cost more than the setup slack. A port model that accounts for
the clock latency at both ends of a join, such as input and output delays
measured from a clock with the units' insertion delay, is the fix. It was
not made in this build.

| Module | Commit | Repair margin | Setup slow | Setup fast | Hold slow | Hold fast | TNS | DRC | Cells |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tdv_hb_stage` (stage 1) | 72f2dc7 | 0.35 ns | +2.473 ns | +6.603 ns | +1.081 ns | +0.190 ns | 0 | 0 | 29,265 |
| `tdv_hb_stage` (stage 2) | 46258b1 | 0.35 ns | +4.017 ns | +7.187 ns | +0.852 ns | +0.201 ns | 0 | 0 | 13,167 |
| `tdv_hb_stage` (stage 3) | 46258b1 | 0.35 ns | +4.397 ns | +7.338 ns | +0.789 ns | +0.239 ns | 0 | 0 | 10,062 |
| `tdv_align_sequence` | 1cf19f3 | 0.35 ns | +0.043 ns | +3.045 ns | +0.745 ns | +0.279 ns | 0 | 0 | 4,351 |
| `tdv_tr_kernel_store` (16 macros) | 46258b1 | 0.35 ns, 0.8 ns at the macros | -1.456 ns | +5.032 ns | -0.231 ns | -0.141 ns | -19.394 ns | 0 | 26,952 |
| `tdv_guard` | 62843a9 | 0.1 ns | +0.968 ns | +3.522 ns | +0.225 ns | -0.057 ns | -0.501 ns | 0 | 11,485 |
| `tdv_tr_step` | 62843a9 | 0.1 ns | +2.145 ns | +3.975 ns | +0.309 ns | -0.112 ns | -3.640 ns | 0 | 18,367 |
| `tdv_solver_store` (4 macros) | 62843a9 | 0.1 ns | +1.262 ns | +3.550 ns | +0.300 ns | -0.135 ns | -1.113 ns | 0 | 19,272 |
| `tdv_guard` | 46258b1 | 0.35 ns | +0.322 ns | +3.196 ns | +0.836 ns | +0.222 ns | 0 | 0 | 12,902 |
| `tdv_tr_step` | 46258b1 | 0.35 ns | +0.744 ns | +3.367 ns | +1.081 ns | +0.167 ns | 0 | 0 | 20,374 |
| `tdv_solver_store` (4 macros) | 46258b1 | 0.35 ns | stopped in detailed placement after the clock tree: its hold repair added 7,427 buffers, which its fixed die (87.5% used before) could not hold | | | | | | |
| `tdv_regs` | 46258b1 | 0.35 ns | -1.834 ns | +2.451 ns | +0.970 ns | +0.243 ns | -12.067 ns | 0 | 14,222 |
| `tdv_align_solve` | 46258b1 | 0.35 ns | +0.679 ns | +5.812 ns | +0.976 ns | +0.157 ns | 0 | 0 | 30,521 |

Every other layout figure below was made under the earlier constraints, with
no hold uncertainty and an output minimum delay of +0.5 ns, which asked no
unit to hold its outputs. Those figures stand for setup, routing and DRC
only. None of those modules is signed off for hold until it is laid out
again, and the RTL of the interpolator stages, the kernel store, the
registers and the alignment's sequence and fit parts has changed since.

The routed modules are listed in the table below, as `make pnr-report` prints
them. Setup is given at the slow corner and hold at the fast corner, and power
is vectorless at the slow corner.

| Module | Stage | Setup WNS | Hold WNS | TNS | DRC | Die | Core use | Cells | Power |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tdv_guard` | final | +0.744 ns | +0.192 ns | 0 | 0 | 0.324 mm2 | 48.4% | 10,561 | 6.24 mW |
| `tdv_tr_step` | final | +1.985 ns | +0.175 ns | 0 | 0 | 0.523 mm2 |  | 17,021 | 11.93 mW |
| `tdv_regs` | final | +0.387 ns | +0.192 ns | 0 | 0 | 0.328 mm2 | 49.0% | 10,663 | 5.34 mW |
| `tdv_tr_slot` (one of the 16 TR lanes) | final | +3.590 ns | +0.241 ns | 0 | 0 | 0.267 mm2 | 40.1% | 8,440 | 11.46 mW |
| `tdv_dpd_switch` | final | +3.543 ns | +0.214 ns | 0 | 0 | 0.022 mm2 | 49.5% | 463 | 0.17 mW |
| `tdv_skid_fifo` (the DAC output buffer, `WIDTH` 66, `DEPTH` 2) | final | +6.871 ns | +0.192 ns | 0 | 0 | 0.050 mm2 | 54.4% | 1,336 | 1.40 mW |
| `tdv_intake_buffers` | final | +3.262 ns | +0.211 ns | 0 | 0 | 0.148 mm2 | 50.3% | 4,510 | 2.78 mW |
| `tdv_intake_peak` | final | +7.342 ns | +0.193 ns | 0 | 0 | 0.164 mm2 | 42.7% | 4,907 | 5.06 mW |
| `tdv_align_lane` (one of 8) | final | +2.980 ns | +0.190 ns | 0 | 0 | 0.273 mm2 | 40.6% | 8,700 | 7.23 mW |
| `tdv_solver_store` (4 macros) | final | +1.766 ns | +0.193 ns | 0 | 0 | 1.664 mm2 | 84.9% | 16,968 | 19.36 mW |
| `tdv_regress_jacobian` | final | +4.454 ns | +0.182 ns | 0 | 0 | 0.424 mm2 | 44.8% | 12,564 | 25.62 mW |
| `tdv_solver_mac` | final | +4.879 ns | +0.144 ns | 0 | 0 | 0.575 mm2 | 44.1% | 19,107 | 32.86 mW |
| `tdv_solver_recip` | final | +2.646 ns | +0.184 ns | 0 | 0 | 0.798 mm2 | 44.2% | 26,954 | 67.36 mW |
| `tdv_solver_prep` | final | +3.451 ns | +0.175 ns | 0 | 0 | 0.882 mm2 | 46.2% | 28,542 | 30.28 mW |
| `tdv_solver_ctrl` | final | +1.634 ns | +0.168 ns | 0 | 0 | 1.399 mm2 | 44.4% | 40,845 | 39.76 mW |
| `tdv_hb_stage` (stage 1) | final | +5.611 ns | +0.190 ns | 0 | 0 | 0.279 mm2 | 43.0% | 8,674 | 4.04 mW |
| `tdv_hb_stage` (stage 2) | final | +5.112 ns | +0.195 ns | 0 | 0 | 0.227 mm2 | 42.8% | 7,015 | 2.97 mW |
| `tdv_hb_stage` (stage 3) | final | +6.001 ns | +0.196 ns | 0 | 0 | 0.299 mm2 | 41.3% | 9,161 | 3.18 mW |
| `tdv_limiter` | final | +3.707 ns | +0.179 ns | 0 | 0 | 1.044 mm2 | 45.5% | 32,717 | 27.36 mW |
| `tdv_align_sequence` | final | +3.770 ns | +0.192 ns | 0 | 0 | 0.093 mm2 | 52.4% | 2,541 | 2.15 mW |
| `tdv_align_feed` | final | +4.666 ns | +0.197 ns | 0 | 0 | 0.093 mm2 | 50.8% | 2,334 | 1.64 mW |
| `tdv_tr_sweep` | final | +2.710 ns | +0.171 ns | 0 | 0 | 0.453 mm2 | 52.6% | 17,340 | 9.94 mW |
| `tdv_tr_peak` | final | +2.728 ns | +0.155 ns | 0 | 0 | 2.781 mm2 | 21.5% | 45,289 | 51.78 mW |
| `tdv_adapt_control` | final | +2.882 ns | +0.190 ns | 0 | 0 | 0.432 mm2 | 50.8% | 16,431 | 6.13 mW |
| `tdv_dpd_side` | final | +5.482 ns | +0.185 ns | 0 | 0 | 0.277 mm2 | 49.9% | 7,188 | 5.97 mW |
| `tdv_dpd_fir_sum` (first filter) | final | +1.429 ns | +1.284 ns | 0 | 0 | 0.064 mm2 | 45.4% | 2,296 | 0.00 mW |
| `tdv_dpd_fir_sum` (second filter) | final | +0.926 ns | +1.287 ns | 0 | 0 | 0.060 mm2 | 46.5% | 2,081 | 0.00 mW |
| `tdv_dpd_fir_group` (first filter, one of four) | final | +2.395 ns | +0.192 ns | 0 | 0 | 0.737 mm2 | 29.8% | 19,621 | 20.74 mW |
| `tdv_dpd_fir_group` (second filter, one of four) | final | +2.018 ns | +0.191 ns | 0 | 0 | 0.749 mm2 | 30.0% | 19,860 | 21.73 mW |
| `tdv_interp` (over its four routed parts) | final | +5.061 ns | +0.632 ns | 0 | 0 | 3.470 mm2 | 56.2% | 164 | 0.00 mW |
| `tdv_solver` (over its five routed parts) | final | +1.873 ns | +0.664 ns | 0 | 0 | 8.373 mm2 | 65.6% | 1,003 | 0.00 mW |
| `tdv_align_error` | final | +2.707 ns | +0.182 ns | 0 | 0 | 0.901 mm2 | 32.5% | 21,985 | 67.59 mW |
| `tdv_align_farrow` | final | +3.226 ns | +0.195 ns | 0 | 0 | 0.749 mm2 | 29.8% | 18,969 | 33.57 mW |
| `tdv_dpd_gain` | final | +2.666 ns | +0.184 ns | 0 | 0 | 1.688 mm2 | 29.6% | 40,500 | 22.73 mW |
| `tdv_dpd_bank` | final | +3.130 ns | +0.195 ns | 0 | 0 | 1.241 mm2 | 34.8% | 30,382 | 17.59 mW |
| `tdv_align_solve` | final | +2.909 ns | +0.182 ns | 0 | 0 | 0.926 mm2 | 36.7% | 27,326 | 78.56 mW |
| `tdv_regress_post` | final | +0.732 ns | +0.190 ns | 0 | 0 | 1.873 mm2 | 29.8% | 42,894 | 57.72 mW |
| `tdv_align_peak` | final | +4.599 ns | +0.191 ns | 0 | 0 | 0.417 mm2 | 46.7% | 13,710 | 16.85 mW |

Setup at the fast corner and hold at the slow corner are given in the table
below for every module whose report holds them. The layouts of `tdv_guard`,
`tdv_tr_step` and `tdv_regs` are older than the two-corner report.

| Module | Setup WNS, fast | Hold WNS, slow |
| --- | --- | --- |
| `tdv_tr_slot` (one of the 16 TR lanes) | +6.993 ns | +0.254 ns |
| `tdv_dpd_switch` | +4.530 ns | +0.456 ns |
| `tdv_skid_fifo` (the DAC output buffer, `WIDTH` 66, `DEPTH` 2) | +8.328 ns | +0.224 ns |
| `tdv_intake_buffers` | +4.416 ns | +0.344 ns |
| `tdv_intake_peak` | +8.675 ns | +0.305 ns |
| `tdv_align_lane` (one of 8) | +6.840 ns | +0.459 ns |
| `tdv_solver_store` (4 macros) | +3.827 ns | +0.280 ns |
| `tdv_regress_jacobian` | +7.376 ns | +0.345 ns |
| `tdv_solver_mac` | +8.034 ns | +0.315 ns |
| `tdv_solver_recip` | +6.708 ns | +0.393 ns |
| `tdv_solver_prep` | +7.061 ns | +0.432 ns |
| `tdv_solver_ctrl` | +3.716 ns | +0.356 ns |
| `tdv_hb_stage` (stage 1) | +7.942 ns | +0.302 ns |
| `tdv_hb_stage` (stage 2) | +8.067 ns | +0.324 ns |
| `tdv_hb_stage` (stage 3) | +8.077 ns | +0.304 ns |
| `tdv_limiter` | +7.128 ns | +0.436 ns |
| `tdv_align_sequence` | +4.615 ns | +0.259 ns |
| `tdv_align_feed` | +4.964 ns | +0.311 ns |
| `tdv_tr_sweep` | +4.186 ns | +0.298 ns |
| `tdv_tr_peak` | +6.733 ns | +0.378 ns |
| `tdv_adapt_control` | +4.280 ns | +0.334 ns |
| `tdv_dpd_side` | +7.801 ns | +0.317 ns |
| `tdv_dpd_fir_sum` (first filter) | +3.696 ns | +1.703 ns |
| `tdv_dpd_fir_sum` (second filter) | +3.489 ns | +1.709 ns |
| `tdv_dpd_fir_group` (first filter, one of four) | +6.618 ns | +0.463 ns |
| `tdv_dpd_fir_group` (second filter, one of four) | +6.466 ns | +0.461 ns |
| `tdv_interp` (over its four routed parts) | +7.551 ns | +0.651 ns |
| `tdv_solver` (over its five routed parts) | +5.222 ns | +0.730 ns |
| `tdv_align_error` | +6.741 ns | +0.461 ns |
| `tdv_align_farrow` | +6.952 ns | +0.334 ns |
| `tdv_dpd_gain` | +6.719 ns | +0.445 ns |
| `tdv_dpd_bank` | +6.894 ns | +0.470 ns |
| `tdv_align_solve` | +6.789 ns | +0.434 ns |
| `tdv_regress_post` | +5.826 ns | +0.461 ns |
| `tdv_align_peak` | +7.515 ns | +0.333 ns |

`tdv_regs` was routed from the RTL before the `NMSE_MARGIN` reset value
changed to 0xA000, `tdv_adapt_control` from the RTL before the update engine
moved into it, `tdv_tr_slot` and `tdv_tr_sweep` from the RTL before the
lane's first sample register moved into the sweep, `tdv_intake_buffers` and `tdv_intake_peak` from the RTL
before their reset registers and the buffer manager's role outputs, and
`tdv_guard` and `tdv_tr_step` from RTL that this build keeps unchanged; every other row is from this build's RTL, or from RTL that
differs from it only in assertions and comments. `tdv_dpd_fir_sum` has no
clock, so its setup figure is the path from input to output within the port
budget and its vectorless power is zero. The two assembled units list their
own cells only, and their power leaves out the parts, whose timing models
carry no power. `tdv_hb_stage` is laid out once for each of its three stage
numbers (`HB_STAGE`). The DAC output buffer is the only logic of `tdv_top`
outside the units but two AND gates (`o_dac_tuser` and the capture transfer);
the rest of the top is wiring.

The layouts of the next table reached their final stage with a figure that
misses, or were started and had not finished when this build was recorded.

| Module | Furthest stage and figure |
| --- | --- |
| `tdv_tr_kernel_store` (16 macros, TopMetal1 as a signal layer) | final stage with every net routed and no DRC violation, setup +1.428 ns slow and +6.210 ns fast, but hold -0.401 ns slow and -0.184 ns fast (total -29.709 and -3.339 ns) on the macros' data and address pins, whose hold time is 1.01 ns at the slow corner; 20,604 cells, 10.471 mm2 |
| `tdv_align_store` (13 macros) | final stage with every net routed and no DRC violation, hold met (+0.354 ns slow, +0.158 ns fast) and setup +5.420 ns fast, but setup -0.461 ns slow (total -1.378 ns) from the clock of bank 2's 2048x64 macro, through its 9.12 ns read access and 1.6 ns of wire, into the wrapper's read-data register; four macro inputs also exceed the macros' 0.6 ns transition limit by up to 0.18 ns; 14,257 cells, 8.317 mm2, 79.3% utilization (first layout, `make pnr`) |
| `tdv_intake_store_slice` (one of 4, 12 macros, TopMetal1 as a signal layer), from the RTL before its role registers | final stage with every net routed and no DRC violation (global route cleared its overflow after twelve extra iterations), but setup -1.019 ns slow (+5.296 ns fast, total -16.770 ns) from `i_buf_state` through the role decode and write multiplexers into the bank write-data registers, and hold -0.402 ns slow and -0.135 ns fast from those registers into the macros' data pins; 21,556 cells, 5.680 mm2 |

The parts below are placed (`make place DESIGN=<part>`), all with setup met
but the intake assembly, and have no finished layout. Every unit top but the intake is wiring between its
parts, and the intake's control is laid out in its assembly over the store
slices. The table leaves out the parts routed above.

| Unit | Parts not routed, placed cells and setup slack after placement |
| --- | --- |
| Symbol intake | `tdv_intake_store_slice` with its per-bank role registers and its own reset register 17,658, +2.825 ns (worst path from the `i_tr_wr_data` input into a bank write-data register, on commit 7e621da), and on the same placement, with the 4.102 ns input delay of the constraints, `i_rst_n` reaches the slice's reset register with +9.000 ns and the role inputs reach their registers with +6.301 ns or more; the intake assembled over the four slice blocks (`BLOCKS`) 13,325, -1.662 ns from `i_rst_n` into the slices, on the RTL before the slices and the control took the reset through a register of their own, and not placed over the slice blocks since. The flat `make place DESIGN=tdv_intake` on commit 7e621da synthesized to 48,500 cells with its seven reset registers and every per-bank register copy kept, but was stopped in its timing-driven global placement after 76 minutes on a loaded machine, so it gives no reset path figure |
| TR pass engine | none; `tdv_tr_kernel_store` reached its final stage with hold missed (above) |
| Predistorter datapath | none |
| Observation alignment | `tdv_align_store` (13 macros) 13,265, +1.929 ns; the stream's read control `tdv_align_stream_ctrl` (reads, stage flags, replay FIFO) 12,808, +5.469 ns |
| Regression accumulator | `tdv_regress_lane` (two instances, three macros each) 16,594, +4.385 ns; `tdv_regress_filter` (three macros) 34,306, +2.779 ns; `tdv_regress_bounds` 20,526, +1.945 ns; `tdv_regress_control` (pass control, replay intake, records, target queue and load) 11,907, +3.293 ns |
| Adaptation sequencer | `tdv_adapt_control` (rounds, bank checks, writer and update engine) 19,901, +0.582 ns, worst path from `i_read_work` through the update's add and saturation to `o_write_data` (`make place DESIGN=tdv_adapt_control`); `tdv_adapt_coef` (one plane of the working set, two instances) 19,890, +3.031 ns on a die of 0.9 mm set by its 2,727 pins, 27% utilization (`make place DESIGN=tdv_adapt_coef`). The cut moved in this build: the former coefficient part held both planes and the update engine, had 5,644 pins on a 1.6 mm die, placed its logic at 19% of the die, and its layout was still in detailed route with 21,122 violations after 2 h 40 min |

The interpolator and the solver are laid out over their routed parts as
blocks, so every wire between their parts is placed, routed and timed. Each
part's final database gives a LEF abstract, Liberty models at the slow, fast
and typical corners and its layout (`syn/part_abstract.sh`), and `make pnr
DESIGN=tdv_interp INTERP_PARTS=<folder>` (or `DESIGN=tdv_solver
SOLVER_PARTS=<folder>`, `DESIGN=tdv_adapt ADAPT_PARTS=<folder>`,
`DESIGN=tdv_obs_align ALIGN_PARTS=<folder>`, `DESIGN=tdv_regress
REGRESS_PARTS=<folder>`, `DESIGN=tdv_dpd DPD_PARTS=<folder>`,
`DESIGN=tdv_tr_engine TR_PARTS=<folder>`) lays out the
unit with them, without laying out the parts again. The final report of such
a unit gives the worst setup and hold slack on paths between its parts
(`setup_parts_slow`, `hold_parts_fast` and `6_parts.rpt`). The worst path between parts has +6.652 ns of setup in the
interpolator (stage 3 to the limiter) and runs from `i_load_col` through the
store's unregistered `o_diag_wr` into the prep in the solver. A part keeps its
own ring and stripes, and the unit's TopMetal2 stripes land on its TopMetal1
stripes, which `syn/part_power.tcl` checks geometrically after the power grid;
no LVS or IR-drop check of the join was run. The other units are not
assembled, so the wires between their parts (the kernel store's lanes to the
TR slots, say) are timed only in the whole-block synthesis, before placement.

The routed netlist of `tdv_solver_store`, with its four macros on the
project's own macro models, passes `make gate DESIGN=tdv_solver_store`: the
solver unit test with the routed netlist in place of the module's RTL
(relative error 2^-26.9 and 30,553 cycles, as on the RTL) and the reset check
from X in Icarus with every control output known. The routed netlist of
`tdv_guard` passes the same two runs. The routed netlist of
`tdv_tr_kernel_store` (16 macros) passes the TR unit test (1,935 checks) and
the reset check from X in the same way; the run is zero-delay, so it says
nothing of the hold figure above. The synthesized netlist of
`tdv_intake_store_slice` with its role registers passes the intake unit test
with its macros and the reset check from X (`make gate
DESIGN=tdv_intake_store_slice GATE_STAGE=synth`, on the slice RTL of commit
7e621da).

## Known issues

The list below gives every known failing test, missed target, skipped check
and feature not yet built, with its reason.

| Item | Reason |
| --- | --- |
| Adjacent-channel target missed on OFDM (`loop_8rounds`, known failing) | 3.89 dB against 20 dB by the windowed procedure. The DPD input itself holds -41.77 dB of adjacent power over the windows after the last round, from symbol boundaries and limiter events, so no bank can lower the output by more than 4.20 dB on these windows; inside the symbols the gain is 12.47 dB. With the interpolator's band widened to 0.425 of the input rate, the eight-round NMSE on these windows went from -68.59 dB (window spread 1.71 dB) to -48.81 dB (spread 9.76 dB) and the bound from 8.02 dB to 4.20 dB. The floating-point ALS bank on the same captures gives the same NMSE to 0.01 dB, so the RTL follows the model, but the cause of the larger spread between windows was not analysed in this build. On a periodic stimulus without symbol steps (`loop_aclr_periodic`) the figure is 26.46 dB |
| Adjacent-channel figure on the cubic amplifier at full scale (`loop_a3_cubic`, known failing) | 6.52 dB against 20 dB, with a bound of 7.94 dB set by the DPD input's own adjacent power. The DPD output saturates at the DAC full scale, because inverting the amplifier needs an output above full scale wherever the input exceeds 0.85 of it. The windowed NMSE (-43.22 dB), the floating-point figure (+0.00 dB) and the final capture (-46.74 dB) pass. At 0.75 of the drive (`loop_a3_backoff`) the loop reaches -67.96 dB |
| Rollback margin is wide | the reset `NMSE_MARGIN` of 13.22 dB follows the measured scatter (4.15 dB on this RTL, 4.37 dB when the value was set) of one capture's E/P, which three captures holding a limiter event dominate (3.33 dB without them), so only a bank much worse than the last is rolled back at the reset value |
| Regression accumulator above its area target | 229,590 cells flat (`make synth DESIGN=tdv_regress`, 121,212 of them buffers) against 166,704, half of `tdv_dpd`'s 333,408 under the same mapping, down from 346,501. With its modules kept it maps to 138,804 cells. The unit now has 22 multipliers, two column units, its lag history in a 144-word two-port store and its scan bounds in even and odd banks. ABC maps the flat unit under the library's largest wire-load model and gives nearly every net of more than one load a chain of buffers; below about two thirds of the present logic it would fall to the smaller model, which would take fewer multipliers than the specified throughput allows |
| Kernel store and intake store slice miss after route | `tdv_tr_kernel_store` was laid out once under the present constraints (`make pnr`, commit 46258b1): every net routed with no DRC violation, but setup -1.456 ns at the slow corner and hold -0.231 ns slow and -0.141 ns fast (TNS -19.394 ns). The setup miss runs from `i_rd_base` into the sweep row registers through ten hold delay cells that the hold repair put on that input, whose 0.5 ns minimum delay is measured at the ideal clock port while the store's clock tree over its 6.8 mm die reaches the registers later. The hold misses are on register paths into the macros' data pins, whose hold time is 1.01 ns at the slow corner. No second layout was run in this build. The fix is a model of the clock latency at the store's inputs (or a store cut so that its registers sit near one clock root) rather than more repair. The intake store slice, on the RTL before its role registers, routed with no DRC violation but missed hold (-0.402 ns slow, -0.135 ns fast) and setup by 1.019 ns at the slow corner under the earlier constraints; its present RTL places at +2.825 ns (`make place DESIGN=tdv_intake_store_slice`) and has not been routed again |
| Whole-block netlist has not finished a top-level case | `make gate DESIGN=tdv_top GATE_BLOCK=case` runs a plain Icarus testbench against the model's files. On the one-symbol case `gate_tr_frozen_one` it ran about 8,000 of 16,414 cycles in two hours on a loaded machine and was stopped by its time limit. The last whole-block netlist (commit cb4b06c) leaves reset with every control output known, but the interpolator, alignment, kernel store and registers have changed since, and neither `make synth DESIGN=tdv_top` nor `make gate-top` was run on this build's RTL. The unit netlists of `make gate-top` in the Implementation section are from earlier RTL |
| Layout under the present constraints | The constraints now hold a hold uncertainty of 0.3 ns and an output minimum delay of -0.5 ns. Routed under them with setup and hold met at both corners: the three half-band stages, the alignment sequence and solve parts, guard insertion and TR step control (the last two at the second attempt). Missed: the registers (setup -1.834 ns at the slow corner, hold met) and the kernel store (setup -1.456 ns, hold -0.231 ns slow and -0.141 ns fast), both by hold delay on their inputs (see Layout), and the solver store, whose second attempt stopped in detailed placement after its hold repair added 7,427 buffers to its fixed die. Every other part was laid out, if at all, under the earlier constraints, which asked no output to hold and had no hold uncertainty, so none of them is signed off for hold. The intake assembly, both sequencer parts, the alignment's store and stream read control and the regression's lane, filter, bounds and control parts have no finished layout under any constraints. Each of the six changes of this build was made once in the constraints, and no unit was given a second attempt where the first missed |
| Units not assembled over their routed parts | the interpolator and the solver were laid out over their routed parts under the earlier constraints, and the interpolator's parts have changed since (stage 1 now places 24,088 cells, and `syn/interp_floorplan.tcl` spaces the parts for the new dies without a run); the other units are not, so the wires between their parts are timed only in the whole-block synthesis before placement. The sequencer, alignment, regression, predistorter and TR engine have their assembly configured (`syn/designs/<unit>.mk` over the shared `syn/designs/part_assembly.mk`) and were run through floorplan, power grid and global placement over stand-in views of unrouted parts, with no wire parasitics in the part models. Worst setup between parts after that placement: alignment +1.784 ns (`i_abort` through the sequence part into the store), regression +2.963 ns, predistorter +1.973 ns (every group to sum to registering part path above +6.3 ns), TR engine -6.113 ns on the sample wires from the sweep to the far lanes, -0.469 ns once the library's transition limit was set on every net (now in the constraints of every unit over parts). The TR sweep now registers its gathered samples, which moves the lane's first sample register and keeps the pass timing; no placement over parts has run since. A short global route of the regression over stand-ins left 149,395 overflow after two iterations, mostly wires to the second lane over the first, and the full global route was not run to the end, so its routability is open. The shared include, the transition limit and the black-box script that now finds parts below wiring-only modules and maps parts laid out once per parameter value by path have not been run in the solver's and interpolator's assemblies. The power join between a part and its unit is checked geometrically only (`syn/part_power.tcl`), with no LVS or IR-drop check |
| Sequencer cut not proved equivalent | the sequencer's new cut (two plane parts, the update engine in the control part) passes the sequencer unit test, the 21 adaptation and capture top-level cases, `loop_rollback_1k`, its mutant rows and both formal tasks, but `make equiv DESIGN=tdv_adapt EQUIV_BASE=2ffd5ba` is undecided and so fails: the one-step proof leaves 1,797 points open (the working set, the writer's word and two engine registers), the bounded run from reset found no difference in 10 cycles, and a 6-step induction gave no result in 35 minutes. Read against the old store, one input combination differs: a pair write masked to one plane in the same cycle as a knot extension of that pair extends the unmasked plane in the new cut and leaves it in the old. The engine's mode order appears to keep the two from meeting, but that has not been proved. All nine long closed-loop cases give the same figures on the new cut as on the old. On main against itself the check passes in 26 s, and it caught two of three planted test bugs with a trace (the third, an extra register on a round event, stayed undecided) |
| Large input nets of the regression parts left to placement buffering | the lane's record valid (686 loads), the column filter's input valid (191), the Jacobian's input valid (179) and the bounds' clear (144) are buffered at placement, because a register there would add a cycle to every record and to the cycle table of the adaptation specification; resets and aborts act in the cycle they are asserted. A zero-latency alternative (the filter giving its done one cycle early and the control part registering copies of the record valid) was not tried |
| Tie cells of the symbol store | the flow's tie repair gives every constant pin its own tie cell: in the store 10,216 on the unused asynchronous reset pins of its flip-flops (every flip-flop of the cell library has one) and, before the change below, 9,984 on the macros' constant mask, delay and test pins (208 a macro). Sharing them would need the flow's repair replaced. The RAM wrappers now connect the test address, data and mask inputs (`A_BIST_ADDR`, `A_BIST_DIN`, `A_BIST_BM`, and the B port's on two-port macros), which the macro ignores while `A_BIST_EN` is low, to the functional nets beside them. The store ties its write mask to all ones, so the test mask keeps its ties, and the placed slice has 134 ties on each macro (`make place DESIGN=tdv_intake_store_slice`), 74 fewer than the 208 above, or 3,552 fewer in the 48 store macros. The ties of the other stores were not counted |
| Gate-level unit tests run in Verilator | Icarus 13 cannot compile the unit testbenches (associative arrays, queues of structs), so the unit test runs on the netlist in Verilator with the cells' Liberty functions, and Icarus runs a reset check from X on the same netlist. The guard test leaves out the time-base wrap phase, which forces an internal register. The DPD gain stage, solver and regression ran only on their synthesized netlists, which have no clock tree; the kernel store and the solver store ran on their routed netlists |
| TR pass latency above the architecture's 32 cycles | L is 54 with the registered intake store read ports, so a pass takes N/16 + 44 cycles; 32 passes still fit in half the symbol period at every size and guard (3,474 of 4,128 cycles at 1K with guard 1/128) |
| Unit boundaries left combinational | `o_tr_take`, `o_drain_start`, `o_slot_busy`, the guard's valid and marker outputs and the sequencer's path from `i_cmd_stop` to `o_coef_wr_en` pass logic between units without a register, because a register there would move a buffer hand-over or add a cycle, and the intake's TR and drain requests enter its bank registers through a decode without an input register. The buffer manager's next-state role bits, which follow `i_tr_take`, `i_tr_done`, `i_drain_start` and `i_drain_done` in the same cycle, reach the role registers of the slices without one. Each meets the clock in the whole-block timing of the final RTL before placement (`make synth DESIGN=tdv_top`, commit cb4b06c, +3.227 ns worst, +7.648 ns worst through the four intake request inputs), which has no wires |
| Top-level mutant rows run a short case set | the three top-level rows run six top-level cases (`dv/tests/run_top_mutant.sh`), not the whole suite, to keep CI inside its time budget |
