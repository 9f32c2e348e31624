.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

========================
Malambo-RX Design Review
========================

1 Findings
==========

The plan was reviewed twice before RTL work by reviewers who had only the
requirements and the plan. Each row below gives the failing case found, its
severity, the fix now in the design and the test or run that covers it. A
test name refers to a pytest entry under dv/. Where the covering test does
not exist yet, the row says so.

The table below lists the first review's findings.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
DR-01  Tail fits of a burst wait for symbols    hang         Fits are queued and released at a        see section 2
       that never come, or stall the map                     segment end, decoupled from the map
DR-02  CPE reference missing for the first LA   hang, data   CPE against the symbol's own fitted      see section 2
       symbols, or another user's channel       corruption   line, all antennas but the last
DR-03  Next ML burst overwrites the ML RAM      data         Two ML banks owned until the burst's     see section 2
       while the last burst is equalized        corruption   last data symbol is equalized
DR-04  Toggle handshake replays or completes    data         Four-phase handshake, each side cleared  see section 2
       a stale APB access after one reset       corruption   while the other is in reset
DR-05  Integer offset by hypothesis rotation    missed       Coarse frequency from the segment-sum    see section 2
       loses by 0.06 dB at 4096 points          requirement  phase progression
DR-06  Frame start between two firmware writes  data         Commit register, committed set locked    see section 2
       runs a half-written set                  corruption   until taken
DR-07  Sync searches with the active set, not   hang         Sync and frame start use the committed   see section 2
       the next frame's                                      set
DR-08  Clipped windows leave absent streams     data         Absent streams marked, frequency         see section 2
       that the frequency fit still uses        corruption   weights chosen by the present mask
DR-09  Stream buffer overwritten under decoder  data         Slots freed only by their last reader,   see section 2
       backpressure                             corruption   drops only whole and at the map
DR-10  Size change 4096 to 128 and back finds   data loss    Window FIFO freed sample by sample,      see section 2
       no window slot                                        skip symbols never stored
DR-11  First ML data symbol reads the ML RAM    data         Two-value pass on sub-banks, ML CPE      see section 2
       before the pass writes it                corruption   from the history after the pass
DR-12  Residual needs a second pass over the    missed       Residual from per-stream sums in the     see section 2
       window                                   requirement  same pass
DR-13  Equalizer waits for the whole symbol's   missed       Equalizer trails the last antenna's fit  see section 2
       fit and misses latency at 128 points     requirement  cluster by cluster
DR-14  Saturated determinant reciprocal gives   data         Reciprocal covers determinants down to   see section 2
       confident LLRs on a rank-deficient       corruption   the floor squared, SINR forced to zero
       channel                                               below, and below a firmware fraction
                                                             of the diagonal product (section 3)
DR-15  Short segments have no residual degrees  lesser       Shapes under three pilots carry no       see section 2
       of freedom and the noise falls to the                 residual, the cluster's last estimate
       floor                                                 is kept (section 3)
DR-16  LA decrease needs two fits per symbol    hang         LA decrease needs that many leading      see section 2
       period                                                skip symbols, else the start is rejected
====== ======================================== ============ ======================================== ========================================

The table below lists the second review's cases.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
SR-1   A 4096 to 128 size decrease right after  data loss    Data RE buffer and pilot history are     see section 2
       a burst end drops over 100 symbols,                   allocated by actual RE and pilot count
       because large fits hold the N_max data
       RE slots
SR-2   A dropped preamble or last data symbol   hang         Every dropped symbol continues as a      see section 2
       of an ML burst stalls the receiver or                 marker descriptor, so bank releases and
       leaks an ML bank                                      erasure happen in order
SR-3   Idle units and powered-down lanes get    data         Every gate enable is forced on while     see section 2
       no clock edge during synchronous reset   corruption   rst_n is asserted
SR-4   A timing step after the preamble leaves  data         A tracking step moves the window with    see section 2
       an uncorrected phase ramp on the ML      corruption   the signal, so no RE is rotated and the
       estimate                                              preamble estimate stays valid (restated,
                                                             section 3, VF-09)
SR-5   The fractional offset is subtracted      data         The cross-correlator estimate, taken on  see section 2
       twice from the integer estimate          corruption   already corrected samples, is rounded
                                                             directly
SR-6   A core reset shorter than a pclk period  hang         The core-in-reset indication is held     see section 2
       during an APB access hangs the bus                    until the bridge drops its request
====== ======================================== ============ ======================================== ========================================

The table below lists the cases of the review of the amended FFT output
buffer and memory organization.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
AR-01  mrx_map returns an output half late and  data         Three output slots, admission only when  see section 2
       the FFT drops its writes silently        corruption   the slot is released before the first
                                                             write, no drop path
AR-02  A reset while mrx_map is idle leaves its data         Gate enables forced on during reset      see section 2
       slot pointer, frames read permuted       corruption
AR-03  A hold during a 4096 to 128 change       lesser       No hold, frames wait in the window FIFO  see section 2
       confuses a clearance counter
AR-04  A hold freezes a delay line with a read  data         RAM pipelines never stall, issued reads  see section 2
       in flight                                corruption   complete into skid buffers
AR-05  The ML pass needs a read and a write per lesser       Each sub-bank alternates a read and a    see section 2
       clock on one port                                     write-back
