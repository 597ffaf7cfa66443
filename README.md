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

## Known issues

The list below gives every known failing test, missed target and feature not
yet built.

| Item | Reason |
| --- | --- |
| Adaptation path not built | capture, alignment, regression, solver and sequencer are specified but absent; the adaptation registers at 0x200 to 0x26C answer PSLVERR, and the closed-loop and solver targets are not measured |
| Predistorter timing not shown to meet 13.672 ns | `make synth DESIGN=tdv_dpd` gave -50.2 ns on the unplaced, unbuffered netlist, on the knot fetch whose select drives 478 loads; the fetch has since been given its own stage, and a second run on that version was stopped after 70 minutes in ABC without a result |
| TR engine timing not shown to meet 13.672 ns | `make synth DESIGN=tdv_tr_engine` gave -40.8 ns on an earlier version (lane rotation and multiply in one stage), and -8.8 ns after the rotation moved off the multiplier input; the worst path is now the kernel write mask, one register driving 512 macro mask pins, whose slew stretches the macro setup, then a gather select with 426 loads; both are unbuffered in the unplaced netlist, and the mask register should be replicated per bank |
| Whole-block synthesis not finished | `make synth` on `tdv_top` was stopped after more than 80 minutes in ABC; about 600,000 cells are expected, so layout must run unit by unit |
| Layout not run | `make pnr` is not yet written |
| Coverage and formal not in CI | they run by `make coverage` and `make formal` and join CI once the adaptation units run at the top level |
| `KDATA` reads return zero | the kernel store has no read port |
| Top case `tr_review_kernel_reload_8k` fails | a `KDATA` write that finds the kernel write queue full waits until the TR sweep in progress ends (506 wait states at 8K), while the interface specification allows 8; every symbol is still bit-exact |
