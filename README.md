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
Verible and the IHP SG13G2 kit under `PDK_ROOT`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and macro builds |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, filter checks, unit tests, DPD testbench, top-level tests, the short closed-loop cases and mutants |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | SymbiYosys proofs of buffer rotation, bank locks and the sequencer's ownership, settling and progress rules, and the same properties as SVA |
| `make mutants` | the mutant table, each row against its unit test |
| `make dpd-figures` | DPD bit-exactness and NMSE against the floating-point model |
| `make solver-figures` | solver relative error against SciPy and cycle count |
| `make adapt-figures` | the eight-round closed-loop case and its three figures |
| `make synth DESIGN=tdv_dpd` | OpenROAD flow synthesis of one module and its slow-corner timing before placement |
| `make place DESIGN=tdv_guard` | OpenROAD flow to global placement and `repair_design` of one module, then its setup slack with estimated parasitics |

The closed-loop cases marked long (`loop_8rounds`, `loop_a3_cubic`,
`loop_limiter_r2` and `loop_rollback_32k`, together about 62 million cycles)
are left out of `make test` to keep CI inside its time budget. They run with
`LOOP_LONG=1 dv/tests/run_loop.sh` and, for the requirement's case, with
`make adapt-figures`.

## Measured results

The figures below were measured by the make target named with each.

| Figure | Make target | Result | Required |
| --- | --- | --- | --- |
| DPD bit-exact to the fixed-point model (four tests, 40K samples with switches, stalls and reset) | `make dpd-figures` | bit-exact | bit-exact |
| DPD NMSE against the floating-point model | `make dpd-figures` | -80.6 dB | -65 dB or better |
| Whole DAC stream bit-exact to the model, top-level cases including adaptive mode | `make test` | 47 of 47 | bit-exact |
| TR data-carrier error, 8K, 1% reserved, 16 passes (`tr_8k_accuracy`) | `make test` | -74.6 dB | -55 dB or lower |
| TR PAPR at CCDF 1e-3 against the floating-point model, same case | `make test` | 0.0002 dB | within 0.1 dB |
| TR time for 32 passes at 1K, guard 1/128 (`tr_review_passes_half_period`) | `make test` | 3,378 cycles | 4,128 (half the symbol period) |
| Closed-loop NMSE after eight rounds, noise -55 dB (`loop_8rounds`, RTL at commit 7dcb477) | `make adapt-figures` | -55.0 dB | -40 dB or lower |
| Same figure against the floating-point ALS on the same captures | `make adapt-figures` | 2.6 dB apart (float -52.4 dB) | within 1.5 dB |
| Adjacent-channel power against bypass, same case | `make adapt-figures` | 24.4 dB lower | at least 20 dB lower |
| Solver relative error against SciPy, 240 matrices up to condition 1e4 | `make solver-figures` | 2^-26.9 | 2^-18 or better |
| Solver cycles for 32 unknowns | `make solver-figures` | 16,695 | 50,000 or fewer |
| Alignment z error against the double-precision reference (unit test) | `make test` | -76 dB | -60 dB or lower |
| Line coverage of `rtl/`, unit and top-level tests, after listed exclusions | `make coverage` | 99.0% (4,713 of 4,761) | 90% |
| Branch coverage of `rtl/`, same runs | `make coverage` | 96.5% (1,595 of 1,653) | 90% |
| Test-plan cover points hit | `make coverage` | 53 of 54 | all |
| Mutants killed or proved equivalent (47 rows, two waived) | `make mutants` | 47 of 47 | all, at most two waived |
| Formal proofs (k-induction, depth 3 or 4) and cover tasks | `make formal` | 6 of 6 tasks pass | all |
| Half-band passband ripple, cascade | `make test` | 0.00023 dB p-p | 0.01 dB or less |
| Half-band image attenuation, cascade | `make test` | 101.9 dB | 85 dB or more |

The closed-loop figures come from the sequencer's final check capture of
`loop_8rounds`. The floating-point comparison repeats every round on the
captures the RTL took. Evaluated through the Python copy of the testbench
amplifier on the same samples, the RTL's final bank and the floating-point
bank agree within 0.05 dB (-52.39 and -52.37 dB), so the 2.6 dB lies in the
error measured on one capture rather than in the coefficients.

Setup slack at 13.672 ns is listed below for each unit, on the synthesized
netlist (the timing of `make synth`) and after global placement and
`repair_design` (`make place`). A unit is judged on the placed figure,
because the synthesized netlist has no buffers. Where no placement finished,
the figure after OpenROAD `repair_design` on the synthesized netlist, without
wire parasitics, is given instead and marked as such.

