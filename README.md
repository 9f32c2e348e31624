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
| dv/ref/          | floating-point reference receiver, compared stage by stage with the bit-true chain |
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
  derotation and the average over M preambles, consecutive passes of one
  bank overlapped so the pipeline tail is paid once, two ML banks owned per
  burst, the ML noise estimate and the ML-mode CPE, bit-true against the
  model at 128 and 512 points in both builds. A tracking step rotates no RE,
  so a preamble estimate stays valid across it. The ML RAM holds both banks
  in one single-port RAM per antenna and layer (four 19-bit complex values
  per word), shared by accumulation, the pass and the equalizer's reads.
  ML bursts cut by a frame end without BURST_END are followed by further
  bursts with every LLR equal to the model (top_edges).
- Per-antenna AXI4-Stream inputs with 16-entry FIFOs and stall counts, DC
  removal, power meter, one NCO and one derotator shared at one sample per
  clock, and realignment of a powered-down antenna. One active antenna of
  four (large) or of two (small) runs at full rate, with the others powered
  up and down at symbol boundaries (top_edges).
- Acquisition: CP autocorrelation for coarse timing and the fractional
  offset, summed over CP_SYMBOLS symbol periods (1 to 15) before the peak
  and the fraction are taken, a 4-bit cross-correlator for fine timing and
  the integer offset,
  tested at offsets of k + 0.5 subcarriers at 256, 2048 and 4096 points,
  and end to end at 128 points with G = N/32, also at 10 dB per antenna and
  an offset of 1.48 subcarriers with the CP metric summed over three symbol
  periods. The CP delay lines' G = 4 path and one antenna at one sample per
  clock have unit tests.
- Sync tracking: CP windows around each symbol boundary, one
  cross-correlator search per frame start, a frequency loop on the NCO,
  timing steps of one sample at symbol boundaries, with each timing error
  clipped to one sample before the loop, and SYNC_LOST after a firmware
  count of missed frames. Both correlators are gated outside their
  windows.
- Framing for guards N/4 to N/32 with timing steps and window offsets,
  window FIFOs freed sample by sample, whole-symbol drops with markers, and
  a 4096, 128, 4096 size sequence at guard N/32 with no dropped sample.
  A 4096 to 128 point change right after a burst end with LA = 6 drops no
  symbol (test_fft_size_decrease, make test-long).
- Radix-2^2 SDF FFT from 128 to 4096 points with block floating point and
  three output slots, admission only when a frame's slot is released in
  time, and no dropped or held write. FFT_SHIFT follows one rule of the
  input level and the occupied subcarriers (interface datasheet, FFT
  section), which the firmware model and every top-level test use.
- Data RE buffer and pilot history allocated by RE and pilot count, with
  history slot numbers of FFT_LOG2_MAX - 3 bits and up to 127 symbols
  holding history slots. The pilot history sits in two single-port banks of
  eight-pilot words, with mrx_ls's words queued between mrx_tfit's reads and
  forwarded to a read that finds them still queued.
- mrx_tfit's stream buffer in one single-port bank of eight-value words per
  antenna, written between mrx_ffit's read runs, and 256-entry symbol queues
  in RAM in mrx_tfit and in the CPE path of mrx_ls.
- Time line fit with firmware weights per window shape, released cluster by
  cluster while the window's last symbol is still being mapped, residual
  noise estimate in the same pass, noise kept per cluster when a window has no
  residual, release of tail fits at segment ends, absent streams and linear
  fallback; frequency line fit by present-stream mask.
- Common phase error per data symbol from the raw and fitted pilots, formed
  at the highest antenna's first allocated cluster from every antenna when
  the lower antennas carry signal and a sixteenth of that cluster's fit
  power per beat, and otherwise from the highest antenna alone once its sum
  is precise, in one vectoring CORDIC pass that also gives the phasor.
  Pilot-free rows and FIT_MODE 1 give a zero CPE at the symbol's first
  beat, and ML mode takes every pilot of every antenna.
- MMSE 4x2 and 2x1 with a table-seeded reciprocal and one Newton step,
  SINR per RE, absent layers, and zero SINR on a rank-deficient channel.
- Max-log demapping of QPSK to 256-QAM, packets per layer and cluster with
  TLAST, TKEEP and TUSER, and full AXI4-Stream backpressure.
- Report DMA: noise, mean-SINR and channel-snapshot records in a firmware
  ring through the 128-bit AXI4 master, bursts of up to 16 beats that never
  cross 4 KB, the header written last, records dropped whole and counted,
  a write error that stops the DMA until firmware clears it, every refused,
  cut or abandoned record counted once in DMA_DROPS, and one write beat per
  clock while WREADY is high.
