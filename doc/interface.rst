.. ============================================================================
.. interface.rst : ports, registers, tables, descriptor and unit links
.. ============================================================================

==============================
Malambo-RX Interface Datasheet
==============================

1 Design
========

Malambo-RX is an OFDM inner receiver. Time-domain samples from up to four
antennas enter on one AXI4-Stream each, are synchronized, framed, transformed
by one shared FFT, mapped into pilots and data resource elements (REs),
channel-estimated by least-squares line fits over pilots, equalized by MMSE
and demapped to 8-bit log-likelihood ratios (LLRs) on one AXI4-Stream. A
128-bit AXI4 master writes reports to memory, and an APB4 port holds the
registers and tables.

Both builds come from one RTL, set by the three parameters in the table
below.

============== ========== ========== ==========================================
Parameter      Large      Small      Meaning
============== ========== ========== ==========================================
NUM_ANT        4          2          Antennas (A)
NUM_LAYER      2          1          Spatial layers (L)
FFT_LOG2_MAX   12         11         log2 of the largest FFT size (N_max)
Core clock     491.52 MHz 245.76 MHz clk, four clocks per antenna sample
============== ========== ========== ==========================================

In this document N is the FFT size of a frame (128 to N_max), G the guard
length (N/4, N/8, N/16 or N/32), S the cluster size (8 to 32 subcarriers) and
T = 4(N+G) the symbol period in core clocks.

1.1 Numbers and conventions
---------------------------

A complex value of 16-bit I and Q occupies 32 bits with I in bits 15:0 and Q
in bits 31:16, both two's complement. An angle of 16 bits covers one turn, so
2^16 is 2*pi. Rounding is to nearest with ties away from zero unless a unit's
section says otherwise. Sample indices are 32-bit counters of sample periods
that wrap, and they are compared by their signed difference.

Subcarriers are numbered by their logical index sc = (k + N/2) mod N, where k
is the FFT bin, so sc ascends with frequency and sc = N/2 is DC. Clusters are
contiguous runs of S subcarriers: cluster c holds subcarriers
FIRST_SC + c*S to FIRST_SC + c*S + S - 1, for c from 0 to NUM_CLUSTERS - 1,
and must lie inside [0, N). Positions inside a cluster are counted from 0, so
the first reference document's pilots at positions 5 and 9 (counted from 1)
are pattern positions 4 and 8.

Data REs carry Gray-mapped square QAM with unit average power. For 2^q points
(q = 2, 4, 6 or 8) bits b0 to b(q-1) of an RE are mapped with b0, b2, ...
on I and b1, b3, ... on Q. On each axis with bits (s, a1, ..., a(m-1)),
m = q/2, the level is (1 - 2s) * A_m, where A_1 = 1 and
A_k = 2^(k-1) - (1 - 2*a1) * A_(k-1)(a2, ...). The point is
(I + jQ) / sqrt(2(4^m - 1)/3). An LLR is positive when its bit is more likely
0.

A pilot of layer l is boost_l * exp(j*pi*p/4), where p is the 3-bit pilot
sequence value. The channel estimate of an RE is therefore expressed in the
units of the FFT output per unit transmitted amplitude.

2 Clocks, resets and power
==========================

All logic runs on clk except the APB side of the bridge, which runs on pclk.
The two clocks are asynchronous. Every register is reset synchronously by the
active-low reset of its own domain (rst_n for clk, presetn for pclk), except
the core's synchronizer of the APB bridge's echo (section 2.1). Each
reset port feeds a registered reset tree (section 2.3), so the logic of a
domain enters and leaves reset three cycles after its port. The port-facing
outputs in the table below do not wait for the tree. They take their reset
values in the cycle the reset port is asserted and keep them until the tree
has released, three cycles after the port. Control state is reset, and no
behaviour depends on initial values.

The table below lists what each port does while each reset is asserted, from
the cycle its port falls until the tree has released.

===================== ========================== ==============================
Port                  rst_n asserted             presetn asserted
===================== ========================== ==============================
s_axis_ant_tready     low                        unaffected
m_axis_llr_tvalid     low                        unaffected
m_axi_awvalid, wvalid low                        unaffected
m_axi_bready          low                        unaffected
m_axi_arvalid, rready low (always)               unaffected
irq                   low                        unaffected
rf_gain               0                          unaffected
rf_ant_en             all zero                   unaffected
s_apb_pready          wait states, then PSLVERR  low
s_apb_pslverr         (section 2.1)              low
===================== ========================== ==============================

