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
  model at 128 and 512 points in both builds. A tracking step rotates no RE,
  so a preamble estimate stays valid across it.
- Per-antenna AXI4-Stream inputs with 16-entry FIFOs and stall counts, DC
  removal, power meter, one NCO and one derotator shared at one sample per
  clock, and realignment of a powered-down antenna.
- Acquisition: CP autocorrelation for coarse timing and the fractional
  offset, a 4-bit cross-correlator for fine timing and the integer offset,
  tested at offsets of k + 0.5 subcarriers at 256, 2048 and 4096 points.
- Sync tracking: CP windows around each symbol boundary, one
  cross-correlator search per frame start, a frequency loop on the NCO,
  timing steps of one sample at symbol boundaries, with each timing error
  clipped to one sample before the loop, and SYNC_LOST after a firmware
  count of missed frames. Both correlators are gated outside their
  windows.
- Framing for guards N/4 to N/32 with timing steps and window offsets,
  window FIFOs freed sample by sample, whole-symbol drops with markers, and
  a 4096, 128, 4096 size sequence at guard N/32 with no dropped sample.
- Radix-2^2 SDF FFT from 128 to 4096 points with block floating point and
  three output slots, admission only when a frame's slot is released in
  time, and no dropped or held write.
- Data RE buffer and pilot history allocated by RE and pilot count, with
  history slot numbers of FFT_LOG2_MAX - 3 bits.
- Time line fit with firmware weights per window shape, released cluster by
  cluster while the window's last symbol is still being mapped, residual
  noise estimate in the same pass, noise kept per cluster when a window has no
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
- RAM wrappers that register address, enable and write data in front of
  the macros and the read data after the tile select, with replicated
  address registers past eight macros and the wide single-port tiles. Every
  RAM reader behind a ready lets its issued reads complete into a skid
  buffer (unit tests with random backpressure behind mrx_eq, mrx_ffit and
  the LLR FIFO, and LLR-sink patterns at the top).
