.. ============================================================================
.. test_plan.rst : verification plan of the receiver
.. ============================================================================

=====================
Malambo-RX Test Plan
=====================

1 Testbench
===========

The block is verified against one set of reference models written from the
interface datasheet and the requirements, never from the RTL. A transmitter
builds frames of the air interface, a channel model applies the test
profiles, and two receivers give the expected values: a floating-point model
of the algorithms and a bit-true model of the datasheet's arithmetic. The
top-level testbench drives mrx_top through its ports, with cocotb 2.1 on
Verilator, and compares what leaves the LLR port with the models. Unit
testbenches under dv/units check single units against the same arithmetic.

The table below lists the parts of the testbench.

============================== =====================================================
File                           Content
============================== =====================================================
dv/model/frame.py              frame, layout and schedule description
dv/model/tx.py                 Gray QAM, pilots, sync symbol, OFDM with prefix
dv/model/channel.py            tapped-delay profiles, Jakes fading, AWGN, offsets
dv/model/link.py               transmitter, channel and 16-bit quantizer in one call
dv/model/float_rx.py           floating-point receiver
dv/model/bittrue/              bit-true FFT, map, ls, tfit, ffit, eq and llr
dv/model/firmware.py           register and table contents, APB programming
dv/model/test_models.py        self-tests of the models
dv/model/test_bittrue.py       bit-true units against independent references
dv/model/test_firmware.py      table and register contents against numpy
dv/top/top_env.py              top-level environment, checks and runner
dv/top/test_top.py             top-level tests and their pytest entries
dv/top/test_top_stress.py      LLR-sink ready patterns against every reader
dv/top/test_top_ml_sizes.py    ML mode at 512 points
dv/top/test_top_size_change.py size decrease after a burst with LA = 6
dv/top/test_top_latency.py     latency at the worst allocation, after a size
                               decrease and at a burst end
dv/top/test_top_edges.py       ML bursts cut by a frame end, one active antenna,
                               acquisition at 128 points with G = N/32
dv/top/test_top_rules.py       RANK event and irq, PATTERN positions at or above
                               S, frames ending in a skip symbol
dv/top/test_top_cpe.py         CPE with the lower antennas faded, in the fitted
                               and ML modes and under antenna selection, the
                               choice of the CPE sums of the fitted mode and
                               the latency of pilot-free rows
dv/top/test_top_cpe_ml.py      ML CPE of every antenna with the lower antennas
                               faded
dv/top/test_top_ml_span.py     ML smoothing of a two-path channel across the
                               delay span of the loaded filter set
dv/ref/ref_rx.py               floating-point reference receiver (lstsq fits,
                               MMSE, max-log) written from the specification
dv/ref/stages.py               bit-true chain against the reference, stage by
                               stage
============================== =====================================================

1.1 Stimulus
------------

One coroutine per core clock drives every antenna stream, takes the LLR
port and samples the internal links that the checks need. It places exactly
one beat in every four clk cycles on each antenna, at a seeded random
position inside its slot, so the average rate is the specified one and the
spacing jitters by up to three cycles. The LLR sink takes beats on a seeded
random fraction of cycles (70 or 100 percent, 20 percent in the ML case) or
holds tready low for a set number of cycles. The report master is answered
by an AXI RAM only in tests that request reports. APB runs on pclk with a
period of 4 ns, which is asynchronous to the 2 ns clk. Every random choice
takes its seed from the build name through the runner, so every run repeats.

Frames start with a skip symbol whose useful part begins with the sync
sequence (random 4-bit I/Q values) and continues with random QPSK. The
receive samples are scaled to 12 dB of back-off from full scale and rounded
to 16 bits. A stream of several frames has them back to back, every frame
but the last with CONTINUE set. The tables of the second frame are written
before the acquisition, while neither bank is busy, and a later frame whose
tables equal those of the frame two before it writes only its registers.

1.2 Expected values
-------------------

Expected LLRs come from the bit-true chain run on the samples that the fe
link (datasheet section 5.1) delivers to framing, after the link has been
checked against the received samples and the NCO state. Hard decisions are
also compared with the transmitted bits, which needs no model of the
receiver at all. Channel estimates are read on the mrx_ffit to mrx_eq link
(section 5.9) and equalized symbols on the mrx_eq to mrx_llr link (section
10.9.5), both by hierarchical reference from the testbench without reading
the RTL. They are compared with the floating-point model and with the
channel the samples went through. The floating-point model is itself
checked against numpy.fft and numpy.linalg.lstsq. Every test has a cycle
watchdog, and the bound SystemVerilog checkers of dv/sva run in every
top-level simulation.

2 Channel profiles
==================

The two profiles are those of Table I of "A Channel Estimation Using Least
Square Fitting for OFDMA Downlink Partial Usage of Subchannels" (Section IV),
with the Doppler frequencies that the same section gives for them. The text
of that section labels the first row Pedestrian A and its figure captions
label it Pedestrian B. The model calls it pedestrian. Fractional delays are
applied by a windowed-sinc kernel of 17 taps, which adds a bulk delay of
eight samples. By default the sample rate is the FFT size times the
reference document's subcarrier spacing (10 MHz over 1024 points), so the
delay spread keeps its size relative to the symbol.

The table below lists the profiles.

=========== ==================================== ============================ =========
Profile     Power (dB)                           Delay (us)                   Doppler
=========== ==================================== ============================ =========
pedestrian  -3.9, -4.8, -8.8, -11.9, -11.7,      0, 0.2, 0.8, 1.2, 2.3, 3.7   25.56 Hz
            -27.8
vehicular_a -3.1, -4.1, -12.1, -13.1, -18.1,     0, 0.31, 0.71, 1.09, 1.73,   255.56 Hz
            -23.1                                2.51
flat        0                                    0                            none
=========== ==================================== ============================ =========

3 Features and acceptance
=========================

Status is one of: runs (the test runs and passes), xfail (the test runs and
fails for the reason given in section 10) and none (no test yet). Test names are pytest entries, with top for
dv/top/test_top.py, top_ml, top_dma, top_power, top_stress, top_ml_sizes,
top_size, top_edges, top_review, top_reset, top_cover, top_rules and
top_latency for dv/top/test_top_ml.py, test_top_dma.py, test_top_power.py,
test_top_stress.py, test_top_ml_sizes.py, test_top_size_change.py,
test_top_edges.py, test_top_review.py, test_top_reset.py,
test_top_cover.py, test_top_rules.py and test_top_latency.py,
models for dv/model/test_models.py, bittrue for dv/model/test_bittrue.py and
firmware for dv/model/test_firmware.py.

The table below lists the features of the requirements and the tests that
cover them.

==== ======================================== ==================================================== ========
ID   Feature or acceptance criterion          Test                                                 Status
==== ======================================== ==================================================== ========
F1   Chain end to end at 128, 256 and 512     top::test_end_to_end                                 runs
     points, both builds, LLRs equal to the
     bit-true model, hard decisions equal to
     the bits
F2   Gray QAM of the datasheet, unit power    models::test_gray_mapper_matches_reflected_code,     runs
                                              models::test_gray_mapper_power_and_neighbours
F3   FFT against numpy.fft                    bittrue::test_fft_matches_numpy                      runs
F4   Fits equal the least-squares solution    bittrue::test_time_fit_matches_lstsq                 runs
     within one LSB (time fit)
F5   Fits equal the least-squares solution    bittrue::test_frequency_fit_matches_lstsq            xfail
     within one LSB (frequency fit)
F6   Channel-estimate MSE of the fixed-point  bittrue::test_chain_channel_mse_within_0p3_db        runs
     chain within 0.3 dB of the float model,
     0 to 30 dB SNR (model of the arithmetic)
F7   Same, measured on the RTL                top::test_channel_mse                                runs
F8   Noiseless equalizer EVM at or below -40  models::test_noiseless_flat_recovers_bits_and_evm,   runs
     dB                                       bittrue::test_chain_noiseless_evm,
                                              top::test_noiseless_evm
F9   ML smoothing error against the true      models::test_ml_error_variance_matches_filter_energy runs
     channel within 0.5 dB of the filter-     firmware::test_ml_acceptance_bit_true (Q 2 to 16,
     energy prediction, M-symbol average      roll-off 0.25 to 1),
     divides it by M within 0.3 dB, 0 to 30   firmware::test_ml_taps_meet_the_branch_rules,
     dB (float and bit-true models)           firmware::test_ml_taps_reproduce_the_span
F10  ML smoothing in the RTL: error           top_ml::test_ml_error_variance (10 and 20 dB),       runs
     variance against the true channel and    top_ml::test_ml_averaging (0 and 30 dB, M = 1 as
     the prediction, 0 to 30 dB, and 1/M,     well), ffit::ml_error_variance (0, 10, 20, 30 dB),
     LLRs equal to the bit-true model         top_ml::test_ml_bittrue (128 and 512 points),
                                              top_ml_sizes::test_ml_size (512 points, M = 4)
F10a Noiseless equalizer EVM at or below -40  top_ml::test_ml_noiseless_evm                        runs
     dB in ML mode, centre subcarriers
F10b Same, over every data RE                 top_ml::test_ml_noiseless_evm_every_re               xfail
F11  Worked layout of the first reference     top::test_worked_layout,                             runs
     document, 10-symbol window, four streams bittrue::test_worked_layout_recovers_four_streams
     recovered
F12  Throughput at 4096 points, guard 1/8,    top::test_throughput                                 runs
     two 256-QAM layers, sink ready on 70%