AR-06  The ownership property passes a permuted lesser       Exactly-once reads in admission order    see section 2
       order and an endless wait                             and an admission bound, at the pins
====== ======================================== ============ ======================================== ========================================

The table below lists the cases of the review of the closure changes: the
reset tree, the registered gate enables, the ML pass and the latency path.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
CR-01  rst_n is low for one clock while the     data         Port-facing handshake and control        see section 2
       report DMA holds AWVALID against         corruption,  outputs are masked by a quiet reset
       AWREADY low. With AWVALID dropped only   hang         that falls with the reset port and
       from a leaf of the reset tree, the                    rises only after the last leaf of the
       interconnect takes the stale address                  tree has left reset. Both latencies
       while the DMA resets later, and the                   are stated for each domain
       next W beats pair with it
CR-02  mrx_ffit's wake decision registered in   hang         The wait on mrx_tfit is judged on the    see section 2
       a flop of its own gated clock: the unit               free-running clock, and mrx_tfit sends
       takes a record before its fit is done                 a registered progress strobe with every
       and its gate closes, and the level                    count step, which the gate enable ORs
       count tfit_ffit_done then changes                     in
       unseen, so mrx_eq starves and mrx_map
       drops every later symbol
CR-05  The ML pass time was checked only at     lesser       Consecutive passes of one bank overlap,  see section 2
       512 points. At 128 points the fixed                   so the fixed tail is paid once. The
       part of a pass dominates, and the small               large build keeps two values per clock,
       build's two passes ended 370 clocks                   because one value per clock misses the
       after the last preamble frame against                 bound at 128 and 512 points
       2N + D = 336
CR-03  A symbol's first window is offered to    data         The first window of a symbol is offered  see section 2
       the FFT while another antenna still      corruption   once its drop state is final. Its
       writes the symbol. That antenna then                  descriptor fetch runs in the cycles in
       overflows or misses a sample and the                  which the lane reads the window's first
       symbol is dropped whole, but its first                words after its commit, so an earlier
       window is already in the FFT, so                      fetch would not advance the offer
       mrx_map sees a live frame and a drop
       marker for one symbol
CR-04  The CPE applied at the equalizer output  lesser       Not taken. The clocks come from the FFT, see section 2
       removes a wait that is off the critical               mrx_map, equalizer and demapper
       path. The CPE leaves out the last                     pipelines, after the breakdown in
       antenna, so it is known before the last               section 10.7.11 of the interface
       antenna's first fitted cluster reaches                datasheet was brought up to date
       mrx_eq, and moving it saves almost none
       of the 35 missing clocks
====== ======================================== ============ ======================================== ========================================

The table below lists the cases of the review of two amendments made after
faults found in verification: the burst-end marker of mrx_cp (VF-30) and
the core-in-reset exchange of the APB bridge (VF-31). The reviewer read the
requirements, the plan and the amended datasheet sections only.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
MR-01  A second short core reset during the     data         The core's echo synchronizer stays out   see section 2
       echo of the first. With the core's echo  corruption   of the core reset, so only a real echo
       synchronizer reset to zero, the new                   low releases a new indication. A reset
       indication rises at once and is cleared               is owed from the cycle rst_n falls, and
       by the old echo within two cycles, the                while it is owed or the indication is
       core performs a write raised after the                high the core accepts no request and
       reset, and the bridge, acting late on                 holds the acknowledge low
       the short indication, ends it with
       PSLVERR
MR-02  The first access after a one-cycle       missed       A request that meets the indication      see section 2
       rst_n: the bridge raises its request     requirement  before its acknowledge is withdrawn and
       before its synchronizer shows the                     raised again after the exchange. The
       indication, so the transfer ends with                 transfer ends with PSLVERR only after
       PSLVERR against the promised wait                     16 pclk cycles of the indication
       states and normal completion
MR-03  A burst-end marker held by a full        lesser       While a burst is open, a non-skip        see section 2
       window queue is dropped at the next                   symbol is captured only if it leaves a
       symbol start, or sent again with the                  queue entry free, so the marker always
       next frame's descriptor. In FIT_MODE 2                finds one and is captured with its own
       the ML burst then never ends and its                  frame's descriptor. The hold path is
       bank leaks                                            gone
====== ======================================== ============ ======================================== ========================================

The table below lists the cases of the review of the CPE amendment (VF-34).
The reviewer read the requirements, the plan and the amended datasheet
sections only, and worked the cases by floating-point computation.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
MR-04  The lower antennas faded and the first   data         Faded lower antennas fail P_L >= 8 * E_L see section 2
       pilot of the highest antenna in a        corruption   and are left out, and a CPE of the
       frequency-selective fade (4 pilots per                highest antenna alone waits until P_H *
       row at 128 points, 256-QAM at 30 dB).                 P_H >= 2^12 * Q_H holds from its fourth
       The CPE rests on that one pilot, 2.7                  beat on (10.6.4, review FR-01 to FR-05)
       degrees rms with a 10 dB fade and 5.8
       with 20 dB, so whole symbols turn past
       the 256-QAM decision angle with
       confident LLRs