2.1 APB bridge
--------------

An APB transfer crosses to the core by a four-phase request and acknowledge
handshake, idle low on both sides, through two-flop synchronizers. Each side
receives a synchronized indication that the other domain is in reset and
holds its handshake flops cleared while it sees it. The core acts only on a
request that it has seen low since its own reset ended, and the bridge raises
a request only while the acknowledge is low.

The core-in-reset indication is itself a four-phase exchange, in which an
echo from the bridge is the acknowledge. The core records an owed reset in
the cycle rst_n is asserted, and its acknowledge is cleared in the same
cycle. While a reset is owed or the indication is high, the acknowledge
stays low and the core accepts no request. The indication rises once a
reset is owed and the core sees the echo low, which is in the cycle rst_n
is asserted unless the bridge has not yet dropped the echo of an earlier
reset. The bridge raises the echo once it sees the indication with no
request high, and it raises no request while it sees the indication or the
echo. The core clears the indication and the owed reset only after the
reset tree has released and it has seen the echo high and the request low.

The core's synchronizer of the echo is not reset by rst_n, because a reset
value would either show an echo that the bridge has not raised or hide one
that it has not dropped. It follows the bridge's echo flop, which presetn
clears, so it is known two clk cycles after the APB side has entered reset
with clk running. A core reset of any length, even one clk cycle between two pclk
edges, is therefore seen by the bridge before the core takes another
request, and a request that the core sees beside the echo is never one
raised after the bridge saw the indication.

A request that meets the indication before its acknowledge is withdrawn and
issued again once the bridge sees the indication low and has dropped its
echo. The transfer is held in wait states meanwhile. It ends with PSLVERR only if the
bridge sees the indication for 16 consecutive pclk cycles while it waits
(section 6.2). The table below gives the outcome of a transfer that meets a
core reset.

============================================ ==================================
Transfer                                     Outcome
============================================ ==================================
pending, the bridge sees the acknowledge     completes normally, performed
first                                        before the reset
pending, the bridge sees the indication      withdrawn, then as the row below
first
started while the bridge sees the            wait states, then served after the
indication or the echo                       reset, or PSLVERR without being
                                             performed after the reset
============================================ ==================================

A withdrawn request that the core accepted before the owed reset was
recorded was performed before the register block entered reset, so the
reset clears it. A table keeps such a write, and the request issued again
writes the same value. A transfer that ends with PSLVERR at a core reset
therefore leaves no register changed after the reset, and every transfer
that completes without PSLVERR after the bridge has seen the indication is
performed after the reset. A table write that ends with PSLVERR may or may
not have reached its table. When presetn alone is asserted, the bridge
returns to idle, and a request that had already crossed completes in the
core with its response discarded. The outcome of an access in the first
cycle after either reset ends is given in section 2.3.

2.2 Clock gates
---------------

Each unit, and each antenna lane of mrx_fe and mrx_cp, runs on its own gated
clock from one latch-based gate module (mrx_clock_gate). A unit computes its
enable from its input valid, its own busy state and table requests
(mrx_map, mrx_tfit and mrx_ffit wake on every table request), so the first
cycle of new work is always clocked. Every term of
an enable is a registered signal (a flop of the unit, a free-running flop, or
the registered valid or strobe of the upstream link), joined through at most
one gate, so that no path runs from a neighbour's combinational ready or
compare into a clock gate. A wake term that a unit must see while its own
clock is stopped is held in a free-running flop or sent as a registered
strobe by the sender, because a flop on the stopped clock cannot see a level
change. mrx_fft, mrx_map, mrx_ls, mrx_tfit, mrx_ffit, mrx_llr and the
report DMA form their enables in mrx_clock_gate_hold (section 11.3), which
holds the busy decode of the unit a clock late in a free-running flop.
Every enable is also forced on while the unit's or lane's own reset from
the tree of section 2.3 is low, including those of powered-down lanes, so
every flop sees its synchronous reset. No enable depends on the rst_n port
itself. The enabled-cycle counters count only cycles outside reset.

The table below lists the gate indices used by the counters.

===== ================= ===========================================
Index Gate              Unit part
===== ================= ===========================================
0     FE                NCO, CORDIC and sample index of mrx_fe
1-4   FE_LANE0-3        input lane of antenna 0 to 3
5     SYNC_CP           CP autocorrelator
6     SYNC_XC           cross-correlator
7     CP                framing, window queue and interleaver
8-11  CP_LANE0-3        window FIFO of antenna 0 to 3
12    FFT               mrx_fft
13    MAP               mrx_map
14    LS                mrx_ls
15    TFIT              mrx_tfit
16    FFIT              mrx_ffit
17    EQ                mrx_eq
18    LLR               mrx_llr
19    DMA               report DMA of mrx_ctl
===== ================= ===========================================