F13  Latency within two symbol periods after  top::test_latency_sink_ready, top::test_throughput   runs
     the last sample of symbol n + LA
F13  Latency at 128 points with 112, 120 and  top::test_latency_sink_ready[large-7-pilots2],       xfail
     128 data REs, large build                [large-7-pilots1], [large-7-pilots0]
F13  Latency at 128 points with 112, 120 and  top::test_latency_sink_ready[small-7-pilots2],       runs
     128 data REs, small build                [small-7-pilots1], [small-7-pilots0]
F14  Power with 10% of clusters allocated     top_power::test_power_sparse_allocation              runs
     (512 and 4096 points)
F14a Power of continued sparse frames at 128, top_power::test_power_duty_continued                 xfail
     256 and 512 points, both builds
F15  Powered-down antennas get no enabled     top_power::test_antenna_powered_down,                runs
     cycle, one active antenna at full rate   top_power::test_antenna_selection,
                                              top_edges::test_one_antenna_active
F16  Reset of each domain alone, mid-traffic, top::test_core_reset_mid_traffic,                    runs
     access in the first cycle after it, and  top::test_apb_reset_mid_traffic,
     every LLR after it equal to the bit-true top_reset::test_core_reset_then_model,
     model                                    top_reset::test_apb_reset_then_model
F17  Backpressure on the LLR port             top::test_backpressure_random,                       runs
                                              top::test_backpressure_drop,
                                              top_stress::test_sink_pattern,
                                              top_stress::test_sink_pattern_ml
F18  Max-log LLR scaled by SINR, 8-bit        bittrue::test_demapper_matches_maxlog,               runs
     saturation                               bittrue::test_chain_llrs_follow_float_model
F19  Jakes fading bounded by the Doppler      models::test_jakes_spectrum_is_bounded_by_doppler,   runs
     frequency, profile taps as listed        models::test_profile_matches_table,
                                              models::test_profile_impulse_response
F20  Report DMA: every record kind against    top_dma::test_dma_every_record, test_dma_ring_wrap,  runs
     the models, ring wrap and full, 4 KB     test_dma_ring_full, test_dma_crosses_4k,
     crossing, write error, reset mid-burst   test_dma_write_error, test_dma_reset_mid_burst
F21  Sync tracking: drift with steps, offset  top_power::test_tracking_drift,                      runs
     near half a subcarrier at 2048 points,   top_power::test_tracking_half_subcarrier,
     sync loss                                top_power::test_sync_lost
F22  AGC steps at frame boundaries within     top_power::test_agc_power_step,                      runs
     its limits, none while disabled          top_cover::test_guard_sweep
F23  ML review cases: back-to-back bursts,    top_ml::test_ml_back_to_back,                        runs
     first data symbol at G = N/32, taps at   top_ml::test_ml_first_data_symbol,
     their limits and refused, no free bank,  top_ml::test_ml_taps_limits, test_ml_taps_refused,
     bursts cut by a frame end                top_ml::test_ml_no_free_bank,
                                              top_edges::test_ml_cut_by_frame_end
F24  Acquisition and framing at 128 points,   top_edges::test_acquisition_guard32                  runs
     G = N/32, end to end
F25  Report DMA streams full bursts at one    dma::test_stream_rate                                runs
     W beat per clock
F26  Single-port pilot history, stream        ls_hist::test_ls_hist, tfit::test_tfit_hist,         runs
     buffer and ML RAM under concurrent       tfit::stream_reads_during_fit, tfit::queue_deep,
     reads and writes, 256-entry queues       ffit::ml_shared_port_pass, ml_shared_port_read
F27  EVENT_COUNT[RANK] equal to the model's   top_rules::test_rank_event                           runs
     rank-deficient REs, no counter growth
     while idle, RANK cleared by a write of
     one, irq from EVENT_STATUS AND
     EVENT_MASK
F28  PATTERN types at positions S to 31       top_rules::test_pattern_unvisited                    runs
     change no LLR, packet record or event
     (FIT_MODE 0 and 1)
F29  A burst without BURST_END before the     top_rules::test_skip_tail,                           runs
     closing skip symbol of a frame: every    top_rules::test_skip_tail_continued
     LLR within the latency target, INFLIGHT
     back to zero (FIT_MODE 0)
F30  The same after an ML burst (FIT_MODE 2)  top_rules::test_skip_tail_ml                         runs
F31  Latency at the worst allocation, 256 to  top_latency::test_worst_allocation                   runs
     4096 points, G = N/32, both builds
F32  Latency after an FFT-size decrease under top_latency::test_size_decrease,                     xfail
     traffic (2048 and 4096 to 128 points)    top_latency::test_size_decrease_4096
F33  Latency at a burst end, counted from     top_latency::test_burst_end,                         xfail
     the burst's last symbol (an N_max burst  top_latency::test_worst_allocation_burst_end
     with LA 6 followed by a 128-point frame,
     and 256 points at the worst allocation)
F34  CPE with every antenna below the highest top_cpe::test_faded_lower_antennas,                  runs
     40 dB down: CPE angle equal to the       top_cpe::test_faded_probe,
     model's, no bit error, equalized symbols top_cpe::test_faded_lower_antennas_ml
     within 4 standard deviations of the CPE
     angle noise of the pilots summed (3
     degrees for ML) of the sent points
     (fitted, probe and ML symbols)
F35  ML smoothing of two paths N/(4Q) apart,  top_ml_span::test_ml_span                            runs
     centred by RAMP, within -40 dB of the
     true channel in centre subcarriers, on
     the snapshot and on the ffit_eq link
F36  Choice of the CPE sums (10.6.4: every    top_cpe::test_notched_highest_antenna,               runs
     antenna, the highest antenna alone until top_cpe::test_faded_turns_4096,
     its sum is precise, or zero): a notch on top_cpe::test_low_snr_one_burst,
     the highest antenna's first cluster, a   top_cpe::test_low_snr_new_burst,
     per-symbol turn at 4096 points, low SNR  top_cpe::test_low_snr_mask_change
     over a burst, a new burst and an
     ANT_MASK change; the same choice in the
     bit-true model and the float and
     reference receivers, LLRs equal to the
     model, errors and turns against the
     float receiver
F37  CPE at the edges of a burst on faded     top_cpe::test_faded_turns_4096_edges                 xfail
     antennas, turned back within 1 degree,
     which a few pilots of the highest
     antenna meet only by chance
F38  ML CPE of every antenna with the lower   top_cpe_ml::test_ml_cpe_faded_edge,                  runs
     antennas faded: centre EVM at or below   top_cpe_ml::test_ml_cpe_rotation,
     -40 dB with the first pilot at the       top_cpe_ml::test_ml_cpe_faded_sums_large,
     allocation edge, no bit error where the  top_cpe_ml::test_ml_cpe_model_against_float
     float receiver is sure
F39  CPE after pilot-free rows with the lower top_cpe::test_pilot_free_rows_faded,                 runs,
     antennas faded: LLRs equal to the model, top_cpe::test_pilot_free_rows_faded_fixed_limit      xfail
     turns against the float receiver (both
     builds), and turns within 1 degree,
     which a few pilots of the highest
     antenna meet only by chance
F40  Latency of a burst's first symbol at 10  top_cpe::test_late_first_symbol_latency              runs
     dB, every antenna taking part (128
     points, LA 4, large build)
F41  Latency of pilot-free rows, whose CPE is top_cpe::test_pilot_free_rows_latency                runs
     formed at the first beat (128 points, G
     = N/32, large build)
F42  Latency of every data symbol from the    top_latency::test_stream_symbol_latency              runs,
     last sample of the (n + LA)-th stream    [fit1-224], [snr12-96],                              runs,
     symbol over three bursts with LB and LA  [one-pilot-120], [odd-free-128]                      xfail
     from the seed and a continued skip
     frame, LLRs against the bit-true model:
     FIT_MODE 1 at 256 points, 12 dB, one
     pilot per row with 120 data REs, pilot-
     free odd rows
==== ======================================== ==================================================== ========

The cases of F27 to F30 run at 128 points in both builds and take their
expected values from the bit-true chain.

The system tests measure the targets as follows.

* test_throughput runs the large build at 4096 points and guard N/8 with
  every subcarrier allocated (256 clusters of 16), two 256-QAM layers and
  the sink ready on a random 70 % of cycles. The slot has 2 * LA + 4 data
  symbols with LA = 0, the smallest slot that definition allows. It checks
  that no input stall, window drop or map drop is counted, that every LLR
  equals the bit-true model, and reports the latency of every symbol.
* test_latency_sink_ready runs one FFT size per entry (128 to 4096 points in
  the large build, 128, 512 and 2048 in the small) with four frames back to
  back at guards N/4, N/8, N/16 and N/32, every cluster allocated, LA = 1
  and the sink always ready. It measures the last LLR of symbol n against
  the accept time of the last sample of symbol period n + LA, in symbol
  periods of the frame, against the requirements' 2. The entries ending in pilots1
  and pilots2 run 128 points with one or two pilots per 16-subcarrier
  cluster and row (PERIOD 2, layers on alternate rows), which leaves 120 or
  112 data REs per symbol. The entries ending in pilots0 put the pilots on
  the even rows only, so the odd symbols carry 128 data REs.