MR-05  The lower antennas faded at 4,096 points data         The faded lower antennas fail P_L >= 8 * see section 2
       with 20 dB on the highest antenna. Each  corruption   E_L, so they are left out (10.6.4)
       of the 3,072 faded terms carries a real
       bias from the symbol's own pilot in its
       fit, which scales the CPE angle by 0.37
       (0.85 at 30 dB)
MR-06  ML mode with the lower antennas faded.   missed       The ML sums take every pilot of every    see section 2
       The first pilot of the highest antenna   requirement  antenna (10.8.6.6) and leave after the
       sits at the allocation edge, where the                highest antenna's frame ends, as before
       smoothed channel has a phase error, so
       the noiseless EVM is -32 to -38 dB
       against -40 dB
MR-07  The text left the beats of the highest   data         A beat belongs to the oldest admitted    see section 2
       antenna that arrive after its first beat corruption   data symbol that is not yet retired,
       without a symbol, so they were ignored                also after its CPE has left, as the RTL
       and flagged, or summed into the next                  already did
       symbol
MR-08  One vectoring CORDIC pass that also      lesser       The fold for a negative X is applied to  see section 2
       turns (16384/K, 0) gives a phasor 80                  both vectors
       degrees or more off for angles beyond
       about 100 degrees unless the half-turn
       fold is applied to the phasor too
====== ======================================== ============ ======================================== ========================================

The table below lists the cases of the review of the first-cluster CPE
rule, which forms the CPE from the highest antenna's first cluster instead
of waiting for its whole fit (VF-43). Two reviews each read the
requirements and the amended datasheet sections only, and worked the cases
with a floating-point model of the rule by Monte Carlo runs. The second
review read the text that answered the first.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix                                      Covered by
====== ======================================== ============ ======================================== ========================================
FR-01  Lower antennas at the noise level and    data         Every antenna takes part only when the   see section 2
       the highest antenna's first cluster 25   corruption   lower antennas also pass P_L >= 8 * E_L,
       dB down (128 points, one pilot per                    which noise through fits of own weight
       cluster, 30 dB): a test of fit power per              below 8/9 fails
       beat alone took every antenna, and 65 %
       of the symbols turned past the 256-QAM
       decision angle (9.6 degrees rms)
FR-02  The precision test of a CPE without the  missed       The test uses Q_H, the squares of the    see section 2
       lower antennas used the full residual,   requirement  residual along the fit, which the turn
       which holds the symbol's own turn, so a               reaches only in the second order. Turns
       turn of 6 degrees or more kept the CPE                beyond about 11 to 27 degrees (one to
       waiting for later clusters (latency)                  four pilots) still defeat it (FR-08)
FR-03  The test table held the beats after the  lesser       The tests hold the beats after the       see section 2
       t-th, which a CPE formed later can never              forming beat, 10.6.4 gives the cycle of
       pass, 10.7.11 still described the old                 each step, and 10.7.11 was rewritten
       wait, and the timing of the tests was
       not given
FR-04  q was rounded by 16 bits, so the small   data         q = u * u is kept exact (Q_H 59 bits)    see section 2
       residual of a notched first cluster gave corruption
       Q_H = 0 and passed the precision test in
       93 % of symbols (64 % past the decision
       angle at a 25 dB notch)
FR-05  Q_H has n_H degrees of freedom, so with  data         The test is taken from the fourth beat   see section 2
       one or two pilots the precision test     corruption   on. With four beats the reviews found at
       passed by chance (7 % of symbols past                 most 0.5 % of symbols past the decision
       the decision angle at 20 dB with one                  angle
       pilot)
FR-06  P_L >= 8 * E_L tests for signal, not     data         None (known issue). A precision test on  found by review, not tested
       precision. A lower antenna at 10 dB over corruption   every antenna made antennas of similar
       nine pilots with a weak first cluster of              power at 7 to 11 dB wait for the whole
       the highest antenna gives 3.3 degrees                 fit at 128 points
       rms, 24 % of symbols past the decision
       angle (small build, 128 points)
FR-07  The three-term edge windows of PERIOD 3  data         None (known issue). 10.6.4 names the     found by review, not tested
       and 4 give own weights of 13/14 and      corruption   windows
       25/26, above 8/9, so noise lower
       antennas pass the first test there (5 to
       25 % of symbols past the decision angle
       with a notched first cluster)
FR-08  A CPE that waits for later clusters of   missed       None (known issue, 10.6.4). Waiting      found by review, arithmetic on 10.7.11
       the highest antenna holds the equalizer  requirement  gives nothing at low SNR, but there the
       past the latency target at 128 and 256                lower antennas cannot be told from noise
       points: every antenna below about 7 to 9
       dB, turns beyond about 20 to 29 degrees
       for the first test, and the highest
       antenna alone below about 26 dB with
       four pilots
====== ======================================== ============ ======================================== ========================================

2 Covering tests
================

Each case below names its tests as unit:case (a cocotb case of
dv/units/<unit>) or top:case (a case of dv/top/test_top.py). The status of
every top-level case is kept in the test plan.

