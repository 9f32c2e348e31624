<!-- ========================================================================== -->
<!-- README.md : Malambo-RX OFDM inner receiver IP                              -->
<!-- ========================================================================== -->

# Malambo-RX

Malambo-RX is an OFDM inner receiver in Verilog-2005. It takes time-domain
samples from four (or two) antennas through synchronization, cyclic-prefix
removal, one shared FFT, least-squares pilot channel estimation and MMSE
equalization to 8-bit LLRs. Two builds come from one RTL:

| Build | Antennas | Layers | FFT size     | Sample rate | Core clock  |
|-------|----------|--------|--------------|-------------|-------------|
| Large | 4        | 2      | 128 to 4096  | 122.88 Msps | 491.52 MHz  |
| Small | 2        | 1      | 128 to 2048  | 61.44 Msps  | 245.76 MHz  |

## Block diagram

```
 s_axis_ant[A] -> mrx_fe -> mrx_cp -> mrx_fft -> mrx_map -+-> mrx_ls -> mrx_tfit -> mrx_ffit -> mrx_eq -> mrx_llr -> m_axis_llr
                    |         ^                           |                                      ^
                    v         |                           +---------- data RE buffer ------------+
                  mrx_sync ---+
 APB (pclk) -> mrx_ctl: bridge, registers, tables, frame start, events, counters, RF control
```

## Layout

| Path             | Contents                                                       |
|------------------|----------------------------------------------------------------|
| rtl/             | the RTL, one folder per unit, rtl/mrx.f lists the whole design |
| rtl/common/      | clock gate, synchronizer, FIFO, RAM wrappers, CORDIC, reciprocal |
| dv/units/        | unit tests (cocotb on Verilator) with NumPy reference models   |
| dv/top/          | top-level testbench                                            |
| dv/model/        | transmitter, channel, floating-point, bit-true and firmware models |
| dv/sva/          | bound SystemVerilog checkers                                   |
| dv/formal/       | SymbiYosys proofs                                              |
| dv/mutants/      | the table of deliberate one-line test faults                   |
| doc/             | interface datasheet, design review, test plan, sign-off        |
| sw/              | register header for software and its generator                 |
| syn/             | synthesis and layout configuration for ASAP7                   |
| scripts/         | lint, elaboration, proof, mutant and table generator scripts   |

## Features on main

This list is filled in from the results of the last integration run.

## Running

`bash .ci/run` installs the Python packages and runs `make ci`, which is
`make lint elab test`. The individual targets are:

| Target        | What it runs                                                        |
|---------------|---------------------------------------------------------------------|
| make lint     | Verilator -Wall and slang on every top, both builds                 |
| make elab     | Yosys read of every top, both builds: no latch, loop, undriven or multiply driven net, no initial value |
| make test     | every unit, model and top-level test (pytest, parallel)             |
| make formal   | the SymbiYosys proofs                                               |
| make mutants  | the deliberate test faults of dv/mutants/mutants.tsv                |

## Known issues

This list is filled in from the results of the last integration run.