* test_channel_mse receives four users back to back at 30, 20, 10 and 0 dB,
  each through its own channel of one profile with Jakes fading, a
  frequency offset of 0.3 subcarrier and a timing offset of three samples,
  at 128 points. The channel estimate of every data RE on the mrx_ffit link
  and the float model's estimate from the same fe samples are each compared
  with the channel the samples went through (the mean tap gains over the
  window, with the offset and NCO rotation over the window). The MSE of the
  design must be within 0.3 dB of the float model's at every SNR. The test
  also reports the distance between the two estimates, which the line fit's
  model error does not mask.
* test_noiseless_evm receives a noiseless static flat channel at 128 points
  and compares the equalized symbols on the mrx_eq link with the sent points.
* test_worst_allocation receives one frame of one size at G = N/32 with the
  most data REs per symbol that the capacity rules allow: every subcarrier
  in 32-subcarrier clusters with one pilot per row (layer 0 on even rows,
  layer 1 or layer 0 again on odd rows), so N - N/32 data REs, 256-QAM on
  every layer, LB 4, LA 1 and the sink always ready. It also reports the
  last symbol of the burst counted from its own last sample, which
  test_worst_allocation_burst_end asserts at 256 points in the large build.
  test_size_decrease follows a continued frame of 2048 points (G = N/8,
  three data symbols, four clusters of 16) with a 128-point frame of 96
  data symbols at G = N/4, LB 2 and LA 1, and test_size_decrease_4096 does
  the same from 4096 points with the small frame at G = N/32. Both report,
  from the mrx_cp to mrx_fft link, how long each small symbol's last window
  waited for the FFT after its last sample. test_burst_end receives a
  frame of N_max points (G = N/8, every cluster of 16 with four pilots per
  row, LB 7, LA 6, eight 256-QAM data symbols ending the burst) continued
  by a 128-point frame at G = N/32 with the same LB and LA. At a burst end
  the fit has no lookahead symbol past the burst, so this case counts the
  last LA symbols of each burst from the last sample of the burst's last
  symbol. Every case checks every LLR against the bit-true model and
  asserts two symbol periods for every symbol.

The two reset cases of F16 that check LLRs run at 128 points in both
builds. test_core_reset_then_model holds rst_n low for 20 cycles while the
LLRs of a frame leave and then acquires a fresh frame.
test_apb_reset_then_model pulses presetn twice while a frame is received,
after an odd and after an even number of transfers. Both read ID right after
every reset and compare every LLR of the checked frame with the bit-true
model.

4 Corner cases
==============

The table below lists the corner cases of the requirements.

==== ======================================== ==================================================== ========
ID   Corner case                              Test                                                 Status
==== ======================================== ==================================================== ========
C1   Frequency offset near half a subcarrier  top::test_frequency_offset_half_subcarrier           runs
C2   Window step across the prefix boundary   top_power::test_tracking_drift,                      runs
     mid-burst                                sync_track unit cases
C3   One allocated cluster at the band edge   top::test_band_edge_cluster                          runs
C4   FFT-size and pattern change between      top::test_size_and_pattern_change,                   runs
     frames under traffic                     top::test_fft_size_decrease
C5   Rank-deficient channel                   top::test_rank_deficient_channel,                    runs
                                              bittrue::test_rank_deficient_channel_gives_zero
C6   Burst shorter than the fit window        top::test_short_bursts_noise,                        runs
                                              top::test_lookahead_zero_short_bursts
==== ======================================== ==================================================== ========

test_band_edge_cluster allocates only the last of the clusters that cover
the band, so its last subcarrier is N - 1. test_size_and_pattern_change
follows a 256-point frame with a 128-point frame of another cluster size,
pattern and period, and test_short_bursts_noise runs bursts of two, three
and four symbols, after one of five, against a window of seven. All three
check every LLR against the bit-true model, in both builds.

5 Design review findings
========================

The table below lists the tests for the findings of the design review.

====== ========================================== ========================================== ========
ID     Case to cover                              Test                                       Status
====== ========================================== ========================================== ========
DR-01  Bursts ending before skip symbols, every   top::test_bursts_before_skip               runs
       tail symbol delivered
DR-02  Back-to-back bursts of two users with      top::test_two_users_back_to_back           runs
       different channels and per-symbol phase
DR-03  Two ML bursts back to back                 top_ml::test_ml_back_to_back               runs
DR-04  presetn alone and rst_n alone after odd    top::test_core_reset_mid_traffic,          runs
       and even transfer counts (parity is        top::test_apb_reset_mid_traffic
       controlled for presetn only)
DR-05  Offsets of k + 0.5 +- 0.05 subcarriers     top::test_frequency_offset_half_subcarrier runs
       (256 points only)
DR-06  Frame starts forced between writes, with   top::test_commit_frame_start               runs
       and without commit
DR-07  Acquisition with non-default N and G       top::test_end_to_end at 128 and 512        runs
DR-08  Worked layout with LA = 0, bursts of one   top::test_lookahead_zero_short_bursts      runs
       to four symbols
DR-09  Sink held back until symbols drop          top::test_backpressure_drop                runs
DR-10  4096 to 128 and back at G = N/32           top::test_size_sequence_guard32            runs
DR-11  ML burst at 128 points, G = N/32           top_ml::test_ml_first_data_symbol          runs
DR-12  Residual from the same pass, 0 to 30 dB    bittrue::test_time_fit_residual_precision  runs
DR-13  Latency at every size and guard            top::test_latency_sink_ready,              runs
                                                  top::test_throughput
DR-14  Rank-deficient channel, floor at minimum   top::test_rank_deficient_channel           runs
DR-15  Bursts of two to four symbols at a known   top::test_short_bursts_noise               runs
       SNR, noise estimate within tolerance
DR-16  LA decrease with and without skip symbols  top::test_lookahead_decrease               runs
CR-03  Whole-symbol drop found on the last        cp::test_late_drop_last_antenna            runs,
       antenna in the last samples of a window                                               unit
                                                                                             only
CR-04  Latency at 128 points, large build, with   top::test_latency_sink_ready[large-7]      runs
       the CPE left where it is
====== ========================================== ========================================== ========

The new review cases are run as follows.

* test_commit_frame_start receives three frames. Frame 2's set is written
  and committed while frame 1 runs, and a further shadow write is refused
  before frame 2 starts. Frame 3 starts after the first of two writes of a
  set that is never committed. The active registers are read back, and
  every LLR of frame 2 and frame 3 equals the bit-true model of frame 2's
  set, so each frame ran entirely on one set.
* test_backpressure_drop holds tready low for 24 symbol periods from the
  first LLR (128 points, large build, a burst of 40 symbols), or for 14
  periods at 2048 points in the small build (a burst of 18). It checks that
  MAP_DROP counts exactly the symbols without LLRs, that every delivered
  symbol is whole, and that every delivered LLR equals the bit-true model
  run with the same symbols dropped, which ends and restarts the fit
  segment. At 128 points the pilot history (15 slots) runs out first; at
  2048 points in the small build the data RE buffer does.
* test_short_bursts_noise uses a layout with a pilot of every stream in
  every symbol, at 20 dB, and reads the noise estimate of every cluster on
  the mrx_ffit link. Where the streams have three or more window pilots it
  must be within 1 % (datasheet section 10.7.4) of the mean over streams
  and antennas of the numpy.linalg.lstsq residual divided by n - 2, times
  the squared boost. Elsewhere, as in every symbol of a two-symbol burst, it
  must equal the cluster's last such estimate (section 10.7.4 as amended).
  The mean estimate of every burst must be within 1.5 dB of the true noise
  power. The datasheet states no tolerance against the noise power, so the
  test plan sets this one: a cluster estimate from four streams on two
  antennas with one degree of freedom each spreads by about 35 %, the mean
  over six clusters by about 15 %, and 1.5 dB is near three standard
  deviations of it.
* test_lookahead_decrease lowers LA from 3 to 1 between two frames, with two
  leading skip symbols (the frame starts and its LLRs equal the model) and
  with one (REJECT is raised and no LLR of the frame leaves).

6 Second review cases
=====================

The table below lists the directed tests for the cases of the second review.

==== ============================================ ========================================== ========
ID   Case                                         Test                                       Status
==== ============================================ ========================================== ========
SR1  4096 to 128 points with LA = 6 right after   top::test_fft_size_decrease                runs
     a burst end drops no symbol over the next
     100 symbols
SR2  A dropped symbol in an ML burst neither      top_ml::test_ml_burst_drops,               runs
     stalls the receiver nor leaks a bank         top::test_ml_burst_with_drop
SR3  Every clock-gate enable is forced on during  top::test_gates_open_in_reset              runs
     reset, so powered-down lanes reset
SR4  Timing step after the preamble of an ML      top_ml::test_ml_timing_step                runs
     burst, no ramp removed by mrx_map
SR5  Integer offset is the cross-correlator's     top::test_frequency_offset_half_subcarrier runs
     estimate rounded directly
SR6  One-cycle core reset during a pending APB    top::test_one_cycle_core_reset_during_apb  runs
     access withdraws it, it is served after the
     reset without PSLVERR, next access works
==== ============================================ ========================================== ========

7 Amended FFT output buffer review
==================================

The table below lists the top-level tests for the review of the amended FFT
output buffer.

===== =========================================== ========================================== ========
ID    Case                                        Test                                       Status
===== =========================================== ========================================== ========
AR-01 mrx_map at its largest per-frame overhead   top::test_map_overhead                     runs
      at 128 points and G = N/32, every LLR
      equal to the model
AR-02 A core reset with every unit idle, then     top::test_idle_core_reset                  runs
      traffic, every LLR equal to the model