====== ========================================================================
ID     Tests
====== ========================================================================
DR-01  tfit:segment_release; top:bursts_before_skip
DR-02  ls:ls_cpe_bursts_dr02; top:two_users_back_to_back
DR-03  top_ml:ml_back_to_back (two ML bursts, different channels, 70% sink); ML bank ownership as SVA and in make formal (dv/formal/ml, bounded, depth 32, RAM, pass and CPE left out)
DR-04  ctl:test_presetn_alone, test_rst_n_alone; top:core_reset_mid_traffic, apb_reset_mid_traffic; top_reset:core_reset_then_model, apb_reset_then_model (every LLR after the reset against the bit-true model, both builds)
DR-05  sync:carrier_offsets at 256 points; sync:offset_sweep at 2048 and 4096 points (model error rate at 0 dB is an expected failure)
DR-06  ctl:test_commit_against_frame_start; top:commit_frame_start
DR-07  ctl:test_commit_against_frame_start (search set); sync_track:size_change_between_frames; top:end_to_end at 128 and 512 points
DR-08  tfit:short_bursts, worked_layout; ffit:absent_streams_and_erase; top:lookahead_zero_short_bursts
DR-09  tfit:stream_slot_held; top:backpressure_drop
DR-10  cp:test_size_drop_large; top:size_sequence_guard32 (4096, 128, 4096 at guard N/32)
DR-11  top_ml:ml_first_data_symbol (128 points, G = N/32, both builds)
DR-12  tfit:noise_versus_snr
DR-13  eq_llr:latency; tfit:open_frame_release; top:latency_sink_ready (1.994 at 128 points and G = N/32 in the large build with 96 data REs; 112 to 128 data REs miss, expected failures), throughput; top_latency:worst_allocation; breakdown in the interface datasheet, section 10.7.11
DR-14  eq:rank_deficient; eq_llr:rank_deficient_llrs; top:rank_deficient_channel
DR-15  tfit:short_bursts, noise_kept; top:short_bursts_noise
DR-16  ctl:test_frame_rules (R6); tfit:segment_release; top:lookahead_decrease
SR-1   map:map_rebuf_full_drop (allocation by count), map_history_capacity_drop, map_slot_numbers_wrap, map_slot_limit_drop; top:fft_size_decrease (fails, section 3, VF-08)
SR-2   top_ml:ml_burst_drops, ml_no_free_bank; top:ml_burst_with_drop; top_edges:ml_cut_by_frame_end
SR-3   top:gates_open_in_reset
SR-4   map:map_steps_unrotated; top_ml:ml_timing_step
SR-5   sync:carrier_offsets
SR-6   ctl:test_rst_n_one_cycle_pulse; top:one_cycle_core_reset_during_apb
AR-01  fft:test_early_claim, test_three_slots_at_symbol_rate; top:map_overhead; make formal mrx_fft_slots proofs (unbounded)
AR-02  top:idle_core_reset
AR-03  fft:test_size_decrease_to_smallest, test_size_decrease_by_half; map:map_size_change; top:size_decrease_traffic (4096 to 2048), size_sequence_guard32, fft_size_decrease_2048 (long); top_size:size_decrease_tail (4096 to 2048 after LA = 6, every window and admission counted, long)
AR-04  llr:issued_reads_complete; eq:read_backpressure; ffit:ml_read_backpressure; top_stress:sink_pattern (ready toggling, held low for six symbol periods, random 10 % and 90 %, 128 and 256 points, both builds), sink_pattern_ml (the ML RAM reader); top:backpressure_random, backpressure_drop
AR-05  ffit ML pass unit tests; top_ml:ml_first_data_symbol
AR-06  make formal mrx_fft_slots_order and mrx_fft_slots_bound (unbounded)
CR-01  top_reset:one_cycle_reset_address_held, core_reset_latency, apb_reset_latency; top_review:dma_reset_held_address, first_access_after_reset; common:reset_tree; checkers mrx_reset_checker and mrx_top_reset_checker in every top test
CR-02  ffit:idle_before_fit (both builds); checker assertions a_wake_clocked, a_beat_clocked and a_progress_strobe
CR-03  cp:test_late_drop_last_antenna (the last antenna misses its last, second-to-last or fourth-to-last window sample with the FFT always ready, every dropped symbol leaves as one marker and none of its windows is offered); top_review:window_end_withheld (the last antenna withheld 0, 1 or 3 samples before a window ends; the drop itself cannot be forced from the ports, because mrx_fe stalls every lane while one withholds tvalid)
CR-04  top:latency_sink_ready at 128 points in the large build, breakdown in the interface datasheet, section 10.7.11
CR-05  ffit:ml_pass_time and ml_pass_time_128 in both builds (325 of 336 clocks in the small build at 128 points), ml_pass_other_bank; top_ml:ml_first_data_symbol (128 points, G = N/32, M = 1, both builds)
MR-01  ctl:test_second_reset_during_echo (a second reset of one or two cycles at every clk offset from the clear of the first indication until the echo is seen low, pclk 20, 10.07, 5.3 and 1 ns); checker assertions a_indication_owed, a_indication_rise_on_echo_low, a_no_accept_while_owed, a_ack_low_while_owed and a_withdrawn_not_performed
MR-02  ctl:test_first_access_after_short_reset (setup phase at every clk offset of the first three pclk cycles after a reset of one or two cycles, same pclk periods); top_review:first_access_after_reset; top_reset:apb_write_at_core_reset
MR-03  cp:test_open_burst_end_queue_63_one_skip, _64_one_skip, _63_two_skips, _64_two_skips and test_open_burst_end_fit_mode_change; checker assertions open_burst_leaves_entry, open_burst_symbol_taken and marker_only_for_open_burst
MR-04  top_cpe:notched_highest_antenna (both builds, bit errors equal to the float receiver's, no symbol past the decision angle); ls:ls_cpe_faded_lower, ls_cpe_notched_first
MR-05  top_cpe:faded_turns_4096 (turns within 4 standard deviations of the CPE angle noise), faded_turns_4096_edges (within 1 degree, expected failure); ls:ls_cpe_cut_window
MR-06  top_cpe_ml:ml_cpe_faded_edge (centre EVM at or below -40 dB), ml_cpe_rotation, ml_cpe_faded_sums_large; ffit:ml_cpe_faded_lower
MR-07  ls:ls_cpe_faded_lower, ls_cpe_bursts_dr02; top_cpe:faded_lower_antennas
MR-08  ls:ls_cpe_float (sums in all four quadrants)
FR-01  ls:ls_cpe_faded_lower, ls_cpe_cut_window, ls_cpe_power_ratio (both bounds of the first test); top_cpe:notched_highest_antenna, faded_lower_antennas
FR-02  ls:ls_cpe_turned (every antenna, turns up to 15 degrees), ls_cpe_notched_first (highest antenna alone, turns below 2 degrees only)
FR-03  ls:ls_cpe_delay (23 cycles from the forming beat for every choice, a CPE formed past the t-th beat included)
FR-04  ls:ls_cpe_notched_first (first cluster 20 dB down); checker assertion a_precision on sums kept by the checker
FR-05  ls:ls_cpe_faded_lower (two pilots per cluster, formed at the fourth beat)
====== ========================================================================

3 Faults found in verification
==============================

The cases below were found by tests or by reading the design after the
reviews. Each changed the design or stands open, as the table says.

====== ======================================== ============ ======================================== ========================================
ID     Failing case                             Severity     Fix or reason for none                   Covered by
====== ======================================== ============ ======================================== ========================================
VF-01  An estimated rank-one channel is never   data         A firmware threshold on the normalized   eq:rank_deficient;
       exactly singular, so the DR-14 rule      corruption   determinant against the product of the   channel
       never fires and the LLRs are confident                diagonal terms (RANK_LOG2)
VF-02  A burst of two symbols has no residual   lesser       A cluster keeps its last estimate across tfit:noise_kept; top:short_bursts_noise
       anywhere and falls to the noise floor                 segments and frames, the floor only
                                                             before its first estimate
VF-03  A one-layer frame of the large build     data         A layer with zero channel power is       eq:absent_layer;
       gives every RE the two-layer terms, so   corruption   absent and the other takes the one-      top:lookahead_zero_short_bursts
       every layer-0 LLR is zero                             layer terms
VF-04  More than 17 drop markers while a fit    data loss    A run of markers takes one queue entry   tfit:marker_flood, marker_banks
       waits for a stream slot lose notices                  with a count
VF-05  A core reset left the schedule's leading data         The reset clears the schedule table      ctl:test_sched_after_core_reset
       skip count inconsistent with the table   corruption
VF-06  FRAME_END was never raised, so RUNNING   hang         mrx_cp raises FRAME_END once per         cp frame cases;
       stayed set and a bank stayed busy                     accepted frame                           ctl:test_running_across_continued_frames
VF-07  A change of the antenna mask mid-window  data loss    The applied mask changes only at symbol  cp:test_power_change_no_drop
       dropped the symbol                                    starts, and an antenna stays powered
                                                             until its last window is complete
VF-08  After a 4096 to 128 change with LA = 6   data loss    The symbol queues of mrx_tfit and the    top:fft_size_decrease (long);
       the history's 15 slot numbers run out                 mrx_ls CPE hold 256 entries in RAM, and  tfit:queue_deep
       while the large tail fits run, and 66                 mrx_map admits up to 127 symbols with
       symbols are dropped                                   history slots
VF-09  A tracking step that follows a real      data         A tracking step rotates no RE: the       top_ml:ml_timing_step;
       delay after an ML preamble gets a        corruption   window follows the signal, so the        map:map_steps_unrotated
       one-sample ramp removed that the signal               preamble estimate stays valid (the
       does not carry                                        accumulated-step ramp removal is gone)
VF-10  The last antenna's fit waits for its     missed       The fit is released per cluster from     tfit:open_frame_release;
       whole map pass, about N clocks more      requirement  START notices and per-pilot pulses of    top:latency_sink_ready (128 points,
       than the timeline, so the latency target              mrx_ls. The rest of the 128-point gap    G = N/32, 1.994 periods)
       is missed at 128 and 256 points                       closed with shorter FFT, mrx_map,
                                                             mrx_eq and mrx_llr pipelines (CR-04)
VF-11  A dropped last data symbol of an ML      data         mrx_ffit counts the ML symbols that were top_ml:ml_burst_drops
       burst reached mrx_ffit without           corruption   not dropped and releases a burst's bank
       BURST_END, because a marker run carries               after that count has left
       its first marker's descriptor, so the
       burst's bank was never released and
       later bursts used the wrong bank
VF-12  Sync tracking stepped 12 times for a     lesser       The error less the step in flight is     sync_track cases; top_power:
       drift of three samples, because CP peaks              clipped to one sample before it enters   tracking_drift (both builds)
       off by several samples entered the loop               the accumulator
       in full
VF-13  With fits released per cluster, a        data         A history slot is released only after    top_ml:ml_bittrue and every
       preamble's queue entry retired before    corruption   the END notice of the symbol's first     ML top case (checker
       its frame ended, so mrx_map read the                  frame                                    a_hist_bounded)
       slot's pilot count before writing it
       and its history count wrapped
VF-14  With fits reading the history on         data loss    A word that has waited eight cycles, or  ls_hist:hist_tiny_frames; checker
       every cycle, mrx_ls's word writes to the              a second queued word, drops              mrx_ls_hist_checker (queue bound,
       single-port history starve, and mrx_map               ls_hist_rd_ready for a cycle, so a       write wait)
       cannot be held to wait for them                       queue never holds more than three words