- Proofs (make formal): exactly-once and output stability of the common
  FIFO (the LLR port's FIFO, unbounded), AXI4-Stream behaviour of the
  antenna inputs of mrx_fe (unbounded), exactly-once of the window FIFO
  and interleaver, ownership, order and admission bound of the three FFT
  output slots at their RAM pins, and ML bank ownership, these bounded with
  their depths stated in the datasheet.
- Mutants (make mutants, in CI): one-line faults each run against the one
  test that must catch it.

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
| Throughput case latency (4096 points, N/8, 70% sink) | 1.60 symbol periods                | make test  |
| Latency, large build, 128 points, G = N/4 to N/32 | 1.70 / 1.89 / 2.00 / 2.06 symbol periods (target 2) | make test |
| Latency, large build, 256 points, G = N/4 / N/32 | 1.50 / 1.82 symbol periods              | make test  |
| Latency, large build, 512 and 1024 points, worst | 1.70 symbol periods                     | make test  |
| Latency, small build, 128 and 512 points, worst  | 1.61 symbol periods                     | make test  |
| Latency, 2048 and 4096 points, worst (large / small) | 1.61 / 1.17 symbol periods          | make test-long |
| Gate duty at 10% allocation, 512 points, MAP / LS / TFIT / FFIT / EQ / LLR | 9.2 / 10.2 / 9.3 / 3.5 / 3.1 / 3.0 % (target 15) | make test |
| Gate duty at 10% allocation, 4096 points, same gates | 5.6 / 4.7 / 2.9 / 1.6 / 1.6 / 1.6 %  | make test  |
| FFT rate at 128 points                          | 129.0 clocks per window (budget 132)    | make test  |
| mrx_map rate at 128 points, G = N/32            | 131 clocks per frame (budget 132)       | make test  |
| Worst slack, unit synthesis at 491.52 MHz       | see doc/signoff.rst 4.1                 | make synth |

The 2048- and 4096-point latency figures were measured by make test-long on
the time-fit branch before its merge with the registered history reads, which
added about four clocks at 128 points. The cases of dv/top/test_top.py
append their figures to build/reports/top_figures.txt.

## Running

`bash .ci/run` installs make, Icarus Verilog and ccache where they are
missing and the Python packages, then runs `make ci`, which is `make lint
elab test mutants`. The individual targets are:

| Target        | What it runs                                                        |
|---------------|---------------------------------------------------------------------|
| make lint     | Verilator -Wall and slang on every top, both builds                 |
| make elab     | Yosys read of every top, both builds: no latch, loop, undriven or multiply driven net, no initial value |
| make test     | every unit, model and top-level test except the long ones (pytest, parallel) |
| make test-long| the long top-level runs listed below, run before a release          |
| make formal   | the SymbiYosys proofs                                               |
| make mutants  | every row of dv/mutants/mutants.tsv on its own copy of rtl/, run against the one test it names; fails on a survivor without a waiver, a line not found, a build error or a time-out |
| make synth    | ASAP7 synthesis and STA of one top (TOP, BUILD)                     |
| make pnr      | the OpenROAD flow to a routed layout of one top                     |

Seventeen top-level runs of several minutes each are marked long and run by
make test-long, outside the per-landing checks, to keep make test near its
time budget: latency with the sink always ready at 2048 and 4096 points
(large) and 2048 points (small), whole-symbol drops under backpressure at
2048 points (small), the 4096 to 128 point change (an expected failure) and
the 4096 to 2048 point change after a burst with LA = 6 (two cases),
tracking at a half-subcarrier offset at 2048 (large) and 4096 points
(expected failures), and the LLR-sink patterns at 256 points (eight cases).
The same checks run at smaller sizes in make test.

## Known issues

Each item is a missed target, a failing test kept as an expected failure,
or a weakness found and not yet fixed.

- Latency at 128 points in the large build is 2.002 symbol periods at
  G = N/16 and 2.064 at G = N/32 against 2 (test_latency_sink_ready[large-7],
  an expected failure). The fit is released per cluster, and every other
  size and guard meets the target. The last antenna's map pass starts 106 clocks
  after the architecture's timeline, from the front end, the window FIFO
  and the FFT pipeline, and the CPE and first-cluster paths would each need
  about 30 clocks less (datasheet section 10.7.11).
- After a 4096 to 128 point change right after a burst end with LA = 6,
  mrx_map still drops small symbols (test_fft_size_decrease). History slot
  numbers now have FFT_LOG2_MAX - 3 bits and both stores are allocated by
  actual counts, but mrx_map admits at most 15 symbols with slots
  (SLOT_LIMIT), because the symbol queues of mrx_tfit and of the mrx_ls CPE
  hold 32 entries, and about 108 symbols are in flight in this case. With
  both queues at 256 entries and the limit at 200 the case passed on a
  scratch copy, but such queues need RAM, not flops.
- test_ml_burst_with_drop: one hard decision is wrong (symbol 19, the last
  allocated cluster, layer 1, at 30 dB) while every LLR equals the bit-true
  model. An ML burst cut without BURST_END or FRAME_LAST never queues its
  end in mrx_ffit, so later bursts would use the wrong record (found by
  reading, not tested), and the burst-end counts rely on fewer than 128
  surviving ML symbols in flight, which is asserted, not proved.
- Tracking at a half-subcarrier offset in the large build: 2 to 6 % of the
  hard decisions are wrong in every data symbol at 2048 and 4096 points
  (test_tracking_half_subcarrier[2048-large] and [4096], make test-long).
  Every LLR equals the bit-true model, and the same happens with the
  tracking loops off and with no offset, so the cause lies outside the
  tracking and has not been found.
- Sync tracking needs frames of at least two symbols and FRAME_OFFSET =
  -(G + SEQ_LEN - 1) for continued frames, and on SYNC_LOST with
  LOST_CONTINUE = 0 framing stops only at the frame end. The CP delay
  lines' G = 4 path (128 points, G = N/32) and one antenna at one sample
  per clock are not exercised by the sync unit tests.
- Antenna selection ranks by the SNR link of mrx_tfit, which is silent for
  windows with fewer than three pilots per stream. Such antennas keep their
  last SNR, or rank equal after reset.
- Report DMA: a third record of one kind is refused while the first is not
  committed, a snapshot always reserves N/4 beats, and after a write error
  the records in flight are dropped without being counted. A SINR record
  can be cut by a long run of one-RE clusters, which no test forces. With
  the registered RAM wrappers its FIFO reader can send at most 0.8 write
  beats per clock (worked out, not measured).
- Acquisition at 0 dB per antenna: the coarse offset spread is 1.6 to 1.7
  times the stated figure, and 4-bit quantization sets a floor near 0.1
  subcarrier at 4096 points (test_sync_sweep, model-rate cases).
- Memories: the large build uses about 859 macros against the limit of
  250 (doc/signoff.rst 4.5). The pilot history of mrx_ls (512 macros) and
  the stream buffer and tables of mrx_tfit (160) are still 1R1W register
  files over 16 kbit, and the history keeps its address fan-out to many
  macro pins (mrx_ls -5.7 ns before placement). mrx_tfit misses by
  675.8 ps from the ffit_tfit_rd_addr port (make synth TOP=mrx_tfit
  BUILD=large, before its stream RAM took registered inputs). The history
  slot table of mrx_map is 512 x 17 flops with a 512-way read and has not
  been synthesized.
- Whole-block synthesis: make synth TOP=mrx_top BUILD=large wrote a
  netlist of 2.68 million cells and 1,286 macros before the memory changes
  above, and its STA report did not finish (stopped at 12.1 GB), so the
  block has no slack figure. The small build's flattened run stalled in the
  register clean-up after techmap and was not rerun hierarchically.
  mrx_sync and mrx_ffit have no unit synthesis figure.
- Layout: make pnr has not passed on any top. doc/signoff.rst 4.2 gives
  how far each run of mrx_cp in the small build went.
- make formal fails on the window-FIFO exactly-once property of mrx_cp,
  which does not close unbounded (the base case passes to depth 20 and the
  induction step fails on an unreachable state). The bounded check to depth
  25 passes. The proofs do not run in CI.
- make mutants (in CI): on the last run 25 of 30 rows were killed, M15
  and M19 are waived by argument, M31 and M34 are proved equivalent by eqy
  in the large build, and M36 (rtl/ctl/mrx_ctl_sched.v, loop start
  GROUPS + 1) survives. Its out-of-range reads are hidden in simulation
  (Verilator cuts the index to four bits, and the in-range iterations
  overwrite the result), and eqy cannot prove it because Yosys leaves the
  read undefined. It is listed in dv/mutants/known_survivors.tsv, which
  make mutants reports as a survivor without failing, until a gate-level
  check of mrx_ctl_sched kills it.
- mrx_ctl still hands each unit a generic cfg and sts bus, although only
  the defined bits are held in flops. Coverage does not run.
- CI time: on a fresh clone with 8 cores, bash .ci/run took 18 minutes
  (lint and elab about 3.5, make test 12.2, make mutants 2.5), against about
  ten asked for lint, elab and test. On 2 cores the whole run is estimated
  from per-test times at about 65 minutes, not measured.