Lane gates above NUM_ANT are absent and their counters read zero.

2.3 Reset tree
--------------

Each reset port enters through one reset wrapper (mrx_reset, section 11.7)
and a registered tree of fixed depth three: a root flop, branch flops and one
leaf flop for every unit and for every antenna lane of mrx_fe and mrx_cp. A
tree flop drives at most eight loads, and a leaf drives only the reset input
of its own unit or lane. The wrapper also keeps a quiet signal that falls
with the port and rises with the leaves. It masks the port-facing outputs of
section 2, so they never show the state of a unit that has not yet seen its
reset. The table below lists the leaves and the outputs under the quiet
signal of each domain.

====== ============================================ ============================
Domain Leaves                                       Outputs under quiet
====== ============================================ ============================
clk    mrx_ctl, mrx_fe, the A lanes of mrx_fe,      s_axis_ant_tready,
       mrx_sync, mrx_cp, the A lanes of mrx_cp,     m_axis_llr_tvalid,
       mrx_fft, mrx_map, mrx_ls, mrx_tfit,          m_axi_awvalid, m_axi_wvalid,
       mrx_ffit, mrx_eq, mrx_llr                    m_axi_bready, irq, rf_gain,
                                                    rf_ant_en
pclk   APB side of the bridge                       s_apb_pready, s_apb_pslverr
====== ============================================ ============================

The core quiet signal also sets the bridge's core-in-reset flop and blocks
its acknowledge (section 2.1). Let a reset port be low in cycles 0 to L-1 of
its own clock, with L of at least one, and high from cycle L. The table
below gives the cycles of each step.

=============================================== ===========
Step                                            Cycles
=============================================== ===========
outputs under quiet at their reset values       0 to L+2
units running on, their port outputs masked     0 to 2
every leaf low, units in reset                  3 to L+2
first normal cycle                              L+3
=============================================== ===========

The table below gives the resulting latencies, counted in cycles of the
domain's own clock from the first cycle in which the port is low (assertion)
or high (release).

====== ======= ================== ================== =================
Domain Port    Assertion at ports Assertion at units Release
====== ======= ================== ================== =================
core   rst_n   0 clk              3 clk              3 clk
APB    presetn 0 pclk             3 pclk             3 pclk
====== ======= ================== ================== =================

A reset of one cycle therefore resets every unit exactly once, in cycle 3,
and the ports stay quiet for four cycles. The tree flops have no reset of
their own, so at power-up each reset port must be held low for at least
three cycles of its clock before the leaves are known. The quiet outputs
follow the port from the first cycle. Transfers offered to the block in
cycles L to L+2, the first three cycles after a reset ends, are held as
below, because the logic behind the ports is still in reset.

* Antenna input: tready stays low until cycle L+3, when it follows the input
  FIFO again, so a beat offered in cycle L is accepted in cycle L+3 at the
  earliest.
* LLR output and report master: no valid before cycle L+3. BREADY rises in
  cycle L+4.
* APB after presetn alone: the transfer is held in wait states until the
  bridge has left reset and exchanged its reset indication with the core,
  and it then completes normally.
* APB after rst_n alone: the transfer is held in wait states while the
  bridge sees the core-in-reset indication or its own echo, and a request
  raised before the bridge sees the indication is withdrawn and issued again
  (section 2.1). The indication clears once the tree has released and the
  echo has crossed to the core, and the bridge sees it clear two to three
  pclk cycles later. The transfer completes normally, performed after the
  reset, unless the bridge sees the indication for 16 consecutive pclk
  cycles (section 6.2). For a reset of one or two clk cycles, including one
  whose indication waits for the echo of an earlier reset, this holds
  whenever the pclk period is at least half the clk period. Otherwise the
  transfer ends with PSLVERR without being performed after the reset.

pclk may run at any period of at least half the clk period. Every pclk in
this range is timed, because the sign-off constraints clock pclk at its
fastest end and bound the bridge's paths between the two clocks
(Malambo-RX Sign-off Datasheet, section 2.3). A faster pclk is not
supported. The table below gives the fastest pclk of each build.