AR-03 4096 to 128 and 4096 to 2048 under traffic  top::test_size_decrease_traffic (2048),    runs,
      with no dropped sample                      top::test_size_sequence_guard32 (128),     runs,
                                                  top::test_fft_size_decrease_2048,          runs,
                                                  top_size::test_size_decrease_tail          runs
AR-04 Random backpressure behind every RAM reader top_stress::test_sink_pattern,             runs
      (the LLR sink's ready toggling, held low    top_stress::test_sink_pattern_ml, the
      and released, random 10 % and 90 %), every  unit cases issued_reads_complete (llr),
      LLR equal to the model, drops whole         read_backpressure (eq) and
                                                  ml_read_backpressure (ffit)
===== =========================================== ========================================== ========

test_map_overhead allocates every subcarrier of a 128-point symbol in
8-subcarrier clusters with two pilots per row and four streams, the most
the capacity rules allow, at G = N/32 with all antennas, and also checks
that the FFT reports no dropped output write. test_idle_core_reset first
receives a one-symbol frame on a single antenna, so every slot pointer has
moved by one frame, checks that no gate from mrx_fft to mrx_llr is enabled
over a symbol period, pulses rst_n alone, and then receives a frame on every
antenna.

test_sink_pattern drives the LLR sink's ready from the first beat with one
of four patterns (toggling every cycle, low for six symbol periods then high
for three, random 10 % and random 90 %) at 128 and 256 points in both
builds, and test_sink_pattern_ml does the same at 128 points with three ML
bursts and 256-QAM data. Each checks that every delivered symbol is whole
and in order, that the missing symbols are exactly the drop markers on the
mrx_map to mrx_ls link and their count equals MAP_DROP, that CP_DROP,
ML_DROP and the stall counters stay zero, that the mrx_llr beat counter
equals the beats taken, and that every H, X, SINR word and LLR equals the
bit-true model run with the same drops. At 10 % ready the large build drops
symbols and the small build does not. test_size_decrease_tail receives 8
symbols of 4096 points with LA = 6 and then 12 of 2048 points, and checks
that every window reaches the FFT exactly once with N samples, that every
antenna frame is admitted by mrx_map exactly once, the drop and stall
counters, and every LLR of both sizes against the bit-true model.

8 Reset tree and closure review
===============================

The table below lists the tests for the review of the reset tree, the
gate-enable rule and the closure changes, and for the report DMA,
acquisition and short-reset cases that go with them. The GATE rows are unit
cases of the registered gate enables, and the RST rows unit cases of short
core resets.

===== =========================================== ============================================ ========
ID    Case                                        Test                                         Status
===== =========================================== ============================================ ========
CR-01 One-cycle rst_n while the DMA holds AWVALID top_review::test_dma_reset_held_address      runs
      against AWREADY low, then traffic
CR-01 An access in the first cycle after rst_n    top_review::test_first_access_after_reset    runs
      (16 cycles and one cycle) and after presetn
CR-02 mrx_ffit asleep with a record taken and its no top-level case                            none
      fit not done
CR-03 The last antenna withholds tvalid in the    top_review::test_window_end_withheld         runs
      last samples of a window
CR-05 ML at 128 points, G = N/32, M = 1, both     top_ml::test_ml_first_data_symbol            runs
      layers' preambles adjacent, both builds
DMA   Write error: every requested record         top_review::test_dma_error_accounting        runs
      committed whole or counted in DMA_DROPS
DMA   SINR records of one-RE clusters against a   top_review::test_dma_sinr_cut                runs
      held W channel
SYNC  Acquisition at 128 points, G = N/32, 10 dB, top_review::test_acquisition_accumulated     runs
      1.48 subcarriers, CP_SYMBOLS = 3 over three
      of five beacon copies
SR2   Map drop of an ML preamble and of a         top_ml::test_ml_burst_drops_held             runs
      burst's last data symbol
COV   Linear fallback, pattern periods 3 and 4,   top_review::test_fit_mode_sweep              runs
      LA = 4 and 6, at 128 points
COV   FFT output clipped, CLIP equal to the       top_review::test_clipped_output              runs
      bit-true count
GATE  A frame held at the mrx_fft output by       fft::test_take_after_idle                    runs
      mrx_map's ready after the pipeline drains
      keeps the gate open, is taken late and
      matches the model, and the gate then closes
GATE  mrx_eq stops mid-cluster with the sink      llr::idle_mid_cluster                        runs
      stalled, mrx_llr drains and closes its
      gate, and the rest of the cluster arrives
      at the closed gate, every LLR equal to the
      model
GATE  eq_dma_sinr_pending equals in every cycle   eq::sinr_report_wake                         runs
      the flag counted from the port handshakes,
      with markers and plain symbols mixed in,
      every beat equal to the model
GATE  Eight short SINR-report symbols held in     eq::sinr_reports_fill_queue                  runs
      mrx_eq by a stalled sink, the most that its
      descriptor queue admits, with the flag high
      throughout and every beat equal to the
      model
GATE  Rank-deficient REs taken by a ready         eq::rank_event_bypass                        runs
      mrx_llr as they leave the pipeline, each
      followed by an idle gate, then 5,000 idle
      clocks. RANK is high for one clock per
      rank-deficient RE of the model
GATE  The enable and the gated edges of           common::gate_hold_enable                     runs
      mrx_clock_gate_hold equal a model of the
      held wake cycle by cycle, with random
      resets
GATE  Each first beat of a DMA record offered     dma::test_gate_wake                          runs
      after a long idle time with a slow ready,
      most of them at a closed gate, every
      record whole and no drop counted
GATE  Table requests, frames, data RE reads and   map::map_tables_while_idle                   runs
      slot releases wake mrx_map, another unit's
      table request is not answered, beats, RE
      buffer and admission equal to the model
GATE  Every input link wakes mrx_ls, ML beats     ls::ls_links_wake_idle_unit,                 runs
      leave a fixed delay after they arrive,      ls_read_wakes_idle_unit,
      history reads open the gate in the next     ls_cpe_held_for_equalizer
      cycle, a CPE not taken holds the gate open
      and leaves once, notices, beats, reads and
      CPEs equal to the model
GATE  Notices, frames, table requests and the     tfit::reads_wake_idle_unit,                  runs
      reads and frees of mrx_ffit wake mrx_tfit,  record_offer_registered
      the gate closes while mrx_ffit waits to
      read the last slot, records are offered
      from a flop and match the model
GATE  Table requests, records, progress strobes   ffit::links_wake_idle_unit,                  runs
      and ML beats wake mrx_ffit, a record is     record_wakes_idle_unit,
      taken in its first cycle, ML passes hold    ml_pass_with_link_idle
      the gate open with every link idle, beats
      equal to the model
RST   RF_GAIN writes posted 5 to 10 clk cycles    top_reset::test_apb_write_at_core_reset      runs
      before an rst_n of one or two cycles, pclk
      at 4.3, 7.7 and 10.1 ns
RST   Every unit status word after power-up from  top_reset::test_status_after_power_up        runs
      random initial state, both builds
RST   LANES after rst_n of one to four cycles     top_reset::test_lanes_after_short_reset      runs
      with antenna 1 powered down, both builds
RST   A write posted 0 to 11 clk cycles before a  ctl::test_write_meets_short_core_reset,      runs
      core reset of one or two cycles completes   test_ctl_short_reset_pclk
      without PSLVERR, and some are performed
      after the reset, at pclk 10.07, 1.13, 5.3,
      7.7 and 20 ns
RST   Two one-cycle core resets, the second at    ctl::test_second_reset_during_echo,          runs
      every clk offset from the clear of the      test_ctl_reset_exchange_pclk
      first indication until the core sees the
      echo low (one and two cycles), with a
      RF_GAIN write posted at the clear: PSLVERR
      leaves RF_GAIN at its reset value, a write
      without it is performed, no PSLVERR at pclk
      20, 10.07, 5.3 and 1 ns
RST   A RF_GAIN write with its setup phase at     ctl::test_first_access_after_short_reset,    runs
      every clk offset of the first three pclk    test_ctl_reset_exchange_pclk
      cycles after a core reset of one or two
      cycles is performed without PSLVERR, at
      pclk 20, 10.07, 5.3 and 1 ns
RST   Resets of one to four cycles with DC        fe::short_reset_power_state                  runs
      removal running and an antenna powered
      down: fe status words zero and every
      antenna running in the first cycle after,
      first samples at index 0 equal to the model
RST   Every sync status word zero in the first    sync_track::status_cleared_by_reset          runs
      cycle after the power-up reset and after a
      one-cycle reset that follows an
      acquisition and tracked frames
FIT   PATTERN positions at or above S hold random tfit::pattern_above_cluster,                 runs
      types in every row, pilots included, and    ffit::pattern_above_cluster
      the streams, values, noise, beats and
      channel follow the positions below S (S =
      16 in FIT_MODE 0 and 1, S = 8 on the same
      bank, S = 14 in mrx_ffit)
FIT   Frames whose last data symbol has no        cp::test_open_burst_end,                     runs
      BURST_END and whose last symbols are skips: test_open_burst_end_queue_full
      the first skip sends one burst-end marker
      within a symbol period, with no CP_DROP,
      and a skip after a closed burst sends none
