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
                    ^      |          | deadline                                   | x, u taps
                    |      v          v                                            v
                 +------------+   +------------+                      capture, alignment,
                 | TR pass    |<->| TR step    |                      regression, solver,
                 | engine,    |   | control    |                      sequencer (not built)
                 | 16 kernel  |   +------------+                               ^
                 | banks      |                                                |
                 +------------+                                      observation ADC
                    ^ kernel
 APB4 ----> registers, kernel load, status, counters, interrupt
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
| APB4 registers, status, counters and interrupt | built |
| TR pass engine, step control and sixteen-bank kernel store | built |
| Observation alignment, regression, solver and adaptation sequencer | not built |

## Documents

The specification is in `doc/`: the interface and register map
(`doc/interface.rst`), the datapath numerics (`doc/datapath.rst`), the
architecture (`doc/architecture.rst`), the adaptation rules
(`doc/adaptation.rst`), the verification plan (`doc/verification.rst`) and
the design review (`doc/design_review.rst`). The C
register header is `sw/tdv_regs.h`, generated from the register tables by
`sw/gen_regs_header.py`.

## Building and testing

The test command is `make ci`, which runs lint, elaboration and every test and
closes with a line `N passed, N failed`. CI calls it through `.ci/run`, which
installs NumPy and SciPy first. The machine must provide Verilator, slang,
Yosys with `read_slang`, Verible and the IHP SG13G2 kit under `PDK_ROOT`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation and macro builds |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, filter checks, unit tests, DPD testbench, top-level tests and mutants |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | SymbiYosys proofs of buffer rotation and bank locks, and the same properties as SVA |
| `make mutants` | the mutant table, each row against its unit test |
| `make dpd-figures` | DPD bit-exactness and NMSE against the floating-point model |
| `make synth DESIGN=tdv_dpd` | OpenROAD flow synthesis of one module and its slow-corner timing before placement |
| `make place DESIGN=tdv_guard` | OpenROAD flow to global placement and `repair_design` of one module, then its setup slack with estimated parasitics |

## Measured results

The figures below were measured by the make target named with each.

| Figure | Make target | Result | Required |
| --- | --- | --- | --- |
| DPD bit-exact to the fixed-point model (four tests, 40K samples with switches, stalls and reset) | `make dpd-figures` | bit-exact | bit-exact |
| DPD NMSE against the floating-point model | `make dpd-figures` | -80.6 dB | -65 dB or better |
| Transmit path bit-exact to the model, whole DAC stream, 26 top-level cases | `make test` | 26 of 26 | bit-exact |
| TR data-carrier error, 8K, 1% reserved, 16 passes (`tr_8k_accuracy`) | `make test` | -74.6 dB | -55 dB or lower |
| TR PAPR at CCDF 1e-3 against the floating-point model, same case | `make test` | 0.0002 dB | within 0.1 dB |
| TR time for 32 passes at 1K, guard 1/128 (unit test) | `make test` | 3,378 cycles | 4,128 (half the symbol period) |
| Line coverage of `rtl/`, unit and top-level tests, after listed exclusions | `make coverage` | 100% (1,461 of 1,461) | 90% |
| Branch coverage of `rtl/`, same runs | `make coverage` | 99.6% (457 of 459) | 90% |
| Test-plan cover points hit | `make coverage` | 31 of 31 | all |
| Mutants killed or proved equivalent (36 rows, two waived) | `make mutants` | 36 of 36 | all, at most two waived |
| Formal proofs of buffer rotation and bank locks (k-induction) | `make formal` | 9 of 9 proved | all |
| Half-band passband ripple, cascade | `make test` | 0.00023 dB p-p | 0.01 dB or less |
| Half-band image attenuation, cascade | `make test` | 101.9 dB | 85 dB or more |

Setup slack at 13.672 ns is listed below for each unit that was placed, on
the synthesized netlist (the timing of `make synth`) and after global
placement and `repair_design` (`make place`). Cells are counted after
placement. A unit is judged on the placed figure, because the synthesized
netlist has no buffers.

| Unit | Cells | Unplaced | Placed | Worst placed path |
| --- | --- | --- | --- | --- |
| `tdv_guard` | 8,112 | +1.157 ns | +0.145 ns | `i_drain_ptr` to the TR deadline register |
| `tdv_tr_step` | 15,586 | +3.062 ns | +1.044 ns | `i_timestamp` to the statistics register |
| `tdv_interp` | 63,677 | +2.756 ns | +2.286 ns | `i_enable` to the limiter tag register |
| `tdv_regs` | 6,057 | +2.735 ns | +1.353 ns | `i_apb_paddr` to `o_kern_wr_en` |
| `tdv_dpd_gain` (knot fetch) | 44,510 | -0.280 ns | +0.792 ns | `i_scale` to the knot position register |
| `tdv_intake` | 75,407 | +5.477 ns | -7.254 ns | `i_cfg` to the descriptor registers |

## Known issues

The list below gives every known failing test, missed target and feature not
yet built.

| Item | Reason |
| --- | --- |
| Adaptation path not built | capture, alignment, regression, solver and sequencer are specified but absent; the adaptation registers at 0x200 to 0x26C answer PSLVERR, and the closed-loop and solver targets are not measured |
| Predistorter timing shown only for the gain stage | `tdv_dpd_gain`, which holds the knot fetch, meets 13.672 ns after placement (+0.792 ns, and +3.18 ns into the knot registers), so the latency stays at 35; the whole `tdv_dpd` is about 490,000 cells after area mapping, two FIRs of about 200,000 each, and its placement was not finished |
| TR engine placed timing not measured | the kernel macro pins are now driven from per-bank request registers; before placement the engine has -2.574 ns at the mask pins, because synthesis merges the identical request registers into one that drives 1,024 pins unbuffered; its placement (about 600,000 cells) was not finished |
| Intake fails timing after placement | `make place DESIGN=tdv_intake` gives -7.254 ns from `i_cfg` to the descriptor registers and -5.369 ns from `i_tr_rd_pair` to the macro address pins; the logic meets timing before placement (+5.477 ns), and the loss is wire delay across the 48-macro floorplan; the fix is a register stage on the stream, configuration and store-port inputs, which moves D_F and the store read latency by one cycle |
| Whole block fails timing before placement | `make synth` on `tdv_top` (before the kernel store change) finished in 46 minutes with 1,238,693 cells and 32.1 mm2; its worst unplaced paths are the old kernel write mask (-25.3 ns) and `i_dac_tready`, whose transmit enable reaches every DPD register unbuffered (-16.1 ns); layout runs unit by unit |
| Layout not run | `make pnr` is not yet written |
| Coverage and formal not in CI | they run by `make coverage` and `make formal` and join CI once the adaptation units run at the top level |
| `KDATA` reads return zero | the kernel store has no read port |
| Top case `tr_review_kernel_reload_8k` fails | a `KDATA` write that finds the kernel write queue full waits until the TR sweep in progress ends (506 wait states at 8K), while the interface specification allows 8; every symbol is still bit-exact |