====== ============ ==================== ==============
Build  clk period   Shortest pclk period Fastest pclk
====== ============ ==================== ==============
Large  2034 ps      1017 ps              983 MHz
Small  4069 ps      2034.5 ps            491.52 MHz
====== ============ ==================== ==============

3 Ports of mrx_top
==================

The table below lists the ports. Widths use A = NUM_ANT.

===================== ====== ======== =========================================
Port                  Dir    Width    Description
===================== ====== ======== =========================================
clk                   in     1        core clock
rst_n                 in     1        core reset, synchronous, active low
pclk                  in     1        APB clock
presetn               in     1        APB reset, synchronous, active low
scan_enable           in     1        forces every clock gate open (test)
s_axis_ant_tdata      in     32*A     antenna a in bits 32a+31:32a
s_axis_ant_tvalid     in     A        one per antenna
s_axis_ant_tready     out    A        one per antenna
s_apb_paddr           in     24       byte address
s_apb_psel            in     1
s_apb_penable         in     1
s_apb_pwrite          in     1
s_apb_pwdata          in     32
s_apb_pstrb           in     4        byte strobes (only all-ones is legal)
s_apb_pprot           in     3        ignored
s_apb_prdata          out    32
s_apb_pready          out    1
s_apb_pslverr         out    1
m_axis_llr_tdata      out    64       LLR i in bits 8i+7:8i
m_axis_llr_tkeep      out    8
m_axis_llr_tlast      out    1        last beat of a packet
m_axis_llr_tuser      out    32       see 3.2
m_axis_llr_tvalid     out    1
m_axis_llr_tready     in     1
m_axi_aw*             out/in          AXI4 write address (see 3.3)
m_axi_w*              out/in          AXI4 write data, 128 bits
m_axi_b*              in/out          AXI4 write response
m_axi_ar*, m_axi_r*   out/in          read channels, present and idle
irq                   out    1        level, active high
rf_gain               out    8        gain word to the RF front end
rf_ant_en             out    A        per-antenna RF enables
===================== ====== ======== =========================================

3.1 Antenna input
-----------------

Each antenna stream carries one complex sample per beat (I in bits 15:0, Q in
bits 31:16). TLAST, TKEEP and TUSER are absent. A beat is accepted when
tvalid and tready are both high. tready is low only while the antenna's
16-entry input FIFO is full, or from the cycle rst_n is asserted until the
reset tree has released (section 2.3). A full FIFO counts stall
cycles (events STALL0 to STALL3). An antenna that is powered down keeps
tready high and its samples are discarded before its lane.

3.2 LLR output
--------------

LLRs leave in packets, each holding the LLRs of one layer of one cluster of
one data symbol, layer 0 before layer 1 and clusters in ascending order.
Inside a packet REs ascend in subcarrier and the LLRs of each RE follow in bit
order b0 first, packed without gaps across REs, byte 0 of a beat first. TLAST
marks the last beat of a packet, and TKEEP marks the valid bytes of a partial
last beat (contiguous from byte 0). TUSER is constant over a packet and has
the fields in the table below.

======== ========= ============================================================
Bits     Field     Meaning
======== ========= ============================================================
7:0      FRAME     frame count (FRAME of the descriptor)
15:8     SYMBOL    symbol index in the frame
24:16    CLUSTER   cluster index c
25       LAYER     layer
29:26    USER      user from the symbol schedule
30       EOS       last packet of the symbol
31       ERASE     the packet's LLRs are forced to zero
======== ========= ============================================================

The payload is stable while tvalid is high and tready low.

3.3 Report master
-----------------

The report master uses the AXI4 write channels with 4-bit IDs (always 0),
32-bit addresses, INCR bursts of at most 16 beats of 128 bits that never
cross a 4 KB boundary, AWSIZE = 4, AWCACHE = 4'b0011 and AWPROT = 3'b000.
WSTRB is all ones except on the last payload beat of a record, at most four
bursts are outstanding, and BREADY is high outside reset except in the first
normal cycle after it (section 2.3). Read channels are
present with arvalid and rready held low. The report DMA and its records
are described in section 10.11.

4 Symbol descriptor
===================

mrx_cp captures a descriptor when a symbol starts, from the active frame set
and the symbol schedule table. It travels with the symbol through every
unit, and no unit reads a per-frame register for a symbol in flight. The
descriptor is 176 bits wide with the fields in the table below. Field names
are those of rtl/common/mrx_defs.vh.

