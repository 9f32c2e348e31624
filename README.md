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

Every item below is exercised by `make test` unless it says otherwise.

- Samples to LLRs end to end at 128, 256 and 512 points in both builds:
  acquisition from reset, framing, the shared FFT, mapping of allocated
  clusters, LS pilot estimates, the time and frequency line fits, MMSE and
  the max-log demapper, with every LLR equal to the bit-true model and hard
  decisions equal to the transmitted bits (dv/top, end_to_end).
- The first reference document's worked pilot layout at the top level and in
  the fit units, with fitted values within one LSB of numpy.linalg.lstsq.
- Per-antenna AXI4-Stream inputs with 16-entry FIFOs and stall counts, DC
  removal, power meter, one NCO and one derotator shared at one sample per
  clock, and realignment of a powered-down antenna.
- Acquisition: CP autocorrelation for coarse timing and the fractional
  offset, a 4-bit cross-correlator for fine timing and the integer offset,
  tested at offsets of k + 0.5 subcarriers at 256, 2048 and 4096 points.
- Framing for guards N/4 to N/32 with timing steps and window offsets,
  window FIFOs freed sample by sample, whole-symbol drops with markers, and
  a 4096, 128, 4096 size sequence at guard N/32 with no dropped sample.
- Radix-2^2 SDF FFT from 128 to 4096 points with block floating point and
  a bit-reversed ping-pong output (SQNR 57.5 dB at 4096 points, make test).
- Data RE buffer and pilot history allocated by RE and pilot count.
- Time line fit with firmware weights per window shape, residual noise
  estimate in the same pass, release of tail fits at segment ends, absent
  streams and linear fallback; frequency line fit by present-stream mask.
- MMSE 4x2 and 2x1 with a table-seeded reciprocal and one Newton step,
  SINR per RE, zero SINR on a rank-deficient determinant (noiseless EVM
  -61 dB large and -70 dB small against the float model, make test).
- Max-log demapping of QPSK to 256-QAM, packets per layer and cluster with
  TLAST, TKEEP and TUSER, and full AXI4-Stream backpressure.
- APB4 registers with a four-phase clock-crossing bridge that survives a
  reset of either domain alone, shadow frame set with commit, double-banked
  tables with bank-busy protection, frame-start rule checks, events with
  status, mask, counters and irq, and an enabled-cycle counter per gate.
- One latch clock gate per unit and antenna lane, forced on during reset.
- Proofs (make formal, outside CI): exactly-once of the common FIFO and
  ownership and progress of the FFT ping-pong buffer, unbounded; the window
  FIFO and interleaver exactly-once property, bounded to depth 25.

The register header for software is sw/mrx_regs.h, generated by
sw/gen_mrx_regs.py.

## Measured results

The table below gives the figures measured so far and the target that
measured each. Unit synthesis figures are before placement, at the slow
corner (doc/signoff.rst).

| Figure                                   | Value                         | Target        |
|------------------------------------------|-------------------------------|---------------|
| FFT SQNR, random input, 4096 points      | 57.5 dB                       | make test     |
| Noiseless EVM against float, large/small | -61.1 dB / -69.8 dB           | make test     |
| Fitted values against lstsq              | within 1 LSB                  | make test     |
| Map gate, 10% of clusters, 512 points    | 10.1 % of cycles              | make test     |
| Latency at 128 points, sink always ready | 2.12 symbol periods (target 2)| make test     |
| Worst slack, unit synthesis at 491.52 MHz| see doc/signoff.rst 4.1       | make synth    |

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

Each item is a missed target, a failing test kept as an expected failure,
or a feature not yet built.

- ML smoothing (FIT_MODE 2) is not built: such symbols are erased. Two ML
  banks, ML preamble drops and the ramp-corrected ML estimate after a timing
  step have no test yet.
- Sync tracking, the report DMA (the AXI master is idle), AGC, the power
  manager and antenna selection are not built. ANT_ACTIVE is a plain
  register, so an antenna power change can land mid-symbol, which mrx_cp
  handles by dropping that symbol.
- mrx_fft claims an output half when a window enters and relies on mrx_map
  returning each frame within N + MAP_LAG cycles. mrx_map holds a frame for
  about N + 5 cycles, with no margin, and table reads can stretch it. A late
  return drops the FFT's writes into that half, counted only in an FFT
  status word. This can corrupt a symbol.
- Top level, expected failures: LLRs one LSB off the model in clusters with
  noise above the floor (two_users_back_to_back), zero layer-0 LLRs in a
  one-layer LA = 0 frame of the large build, non-zero LLRs on a
  rank-deficient channel, latency of 2.12 symbol periods at 128 points
  against 2, no symbol drop under a 20% ready sink (the stimulus may not
  overload the buffer), and a stall after a 4096 to 128 point change (no
  LLR after 1.11 ms of a 2.8 ms run).
- mrx_map needs 134 clocks per frame at 128 points, guard N/32 and full
  allocation, against 132 (test_map_frame_rate, large build).
- mrx_fft with MAP_LAG 8 at 128 points and guard N/32 needs 134.2 clocks
  per window against 132 (test_fft_rate_128).
- The time-fit symbol queue loses notices when more than 17 drop markers
  arrive while a fit waits for a stream slot (marker_flood).
- Acquisition at 0 dB per antenna: the coarse offset spread is 1.6 to 1.7
  times the stated figure, and 4-bit quantization sets a floor near 0.1
  subcarrier at 4096 points (test_sync_sweep, model-rate cases).
- Unit synthesis at 491.52 MHz misses in mrx_fe (DC accumulator fed from a
  control word), mrx_tfit (stream sums, -190 ps, and residual subtract) and in mrx_map, mrx_ls and
  mrx_tfit where one RAM address drives 64 to 512 macro pins; mrx_ls uses
  512 register-file macros. Layout has not completed on any top (hold
  repair after clock-tree synthesis), so make pnr has no result.
- mrx_eq has adds of 34 to 36 bits in one stage, above the architecture's
  timing rule, and its SINR word saturates near 45 dB.
- The window FIFO and interleaver proof is bounded (depth 25); pdr did not
  decide it. Coverage and formal do not run in CI yet.
- make mutants is not in CI yet. Its first run killed 21 of 30; the
  survivors now have tests (M03, M06, M10), an eqy proof (M26) or one of the
  two waivers (M15, M19). A second full run did not finish: one mrx_tfit
  mutant exceeded the wall-clock limit on a loaded machine, which counts as
  no kill, so the table has no complete clean run yet.
- After a core reset the schedule table's leading-skip count is wrong until
  firmware rewrites the schedule.