- Each unit takes its control fields and returns its status fields on
  named ports, and mrx_ctl holds only the register bits the datasheet
  defines.
- APB4 registers with a four-phase clock-crossing bridge that survives a
  reset of either domain alone, shadow frame set with commit, double-banked
  tables with bank-busy protection, frame-start rule checks, events with
  status, mask, counters and irq, and an enabled-cycle counter per gate.
- Reset: rst_n and presetn each enter one reset wrapper and a registered
  tree of three flop stages, with at most eight loads per tree flop and one
  leaf for every unit and every antenna lane of mrx_fe and mrx_cp. The
  port-facing handshake and control outputs drop in the cycle the reset port
  falls and stay quiet until three cycles after it rises (interface
  datasheet, section 2.3).
- Power manager: AGC of the 8-bit gain word at frame boundaries and in
  acquisition, antenna selection by fitted SNR with hysteresis, minimum
  active count and probe, antenna changes only at symbol boundaries, and
  one latch clock gate per unit and antenna lane, forced on during reset.
  Every unit's gate enable is formed from registered signals (its own
  flops, free-running flops and the registered valid or strobe of its
  upstream link) through at most one gate. Wake terms that a stopped unit
  must see sit on the free-running clock (mrx_ffit's wait on mrx_tfit,
  mrx_ls's history read, the report DMA's wakes from mrx_ffit and mrx_eq),
  and each unit has a test that wakes it from each source with the data
  checked against the model.
  Multipliers of mrx_fe, mrx_sync, mrx_ls, mrx_tfit, mrx_ffit and mrx_eq
  hold their operands while idle, each with an assertion.
- RAM wrappers that register address, enable and write data in front of
  the macros and the read data after the tile select, with replicated
  address registers past eight macros and the wide single-port tiles, in one
  registered form only. Every
  RAM reader behind a ready lets its issued reads complete into a skid
  buffer (unit tests with random backpressure behind mrx_eq, mrx_ffit and
  the LLR FIFO, and LLR-sink patterns at the top).