FIT   An open burst of 68 data symbols meets a    cp::test_open_burst_end_queue_63_one_skip,   runs
      queue held at 63 or 64 entries with one or  test_open_burst_end_queue_64_one_skip,
      two closing skips, and a FIT_MODE 2 frame   test_open_burst_end_queue_63_two_skips,
      with one skip is followed by a FIT_MODE 0   test_open_burst_end_queue_64_two_skips,
      frame that starts with a skip: one marker   test_open_burst_end_fit_mode_change
      with its own frame's descriptor leaves
      between the burst and the next one, and the
      queue is never full while a burst is open
FIT   The burst-end marker clips the windows of   tfit::burst_end_marker                       runs
      a burst without BURST_END (LB = 2, LA = 1
      and 3), and its fits end before the next
      frame arrives
FIT   The burst-end marker ends an ML burst on    ffit::ml_burst_end_marker                    runs
      the ML link and releases its bank, which a
      later burst claims without ML_DROP
===== =========================================== ============================================ ========

The three RST cases fail on the present RTL and are not marked as
expected failures. test_apb_write_at_core_reset posts 192 writes per run,
each at a clk edge and driven from the next pclk edge, so the setup phase
is sampled one to two pclk cycles after the post. RF_GAIN is read 12 clk
cycles after the transfer and the reset have both ended. A write that ends
with PSLVERR must leave RF_GAIN at 0. A write that ends without PSLVERR
before rst_n falls must also read 0, because the reset clears it. One that
ends without PSLVERR later must read the written value, except within three
pclk cycles and half a clk cycle of the fall, where an acknowledge raised
before the reset can still be crossing and either value is accepted. At
least one write of the run must end with PSLVERR. In the large build 11 of
the 192 writes at 7.7 ns and 104 at 10.1 ns end with PSLVERR and read the
written value, and 106 at 10.1 ns in the small build, while the 4.3 ns run
passes.

test_status_after_power_up reads words 0 to 15 of every unit and words 0
to 5 of mrx_cp, and expects zero everywhere but LANES (0xF0F, or 0x303 in
the small build). DC words of mrx_fe (words 5 to 7 in the large build, 4
and 5 in the small build) and words 1 to 6, 8, 9 and 12 of mrx_sync read
their power-up values.
test_lanes_after_short_reset powers antenna 1 down through ANT_ACTIVE while
noise samples flow on every antenna, waits for APPLIED to follow, and reads
LANES and ANT_STATUS right after the reset. After the one-cycle reset LANES
shows antenna 1 as joining (0xF2D, or 0x321 in the small build).

In the map, tfit and ffit cases, every input that enables the gate must
arrive at least once after a cycle with the gate closed, and the gate must
be open in every cycle in which such an input is high. The ls case sends
each link after the gate has been closed for 30 cycles.

test_dma_reset_held_address stops AWREADY until the report DMA has held
AWVALID for eight cycles and pulses rst_n for one clk cycle. Every output
under the core quiet reset must be at its reset value from the cycle rst_n
falls through the third cycle after its release, tready must be high on
every antenna in the first normal cycle, and BREADY must be low in that
cycle and high in the next, as the reset tree of the interface datasheet
(section 2.3) gives. AWREADY is released with rst_n, and no AW or W
handshake may follow before firmware enables the DMA again, so the
abandoned burst is never completed. A later frame's records are read back
against the model, and every W burst must end with WLAST on the beat its AW
length gives. test_first_access_after_reset drives the APB transfer by
hand, so that its setup phase falls in the first pclk cycle after the reset
ends, and offers a beat on the last antenna from the release on. tready must
rise exactly in the first normal cycle, three clk cycles after the release
(TREADY_RELEASE_CYCLES). The read must return ID without PSLVERR, with wait
states allowed, because the testbench's pclk period is more than half the
clk period. The expected PSLVERR is derived from the two clock periods by
the datasheet's rule.

A whole-symbol drop on the last antenna at the end of a window cannot be
forced from the ports under the datasheet's drop rules. mrx_fe emits a
sample period only once every running lane holds its sample, so a withheld
tvalid stalls every antenna instead of leaving a sample missing, and the
window FIFO is sized so that it does not overflow at the rated input. test_window_end_withheld
therefore checks the datasheet's outcome of the port stimulus: with tvalid
of the last antenna held low for 400 clocks 0, 1 or 3 samples before the end
of a data symbol's window, no symbol is dropped, another antenna stalls, and
every LLR equals the bit-true model.

test_dma_error_accounting fails a payload burst while records of every kind
are in flight. Once the error has been cleared and STOPPED reads 0, every
record in the ring without DROPPED must equal the model, and those records
plus the growth of DMA_DROPS must equal the records that the model requests.
The one drop counter is shared by the three kinds, so the test accounts for
the records as a whole and not per kind. test_dma_sinr_cut holds WREADY low
while symbols of 8-subcarrier clusters with one data RE each ask for SINR
records, and releases it once DMA_DROPS moves. Every SINR record in the ring
must equal the model or carry DROPPED with COUNT zero, and DMA_DROPS must
equal the cut and refused records. test_acquisition_accumulated sets
CP_SYMBOLS to 3 through the firmware model and raises CP_METRIC_SHIFT by
two. The stream carries five beacon copies, so the XC window after the
accumulated CP search still holds the whole sequence of a later copy, and
the XC window start includes the (L - 1)(N + G) term. The input is held
before the beacon until the search is armed, so that CP_WINDOW can stay at
N + G candidates and still cover the end of the first copy.

test_ml_burst_drops_held receives 24 ML bursts of seven symbols back to
back at 128 points and holds the sink until MAP_DROP reaches two bursts and
two symbols, so the drops span a whole burst. From MAP_DROP and the symbols
missing at the LLR port alone it checks that a preamble was dropped (more
drops than missing data symbols) and that a burst lost its last data symbol,
and it keeps every other check of test_ml_burst_drops, which still runs
with six bursts. A burst dropped whole has no data symbol at the port, so
only a burst that lost a preamble and still delivers data must show the
erasure. The backpressure ends in 16 whole-symbol drops at mrx_map. The
burst after the drops follows 28 skip symbols, because with four the
backlog behind the held sink still owned both banks when it claimed, and
the ownership rules rightly left it without a bank. The case asserts from
the ls_ffit and ffit_eq ports that this burst claims more than 16 cycles
after every earlier symbol has been accepted by mrx_eq, so both banks are
free, and then that it is not erased.

9 Cover points
==============

Cover points are cocotb-coverage points of the top-level testbench
(dv/top/cover.py). They are sampled only from what the testbench drives,
configures or sees at the ports of mrx_top: the frames that the firmware
model configures, its accesses and the event counts it reads, the
LLR packets and their TUSER fields, the records read back from the report
ring, and the reset, RF and write-response ports. No point reads a signal
inside mrx_top. Every top-level test writes its points when it ends, pass
or fail, to build/coverage/points/<test id>.yml, where the test id is the
pytest node. A test that passes first reads every event count, so an event
that a test provoked and did not read itself is still seen. The table below
lists the points.

============================== ========================================== ===========================
Cover point                    Bins                                       Sampled on
============================== ========================================== ===========================
top.packet.modulation          QPSK, 16-, 64- and 256-QAM                 every LLR packet
top.packet.layer               0, 1                                       every LLR packet
top.packet.modulation_x_layer  cross of the two above                     every LLR packet
top.packet.erase               clear, set                                 every LLR packet
top.packet.partial_last_beat   full, partial                              every LLR packet
top.packet.user                0 to 3                                     every LLR packet
top.frame.fft_log2             7 to 12                                    every configured frame
top.frame.guard                N/4, N/8, N/16, N/32                       every configured frame
top.frame.fft_log2_x_guard     cross of the two above                     every configured frame
top.frame.lookahead            0 to 6                                     every configured frame
top.frame.fit_mode             time fit, linear, ML                       every configured frame
top.frame.shortest_burst       1, 2, 3, 4, 5 or more symbols              every configured frame
top.frame.allocation           whole band, every cluster, partial, a      every configured frame
                               tenth or less, one cluster
top.frame.band_edge            no, yes (subcarrier 0 or N - 1 allocated)  every configured frame
top.frame.pattern_period       1 to 4                                     every configured frame
top.frame.modulation           QPSK, 16-, 64- and 256-QAM                 every scheduled data layer
top.window.start               none, short, full (lookback used)          every data symbol of a fit
top.window.end                 none, short, full (lookahead used)         every data symbol of a fit
top.window.start_x_end         cross of the two above                     every data symbol of a fit
top.window.mode                time fit, linear                           every data symbol of a fit
top.event.name                 every event of the event table except the  every event count read
                               unused indices, STALL0 to STALL3 as one
top.reset.kind                 rst_n of one cycle, rst_n longer, presetn  every reset at the ports
                               alone, both
top.reset.first_access         after rst_n, after presetn                 first-cycle access tests
top.apb.response               OKAY, PSLVERR                              every firmware access
top.sink.ready_percent         20, 70, 100                                every sink setting
top.dma.record_kind            noise, SINR, snapshot                      every record read back
top.dma.record_dropped         whole, DROPPED                             every record read back
top.dma.ring_wrap              no, yes                                    every record read back
top.dma.bresp                  OKAY, SLVERR                               every write response
top.power.antenna_change       down, up                                   every rf_ant_en change and
                                                                          ANT_ACTIVE write
top.power.active_antennas      1 to 4                                     every rf_ant_en change and
                                                                          ANT_ACTIVE write
top.power.agc_step             down, up                                   every rf_gain change
top.power.agc_enabled          off, on                                    every AGC_CTRL write
top.sync.cp_symbols            one, summed (CP_SYMBOLS above 1)           every acquisition set-up
============================== ========================================== ===========================