=========== ============= ====================================================
Bits        Field         Meaning
=========== ============= ====================================================
7:0         FRAME         frame count, incremented at every frame start
15:8        SYMBOL        symbol index in the frame
16          BANK          table bank of the frame
20:17       FFT_LOG2      log2 N, 7 to FFT_LOG2_MAX
22:21       GUARD         0: N/4, 1: N/8, 2: N/16, 3: N/32
33:23       WIN_OFFSET    FFT window offset into the prefix, 0 to G
35:34       KIND          0 skip, 1 data, 2 preamble
36          PRE_LAYER     layer of a preamble symbol
37          BURST_START   first symbol of a burst
38          BURST_END     last symbol of a burst
46:39       BURST_SYM     symbol index in its burst (pattern row is this mod P)
47          SEG_START     a fit segment starts here
51:48       USER          user
53:52       MOD0          layer-0 modulation: 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
55:54       MOD1          layer-1 modulation
57:56       FIT_MODE      0 time fit, 1 linear fallback, 2 ML smoothing
61:58       LB            fit lookback
64:62       LA            fit lookahead
68:65       ANT_MASK      antennas active for this symbol
71:69       REPORT        bit 0 noise record, bit 1 SINR record, bit 2 snapshot
75:72       STEP_ACC      signed sum of timing steps since the burst start
76          DROP          marker of a dropped symbol, no data follows
82:77       CLUSTER_SIZE  S
94:83       FIRST_SC      first subcarrier of cluster 0
104:95      NUM_CLUSTERS  1 to 512
106:105     PERIOD        pattern period P - 1
122:107     RBOOST0       1/boost of layer 0, unsigned 2.14
138:123     RBOOST1       1/boost of layer 1, unsigned 2.14
142:139     FFT_SHIFT     FFT output scale (see the FFT section)
166:143     NOISE_FLOOR   noise power floor (see the equalizer section)
170:167     LLR_SHIFT     LLR scale (see the demapper section)
173:171     ML_M          preambles per layer in ML mode, M - 1
174         FRAME_LAST    last symbol of the frame
175         reserved,     zero
=========== ============= ====================================================

SEG_START is set on a burst start, on a timing step, on a change of ANT_MASK
and on the first symbol after a dropped symbol. Skip symbols have no
descriptor downstream of mrx_cp. A dropped symbol continues as a marker
(DROP set) through every later unit in order, so segment ends, slot releases
and bank retirement happen in order whatever was dropped. The only marker
with KIND 0 is the burst-end marker that mrx_cp sends at the first skip
symbol after a burst left open, for example a frame that ends in skip
symbols after a data symbol without BURST_END (section 10.3.3). It is no
dropped symbol, and it ends the burst and the fit segment of the symbol
before it. STEP_ACC changes
no RE, because a timing step moves the window with the signal and so leaves
the channel seen through it unchanged (section 10.5.5).

5 Unit links
============

Every link below runs on clk. A link with valid and ready transfers a beat on
a cycle where both are high, and its payload is stable while valid is high
and ready low. A link with valid only has a consumer that accepts every beat.
Symbols pass every link in order, and within a symbol antennas ascend.

5.1 mrx_fe to mrx_sync and mrx_cp
---------------------------------

Valid only. Sample k of every running antenna leaves on consecutive beats in
ascending antenna order, then sample k+1. Sample k of every antenna has been
derotated by the same NCO phase.

============= ====== ==========================================================
Signal        Width  Meaning
============= ====== ==========================================================
fe_valid      1      beat valid
fe_ant        2      antenna
fe_index      32     global sample index k
fe_data       32     derotated sample, 16-bit I/Q
fe_running    A      lanes that are running
============= ====== ==========================================================

5.2 mrx_sync to mrx_cp
----------------------

sync_start_valid pulses once per detected frame with sync_start_index, the
sample index of the first prefix sample of symbol 0 (the peak plus the
signed FRAME_OFFSET of the search set). sync_step_valid with sync_step
(2-bit signed, -1 or +1) requests a timing step at the next symbol boundary
(tracking). mrx_cp returns cp_framing (high while a frame is being framed)
and cp_frame_end (a pulse after the last symbol of a frame). A start index
that has already passed when it reaches mrx_cp is rejected like a frame that
fails its checks.

mrx_sync also drives the frequency correction of the NCO in mrx_fe.
sync_nco_valid (one cycle) with sync_nco_delta (32 bits) replaces the
correction C, in units of 2^-32 cycle per sample, that mrx_fe adds to its
NCO_FREQ word.

5.3 mrx_ctl to mrx_cp
---------------------