- Proofs (make formal, all twelve in make ci): exactly-once and output
  stability of the common FIFO (the LLR port's FIFO, unbounded),
  AXI4-Stream behaviour of the antenna inputs of mrx_fe (unbounded, 6-step
  induction), ownership, order and admission bound of the three FFT output
  slots (unbounded, 8-step induction), exactly-once of the window FIFO and
  interleaver (bounded, depth 27 with one tracked bit and 24 with the full
  payload), and ML bank ownership (bounded, depth 32), with covers that
  show what each depth reaches, and each property also a concurrent
  assertion of a bound checker (sign-off datasheet, section 4.6).
- Mutants (make mutants, in CI): one-line faults each run against the one
  test that must catch it.
- Coverage (make coverage, in CI): Verilator line and branch coverage of
  rtl/ from the unit models of make test, checked per unit, and
  cocotb-coverage cover points sampled at the top-level ports, every empty
  bin listed with its reason in dv/cover_waivers.tsv.

The register header for software is sw/mrx_regs.h, generated by
sw/gen_mrx_regs.py.

## Measured results

The table below gives the figures measured so far and the target that
measured each. Unit synthesis figures are before placement, at the slow
corner (sign-off datasheet).

| Figure                                          | Value                                   | Target     |
|-------------------------------------------------|-----------------------------------------|------------|
| FFT SQNR, random input, 4096 points             | 57.5 dB                                 | make test  |
| Noiseless EVM at the top level, large / small   | -41.1 dB (worst layer) / -42.3 dB       | make test  |
| Channel-estimate MSE against float, 0 to 30 dB  | within 0.01 dB, both profiles and builds| make test  |
| Fitted values against lstsq                     | within 1 LSB                            | make test  |
| ML error variance against the true channel over the filter-energy prediction, centre subcarriers, flat, 0 to 30 dB, M = 1 / 2 / 4 (large, 512 points, Q 4, roll-off 0.5) | +0.24 to +0.25 / +0.17 / +0.07 to +0.08 dB (limit 0.5) | make test |
| ML M-symbol averaging against 1/M, M = 2 / 4, 0 and 30 dB | -0.07 to -0.08 / -0.16 to -0.17 dB (limit 0.3) | make test |
| ML noiseless EVM, centre subcarriers / every data RE, large (worst layer); small | -60.2 / -23.8 dB; -62.7 / -30.3 dB (target -40) | make test |
| Throughput case latency (4096 points, N/8, 70% sink) | 1.60 symbol periods                | make test  |
| Latency, large build, 128 points, G = N/4 / N/16 / N/32, 96 data REs | 1.608 / 1.890 / 1.949 symbol periods (target 2) | make test |
| Latency, 128 points, G = N/32, 112 / 120 / 128 data REs, large; small | 2.002 / 2.015 / 2.047 (missed); at most 1.521 symbol periods | make test |
| Latency at the worst allocation (N - N/32 data REs, G = N/32), 256 / 512 / 1024 points, large; small | 1.932 / 1.809 / 1.746; 1.438 / 1.320 / 1.259 symbol periods | make test |
| Latency at the worst allocation, 2048 / 4096 points large, 2048 small | 1.714 / 1.698, 1.228 symbol periods | make test-long |
| Latency after a size decrease, 2048 to 128 points (G = N/4), large / small | worst 15.19 / 7.99 symbol periods, first 69 / 11 of 96 symbols late (missed) | make test |
| Latency after a size decrease, 4096 to 128 points (G = N/32), large | worst 38.45 symbol periods, all 96 symbols late (missed) | make test-long |
| Latency of a burst's last symbols from the burst's last sample, N_max, LA 6, large / small | 4.265 / 3.052 symbol periods, 6 / 4 of 8 late (missed) | make test-long |
| Latency of the last symbol of a burst, worst allocation, LA 1, 256 to 4096 points, large | 2.413 at 256 points (missed; 512 to 4096 points not rerun since this release's latency changes, 2.170 at 4096 before them); small 1.908 at most | make test, make test-long |
| Latency, large build, 256 points, G = N/4 / N/32 | 1.473 / 1.786 symbol periods            | make test  |
| Latency, large build, 512 and 1024 points, worst | 1.682 symbol periods                    | make test  |
| Latency, small build, 128 and 512 points, worst  | 1.545 symbol periods                    | make test  |
| Latency, 2048 and 4096 points, worst (large / small) | 1.604 / 1.169 symbol periods        | make test-long |
| Gate duty at 10% allocation, 512 points, MAP / LS / TFIT | 9.9 / 11.4 / 11.7 % (target 15) | make test (test_sparse_allocation_bittrue) |
| Gate duty of continued sparse frames, MAP / LS / TFIT, large: 512 points (3 of 32 clusters), 256 (1 of 16), 128 at G = N/32 (1 of 10) | 512 points meets; 256 points TFIT 19.0 %; 128 points 22.5 / 28.2 / 40.1 % (FFIT 17.2 %) (missed, target 15) | make test (test_power_duty_continued) |
| Gate duty of continued sparse frames, MAP / LS / TFIT, small: 512, 256, 128 points | 512 and 256 points meet; 128 points TFIT 19.6 % (missed) | make test (test_power_duty_continued) |
| Gate duty at 10% allocation, 4096 points, same gates | 5.6 / 4.7 / 2.9 / 1.6 / 1.6 / 1.6 %, before the registered enables; the case asserts the target | make test  |
| FFT rate at 128 points                          | 129.0 clocks per window (budget 132)    | make test  |
| mrx_map rate at 128 points, G = N/32            | 130 clocks per frame (budget 132)       | make test  |
| Report DMA write rate, WREADY high              | 1.000 beats per clock                   | make test  |
| ML pass, 512 points, large / small (bound 1104 clocks) | 347 / 741 clocks                 | make test  |
| ML pass, 128 points, G = N/32, large / small (bound 336 clocks) | 147 / 325 clocks        | make test  |
| CP fraction misses of a quarter subcarrier or more, 128 points, G = 4, 12 dB, 100 trials, CP_SYMBOLS = 1 / 8 | 37 / 0 | make test |
| Macros, large build                             | 222 in the whole-block netlist of 28eb54a (limit 250, sign-off datasheet, section 4.5) | make synth TOP=mrx_top BUILD=large |
| Worst setup slack, whole block at WC before placement, large (491.52 MHz) | +26.6 ps on 28eb54a, every path met (sign-off datasheet, section 4.4) | make synth TOP=mrx_top BUILD=large |
| Worst setup slack, whole block at WC before placement, small (245.76 MHz) | +1,032.9 ps on 7c0e000, every path met (sign-off datasheet, section 4.4) | make synth TOP=mrx_top BUILD=small |
| Worst slack, unit synthesis at 491.52 MHz under the composed port budgets (sign-off datasheet, section 2.2) | mrx_ffit misses by 39.4 ps (rst_n to ffit_tfit_ready, 77684d6); the others meet: mrx_fe +239.9 ps (57c2c7f), mrx_eq +99.7 ps (091b778), mrx_map +225.7 ps (65a0698), mrx_llr +28.2 ps (a2a86f7), mrx_ctl +109.9 ps (ab963b8), mrx_cp +9.8 ps, mrx_fft +18.0 ps and mrx_sync +57.0 ps (ae5339b), mrx_tfit +57.6 ps (before its last two commits), mrx_ls +84.7 ps (b3d4c45) (sign-off datasheet, section 4.1) | make synth |
| pclk at half the clk period, mrx_ctl | large: pclk domain +109.9 ps, crossing +1,830.1 / +831.9 ps (ab963b8); small: +363.5 ps, +3,865.1 / +1,849.4 ps (ab963b8) (sign-off datasheet, section 4.1) | make synth TOP=mrx_ctl |
| Line and branch coverage of rtl/ (target 90 %)   | 98.8 % lines, 97.8 % branches; every unit at or above 90 %, the lowest mrx_fft at 91.9 % / 94.4 % (unit runs of make test) | make coverage code |
| Cover points at the top level                   | 146 of 152 bins hit by the top-level runs of make test (215 cover files), the other 6 waived with reasons | make coverage points |
| Mutants                                         | 26 killed, 4 waived or proved equivalent, 0 survivors | make mutants |
| Proofs                                          | 12 of 12 pass, 839 processor-seconds at two jobs | make formal-ci |
| bash .ci/run on a clean clone, 8 cores, on e425a86 (later commits change documents and the reason text of one expected failure only) | 10 min 39 s wall (aim 30 min), 83 processor-minutes; make test 619 passed, 15 expected failures, 3 unexpected passes of non-strict expected failures (the fixed 1-degree turn limits of the CPE); formal 12 passed; mutants 26 killed, 4 waived or proved equivalent; coverage 98.9 % of lines and 98.0 % of branches, cover points PASS | .ci/run |
| Layout, mrx_fe large reduced set (707ab43, port budgets before the composed split) | 39,386 cells, every net routed, 0 router violations, WNS +350.4 / +494.1 ps and WHS +47.6 / +9.0 ps at WC / BC, meets sign-off, 79 min, 12.9 GB | make pnr |

The 2048- and 4096-point latency figures were measured by make test-long
on the shortened FFT, map and equalizer pipelines. The cases of
dv/top/test_top.py append their figures to build/reports/top_figures.txt.

## Running

`bash .ci/run` installs make, Icarus Verilog, ccache and util-linux where
they are missing and the Python packages, then runs `make ci`, which runs
`make lint elab test formal mutants` side by side, the proofs and mutants
at a lower priority, and then `make coverage` on the data that the tests
left. The individual targets are:

| Target        | What it runs                                                        |
|---------------|---------------------------------------------------------------------|
| make lint     | Verilator -Wall and slang on every top, both builds                 |
| make elab     | Yosys read of every top, both builds: no latch, loop, undriven or multiply driven net, no initial value |
| make test     | every unit, model and top-level test except the long ones (pytest, parallel) |
| make test-long| the long top-level runs listed below, run before a release          |
| make formal   | the SymbiYosys proofs side by side; a proof passes only when its status reads PASS |
| make coverage | merge the line and branch data and the cover-point files of the last make test; fails under 90 % lines or branches, on a missing or unreadable file, or on an empty bin not listed in dv/cover_waivers.tsv |
| make mutants  | every row of dv/mutants/mutants.tsv on its own copy of rtl/, run against the one test it names; fails on a survivor without a waiver, a line not found, a build error, a process past 300 s of processor time or a run past 3,600 s |
| make durations| copy the test times of the last run into dv/test_durations.tsv, which orders make test longest first |
| make synth    | ASAP7 synthesis and STA of one top (TOP, BUILD, SIZE)               |
| make pnr      | the OpenROAD flow to a routed layout of one top (TOP, BUILD, SIZE)  |
| make gls      | Icarus simulation of one top's netlist from unknown state through reset, then end_to_end at 128 points with a unit's netlist in place of its RTL in mrx_top |

SIZE is full (the build's own parameters) or reduced (the small build's
antennas, layers and FFT size at the large build's clock), which the
sign-off datasheet uses to lay out the units too large for one run.

Twenty-seven cases, most of several minutes, are marked long and run by
make test-long, outside the per-landing checks, to keep make test near its
time budget. At the top level they are latency with the sink always ready at
2048 and 4096 points (large) and 2048 points (small), whole-symbol drops
under backpressure at 2048 points (small), the 4096 to 128 point change
and the 4096 to 2048 point change after a burst with LA = 6 (three
cases), tracking at a half-subcarrier offset at 2048 (large) and 4096
points, the LLR-sink patterns at 256 points (eight cases), the guard sweep
at 512 and 1024 points, one frame at each guard that make test leaves out
at 2048 points (N/4, N/16, N/32) and 4096 points (N/4, N/16) with every LLR
checked (two cases), and the 512-point gate-duty case, whose frame and
checks test_sparse_allocation_bittrue repeats with the bit-true check.
Below the top level they are the 10 dB acquisition sweeps of mrx_sync
(two cases), the 128-point FFT rate case that test_fft[large] also runs,
and the stage-by-stage comparison of the bit-true chain with the reference
receiver at 4096 points (two cases). The same checks run at smaller sizes
or in the named cases in make test.

## Known issues

Each item is a missed target, a failing test kept as an expected failure,
or a weakness found and not yet fixed. Main is not a release.

- Latency at 128 points in the large build misses the target of 2 symbol
  periods when a symbol carries more than 96 data REs: at G = N/32 2.002
  with 112, 2.015 with 120 and 2.047 with 128 data REs on pilot-free rows
  (test_latency_sink_ready[large-7-pilots2], [large-7-pilots1] and
  [large-7-pilots0], and test_stream_symbol_latency[one-pilot-120] and
  [odd-free-128] at 2.021 and 2.051 over bursts with LB 1 to 4 and LA 1
  to 3, make test, expected failures). With 96 data REs it meets the
  target (1.949). mrx_map now reads a frame in 129 clocks and starts 5
  after the FFT hands it over, mrx_tfit reads the first cluster of a pair
  alone and counts a cluster once its streams are written, with the
  cluster word 16 clocks later, and mrx_eq and mrx_llr each lost two
  stages, which together took 26 to 33 clocks out. With two 256-QAM layers
  the LLR port carries two beats per data RE, and the equalizer takes two
  clocks per RE, so the last LLR still leaves about 2D + 50 clocks after
  the first H beat (interface datasheet, section 10.7.11). The small build
  meets it (1.521 at most).
- Latency after an FFT-size decrease misses the target, because the windows
  of the smaller frame wait for the one FFT shared across the antennas,
  which drains the backlog only by the guard samples of each symbol. From
  2048 to 128 points (G = N/4, LB 2, LA 1) the first 69 of 96 symbols are
  late in the large build (worst 15.19 symbol periods) and the first 11 in
  the small build (7.99), in test_size_decrease (make test, expected
  failure). From 4096 to 128 points at G = N/32 all 96 measured symbols are
  late (38.45 for the first, 35.86 for the 96th, in
  test_size_decrease_4096, make test-long, expected failure), and by the
  measured drain about 1,400 symbols would be. Less the wait for the FFT,
  every symbol leaves within 0.83 symbol periods (interface datasheet,
  section 10.4.6).
- The last symbols of a burst miss the latency target. An N_max burst
  with LA 6 (G = N/8, four pilots per cluster of 16, eight data symbols)
  followed by a 128-point frame left symbols 5, 6 and 7 at 2.19, 2.61 and
  3.04 symbol periods after the last sample of symbol n + LA, which past
  the burst lies in the 128-point frame, in the large build, and symbol 7
  at 2.11 in the small build (test_burst_end, make test-long, expected
  failure, measured before this release's latency changes and not rerun).
  The fit of every tail symbol needs the burst's last symbol on every
  antenna, which the shared FFT finishes about 4N clocks after the burst,
  and each tail symbol then takes 2D clocks of the LLR port with two
  256-QAM layers, or of the equalizer at two clocks per RE. In this case
  that bound already exceeds the target for the fourth to sixth tail
  symbols (interface datasheet, section 10.7.11), so no schedule can meet
  it there. The tail fits also run one after another, about 8,370 clocks
  apart against the 6,144 of the bound. At the worst allocation with LA 1
  the last symbol of a large-build burst takes 2.413 symbol periods at 256
  points, counted from its own last sample
  (test_worst_allocation_burst_end, make test, expected failure).
- The power target is missed in steady operation of continued sparse
  frames at 256 points and below: test_power_duty_continued (make test) is
  an expected failure in the large build at 128 points, G = N/32 (MAP 22.5,
  LS 28.2, TFIT 40.1, FFIT 17.2 %) and 256 points (TFIT 19.0 %), and in
  the small build at 128 points (TFIT 19.6 %). 512 points meets in both
  builds. The enabled cycles left are nearly all a fixed cost per antenna
  job and per symbol, mainly the finisher and residual drain of mrx_tfit
  (about 20 cycles per antenna job) and the pipelines of mrx_map and
  mrx_ls (interface datasheet, sections 10.5.11, 10.6.7 and 10.7.9), so
  the target at these sizes needs the antenna jobs of a symbol to share
  one drain, which was not attempted after the two rounds of changes that
  brought 512 points within it.
- The CPE of a data symbol is chosen at the highest antenna's t-th beat
  (t pilots per cluster of the row) and never from its whole fit unless
  it has to wait (interface datasheet, section 10.6.4). Two reviews of the
  rule, by floating-point Monte Carlo runs and not by simulation of the
  design, left the cases below open (design review, FR-06 to FR-08).
  Where the lower antennas pass P_L >= 8 * E_L with little signal (about
  7 to 10 dB over a few pilots) and the highest antenna's first cluster is
  weak, every antenna takes part and the CPE carries the angle noise of
  those pilots: 3.3 degrees rms and 24 % of 256-QAM symbols past the
  decision angle in the small build at 128 points with nine pilots, while
  the highest antenna alone would decode them. The three-term edge windows
  of PERIOD 3 and 4 give the own pilot a weight of 13/14 or 25/26, above
  the 8/9 that the first test rejects, so noise lower antennas take part
  there. A CPE without the lower antennas waits for later clusters of the
  highest antenna until its sum is precise, and that wait holds the
  equalizer past the latency target at 128 and 256 points: when every
  antenna is below about 7 to 9 dB, when the symbol's own turn exceeds
  about 20 to 29 degrees, and for the highest antenna alone below about
  26 dB with four pilots per cluster or with fewer than four pilots. The
  fixed 1-degree turn limits of test_faded_turns_4096_edges and
  test_pilot_free_rows_faded_fixed_limit (make test, expected failures
  that pass on the current seeds) cannot be met by the few pilots of the
  highest antenna's first cluster. A pilot-free row has a zero CPE, so it
  keeps whatever phase turn the time fit does not follow. ML sums take
  every pilot of every antenna and leave after the highest antenna's frame
  has ended.
- ML smoothing (FIT_MODE 2): the noiseless EVM over every data RE is -24.4
  and -26.8 dB per layer in the large build and -30.3 dB in the small
  build (Q 4, K 12, roll-off 0.5, 512 points) against -40 dB, because the
  smoothing loses the channel near the allocation edges
  (test_ml_noiseless_evm_every_re, expected failure). In centre
  subcarriers it is -60.5 and -60.3 dB in the large build and -62.9 dB in
  the small build (test_ml_noiseless_evm, make test). The corrected taps reproduce a
  channel to -40 dB over a centred delay span of N/(6Q) samples at K = 2Q
  and 2N/(7Q) for the longer sets that firmware loads for Q up to 13
  (interface datasheet, section 10.8.6.1), far short of the
  (1 - roll-off) N/Q of the untruncated filter. Q of 14 to 16 keep K = 2Q,
  because 65 taps cannot give every branch five moments. At 2K + 1 = 5Q the
  five moments fix every tap, so those taps do not depend on the roll-off.
  The longer filter adds 16 multipliers to mrx_ffit, which has not been
  synthesized since. Hard decisions of the ML frame tests are checked
  where the floating-point receiver decides with at least 4 nats, because
  a bit of the last allocated RE can sit on the decision boundary.
- The ML burst-end counts of mrx_ffit hold for up to 132 symbols in flight,
  a bound that depends on the four-entry record queue of mrx_tfit. It is
  asserted, not proved. The held-sink case that reaches map drops of ML
  symbols (test_ml_burst_drops_held) starts its last burst 28 symbols
  after the others, so a burst that claims while both banks are still owned
  after map drops is not exercised at the top level.
- The small build's ML passes at 128 points end 11 clocks inside the
  2N + D bound. A pass that ends one write-back early is not caught by any
  test, because the residual capture always comes after the last
  write-back in the tested traffic.
- Sync tracking needs frames of at least two symbols and FRAME_OFFSET =
  -(G + SEQ_LEN - 1) for continued frames, and on SYNC_LOST with
  LOST_CONTINUE = 0 framing stops only at the frame end. At G = 4 a CP
  search over one symbol period misses the fractional offset by a quarter
  subcarrier or more in 37 % of acquisitions (test_guard_four_single, an
  expected failure of the model), which CP_SYMBOLS = 8 removes. With
  CP_SYMBOLS above 1 at most 256 candidates are evaluated per period, so at
  256 points and G = N/32 eight boundaries fall outside the window and an
  acquisition can miss and retry.
- test_antenna_selection allows the CP lane gate of a powered-down antenna
  two symbol periods to feed its last window to the FFT. The interface
  datasheet lets the gate run until the FFT has read that window but gives
  no bound, so the margin is the test's own.
- Antenna selection ranks by the SNR link of mrx_tfit, which is silent for
  windows with fewer than three pilots per stream. Such antennas keep their
  last SNR, or rank equal after reset.
- Report DMA: a third record of one kind is refused while the first is not
  committed, and a snapshot always reserves N/4 beats. DMA_DROPS counts the
  dropped records of every kind together, so firmware can account for every
  record but cannot tell the kind of a refused or abandoned record.
- Acquisition at 0 dB per antenna: the coarse offset spread is 1.6 to 1.7
  times the stated figure, and 4-bit quantization sets a floor near 0.1
  subcarrier at 4096 points (test_sync_sweep, model-rate cases).
- The design review's case of a whole-symbol drop found on the last antenna
  at a window's end is tested at the unit level only
  (cp:test_late_drop_last_antenna). From the ports it cannot be forced,
  because mrx_fe stalls every lane while one withholds tvalid.
- The bit-true chain has no model of cluster erasure by the present-stream
  mask. The top-level case of an erased frame (test_erased_frame) checks
  the erased packets against the interface datasheet (erase flag, zero
  LLRs, event counts) rather than against a model.
- Memories: the large build uses 222 macros (limit 250) in its
  whole-block netlist on 28eb54a. mrx_tfit's partial
  noise sums (41 kbit) are still a 1R1W array over 16 kbit (8 macros), its
  weights take 8 fakeram7_2048x39 where packing would need 5, and mrx_map's
  data RE buffer takes 64.
- Timing, unit synthesis at 491.52 MHz (make synth, large, sign-off
  datasheet, sections 2.2 and 4.1). The port budgets compose across a unit
  link (an output keeps 25 % of the period, an input 70 %, no hold credit).
  mrx_ffit now misses by 39.4 ps on the feed-through from rst_n to
  ffit_tfit_ready, whose AND gate synthesis placed behind a seven-buffer
  tree on rst_n, after the count delay line of the cluster-word lag was
  added; it met with +8.9 ps before. It is not mended: a reset taken
  through a local register for the unit's flops would leave rst_n with few
  loads, but it was not tried. mrx_tfit was not synthesized after its
  last two commits (a compare and a gate). Under the budgets the other
  units meet, all before placement with an ideal clock:
  mrx_fe (+239.9 ps) and mrx_eq (+171.9 ps) on 57c2c7f, mrx_map
  (+222.6 ps) on 1fb1ac1, mrx_ffit (+8.9 ps) on 1b90fc9, mrx_llr
  (+16.6 ps) on f50ae65, mrx_ctl on ab963b8, mrx_sync (+57.0 ps), mrx_cp
  (+9.8 ps) and mrx_fft (+18.0 ps) on ae5339b, mrx_tfit (+57.6 ps) on
  4229e43 with its registered history request, and mrx_ls (+83.7 ps) on
  500b397 with the one-hot lane selects of its history read. The
  registers that mrx_eq gained for this add two clocks to its latency.
  The one-bit wider ML CPE sums of mrx_ffit (1c7d537) were not
  synthesized. No CDC tool has been run on the clk to pclk crossing, which
  is bounded by one period of the capturing clock.
- mrx_fft's gate stays open while a finished frame waits for mrx_map.
- Whole-block synthesis (make synth TOP=mrx_top, sign-off datasheet,
  section 4.4) meets before placement in the large build on 28eb54a
  (+26.6 ps at WC, 491.52 MHz, 2,672,511 cells, 222 macros) and in the
  small build on 7c0e000 (+1,032.9 ps at WC, 245.76 MHz). The large run
  predates the CPE bounds and lane selects of mrx_ls, the registered
  history request of mrx_tfit and the leading-zero count of mrx_eq_solve,
  whose units meet on their own (section 4.1). The small build has not
  been synthesized as a whole since 7c0e000, before the gate-hold module
  and the registered wakes of mrx_map and the report DMA.
- The top-level checker turns every assertion off until both reset trees
  are flushed after time zero, and the unit checkers bound at the top rely
  on that hold-off rather than a reset-seen flag of their own.
- Layout (sign-off datasheet, section 4.2): one unit meets sign-off, mrx_fe
  with the reduced set on 707ab43 (every net routed, no router violation,
  WNS +350.4 / +494.1 ps and WHS +47.6 / +9.0 ps at WC / BC), with the port
  clock referenced to a flop of the unit's own tree after CTS but with the
  port budgets from before the composed split. The other units have no
  completed layout. A run of mrx_map with the full large set on ae5339b
  was stopped at 10 % of the first detailed-route iteration, where the
  router held 20.0 GB beside the test runs, and its global routing had
  left setup 661.4 ps short at the check counters of mrx_map_check (run 12
  of section 4.2). Its log puts those flops on the free-running branch of
  the clock, 3 buffers deep against 24 to 25 on the gated branch, so they
  were clocked about 1.7 ns before the port clock. Moving the check to the
  gated clock woke the gate after every reset (GATE_COUNT of MAP read 2
  with no traffic), so the check stays on the free-running branch. On a
  placement of 8ae329c, -balance_levels changed nothing, dropping
  -no_insertion_delay broke the clock gates, and a post-CTS step that
  delayed the free-running branch to the gated one (not on main) still
  left setup 381.5 ps and hold 568.7 ps short after the CTS repair, at
  the enable paths of the clock gates behind a gated tree of 1.75 ns and a
  gate that placement had cloned (sign-off datasheet, section 4.2). A run of mrx_cp with the reduced set on 15a69f9 was
  stopped at 40 % of the first detailed-route iteration, where the router
  held 18.0 GB, to keep memory for the test runs. A run of mrx_cp with
  the full large set on ac15798 passed CTS and global routing (setup met,
  hold -1.2 ps at 4 ends) and was stopped in the second detailed-route
  iteration at 21.5 GB with 1 GB of the machine left and 8,138 violations
  after the first (run 13), and the units above
  about 50,000 cells still exceed one run even with the reduced set
  (mrx_ls, mrx_eq, mrx_tfit, mrx_sync, mrx_ffit and mrx_llr). make pnr has
  therefore not run on the release's units as the requirements ask.
- make gls (sign-off datasheet, section 4.3): the reset check passes on
  the netlists of every unit, and the top-level check (end_to_end at 128
  points with the unit's netlist in mrx_top, every LLR against the
  bit-true model) passes with the netlists of mrx_map, mrx_cp, mrx_fe,
  mrx_ctl, mrx_llr, mrx_fft and mrx_ls. It has not completed for mrx_eq
  (stopped in Verilator's parse of the 244,326-cell netlist after 37
  minutes, short of memory) and has not been run for mrx_tfit, mrx_sync
  and mrx_ffit, so a top-level check of netlists above about 130,000 cells
  is still missing. The mrx_ffit reset check is on a netlist of 703c001
  that predates its current RTL, and the mrx_ls and mrx_tfit netlists
  predate the CPE decision and the registered history request. The check
  compares the output of mrx_fe with the front-end model within the
  CORDIC's 2 LSB rather than bit for bit, because the bit-true chain starts
  at the FFT window and takes its input from the fe link. It treats
  tfit_ffit_done, tfit_ffit_final and tfit_ffit_progress of mrx_tfit as
  payload of tfit_ffit_valid, although they have no valid. On an earlier
  netlist (703c001) two bits of tfit_ffit_done stayed unknown in the gate
  simulation, because that netlist reset them through a term of the form
  q AND NOT q.
- make formal: the window-FIFO exactly-once check of mrx_cp does not close
  without bound (an 8-step induction with the buffer-rate invariants did
  not finish), so it is bounded at depth 27 with one tracked bit and at 24
  with the full payload. Depth 27 covers one whole four-sample window of
  both lanes but not two, so the reuse of the lane buffers by a second
  window is not proved. Depth 36 would reach it, but each step past 20
  takes about twice as long as the one before (sign-off datasheet, section
  4.6).
  The ML bank check is bounded at 32.
- make mutants: M36 is killed only by test_ctl_sched_full[netlist], a run
  of the schedule-table bench on a Yosys netlist. Neither Icarus nor
  Verilator shows the out-of-range read in RTL, and eqy finds the row not
  equivalent.
- CI time: bash .ci/run on a clean clone of e425a86 took 83
  processor-minutes (10 min 39 s of wall time on 8 cores), so a two-core
  machine would need about 42 minutes, within the limit of 120. The Verilator models now
  leave every signal read-only to VPI except the inputs of the toplevel,
  which cut the top-level tests from 153 to 47 processor-minutes. With that
  access two things failed that pass with every signal writable. A
  leading-zero count instance (mrx_lzc) on an array register of
  mrx_eq_solve lagged its input by a clock in the model. Verilator 5.052
  forms the product of two 9- to 16-bit array elements in C++ int without
  a cast, and GCC folded later tests of a product of 2^31 or more on the
  strength of signed overflow being undefined, so the models are now
  compiled with -fwrapv (common:test_lzc_product). The other users of
  mrx_lzc gave the same outputs cycle by cycle with read-only and with
  writable access in their unit tests, and a scan of the generated C++
  found the pattern only in mrx_eq, but the scan matched plain operand
  names only. The gate checks of mrx_tfit
  fired at time zero in the large-build unit benches, before reset, so they
  now wait for the first reset, as the bridge checks of mrx_ctl already
  did.