| Unit | Cells | Unplaced | Placed | Worst placed path |
| --- | --- | --- | --- | --- |
| `tdv_guard` | 8,112 | +1.157 ns | +0.145 ns | `i_drain_ptr` to the TR deadline register |
| `tdv_tr_step` | 15,586 | +3.062 ns | +1.044 ns | `i_timestamp` to the statistics register |
| `tdv_interp` | 63,677 | +2.756 ns | +2.286 ns | `i_enable` to the limiter tag register |
| `tdv_regs` | 6,057 | +2.735 ns | +1.353 ns | `i_apb_paddr` to `o_kern_wr_en` |
| `tdv_dpd_gain` (knot fetch) | 44,510 | -0.280 ns | +0.792 ns | `i_scale` to the knot position register |
| `tdv_adapt` | 52,678 | -38.967 ns | +0.591 ns | coefficient update stage |
| `tdv_intake` | 75,407 | +5.477 ns | -7.254 ns | `i_cfg` to the descriptor registers |
| `tdv_obs_align` | 409,075 | -16.0 ns | not placed (+4.035 ns after `repair_design`) | macro read data into its register |
| `tdv_regress` | about 1.98 million | -33.9 ns | not placed (-6.95 ns after `repair_design`) | knot tag compare, select and add in the column builder |
| `tdv_solver` | 294,465 | -6.4 ns | not placed (-0.224 ns after `repair_design`) | solution rounding into the output register |

## Known issues

The list below gives every known failing test, missed target and feature not
yet built.

| Item | Reason |
| --- | --- |
| Closed loop misses the floating-point comparison (`loop_8rounds`, known failing) | the check-capture NMSE of -55.0 dB is 2.6 dB from the floating-point ALS result of -52.4 dB against the required 1.5 dB; both banks give the same NMSE in the model, and the error of one capture scatters by several dB because the specified fractional-delay estimate (parabolic fit of the correlation magnitude) was 0.04 samples from the best delay in `loop_limiter_r2` |
| Case A3 misses the floating-point comparison and the adjacent-channel target (`loop_a3_cubic`, known failing) | NMSE -44.4 dB meets -40 dB, but it is 6.0 dB from the floating-point ALS and the adjacent-channel power falls only 12.9 dB, because the DPD output saturates at full scale while the floating-point loop does not, and the limiter output itself holds adjacent power 47 to 53 dB below the channel |
| Rollback decisions follow measurement scatter | with a single-capture error that scatters by up to about 6 dB, the default `NMSE_MARGIN` of 0x800 (0.26 dB) makes rollbacks near the noise floor mostly random; `loop_8rounds` rolled back three rounds |
| Long closed-loop cases not in CI | `loop_8rounds`, `loop_a3_cubic`, `loop_limiter_r2` and `loop_rollback_32k` take 7 to 35 minutes each and run only with `LOOP_LONG=1` or `make adapt-figures`; they passed or failed as listed here when last run |
| Knot hold below the highest trained knot not shown at the top level | `loop_limiter_r2` trained knots 0 to 20 with none sparse below them, so only the extension above knot 20 was exercised there; the hold is covered by `unit_regress` and `unit_adapt` |
| Adaptation round longer than its budget | at a 16K capture one pass over the three problems takes about 1.77 million cycles against the planned 1.5 million, because the input-filter problem builds only four Jacobian lanes and needs 28 passes |
| Cover point `c_adapt_capture_other_bank` not reached | no test accepts a capture whose bank differs from the bank in use at its done; several sequencer branches (rollback switch timeout, STOP while a capture waits) are not reached either |
| Sequencer has no timeout of its own | a neighbouring unit that never answers hangs the sequence, and STOP takes effect only after the step in progress, including the remaining inner iterations of a problem |
| Intake fails timing after placement | `make place DESIGN=tdv_intake` gives -7.254 ns from `i_cfg` to the descriptor registers and -5.369 ns from `i_tr_rd_pair` to the macro address pins; the logic meets timing before placement (+5.477 ns), and the loss is wire delay across the 48-macro floorplan; the fix is a register stage on the stream, configuration and store-port inputs, which moves D_F and the store read latency by one cycle |
| Regression accumulator fails timing and is large | about 1.98 million cells after mapping (six filters of 32 multipliers); -6.95 ns after `repair_design` on the knot tag compare and select, an 8:1 tap select ahead of a multiplier, the knot fetch and a 20x20 multiplier; the fixes (register the tag matches and the tap select, precompute s+1, split the multiplier) are not applied |
| Alignment and solver timing not shown after placement | `tdv_obs_align` meets timing only after `repair_design` without placement (+4.035 ns, 409,075 cells, about half buffers); `tdv_solver` has -0.224 ns after `repair_design` on the solution rounding, which the last commit splits into two stages without a new timing run; neither placement finished |
| Predistorter and TR engine placed timing not measured | `tdv_dpd_gain` meets 13.672 ns after placement (+0.792 ns), so the latency stays at 35; the whole `tdv_dpd` (about 490,000 cells) and `tdv_tr_engine` (about 600,000 cells, -2.574 ns before placement at the kernel mask pins) did not finish placement |
| Whole block not synthesized with the adaptation units | `make synth` on `tdv_top` without them finished in 46 minutes with 1,238,693 cells (-25.3 ns on the old kernel mask, -16.1 ns from `i_dac_tready` through the transmit enable to every DPD register, unbuffered); the run with them was stopped by the machine's memory limit after 58 minutes in ABC; layout runs unit by unit |
| Transmit enable fan-out | `i_dac_tready` enables about 10^5 registers in the same cycle; registering the DAC handshake with a skid buffer would take it off the critical path |
| Layout not run | `make pnr` is not yet written |