On a frame start mrx_cp pulses cp_frame_req. mrx_ctl answers within four
cycles with ctl_frame_ack and ctl_frame_ok. When the frame is accepted, the
committed set (or, if none is committed, the active set) is the active set,
FRAME has been incremented, and act_tmpl (a descriptor with the frame-level
fields filled in), act_num_symbols (also to mrx_sync) and act_continue describe the frame until
the next ack. mrx_cp reads schedule entries by sched_rd_en, sched_rd_bank and
sched_rd_addr, with sched_rd_data three cycles later. It reports every captured
non-skip descriptor by desc_capture_valid with its bank, and mrx_llr reports
each retired symbol (sent, dropped or marker) by retire_valid with its bank.
mrx_ctl counts the symbols in flight per bank from these.

5.4 mrx_cp to mrx_fft
---------------------

A window starts with a beat that has sof set and transfers when cp_fft_valid
and fft_cp_ready are both high. The remaining N - 1 samples follow on the
next N - 1 clocks with cp_fft_valid high, and ready is not sampled for them.
eof marks the last sample. A marker is one beat with sof, eof and marker
set and no samples. A sof beat that is not accepted is held unchanged until
it is. fft_cp_ready is a register: it is high in a cycle only when the same
sof beat was offered in the previous cycle and could enter then (the
admission rule of section 10.4.3), so a sof beat is never accepted in the
first cycle it is offered. The table below lists the signals.

============= ====== ==========================================================
Signal        Width  Meaning
============= ====== ==========================================================
cp_fft_valid  1
fft_cp_ready  1      sampled on sof beats only
cp_fft_sof    1      first sample of a window
cp_fft_eof    1      last sample of a window
cp_fft_marker 1      a marker beat
cp_fft_ant    2      antenna of the window
cp_fft_desc   176    descriptor, valid on sof
cp_fft_peak   16     largest abs(I) or abs(Q) in the window, valid on sof
cp_fft_data   32     time sample
============= ====== ==========================================================

5.5 mrx_fft to mrx_map
----------------------

The FFT output buffer has three slots of N_max words. Each slot is owned by
one side at a time. The FFT presents its oldest entry, a frame whose bins
are all written or a marker, on fft_map_valid with the slot, antenna,
descriptor, marker flag and frame exponent. mrx_map takes it by
map_fft_ready, and from that cycle on the frame's slot belongs to mrx_map
until mrx_map releases it by a one-cycle pulse on map_fft_done. Slots are
released in the order they were taken, and a marker takes no slot and is
never released. mrx_map reads by map_fft_rd_en, map_fft_rd_slot and
map_fft_rd_addr (the FFT bin), and fft_map_rd_data is valid exactly two
cycles later. A read of a slot that mrx_map does not own is ignored.

mrx_map reads a frame on consecutive cycles once it has started it, and it
reports the reads that remain on map_fft_left. While map_fft_left is not
zero, it counts the reads of the oldest slot that mrx_map holds from this
cycle to the release, one is read in every cycle, and map_fft_done comes
with the last read (map_fft_left of 1). A frame whose reads have not
started, and every cycle of a mapper that reads with gaps, shows zero. The
FFT admits frames on this count (section 10.4.3), so a count that is too low
lets the FFT write into a slot that mrx_map still reads. The table below lists
the signals of the link, with M = FFT_LOG2_MAX.

================= ====== ======================================================
Signal            Width  Meaning
================= ====== ======================================================
fft_map_valid     1      the oldest entry is presented
map_fft_ready     1      mrx_map takes the presented entry
fft_map_slot      2      slot of the frame, 0 to 2
fft_map_ant       2      antenna
fft_map_desc      176    descriptor
fft_map_marker    1      the entry is a marker
fft_map_exp       5      frame exponent, two's complement (0 for a marker)
map_fft_done      1      releases the oldest slot that mrx_map holds
map_fft_left      M+1    reads of that slot from this cycle to its release
map_fft_rd_en     1      read request
map_fft_rd_slot   2      slot read
map_fft_rd_addr   M      FFT bin k
fft_map_rd_data   32     Y[k], three cycles after the request
================= ====== ======================================================

5.6 mrx_map and mrx_ls to mrx_tfit
----------------------------------