VF-15  A read of a pilot whose word is still    data         The write queues and the word being      ls_hist:hist_random_interleave;
       being assembled or queued returns the    corruption   assembled are looked up a cycle after    top:latency_sink_ready
       old value, and waiting for the whole                  the read reaches the port
       word costs latency
VF-16  The history macros have no write mask,   data         The lanes below a frame's first pilot    ls_hist read-back cases;
       so a frame starting mid-word overwrites  corruption   come from the antenna's last flushed     ls:ls_slot_ring_wrap
       the previous slot's last pilots                       word, since slots are contiguous, and
                                                             any other base is a multiple of eight
VF-17  With 127 symbols admitted, the ML CPE    data         A 256-entry single-port sums RAM with a  top_ml cases
       sums overflowed the 8-entry FIFO of      corruption   prefetch FIFO
       mrx_ls_cpe
VF-18  One antenna, frames N clocks apart: a    data         The ML pass is pending from the end of   ffit:ml_shared_port_read
       CPE pilot of the frame after a layer's   corruption   its last preamble frame
       last preamble read its sub-bank before
       the pass had run
VF-19  A marker's skip re-read words that had   data         Landed words count as occupied until     cp checker (landed words counted);
       landed in the lane buffer while their    corruption   popped                                   make formal base case
       RAM copies no longer counted as
       occupied, so the writer could overwrite
       them (windows of 12 samples or fewer,
       which only the proof configuration uses)