A window side is full when the fit uses the configured LB (start) or LA
(end), short when the burst cuts it, and none when the burst leaves no
symbol on that side. Bins that no test in make test reaches, or that the
specification makes unreachable, are listed with their reason in
dv/cover_waivers.tsv.

Two short cases reach bins that no other top-level test of make test
reaches. top_review::test_fit_mode_sweep receives a linear-fallback frame
with LA = 4 over a three-row pattern and then a time-fit frame with LA = 6
over a four-row pattern, back to back at 128 points.
top_review::test_clipped_output sets FFT_SHIFT three below the rule, so the
output clips, and requires the clipped-bin count and the CLIP events to
equal the count of the bit-true FFT on the same fe samples. Both check
every LLR against the bit-true model.

Two further short cases of top_waived reach event bins that need a set-up
of their own. test_dc_clip receives a 128-point frame with DC removal off,
with every LLR checked against the bit-true model, and then turns DC
removal on with k = 2 and feeds a short stream in which antenna 0 steps
from +30000 to -30000 in I. DC_CLIP must count exactly the samples that a
model of the DC filter of the front-end section clips, and the DC status
word of every lane must equal the model's value for its last sample.
test_erased_frame receives two 128-point frames in both builds, and the
bank of the second holds no valid FFIT_MASK entry for layer 0, so every
cluster of its data symbols is erased. Every LLR of the first frame equals
the bit-true model. The packets of the second frame equal the model's in
symbol, cluster, layer and EOS, with the erase flag set and every LLR zero,
and ERASE and the erased-cluster count of mrx_ffit each equal the allocated
clusters times the data symbols.

top_cover::test_guard_sweep receives four continued frames of one size, each
with a two-symbol burst, at guards N/8, N/4, N/32 and N/16, and checks every
LLR of every frame against the bit-true model. It runs at 128 points in the
large build and 256 points in the small build in make test, and at 512 and
1024 points in make test-long. top::test_latency_sink_ready reaches the same
size and guard pairs but checks latency only. The case also runs the AGC
with both level targets at 2^32 - 1, so that every update raises the gain,
and clears AGC_CTRL.ENABLE once two FRAME_END events have counted. rf_gain
must step up by STEP once for every frame end counted before that write and
hold through the frame ends after it. A frame end that lands between the
count reads around the write may or may not step the gain. At least one
frame must end after the write. It is the only case that writes AGC_CTRL
with ENABLE clear.

10 Running and known gaps
=========================

The model tests run with ``python3 -m pytest -q dv/model`` in well under a
minute. The top-level tests run with ``python3 -m pytest -n 2
dv/top/test_top.py``, one Verilator build per parameter set (build names
top_large and top_small), shared by every case. Each case appends the
figures it measures to build/reports/top_figures.txt.

The table below gives the wall time of the longest top-level cases, measured
by ``python3 -m pytest -n 2 dv/top/test_top.py --durations=0`` on a machine
shared with other jobs (a load of about 35 on 8 cores). The 62 cases took
5,925 s of worker time and 49.6 minutes of wall time on two workers,
including one Verilator build of each parameter set (about ten minutes
each on that machine, counted in the first case of each build). Every other
case takes 1 to 100 s. test_fft_size_decrease was measured at 355 s when
it still ended at its cycle watchdog, and passes in 657 s since its queues
were deepened (run alone, on a loaded machine).

====================================== ============ ===============================
Case                                   Wall time    Run
====================================== ============ ===============================
test_latency_sink_ready[large-12]      357 s        4096 points, four guards
test_fft_size_decrease                 355 s        4096 then 128 points
test_backpressure_drop[small-11-18-14] 292 s        2048 points, sink held low
test_latency_sink_ready[large-11]      252 s        2048 points, four guards
test_size_decrease_traffic             227 s        4096 then 2048 points
test_size_sequence_guard32             220 s        4096, 128 and 4096 points
test_latency_sink_ready[small-11]      158 s        2048 points, four guards
test_throughput                        158 s        4096 points, 70 % ready sink
test_latency_sink_ready[large-10]      155 s        1024 points, four guards
====================================== ============ ===============================

Thirty-three cases are marked long and run only by make test-long, before a
release, because each takes several minutes at 2048 or 4096 points or
repeats a make test case. The table below names them with the make test
cases that check the same behaviour.

=============================================== =================================================
Long case                                       Same behaviour in make test
=============================================== =================================================
test_latency_sink_ready[large-11], [large-12]   test_latency_sink_ready at 128 to 1024 points,
and [small-11]                                  test_throughput at 4096 points
test_backpressure_drop[small-11-18-14]          test_backpressure_drop[large-7-150-140]
test_fft_size_decrease,                         test_size_sequence_guard32,
test_fft_size_decrease_2048,                    test_size_decrease_traffic
top_size::test_size_decrease_tail
top_power::test_tracking_half_subcarrier        top_power::test_tracking_half_subcarrier[2048],
[2048-large] and [4096]                         in the small build
the eight 256-point cases of                    the 128-point cases of the same test
top_stress::test_sink_pattern
the two 4096-point cases of dv/ref/test_ref_rx  the 2048-point cases of the same tests
fft::test_fft_rate_128                          fft::test_fft[large], which runs the same
                                                cocotb test (test_rate_128)
sync_sweep::test_sync_sweep[large-10] and       sync_sweep::test_sync_sweep at 0 and 30 dB,
[small-10]                                      whose 30 dB trials are judged by the same
                                                strict rule
top_power::test_power_sparse_allocation[512]    top_power::test_sparse_allocation_bittrue,
                                                which runs the same frame and checks and
                                                compares every LLR with the bit-true model
top_cover::test_guard_sweep[large-9] and        top_cover::test_guard_sweep at 128 points
[small-10]                                      (large) and 256 points (small)
top_waived::test_size_guards[11] and [12]       test_size_decrease_traffic and
                                                test_size_sequence_guard32 at 2048 points
                                                (N/8) and 4096 points (N/8, N/32)
top_latency::test_worst_allocation[large-11],   top_latency::test_worst_allocation at 256 to
[large-12] and [small-11]                       1024 points
top_latency::test_size_decrease_4096            top_latency::test_size_decrease (2048 to 128
                                                points)
top_latency::test_burst_end                     none at N_max. top_latency::test_worst_allocation
                                                reports the last symbol of its burst from its
                                                own end at 256 to 1024 points, with LA 1
=============================================== =================================================

make ci runs lint, elab, test, every proof of dv/formal (make formal-ci)
and mutants side by side, and then the whole of make coverage, which reads
the data that make test leaves. On a whole make test (440 passed, 3
expected failures, from a clean clone) the cover points of 143 top-level
runs hit 146 of 152 bins, and the other six are listed in
dv/cover_waivers.tsv with their reasons. lint.sh and
elab.sh check each top and build as a job of its own, up to one job per
core. make test hands the tests to the workers one at a time in the order
dv/conftest.py sets. One test of every test function goes first, so that no
two workers wait for the same model build, then the other unit and model
tests, then the top-level cases, each part longest first by the wall times
in dv/test_durations.tsv. A test not listed there is given the median time
of its test function, or 10 s. Every run records its wall times in
build/test_durations.tsv, and make durations copies them into
dv/test_durations.tsv. Every run also writes the processor time of each
test, its simulator and compilers included, to build/test_processor.tsv.
The wall times of a loaded machine, and of a test that waits for a model
that another test builds, are much longer than the processor times, so the
cost of the suite is read from the second file.

Before the workers start, the pytest session builds one small model, so that the
Verilator runtime is in the compiler cache (ccache) before the first builds
of the run, and then builds top_large and top_small in the background, side
by side, with four compiler jobs each. The workers run at nice 5, so these
two builds, which every top-level case waits for, take precedence, and each
worker compiles its own models with one job, which bounds the number of
compilers and their memory. The mutant campaign runs at the workers' nice 5
with half as many jobs as cores, and the proofs at nice 5 with a quarter as
many jobs as cores, longest proof first, so that on a machine with few
cores they share it with the tests from the start instead of running alone
at the end. Their processor-time limits (section 10, and 7,200 s for each
process of a proof) bound each of them. build/sim/builds.log lists every build. The
top-level environment runs pclk at 4.3 ns, near half the clk rate, because
APB table loads take most of the simulated time of a small frame.

make formal runs every proof of dv/formal side by side, with as many jobs
as FORMAL_JOBS (by default one per core). The proofs, with their depths,
engines, times and covers, are listed in the sign-off datasheet, section
4.6. Every proved property is also a concurrent assertion of a bound
checker that the Verilator tests run, and the table below pairs them.

============================== ==============================
Proof                          Bound checker
============================== ==============================
mrx_fifo_once                  mrx_fifo_checker (top models)
mrx_fe_axis, cover             mrx_fe_checker
mrx_cp_window_once, bmc, cover mrx_cp_checker
mrx_fft_slots_ownership,       mrx_fft_checker
order, bound, cover
mrx_ffit_ml_banks_bmc, cover   mrx_ffit_checker
============================== ==============================

The gate-enable assertions of mrx_fe_checker use the lane's busy flag where
the proof names the input and DC valid registers, and hold outside reset
only. The mrx_fifo checker is bound by the top-level models, which
read every checker of dv/sva, and by no unit test.