After each antenna frame of a symbol is in the pilot history, mrx_ls
pulses ls_tfit_valid with the descriptor, the antenna and the history slot
(ls_tfit_slot, SLOT_W bits). A marker is passed the same way with DROP set
and no slot. mrx_tfit reads the history by tfit_hist_rd_en, tfit_hist_rd_ant,
tfit_hist_rd_slot and tfit_hist_rd_cluster (the ordinal of the cluster among
the allocated clusters), one request per clock. Four cycles later
ls_hist_rd_data returns four consecutive raw pilot estimates of that symbol
in 32-bit lanes, starting at the first pilot of that cluster. Lanes past the
cluster's own pilots hold the first pilots of the following clusters, so one
read serves two clusters of up to two pilots each. A pulse on
tfit_hist_free releases the oldest history slot.

For every data symbol and every active antenna, mrx_tfit then sends mrx_ls
its fitted line at the symbol together with the symbol's own raw pilot, one
per pilot of the symbol, on tfit_ls_valid with tfit_ls_ant, tfit_ls_fit,
tfit_ls_raw and tfit_ls_last (the last beat of that antenna). An antenna with
no pilot in the symbol sends one beat with tfit_ls_empty set. tfit_ls_last
and tfit_ls_empty are low on every cycle without tfit_ls_valid.

5.7 mrx_ls to mrx_eq
--------------------

One common phase error per data symbol, in symbol order, on ls_eq_cpe_valid
and eq_ls_cpe_ready, with ls_eq_cpe_angle (16 bits) and ls_eq_cpe_phasor, the
value exp(-j*angle) in signed 2.14 I/Q.

5.8 Data RE buffer (mrx_map to mrx_eq)
--------------------------------------

mrx_map writes the data REs of every mapped data symbol, for all active
antennas, in symbol and subcarrier order into a circular buffer of
8 * N_max RE addresses per antenna. mrx_eq reads by eq_rebuf_rd_en and
eq_rebuf_rd_addr, at most once every two clocks, and map_rebuf_rd_data
returns the RE of every antenna (antenna a in bits 32a+31:32a) three cycles
later. eq_rebuf_rd_ptr is the release pointer (modulo twice the capacity):
every RE before it is free. mrx_map allocates by RE count, so a small symbol
takes only its own REs.

5.9 mrx_ffit to mrx_eq
----------------------

Valid and ready, one beat per data RE, packetized by symbol. The first beat
of a symbol has sos set and carries the descriptor, the last has eos set. A
symbol with no data RE to equalize (a preamble, a symbol whose clusters are
all erased without REs, or a marker) is one beat with sos, eos and marker
set.

================== ========= ==================================================
Signal             Width     Meaning
================== ========= ==================================================
ffit_eq_valid      1
eq_ffit_ready      1
ffit_eq_sos        1         first beat of a symbol
ffit_eq_eos        1         last beat of a symbol
ffit_eq_marker     1         beat without an RE
ffit_eq_desc       176       descriptor, valid on sos
ffit_eq_cluster    9         cluster index c
ffit_eq_soc        1         first RE of a cluster
ffit_eq_eoc        1         last RE of a cluster
ffit_eq_sc         12        subcarrier
ffit_eq_h          32*A*L    H of antenna a, layer l at bits 32(aL+l)+31:32(aL+l)
ffit_eq_noise      32        the cluster's noise power estimate
ffit_eq_erase      1         the cluster is erased
ffit_dma_first     1         wake of the report DMA (not part of the handshake)
================== ========= ==================================================

ffit_dma_first goes to the report DMA only. It is high in the cycle before
every cycle in which a first beat that is not a marker is offered, and may
be high in other cycles, because the DMA registers it into its gate wake.

5.10 Tables, registers, events and gates
----------------------------------------

mrx_ctl drives one table request bus to every unit: tbl_req_valid (one
cycle), tbl_req_write, tbl_req_bank, tbl_req_id (6 bits), tbl_req_addr (14
bits) and tbl_req_wdata (32 bits). The unit that owns the id answers within
eight cycles with one pulse on its tbl_rsp_valid and, for a read, the data on
its tbl_rsp_rdata. Other units may snoop writes of a table they also need.
A request that no unit answers ends with PSLVERR.

Each unit receives every control field that its section defines on an input
of its own (cfg_<field>, held in mrx_ctl) and returns every status field on
an output of its own (sts_<field>). Section 6.6 lists these ports with their
places in the unit's words of the register map. A unit also pulses events
(32-bit vector, indices in section 8) and exports its clock-gate enables.

6 Registers
===========

.. include:: interface/ctl.rst

7 Tables
========