VF-20  mrx_eq's RANK control word was defined   missed       Held in mrx_ctl's unit field register    ctl:test_register_read_write
       but mrx_ctl held no bit of it, so        requirement  and wired to mrx_eq's named port
       firmware could not set the rank
       threshold
VF-21  Hard decisions failed in 2 to 6 % of     data         None in the design. FFT_SHIFT must grow  top_power:tracking_half_subcarrier
       the bits at 2048 and 4096 points while   corruption   with N. The top tests use N/2 + 1 from   (long); ref:test_stages_fixed_shift_clip
       every LLR equalled the bit-true model,                1024 points up and check that no bin
       because FFT_SHIFT = 4 saturates a third               clipped
       to a half of the FFT output bins
VF-22  A segment cut recorded at the newest     data         The cut is not recorded when its entry   tfit_hist:short_bursts (random
       queue entry in the cycle that entry      corruption   retires in the same cycle, and a stale   history read holds); checker
       retired outlived it, so the new                       cut is cleared                           mrx_tfit_hist_checker
       segment's symbols retired, and freed                                                           (a_read_live_slot)
       their history slots, while later
       windows still read them
VF-23  A report write error abandoned the       lesser       Every abandoned record not yet counted   dma:test_write_error,
       records in flight without a count, so                 enters DMA_DROPS in the edge that ends   test_error_counts;
       firmware could not account for its                    the stop                                 top_review:dma_error_accounting
       records after clearing the error
VF-24  A SINR record cut before its ring check  lesser       A record is counted once, by the first   dma:test_cut_refused
       and then refused at it was counted                    case that applies
       twice in DMA_DROPS
VF-25  A run of one-RE clusters at one beat     lesser       Stated in the datasheet. The cut record  dma:test_sinr_cut;
       per clock cuts a SINR record once the                 is written with a DROPPED header and     top_review:dma_sinr_cut
       AXI master stalls, and no test forced it              counted
VF-26  The replicated tile registers of the     lesser       The copies carry keep, so synthesis      Yosys synthesis of one wrapper
       RAM wrappers have equal inputs, and                   leaves them apart (a 32 by 32768         instance, flop count); no test
       synthesis merged them back into one                   instance keeps 146 flops instead of
       register per column with the whole                    102)
       fan-out
VF-27  With 127 symbols admitted and the LLR    data         The record and burst-end queues hold     ffit:ml_held_sink_many_bursts (both
       sink held, ML bursts without a bank      corruption   256 entries, for up to 132 symbols in    builds); checker a_ml_no_overflow and
       each queued a record and a burst end in               flight (127 slots, four records in       a_ml_count_window;
       mrx_ffit, and the 16-entry queues                     mrx_tfit, one in the output) and 135     top_ml:ml_burst_drops_held
       overflowed before mrx_map dropped                     bursts, and the count window is
       anything                                              asserted at that bound
