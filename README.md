# Turtledove-DFE

Turtledove-DFE is a transmit digital front end for terrestrial broadcast TV
exciters, written in SystemVerilog for one clock at 512/7 MHz in IHP SG13G2.
It takes OFDM symbols of 1K to 32K points from the modulator, stores them in
three rotating SRAM buffers, adds the cyclic prefix on a fixed drain schedule,
interpolates by eight in three half-band stages, limits peaks with a windowed
gain and predistorts the result with a Wiener-Hammerstein model (8-tap complex
input and output filters around a 32-knot complex gain curve) before the DAC.

```
              +--------+   +-------+   +--------------+   +---------+   +-----+
 modulator -->| intake |-->| guard |-->| interpolator |-->| limiter |-->| DPD |--> DAC
  AXI-S       | 3 x 32K|   | CP,   |   | 3 half-bands |   | window  |   | 2   |   AXI-S
              | buffers|   | sched.|   | 8x           |   | max     |   | banks|
              +--------+   +-------+   +--------------+   +---------+   +-----+
                   ^  TR pass engine,                                      |
                   |  step control (not in this build)                     | x, u taps
   APB4 --> registers, kernel load, status, interrupt      observation ADC -> (capture,
                                                            alignment, regression,
                                                            solver, sequencer: not
                                                            in this build)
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
| TR pass engine, step control and kernel store | not built |
| Observation alignment, regression, solver and adaptation sequencer | not built |

## Documents

The specification is in `doc/`: the interface and register map
(`doc/interface.rst`), the datapath numerics (`doc/datapath.rst`), the
architecture (`doc/architecture.rst`), the adaptation rules
(`doc/adaptation.rst`) and the design review (`doc/design_review.rst`). The C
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
| `make test` | model self-tests, filter checks, unit tests, DPD testbench and top-level tests |
| `make dpd-figures` | DPD bit-exactness and NMSE against the floating-point model |
| `make synth` | OpenROAD flow synthesis and slow-corner timing of one module |

## Measured results

The figures below were measured by the make target named with each.

| Figure | Target | Result | Target |
| --- | --- | --- | --- |
| DPD bit-exact to the fixed-point model (four tests, 40K samples with switches, stalls and reset) | `make dpd-figures` | bit-exact | bit-exact |
| DPD NMSE against the floating-point model | `make dpd-figures` | -80.6 dB | -65 dB or better |
| Transmit path bit-exact to the model, whole DAC stream, 15 top-level cases | `make test` | 15 of 15 | bit-exact |
| Half-band passband ripple, cascade | `make test` | 0.00023 dB p-p | 0.01 dB or less |
| Half-band image attenuation, cascade | `make test` | 101.9 dB | 85 dB or more |

## Known issues

The list below gives every known failing test, missed target and feature not
yet built.

| Item | Reason |
| --- | --- |
| TR pass engine, step control and kernel store not built | every symbol takes the TR-off path of the store; the TR accuracy and PAPR targets are not measured |
| Adaptation path not built | capture, alignment, regression, solver and sequencer are specified but absent; the adaptation registers at 0x200 to 0x26C answer PSLVERR and the closed-loop targets are not measured |
| `KDATA` reads return zero | the kernel store is part of the TR engine |
| Coverage, formal and mutant runs not yet in CI | they join once every unit runs at the top level |
| Layout not run | `make pnr` is not yet written |