Every table is double-banked. Firmware writes the bank named by BANK in the
shadow set. A bank is busy while the committed set or the active set of a
running frame names it, or while any symbol in flight names it, and an APB
write to a busy bank ends with PSLVERR with the table unchanged. Reads are
always allowed. Table words are addressed at
0x800000 + bank * 0x400000 + id * 0x10000 + index * 4.

The table below lists the tables and their owners. Each table's encoding is
given in its unit's section.

====== ============== ========= ===============================================
Id     Table          Owner     Capacity per bank
====== ============== ========= ===============================================
0x00   SCHED          mrx_ctl   256 symbol entries
0x04   SYNC_SEQ       mrx_sync  256 samples of 4-bit I/Q
0x10   CLUSTER        mrx_map   512 cluster entries
0x11   PATTERN        mrx_map   4 rows of 32 positions
0x12   PILOT_SEQ      mrx_map   4 rows x 2 layers x N_max 3-bit values
0x1C   TFIT_WEIGHT    mrx_tfit  256 shapes of 28 weights
0x1D   TFIT_SHAPE     mrx_tfit  shape selection
0x1E   TFIT_SCALE     mrx_tfit  noise scale per shape
0x1F   TFIT_RECIP     mrx_tfit  reciprocals of pilot spacing
0x24   FFIT_WEIGHT    mrx_ffit  frequency weight sets
0x25   FFIT_MASK      mrx_ffit  present-stream mask to weight set
0x26   ML_TAPS        mrx_ffit  Q, K, roll-off, ramp, noise scale, 65 taps
====== ============== ========= ===============================================

8 Errors and events
===================

Every condition in the table below sets a sticky bit in EVENT_STATUS,
increments its counter and raises irq while its EVENT_MASK bit is set.

===== =========== ===========================================================
Index Event       Condition and action
===== =========== ===========================================================
0-3   STALL0-3    input FIFO of antenna a full for a cycle (counted per cycle)
4     CP_DROP     no window FIFO space: the symbol is dropped for every antenna
5     MAP_DROP    no data RE space or history slot: the symbol is dropped
6     ML_DROP     ML preamble with no free bank: dropped, burst data erased
7     ERASE       present-stream mask with no weight set: cluster erased
8     REJECT      frame start rejected by its checks
9     SYNC_LOST   tracking peak missing for the firmware count of frames
10    REPORT_DROP report record refused (ring space, stop) or cut (record
                  FIFO full): dropped whole and counted in DMA_DROPS
11    AXI_ERROR   write response other than OKAY: the DMA stops until
                  DMA_STATUS.ERROR is cleared
12    RANK        determinant below the reciprocal's range: SINRs forced to 0
13    CLIP        an FFT output sample saturated (counted per sample)
14    SYNC_FOUND  a frame start was found
15    FRAME_START a frame started
16    FRAME_END   a frame ended (raised by mrx_cp once per accepted frame)
17    APB_ERROR   a transfer ended with PSLVERR
18    DC_CLIP     DC removal output saturated
19    LLR_SAT     an LLR saturated
===== =========== ===========================================================

A dropped symbol produces no LLR. Its descriptor continues as a marker, so
later symbols are unaffected.

9 Capacity rules and frame-start checks
=======================================

A frame start is rejected (event REJECT, framing waits for the next sync
peak) when the set to be made active breaks any rule in the table below.

==== ==========================================================================
Rule Condition that rejects
==== ==========================================================================
R1   FFT_LOG2 outside 7 to FFT_LOG2_MAX, or WIN_OFFSET greater than G
R2   CLUSTER_SIZE outside 8 to 32, or the clusters do not fit inside [0, N)
R3   a cluster row with more than min(4, S/4) pilot REs summed over layers
R4   more than min(8, S/2) distinct pilot positions over all rows and layers
R5   LB + LA + 1 greater than 14, or LA greater than 6
R6   LA lower than the previous frame's LA and fewer leading skip symbols
     than the difference
R7   a pilot of layer 1 in the small build, or NUM_SYMBOLS of 0
R8   an ML_TAPS set of the frame's bank with Q other than 0 that breaks the
     filter rule of section 10.8.6.1
==== ==========================================================================

10 Units
========

.. include:: interface/fe.rst
.. include:: interface/sync.rst
.. include:: interface/cp.rst
.. include:: interface/fft.rst
.. include:: interface/map.rst
.. include:: interface/ls.rst
.. include:: interface/tfit.rst
.. include:: interface/ffit.rst
.. include:: interface/eq.rst
.. include:: interface/llr.rst
.. include:: interface/dma.rst

11 Common library
=================

.. include:: interface/common.rst