VF-28  A rank-deficient RE that went straight   data         The RANK event flop is a busy term of    eq:rank_event_bypass; checker
       to mrx_llr left the RANK event high when corruption   mrx_eq's gate, so the gate gives it the  rank_event_pulse; top_rules:rank_event
       mrx_eq's gate closed, so                              clock that clears it
       EVENT_COUNT[RANK] grew every clock and
       irq could not be cleared
VF-29  PATTERN types at positions at or above S data         The stream list of mrx_tfit keeps only   tfit:pattern_above_cluster;
       entered mrx_tfit's stream list, which    corruption   positions below the S of the symbol's    ffit:pattern_above_cluster;
       shifted the stream numbering and erased               descriptor, through a registered compare top_rules:pattern_unvisited
       every cluster
VF-30  A frame whose last data symbol had no    hang         The first skip after an open burst sends cp:test_open_burst_end and the MR-03
       BURST_END and whose last symbols were                 one burst-end marker (KIND 0, DROP,      cases; tfit:burst_end_marker;
       skips never delivered its last LA data                BURST_END), which ends the fit segment   ffit:ml_burst_end_marker;
       symbols, because skips leave no                       and the ML burst downstream (reviewed,   top_rules:skip_tail,
       descriptor and nothing ended the segment              MR-03)                                   skip_tail_continued, skip_tail_ml
VF-31  A write that met a short core reset      data         The core-in-reset indication is a four-  ctl:test_write_meets_short_core_reset
       ended with PSLVERR and was performed     corruption   phase exchange with an echo, and a       and the MR-01 and MR-02 cases;
       after the reset, because the core                     request that meets it is withdrawn and   top_reset:apb_write_at_core_reset
       cleared its indication before the APB                 raised again (reviewed, MR-01 and MR-02)
       side had seen it
VF-32  DC[a] of mrx_fe and the result words of  lesser       Those registers are reset, and mrx_fe    fe:short_reset_power_state;
       mrx_sync were not reset, and LANES                    takes pm_ant_active from the port in     sync_track:status_cleared_by_reset;
       showed a powered-down lane as joining                 reset and in the first cycle after it    top_reset:status_after_power_up,
       after a one-cycle core reset                                                                   lanes_after_short_reset
VF-33  The sampled SRRC taps, cut at plus and   missed       Firmware corrects the taps per branch of firmware:test_ml_taps_meet_the_branch_ru
       minus 2Q, are not orthogonal, so ML      requirement  Q (sum, first and second moments), and   les, test_ml_acceptance_bit_true;
       smoothing left an error floor near -18                R8 accepts K = 2Q only. The EVM over     top_ml:ml_error_variance, ml_averaging,
       dB, and the acceptance was measured                   every data RE still misses -40 dB at the ml_noiseless_evm,
       against the noiseless smoothing, which                allocation edges (known issue)           ml_noiseless_evm_every_re (expected
       hid it                                                                                         failure)
VF-34  The CPE summed only the antennas below   data         Terms are rounded. The highest antenna's ls:ls_cpe_faded_lower,
       the highest, each term floored. With     corruption   first cluster always takes part, the     ls_cpe_notched_first,
       those antennas 40 dB down the CPE was                 lower antennas only when they pass P_L   ls_cpe_power_ratio, ls_cpe_delay;
       the angle of noise and of the floor                   >= 8 * E_L and hold 1/16 of its fit      top_cpe:faded_lower_antennas,
       bias, and whole symbols decoded wrong at              power per beat, and a CPE without them   faded_probe, faded_lower_antennas_ml,
       full confidence, also for a weak probe                waits until its sum is precise (10.6.4). low_snr_one_burst, low_snr_new_burst,
       beside a strong antenna                               ML sums take every pilot of every        low_snr_mask_change
                                                             antenna. One CORDIC pass (reviewed,
                                                             MR-04 to MR-08 and FR-01 to FR-08)
VF-35  ML sets with K = 2Q reproduced two paths missed       R8 accepts K up to 3Q with five branch   ffit:ml_rule_r8_long_sets,
       N/(4Q) apart only to -34.8 dB            requirement  moments, firmware loads them for Q up to ml_long_filter; firmware:test_ml_taps_re
                                                             13, and 10.8.6.1 gives the served span   produce_the_span; top_ml_span:ml_span
                                                             of each set. Q of 14 to 16 still serve
                                                             N/(6Q) (known issue)
VF-36  Latency at 128 points with more than 96  missed       mrx_map starts its reads 3 clocks        top:latency_sink_ready;
       data REs, after a size decrease and at   requirement  earlier and mrx_ffit offers a cluster 1  map:take_to_read;
       the tail of a burst                                   clock earlier. The size decrease and the top_latency:size_decrease, burst_end
                                                             burst tail are bounded by the FFT rate   (expected failures)
                                                             and the LLR port (interface datasheet
                                                             10.4.6 and 10.7.11), so they stand as
                                                             known issues