No test was shortened to save time, and every model keeps --assert,
--x-initial unique and --x-assign unique. The two mrx_top models
(top_large and top_small) are compiled at -O2 instead of Verilator's
default -Os, and every other model keeps -Os. The top_large build then
takes 646 s of processor time instead of 396 s, and test_end_to_end[7-large]
ran in 28.6 s of processor time instead of 34.8 s beside the -Os model. An
earlier comparison on test_end_to_end[9-large], on a busier machine, had
shown no gain. A perf profile of test_end_to_end[7-large] put 72.6 % of its
samples in the model of mrx_top, 45.8 % of them in its
input-combinational evaluation, which runs on every input change, and
22.3 % in Python. The link monitors of the top-level environment therefore
wait for their valid to rise instead of waking on every clock, and the
main loop sleeps while every link is idle, which saved up to about 11 % of
the processor time of a case. A build at -O0 was no cheaper: test_cp_small
took 131 s of processor time to build and run against 115 s at -Os.
A unit test spends most of
its processor time in the build of its model: test_fe[large] took 43 s to
build and run and 5 s to run alone, test_cp_large 90 s and test_dma_small
82 s with their builds, against wall times of 264 s and 260 s in
dv/test_durations.tsv, which were taken with every core busy and include,
for some tests, the wait for a model that another test builds. The coverage instrumentation adds about a third: 59 s
instead of 43 s for the build and run of test_fe[large], and 6.9 s instead
of 5.2 s for the run alone.

Before make formal and make coverage joined make ci, bash .ci/run on a
fresh clone took 16 minutes 18 seconds on 8 cores,
with make test at 15 minutes 56 seconds (371 passed, 4 expected failures),
while a whole-block synthesis ran on the same machine (a load of about 10).
Lint and elab were clean on every top and build, and make mutants ended
with 25 killed, five waived or proved equivalent and none unresolved.
The times in dv/test_durations.tsv were written by make durations after
that run.

The whole of bash .ci/run was then timed with /usr/bin/time on a clean
clone, on the quiet 8-core machine, with every proof and the whole of
make coverage: 30 min 34 s of wall time and 241 processor-minutes (14,131 s
user and 317 s system), with make test at 436 passed and 3 expected
failures in 29 min 56 s. On the next release candidate, with the top-level
testbench changes and the -O2 top models above, it took 225
processor-minutes (13,206 s user and 304 s system) and 47 min 46 s of wall
time on a machine shared with two whole-block syntheses, with make test at
440 passed and 3 expected failures. On a later candidate it took 271
processor-minutes and 36 min 38 s with make test at 601 passed and 14
expected failures, of which the top-level tests took 153. With the
Verilator models built with every signal read-only to VPI except the
toplevel inputs (dv/lib/mrx_runner.py), the run on 0e85bac took 175
processor-minutes (10,137 s user and 341 s system) and 22 min 29 s of wall
time on the quiet 8-core machine, with make test at 612 passed and 13
expected failures and the top-level tests at 47 processor-minutes. Two
cores would end it in about 88 minutes. The estimate below, made part by
part beforehand, is kept for the shares of the parts.

make ci aims at half an hour on 8 cores, and a run must end within 120
minutes on a machine of 2 cores as well. On 2 cores that allows at most 240
processor-minutes (user and system time of every process), and the goal is
about 150, which 2 cores end in about 80 minutes. The table below gives the
processor time of each part of bash .ci/run. Every part except mutants and
the top-level cases was run alone with /usr/bin/time on the 8-core machine
while other jobs kept it at a load of 10 to 14, as make ci itself would.
The unit tests ran with the options of make test (MRX_COVERAGE=units) on
two workers, and 186 passed with 3 expected failures. The two mrx_top
models were built with one compiler job each. make test builds them with
four, which was not timed.

====================================== ================ ===========================================
Part                                   Processor time   How it was found
====================================== ================ ===========================================
make lint                              1.0 min          run alone (JOBS=1)
make elab                              4.8 min          run alone (JOBS=1)
unit tests, models and builds          55.7 min         unit part of make test, pytest -n 2
dv/model and dv/ref                    1.9 min          their part of make test, one process
top_large and top_small builds         13.4 min         7.4 and 6.0 min, built alone
134 top-level cases                    about 139 min    estimated, see below
make coverage                          0.1 min          line and branch part of make coverage
make formal-ci, seven proofs           13.8 min         run alone (FORMAL_JOBS=1), all passed
make mutants, 25 runs                  at most 35 min   bound from the last make ci, see below
whole of bash .ci/run                  about 265 min
====================================== ================ ===========================================

Ten top-level cases were run one at a time: test_size_decrease_traffic,
test_latency_sink_ready[large-10], test_dma_crosses_4k,
test_core_reset_mid_traffic[large], test_end_to_end[7-large] and
[7-small], test_sink_pattern[small-7-hold], test_band_edge_cluster[small],
test_window_end_withheld[large-1] and test_core_reset_latency[small]. Where
dv/test_durations.tsv lists a wall time, their processor time was 1.08 to
1.87 times that time, and 1.31 times over those eight cases together. The
table applies 1.31 to the 134 cases of make test, with the median listed
time (42 s) for the 26 cases that the file does not list. Two mutants were
run alone (scripts/mutants.py run --ids M11 M12) and took 4.0
processor-minutes together, 53 s and 244 s of wall time, against 131 s and
20 s of processor time for their tests, builds included, in the unit run.
The cost of a mutant is therefore not that of its test, and the table
takes the bound that the last make ci gives, whose campaign took 527 s on
4 jobs. A mutant run now stops at its first failing cocotb test. With both
mutated models in the compiler cache, that cut the two runs from 203 s to
41 s of processor time (M12 from 214 s to 34 s of wall time), so the
campaign now costs less than the bound, by an amount that was not
measured.

The parts sum to about 265 processor-minutes, and the measured whole was
241, above the goal of 150 and at the 240 that 2 cores allow within the
limit. About four
fifths of it is make test, and the top-level cases alone are about half.
Every unit model is built once per run, as build/sim/builds.log of the
unit run lists each build name once. Every top-level test file passes the
same sources, checkers and parameters for a build, so each mrx_top model
is built once as well. The Verilator runtime comes from the compiler cache,
and the top-level models carry no coverage. What remains is the simulation
that the checks need and one build per model.

The items below stand as known issues until they are closed.

* The frequency fit of the datasheet (section 10.8.3) misses the one-LSB
  criterion in the bit-true model. With stream values up to 8000 its
  rounding reaches 1.5 LSB against numpy.linalg.lstsq.
  bittrue::test_frequency_fit_matches_lstsq is marked xfail for this.
* test_ml_burst_with_drop checks every LLR against the bit-true model, and
  hard decisions only where the reference receiver of dv/ref, on the same
  front-end samples, gives at least 4 nats. 14 of 13,824 bits fall below
  that, all on the last data RE of the last allocated cluster, where ML
  smoothing attenuates the estimate. At a 20 % ready rate nothing is
  dropped in this case, so it does not exercise a drop.
* With 127 symbols holding history slots, test_ml_burst_drops no longer
  reaches a map drop of an ML preamble or of a burst's last data symbol, and
  test_backpressure_drop needs a 150-symbol burst held for 140 periods at
  128 points. test_ml_burst_drops_held restores the ML case with a frame of
  24 bursts and asserts that both drops were reached (section 8).
* FFT_SHIFT follows the rule of the FFT section (datasheet section 10.4.2)
  in the firmware model and in every top-level test except
  top_review::test_clipped_output, which sets it three below the rule to
  reach the CLIP event. Frames at 256 and 512 points therefore run at 5
  instead of the former 4, and sparse allocations run higher still. The
  reference receiver tests of dv/ref keep their own copy of the full-band
  case of the rule, floor(log2 N / 2) + 1, and
  ref::test_stages_fixed_shift_clip still shows what a fixed 4 does at 2048
  and 4096 points.
* The 256-entry CPE and ML-sums queues of mrx_ls_cpe have no unit test at
  full depth; they run only in the ls unit tests and the top-level cases.
* The CPE angle and phasor of section 10.6.4 are specified to within 4 LSB,
  not bit for bit. The bit-true chain is equalized with the design's phasor
  after checking it against the model's reference within that tolerance.
* At 40 dB every LLR of the top_cpe cases saturates, so an LLR comparison
  alone would not see a wrong CPE there. Those cases rely on the CPE angle
  check and on the turn of the equalized symbols (3 degrees at most, a
  bound chosen by reasoning). The probe and ML cases run in the small build
  only, because two ML layers cannot be carried by the one strong antenna.
* The ML CPE cases of top_cpe_ml run at 256 points, because at 128 points
  the stream's back-off is computed over a lead-in that is mostly silence,
  a sample of the frame clips and even the model reaches only about -33 dB
  with the lower antenna faded. Other 128-point top cases may carry the
  same clip.
* The ML sets of the datasheet (section 10.8.6.1) reproduce a channel to
  -40 dB within a served span of N/(6Q) samples for K = 2Q and 2N/(7Q) for
  the longer sets, less than the (1 - roll-off)N/Q samples of the
  untruncated filter. top_ml_span::test_ml_span checks two paths N/(4Q)
  apart, with the later path 3 dB weaker so that acquisition takes the
  first path as the frame start, and it bounds a single centred path only
  by the same -40 dB. The reference
  receiver of dv/model/float_rx.py still smooths with the uncorrected
  filter of 4Q + 1 taps, which at roll-off 0.25 leaves cross terms of
  about 0.09 between neighbouring shifts and reconstructs a short channel
  only to about -19 dB, so its tests use a roll-off of 0.5.
