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
DR-03  Next ML burst overwrites the ML RAM      data         Two ML banks owned until the burst's     not built (ML mode is later work)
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
DR-11  First ML data symbol reads the ML RAM    data         Two-value pass on sub-banks, ML CPE      not built (ML mode is later work)
       before the pass writes it                corruption   from the history after the pass
DR-12  Residual needs a second pass over the    missed       Residual from per-stream sums in the     see section 2
       window                                   requirement  same pass
DR-13  Equalizer waits for the whole symbol's   missed       Equalizer trails the last antenna's fit  see section 2
       fit and misses latency at 128 points     requirement  cluster by cluster
DR-14  Saturated determinant reciprocal gives   data         Reciprocal covers determinants down to   see section 2
       confident LLRs on a rank-deficient       corruption   the floor squared, SINR forced to zero
       channel                                               below
DR-15  Short segments have no residual degrees  lesser       Shapes under three pilots carry no       see section 2
       of freedom and the noise falls to the                 residual, the segment's last estimate
       floor                                                 is kept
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
SR-2   A dropped preamble or last data symbol   hang         Every dropped symbol continues as a      not built (ML mode is later work);
       of an ML burst stalls the receiver or                 marker descriptor, so bank releases and  markers are in the fit-mode path
       leaks an ML bank                                      erasure happen in order
SR-3   Idle units and powered-down lanes get    data         Every gate enable is forced on while     see section 2
       no clock edge during synchronous reset   corruption   rst_n is asserted
SR-4   A timing step after the preamble leaves  data         The descriptor carries the accumulated   see section 2
       an uncorrected phase ramp on the ML      corruption   step and mrx_map removes its ramp
       estimate
SR-5   The fractional offset is subtracted      data         The cross-correlator estimate, taken on  see section 2
       twice from the integer estimate          corruption   already corrected samples, is rounded
                                                             directly
SR-6   A core reset shorter than a pclk period  hang         The core-in-reset indication is held     see section 2
       during an APB access hangs the bus                    until the bridge drops its request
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
DR-04  ctl:test_presetn_alone, test_rst_n_alone; top:core_reset_mid_traffic, apb_reset_mid_traffic
DR-05  sync:carrier_offsets at 256 points; sync:offset_sweep at 2048 and 4096 points (model error rate at 0 dB is an expected failure)
DR-06  ctl:test_commit_against_frame_start
DR-07  ctl:test_commit_against_frame_start (search set); top:end_to_end at 128 and 512 points; tracking is not built
DR-08  tfit:short_bursts, worked_layout; ffit:absent_streams_and_erase; top:lookahead_zero_short_bursts
DR-09  tfit:stream_slot_held; top:backpressure_drop
DR-10  cp:test_size_drop_large (4096, 128, 4096 at guard N/32)
DR-12  tfit:noise_versus_snr
DR-13  eq_llr:latency; top:latency_sink_ready
DR-14  eq:rank_deficient; eq_llr:rank_deficient_llrs; top:rank_deficient_channel
DR-15  tfit:short_bursts
DR-16  ctl:test_frame_rules (R6); tfit:segment_release
SR-1   map:map_rebuf_full_drop (allocation by count); top:fft_size_decrease
SR-3   top:gates_open_in_reset
SR-4   map:map_random_layouts (ramp removal); the ML case is not built
SR-5   sync:carrier_offsets
SR-6   ctl:test_rst_n_one_cycle_pulse; top:one_cycle_core_reset_during_apb
====== ========================================================================