VF-37  Gate duty above 15 % with 10 % of the    missed       mrx_tfit skips the weight setup of a     tfit:sparse_walk, pattern_rewritten;
       clusters at 512 points and below         requirement  cached window, walks eight clusters per  top_power:power_duty_continued
                                                             cycle and closes its gate while a fit
                                                             waits for pilots, and the CPE takes
                                                             about 30 cycles instead of 55. 512
                                                             points meets, 128 and 256 points still
                                                             miss (known issue)
VF-38  Port feed-throughs under the composed    missed       The chk_* words, the readies of mrx_fe,  ctl:test_layout_check_link;
       budgets: chk_cluster_size of mrx_ctl,    requirement  mrx_llr and mrx_ffit, the link ports of  fe:short_reset_power_state; eq, ffit,
       the readies of mrx_fe, mrx_llr and                    mrx_eq and the history read request of   tfit and ls_hist unit tests; make synth
       mrx_ffit, eq_ffit_ready and the output                mrx_tfit come from flops. mrx_ls grants
       FIFO of mrx_eq, and tfit_hist_rd_en of                the request of the next cycle with a
       mrx_tfit                                              registered ls_hist_rd_ready (10.6.3)
VF-39  A cut fit window at a burst's edge makes data         Noise lower antennas pass P_L >= 8 * E_L top_cpe:faded_turns_4096_edges (expected
       the lower antennas' residual E_L small   corruption   only where the own weight is 8/9 or      failure of its 1 degree limit),
       (a sixth of their noise with three                    more, so at w = 5/6 they are left out.   faded_turns_4096;
       window terms), so the first CPE test                  The edge windows of PERIOD 3 and 4 with  ls:ls_cpe_cut_window
       passed on faded antennas and the edge                 w of 13/14 and 25/26 remain (FR-07)
       symbols stayed early. At 4,096 points
       the last symbol of a burst kept 1.97 of
       its 4 degrees of turn
VF-40  A previous symbol without pilots has     data         No CPE state crosses symbols any more:   top_cpe:pilot_free_rows_faded [both];
       P_L' = P_H' = 0 and satisfied the second corruption   every symbol chooses from its own sums,  ls:ls_cpe_pilot_free
       CPE test, so the symbol after a pilot-                and a pilot-free row is formed at its
       free row stayed early even with the                   first beat with a zero CPE (10.6.4)
       lower antennas faded
VF-41  The residual d = r - f carries the       lesser       The first test needs P_L >= 8 * E_L,     top_cpe:late_first_symbol_latency (128
       symbol's own CPE and any fit error, and               which healthy antennas pass from about 7 points, 10 dB, every antenna);
       with the bound of VF-39 healthy lower                 dB at w = 0.3 and turns below about 20   ls:ls_cpe_low_snr, ls_cpe_turned
       antennas passed the first test only from              degrees. Below that the CPE still waits
       about 17 dB pilot SNR at 4,096 points,                (FR-08, known issue)
       so at moderate SNR the first symbol of a
       burst waited for the whole fit of the
       highest antenna
VF-42  With every antenna in the ML sums, four  data         The ML sums and the ffit_ls_cpe link are found by reasoning; ffit and ls unit
       antennas of 1,024 pilots at full scale   corruption   37 bits wide, as are X and Y of mrx_ls   models use the 37-bit width
       give X = 2^35, one past a 36-bit signed
       sum
VF-43  The CPE waited for the highest antenna's missed       The CPE is chosen at the highest         top_latency:stream_symbol_latency[fit1-
       whole fit in FIT_MODE 1, on pilot-free   requirement  antenna's first cluster (10.6.4), and a  224] (1.819), [snr12-96];
       rows and when it went late, and missed                symbol whose first beat is empty is      top_cpe:pilot_free_rows_latency;
       the latency target where the design had               formed at that beat with a zero CPE      ls:ls_cpe_pilot_free, ls_cpe_delay
       met it (2.056 symbol periods at 256                   (reviewed, FR-01 to FR-08)
       points in FIT_MODE 1, 2.278 on pilot-
       free rows at 128 points)
VF-44  Latency at 128 points with 112 to 128    missed       mrx_map reads a frame in 129 clocks and  top:latency_sink_ready
       data REs, and of the last symbols of an  requirement  starts 5 after the take, mrx_tfit reads  [large-7-pilots*];
       N_max burst                                           a pair's first cluster alone and counts  top_latency:stream_symbol_latency [one-
                                                             a cluster on its streams, mrx_eq and     pilot-120, odd-free-128], burst_end
                                                             mrx_llr lost two stages each: 2.002,     (expected failures); map:take_to_read
                                                             2.015 and 2.047 symbol periods remain
                                                             (known issue). The burst tail is bound
                                                             by the shared FFT and the LLR port
                                                             (10.7.11)
VF-45  Gate duty above 15 % with 10 % of the    missed       None in this release. The fixed cost per top_power:power_duty_continued (expected
       clusters at 256 and 128 points           requirement  antenna job remains (known issue)        failures)
VF-46  Verilator 5.052 multiplies two 9- to     lesser       The models are compiled with -fwrapv,    common:test_lzc_product (array and plain
       16-bit array elements in C++ int without              and mrx_eq_solve uses mrx_lzc again      lanes)
       a cast, and GCC folded later tests of a
       product of 2^31 or more, so a leading-
       zero count lagged in the model
====== ======================================== ============ ======================================== ========================================