* In ML mode the noiseless EVM over every data RE is -24.4 and -26.8 dB per
  layer at Q 4, K 12 and roll-off 0.5 in the large build (-30.3 dB in the
  small build), against -60.5 and -60.3 dB (-62.9 dB) in centre
  subcarriers, because the
  smoothing loses the channel within 2K subcarriers of the allocation
  edges. top_ml::test_ml_noiseless_evm_every_re is marked xfail for this.
* Latency (F13, DR-13) is measured, as the requirement words it, to the
  last sample of symbol period n + LA, whatever that symbol's kind. For the
  last LA symbols of a burst that period lies past the burst, because the
  architecture runs the fits released at a segment end over the next LA
  periods. Counted from the burst's last symbol instead, the last symbol of
  a burst takes up to 2.75 symbol periods, and the test reports that figure
  beside the other.
* After an FFT-size decrease the 128-point symbols miss the latency target
  while their windows wait for the one FFT (datasheet section 10.4.6). From
  2048 to 128 points at G = N/4 the first 69 of 96 symbols are late in the
  large build (worst 15.19 symbol periods) and the first 11 in the small
  build (7.99). From 4096 to 128 points at G = N/32 all 96 are late (worst
  38.45, the 96th 35.86). Less the wait for the FFT every symbol leaves
  within 0.83. top_latency::test_size_decrease and test_size_decrease_4096
  are marked xfail for this.
* Counted from the last sample of the burst's last symbol, the last LA
  symbols of a burst miss the latency target. An N_max burst with LA 6 ends
  with 6 of 8 symbols late in the large build (the last at 4.265 symbol
  periods) and 4 of 8 in the small build (3.052), and at the worst
  allocation with LA 1 the last symbol of a large-build burst takes 2.170
  to 2.453. top_latency::test_burst_end and test_worst_allocation_burst_end
  are marked xfail for this. test_worst_allocation asserts only the count to
  symbol period n + LA and reports the other at the other sizes.
* The small build never drops a symbol at 10 % sink ready, so drops under
  random ready are exercised in the large build only.
* At G = 4 the model's fractional CP estimate misses by a quarter
  subcarrier or more in 37 of 100 acquisitions (sync_line
  test_guard_four_fraction, xfail), a limit of the four-product CP sum of
  the specified algorithm. The G = 4 tests check the delay line, timing and
  the integer rounding, not the total correction against the truth.
* The power target (F14a) is missed in steady operation of continued
  sparse frames at 512 points and below, because the enabled cycles of mrx_ls
  and mrx_tfit per symbol period are nearly all a fixed cost per antenna
  frame and per symbol. top_power::test_power_duty_continued is marked
  xfail in four of its six cases: the large build at 128 points (MAP
  24.5 %, LS 33.8 %, TFIT 47.7 %, FFIT 15.9 %), 256 points (LS 16.4 %,
  TFIT 23.4 %) and 512 points (TFIT 15.9 %), and the small build at 128
  points (MAP 15.3 %, LS 19.0 %, TFIT 24.6 %). The interface datasheet
  gives the figures of every case in sections 10.5.11, 10.6.7 and 10.7.9.

11 Mutants
==========

make mutants applies every row of dv/mutants/mutants.tsv to its own copy of
rtl/, builds only the model of the one pytest node the row names, and runs
it. A row is killed only when a cocotb test of that node fails on a check,
an assertion or the cycle watchdog, and only if the mutated file was
compiled into the model or read by the synthesis of a netlist test. A
survivor without a waiver, a row whose old text is not found, a build error,
a run with no results, a process that spends more than 300 s of processor
time, a run longer than 3,600 s of wall time, a node that pytest cannot find
or that is marked xfail or skip, and more than two waivers without a proof
each make the target fail. The first limit counts processor time, so a run
that make ci starts at a low priority beside the tests is not cut short by
the load, and the wall-time limit only stops a run that waits without
computing. The old text locates the line, so a line moved inside its file is
still found, and a line whose file was split is looked for once in the
other files of its unit. Every row whose line moved is reported with its
old and new file and line, by make mutants and by ``scripts/mutants.py
check``, which runs nothing and fails on a row that cannot run. The last
run's results are in the README.

A row leaves the table only when its line is gone (``scripts/mutants.py
prune``) or when it does not build. ``scripts/mutants.py draw --fill 30``
then adds only as many rows as bring the live rows back to 30. It draws
the new lines with shuf from every unit's RTL, leaving out generated files
and lines already in the table, takes as many control lines as keep half
of the live rows in control logic, and gives each line the first operator
of a seeded order from the fixed list of the script that applies to it. A
new row names its unit's test folder, and its single killing test is
entered by hand before it runs, as make mutants refuses a row without one.

A row that leaves the table because it does not build is kept in
dv/mutants/left.tsv with its reason, and draw leaves its line out of later
draws and counts it in the seed. M40 and M41 left this way. Both turned
the step of a for loop of mrx_ctl_sched into a count down from zero, which
Yosys cannot unroll (one run was stopped after 448 s) and which makes the
Verilator model spend about 2^31 iterations in every clock edge. M08 left
because the CPE rule replaced its line of mrx_ls_cpe.

M36 widens the priority loop of mrx_ctl_sched past its 16 groups. The reads
of the two added indices are out of range, so simulation reads X and skips
them, and the RTL behaves as before. Yosys's synthesis resolves the same
reads to constants, and in its netlist SCHED_LEAD of one bank reads 0
instead of 256 when every group is full, as it is after a core reset. The
row's test, test_ctl_sched_full[netlist], runs the schedule-table bench on a
netlist of mrx_ctl_sched from Yosys's generic synthesis, with the RAM wrapper
kept as RTL, and kills it. The same bench runs on the RTL as
test_ctl_sched_full[rtl]. It drives the register port and mrx_cp reads of
the table against a model of the table and of the leading-skip counts,
fills every group of both banks, and resets the core in mid-traffic.

No RTL simulation can kill M36. Under the X rules of Verilog an
out-of-range read gives X, and an if on X takes its else branch, so the
mutated loop behaves exactly as the original in Icarus as well as in
Verilator, whose two-state models also skip such a read whatever
--x-assign says (checked with a small loop outside the test suite).
Neither is the row equivalent: ``scripts/mutants.py prove M36`` fails,
because eqy reads the mutant with the resolution that synthesis uses. The
fault is therefore real in hardware and visible only after synthesis, so
test_ctl_sched_full[netlist] stays in make test as the row's test.

12 Coverage
===========

Line and branch coverage is collected from the unit tests of make test.
Every unit model carries Verilator's line and branch coverage
(--coverage-line), and every unit simulation writes its own data file under
build/coverage/dat, so the figures come from the same runs as the test
results. The two mrx_top models are built without it (MRX_COVERAGE=units).
Their instrumentation made each of them a compile of over 20 minutes in
one compiler job and slowed every top-level case, while the unit tests
alone reach every unit above the target. mrx_top itself holds only
instances and continuous assignments, which carry no line point. A netlist
model is never instrumented, because its gates are not rtl/ lines and the
RAM wrapper that it keeps as RTL runs in the same bench on the RTL.
MRX_COVERAGE=1 instruments the mrx_top models as well.

make coverage merges the files with verilator_coverage and counts the
points of rtl/ only. A line is covered when a point on it was hit, and a
branch is one outcome of an if, else, case item or conditional operator. A
point is counted once, whichever model or instance reached it, so the unit
tests of both builds add up. The bound checkers of dv/sva and the generated
constant tables (mrx_map_sine_rom, mrx_fft_twiddle_rom and mrx_recip_seed)
are not counted. Any other exclusion is a row of
dv/coverage_exclusions.tsv with its reason. A row whose pattern matches the
first line of a function covers the function through its endfunction. The
one row leaves out the constant functions of mrx_cordic_constants.vh,
which mrx_cordic and mrx_ls_cpe include to compute their angle tables and
gains at elaboration and which no model executes at run time. Pragmas in the RTL are not used for this.

make coverage fails when the lines or the branches of the whole RTL or of
any unit are under 90 %, when no data file exists, when a file cannot be
read or parsed, when the cover-point files are missing and when a
cover-point bin is empty and not listed in dv/cover_waivers.tsv. Each row
of that file names the bin as point[bin] and gives the reason. The cover
points of section 9 are still sampled by every top-level test. The figures
of each unit and the uncovered lines and branches, file by file, are
written to build/coverage/report.txt and build/coverage/uncovered.txt.


The table below gives the figures of the line and branch part of make
coverage after the unit tests of make test (179 data files, 186 passed and
3 expected failures). Every unit is above 90 % in both.

====== ========= ===== ========= =====
Unit   Lines     %     Branches  %
====== ========= ===== ========= =====
common 215/217   99.1  99/100    99.0
cp     712/720   98.9  188/194   96.9
ctl    1266/1272 99.5  675/679   99.4
eq     492/510   96.5  134/139   96.4
fe     154/156   98.7  70/73     95.9
ffit   1360/1382 98.4  620/651   95.2
fft    282/307   91.9  151/160   94.4
llr    265/265   100.0 108/108   100.0
ls     350/350   100.0 183/183   100.0
map    513/517   99.2  281/286   98.3
sync   975/980   99.5  433/441   98.2
tfit   1272/1274 99.8  541/549   98.5
total  7856/7950 98.8  3483/3563 97.8
====== ========= ===== ========= =====
