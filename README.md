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
                    |         ^                           |                              |         |
                    v         |                           +------ data RE buffer --------+---------+
                  mrx_sync ---+                                                          |         |
 APB (pclk) -> mrx_ctl: bridge, registers, tables, frame start, events, counters,       v         v
               AGC, antenna selection, power manager, RF control, report DMA (m_axi) <--+---------+
```

## Layout

| Path             | Contents                                                       |
|------------------|----------------------------------------------------------------|
| rtl/             | the RTL, one folder per unit, rtl/mrx.f lists the whole design |
| rtl/common/      | clock gate, synchronizer, FIFO, RAM wrappers, CORDIC, reciprocal |
| dv/units/        | unit tests (cocotb on Verilator) with NumPy reference models   |
| dv/top/          | top-level environment and tests                                |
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
- The large build sustains 4096 points, guard N/8, every cluster allocated
  and two 256-QAM layers with the sink ready on a random 70% of cycles, with
  no stall or drop and every LLR equal to the bit-true model (throughput).
- The first reference document's worked pilot layout at the top level and in
  the fit units, with fitted values within one LSB of numpy.linalg.lstsq.
- ML smoothing of preamble symbols (FIT_MODE 2): phase ramp, projection
  onto the reduced set through the loaded SRRC filter, re-expansion,
  derotation and the average over M preambles, two ML banks owned per
  burst, the ML noise estimate and the ML-mode CPE, bit-true against the
  model at 128 points in both builds.
- Per-antenna AXI4-Stream inputs with 16-entry FIFOs and stall counts, DC
  removal, power meter, one NCO and one derotator shared at one sample per
  clock, and realignment of a powered-down antenna.
- Acquisition: CP autocorrelation for coarse timing and the fractional
  offset, a 4-bit cross-correlator for fine timing and the integer offset,
  tested at offsets of k + 0.5 subcarriers at 256, 2048 and 4096 points.
- Sync tracking: CP windows around each symbol boundary, one
  cross-correlator search per frame start, a frequency loop on the NCO,
  timing steps of one sample at symbol boundaries and SYNC_LOST after a
  firmware count of missed frames. Both correlators are gated outside
  their windows.
- Framing for guards N/4 to N/32 with timing steps and window offsets,
  window FIFOs freed sample by sample, whole-symbol drops with markers, and
  a 4096, 128, 4096 size sequence at guard N/32 with no dropped sample.
- Radix-2^2 SDF FFT from 128 to 4096 points with block floating point and
  three output slots, admission only when a frame's slot is released in
  time, and no dropped or held write.
- Data RE buffer and pilot history allocated by RE and pilot count.
- Time line fit with firmware weights per window shape, residual noise
  estimate in the same pass, noise kept per cluster when a window has no
  residual, release of tail fits at segment ends, absent streams and linear
  fallback; frequency line fit by present-stream mask.
- MMSE 4x2 and 2x1 with a table-seeded reciprocal and one Newton step,
  SINR per RE, absent layers, and zero SINR on a rank-deficient channel.
- Max-log demapping of QPSK to 256-QAM, packets per layer and cluster with
  TLAST, TKEEP and TUSER, and full AXI4-Stream backpressure.
- Report DMA: noise, mean-SINR and channel-snapshot records in a firmware
  ring through the 128-bit AXI4 master, bursts of up to 16 beats that never
  cross 4 KB, the header written last, records dropped whole and counted,
  and a write error that stops the DMA until firmware clears it.
- APB4 registers with a four-phase clock-crossing bridge that survives a
  reset of either domain alone, shadow frame set with commit, double-banked
  tables with bank-busy protection, frame-start rule checks, events with
  status, mask, counters and irq, and an enabled-cycle counter per gate.
- Power manager: AGC of the 8-bit gain word at frame boundaries and in
  acquisition, antenna selection by fitted SNR with hysteresis, minimum
  active count and probe, antenna changes only at symbol boundaries, and
  one latch clock gate per unit and antenna lane, forced on during reset.
  Multipliers of mrx_fe, mrx_sync, mrx_ls, mrx_tfit, mrx_ffit and mrx_eq
  hold their operands while idle, each with an assertion.
- Proofs (make formal): exactly-once and output stability of the common
  FIFO (the LLR port's FIFO, unbounded), exactly-once of the window FIFO
  and interleaver, ownership, order and admission bound of the three FFT
  output slots at their RAM pins, and ML bank ownership, these bounded with
  their depths stated in the datasheet.

The register header for software is sw/mrx_regs.h, generated by
sw/gen_mrx_regs.py.

## Measured results

The table below gives the figures measured so far and the target that
measured each. Unit synthesis figures are before placement, at the slow
corner (doc/signoff.rst).

| Figure                                          | Value                                   | Target     |
|-------------------------------------------------|-----------------------------------------|------------|
| FFT SQNR, random input, 4096 points             | 57.5 dB                                 | make test  |
| Noiseless EVM at the top level, large / small   | -41.1 dB (worst layer) / -42.3 dB       | make test  |
| Channel-estimate MSE against float, 0 to 30 dB  | within 0.01 dB, both profiles and builds| make test  |
| Fitted values against lstsq                     | within 1 LSB                            | make test  |
| ML error variance against filter-energy prediction, M = 1 / 2 / 4 | +0.27 / +0.22 / +0.16 dB | make test |
| ML M-symbol averaging against 1/M, M = 2 / 4    | -0.05 / -0.11 dB                        | make test  |
| Throughput case latency (4096 points, N/8, 70% sink) | 1.82 symbol periods                | make test  |
| Latency, large build, 128 points, G = N/4 to N/32 | 1.88 / 2.09 / 2.21 / 2.33 symbol periods (target 2) | make test |
| Latency, large build, 256 points, G = N/32       | 2.05 symbol periods (target 2)          | make test  |
| Latency, large build, 512 to 4096 points, worst  | 1.94 symbol periods                     | make test  |
| Latency, small build, 128 to 2048 points, worst  | 1.79 symbol periods                     | make test  |
| Gate duty at 10% allocation, 512 points, MAP / LS / TFIT / FFIT / EQ / LLR | 9.2 / 10.2 / 9.3 / 3.5 / 3.1 / 3.0 % (target 15) | make test |
| Gate duty at 10% allocation, 4096 points, same gates | 5.6 / 4.7 / 2.9 / 1.6 / 1.6 / 1.6 %  | make test  |
| FFT rate at 128 points                          | 129.0 clocks per window (budget 132)    | make test  |
| mrx_map rate at 128 points, G = N/32            | 131 clocks per frame (budget 132)       | make test  |
| Worst slack, unit synthesis at 491.52 MHz       | see doc/signoff.rst 4.1                 | make synth |

The latency, EVM and MSE rows were measured before the last mrx_tfit and
mrx_eq changes were merged. The cases of dv/top/test_top.py append their figures to
build/reports/top_figures.txt.

## Running

`bash .ci/run` installs the Python packages and runs `make ci`, which is
`make lint elab test`. The individual targets are:

| Target        | What it runs                                                        |
|---------------|---------------------------------------------------------------------|
| make lint     | Verilator -Wall and slang on every top, both builds                 |
| make elab     | Yosys read of every top, both builds: no latch, loop, undriven or multiply driven net, no initial value |
| make test     | every unit, model and top-level test except the long ones (pytest, parallel) |
| make test-long| the long top-level runs listed below, run before a release          |
| make formal   | the SymbiYosys proofs                                               |
| make mutants  | the deliberate test faults of dv/mutants/mutants.tsv                |
| make synth    | ASAP7 synthesis and STA of one top (TOP, BUILD)                     |
| make pnr      | the OpenROAD flow to a routed layout of one top                     |

Six top-level runs of several minutes each at 2048 and 4096 points are
marked long and run by make test-long, outside the per-landing checks, to
keep make test near its time budget: latency with the sink always ready at
2048 and 4096 points (large) and 2048 points (small), whole-symbol drops
under backpressure at 2048 points (small), the 4096 to 128 point change
(an expected failure), and tracking at 4096 points (an expected failure). The same checks run at smaller sizes in
make test.

## Known issues

Each item is a missed target, a failing test kept as an expected failure,
or a weakness found and not yet fixed.

- Latency at 128 points in the large build is 2.09 to 2.33 symbol periods
  at G = N/8 to N/32, and 2.05 at 256 points and G = N/32, against 2. The
  last antenna's time fit starts only after its whole map pass is in the
  history, which costs about N clocks against the architecture's timeline.
  A release per cluster in mrx_ls and mrx_tfit is needed.
- After a 4096 to 128 point change right after a burst end with LA = 6,
  mrx_map drops 66 of 100 small symbols (test_fft_size_decrease). The six
  4096-point fits released at the burst end take about 98,000 clocks, and
  the history's 15 slot numbers run out after about 7 small symbols,
  although the history has the capacity for many more. More slot numbers
  in mrx_map, mrx_ls and mrx_tfit are needed.
- A timing step after an ML preamble (test_ml_timing_step): every LLR equals
  the bit-true model, but when the step follows a real one-sample delay,
  mrx_map's removal of the accumulated step ramp adds a one-sample ramp
  against the preamble estimate, so hard decisions fail. The rule for the
  accumulated step must be restated for tracking steps.
- ML bursts: a burst whose preamble found no free bank is not erased
  (test_ml_no_free_bank), and the noise of the burst after dropped ML
  symbols differs from the model (test_ml_burst_drops, ml_burst_with_drop).
- Sync tracking dithers by one sample with STEP_LIMIT = 2
  (test_tracking_drift small). It needs frames of at least two symbols and
  FRAME_OFFSET = -(G + SEQ_LEN - 1) for continued frames, and on SYNC_LOST
  with LOST_CONTINUE = 0 framing stops only at the frame end.
- Antenna selection ranks by the SNR link of mrx_tfit, which is silent for
  windows with fewer than three pilots per stream. Such antennas keep their
  last SNR, or rank equal after reset.
- Report DMA: a third record of one kind is refused while the first is not
  committed, a snapshot always reserves N/4 beats, and after a write error
  the records in flight are dropped without being counted. A SINR record
  can be cut by a long run of one-RE clusters, which no test forces.
- Acquisition at 0 dB per antenna: the coarse offset spread is 1.6 to 1.7
  times the stated figure, and 4-bit quantization sets a floor near 0.1
  subcarrier at 4096 points (test_sync_sweep, model-rate cases).
- Timing: mrx_tfit has -50 ps inside
  its engine and 37- to 45-bit accumulators, mrx_eq keeps 33- to 35-bit
  sums in one stage. mrx_sync and mrx_ffit have no synthesis figure.
  mrx_ls and mrx_tfit still tile their arrays from small 1R1W macros with
  one address driving many macro pins (mrx_ls -5.7 ns, mrx_tfit -1.6 ns at
  a port). The RAM wrappers do not yet register address and data in front
  of the macros. mrx_top has not been synthesized whole.
- Layout: make pnr has not passed on any top. doc/signoff.rst 4.2 gives
  how far each run of mrx_cp in the small build went.
- mrx_map.v is 891 lines and should be split. mrx_ctl still hands each
  unit a generic cfg and sts bus, although only the defined bits are held
  in flops.
- Coverage does not run, and neither the proofs nor the mutants run in CI
  yet. The last make mutants run on the current RTL killed 20 of 30,
  three rows are waived or proved equivalent (M15, M19, M26), five
  survived and need a test (M21 in mrx_map, M24 and M31 in mrx_sync, M32
  in mrx_tfit, M34 in mrx_ls), and M25 timed out, which counts as no kill.
  M30 did not build and left the table, and M36 was drawn in its place
  and has not been run.
