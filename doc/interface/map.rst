.. ============================================================================
.. map.rst : map section of the interface datasheet
.. ============================================================================

10.5 mrx_map
------------

mrx_map reads every frame from its slot of the FFT output buffer, visits only
the allocated clusters in ascending subcarrier order at one RE per clock and
classifies each RE by the pattern row of its symbol. Data REs are written
into the data RE buffer, pilots go to mrx_ls with their 8-PSK sequence value
and layer, and null REs are discarded. mrx_map also owns the admission of every symbol. A
symbol is admitted or dropped whole when its first antenna frame starts, and
every descriptor (data, preamble or marker) is passed on to mrx_ls in order.

10.5.1 Ports
~~~~~~~~~~~~

The unit has the shell ports of every unit (clk, rst_n, scan_enable, the
status field ports of section 6.6, events, gate_en and the table bus), the FFT
link of section 5.5 and the data RE buffer read port of section 5.8. The table
below lists the ports beyond the shell. Widths use A = NUM_ANT,
M = FFT_LOG2_MAX and W = SLOT_W, the width of a history slot number (M - 3 in
both builds).

===================== ====== ========= ==========================================
Port                  Dir    Width     Description
===================== ====== ========= ==========================================
fft_map_valid         in     1         an entry of the FFT is presented
map_fft_ready         out    1         the presented entry is taken
fft_map_slot          in     2         slot holding the frame
fft_map_ant           in     2         antenna of the frame
fft_map_desc          in     176       descriptor of the frame
fft_map_marker        in     1         marker beat without samples
fft_map_exp           in     5         frame exponent (not used by mrx_map)
map_fft_done          out    1         one-cycle pulse releasing a slot
map_fft_left          out    M+1       reads left of the slot read now
map_fft_rd_en         out    1         read request
map_fft_rd_slot       out    2         slot read
map_fft_rd_addr       out    M         FFT bin read
fft_map_rd_data       in     32        RE, three cycles after the request
eq_rebuf_rd_en        in     1         data RE buffer read request
eq_rebuf_rd_addr      in     M+3       RE address
eq_rebuf_rd_ptr       in     M+4       release pointer, modulo 16 * N_max
map_rebuf_rd_data     out    32*A      RE of every antenna, three cycles later
chk_bank              in     1         bank of the layout to check
chk_cluster_size      in     6         S of the layout to check
map_chk_ok            out    1         the layout keeps rules R3, R4 and R7
map_ls_*              out              link to mrx_ls (10.5.8)
ls_map_hist_free      in     1         a history slot was released
===================== ====== ========= ==========================================

10.5.2 Tables
~~~~~~~~~~~~~

Every table word is addressed by its index (section 7). Bits that a table
does not define are ignored on a write and read as zero. A write to an index
outside the table is ignored, and a read of it returns zero. Both banks are
held inside mrx_map, and the bank of a frame is the BANK field of its
descriptor. CLUSTER and PATTERN requests are answered one cycle after the
request, and PILOT_SEQ requests at most seven cycles after it. The pilot
sequence table is one RAM per layer, and the mapper reads both layers' words
of a subcarrier group together, only when the group changes, so it reads at
most two cycles in a row and a request takes the next free cycle. The
mapper never waits for a table request.

The table below gives the encoding of the three tables.

========== ================ ========= ==========================================
Table      Index            Bits      Content
========== ================ ========= ==========================================
CLUSTER    c, 0 to 511      0         cluster c is allocated
PATTERN    32r + i          1:0       type of position i (0 to 31) in row r
PILOT_SEQ  1024r + 512l + w 3j+2:3j   sequence value p of subcarrier 8w + j,
                                      row r and layer l
========== ================ ========= ==========================================

A PATTERN type is 0 for data, 1 for null, 2 for a pilot of layer 0 and 3 for
a pilot of layer 1. Bits 31:2 of a PATTERN word are ignored on write and read
as zero. mrx_tfit and mrx_ffit snoop the same writes, so every unit sees one
entry per position. Positions at or above S are never visited. PILOT_SEQ
holds eight 3-bit values per word in bits 23:0, and w runs from 0 to
N_max/8 - 1. The small build stores layer 0 only, so its layer-1 words read
as zero.

10.5.3 Layout check
~~~~~~~~~~~~~~~~~~~

mrx_ctl presents chk_bank and chk_cluster_size, and map_chk_ok is valid two
cycles after they are held. The check runs on the ungated clock and covers
all four PATTERN rows of the bank, whatever the period, so rows beyond P - 1
must also obey the rules (firmware can fill them with nulls). Only positions
below S count. The layout is refused when any of the conditions in the table
below holds.

==== ==========================================================================
Rule Condition that refuses
==== ==========================================================================
R3   a row holds more than min(4, floor(S/4)) pilots of both layers together
R4   the rows together hold more than min(8, floor(S/2)) distinct streams,
     where a stream is a (position, layer) pair
R7   a pilot of layer 1 in a build with NUM_LAYER = 1
==== ==========================================================================

10.5.4 Mapping order and classification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The allocated clusters c below NUM_CLUSTERS are visited in ascending order,
and positions 0 to S - 1 of each in ascending order, so subcarriers ascend.
The RE of subcarrier sc is read from bin k = (sc + N/2) mod N. The pattern
row of a symbol is r = BURST_SYM mod P. In a data symbol the type of an RE is
the PATTERN entry of row r at its position. In a preamble every RE of an
allocated cluster is a pilot of layer PRE_LAYER. The sequence value of a
pilot of layer l at subcarrier sc is PILOT_SEQ entry (r, l, sc).

mrx_map holds two frames at most: the frame it reads and the next one, which
it takes as soon as it has the RE count of the frame before. map_fft_ready
is high while the second place is free and is low while rst_n is asserted.
Each frame is released by map_fft_done in the cycle of its last read, or
one cycle after its decision when it is not read (a dropped or not admitted
frame, or a skip descriptor). Markers from the FFT are taken and never
released.

10.5.5 Timing steps
~~~~~~~~~~~~~~~~~~~

Every RE leaves mrx_map as the FFT delivered it, whatever STEP_ACC holds. A
timing step of the tracker moves the window by the one sample that the
received signal has moved, so the channel seen through the window is the
same before and after the step. An estimate kept across the step, such as
the ML estimate of a burst whose preambles precede it, therefore stays valid
without a correction. Removing the phase ramp exp(-j*2*pi*k*STEP_ACC/N)
would instead add the ramp of a one-sample delay against that estimate. A
step still ends the fit segment (SEG_START), and STEP_ACC travels in the
descriptor without changing any RE.

10.5.6 Data RE buffer
~~~~~~~~~~~~~~~~~~~~~

Each antenna has one single-port RAM of 4 * N_max words, each word holding
two REs (the even RE address in bits 31:0 and the odd one in bits 63:32), so
a buffer holds 8 * N_max REs. The write pointer counts REs modulo
16 * N_max, and the RE address is the pointer modulo 8 * N_max. A symbol
takes its data REs from the write pointer upwards, identically for every
antenna of the symbol, in subcarrier order, and the next symbol follows
without a gap. Because the RAM has no write mask, a frame that ends on an even
address writes its last word with zero in the odd lane, and the next symbol
rewrites that word with the same even RE, which mrx_map keeps per antenna.

A read on eq_rebuf_rd_en goes to every antenna RAM in its own cycle, and
map_rebuf_rd_data is valid three cycles after the request and held until the
next read returns. Reads must be at least two cycles apart. A read has
priority over a write in its cycle, and the write waits in a staging queue
of eight words. A word that finds the queue empty and no read in its cycle
goes to the RAM directly. The mapper pushes at most one word every two
cycles, so with reads at most every other cycle the queue never fills (the
bound checker asserts it) and the mapper never waits for it. The last word
of a frame is in the RAM within 20 cycles after the END beat of that frame,
and mrx_eq must not read an RE earlier than that.

10.5.7 Admission and drop rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first antenna frame of a symbol is the frame whose antenna is the lowest
set bit of ANT_MASK. A data or preamble symbol is checked for space by the
rules in the table below in the cycle after its first frame is taken, or
later if the first frame of the previous symbol has not yet closed its
counts. Every rule is conservative, because the exact counts are known only
when the frame has been mapped.

============================= ================================================
Resource                      Condition for admission
============================= ================================================
Data RE buffer (data only)    write pointer - eq_rebuf_rd_ptr, modulo
                              16 * N_max, is at most 8 * N_max - N
History slot                  fewer than SLOT_LIMIT slots are in use
History space                 pilots in use are at most 4 * N_max - N/4 for a
                              data symbol and 4 * N_max - N for a preamble
============================= ================================================

An admitted symbol takes the next history slot (slot numbers run 0 to
2^W - 1 and wrap) and its space. When its first antenna frame ends, the
pilot and RE counts are corrected to the numbers actually written, so both
stores are allocated by the actual counts of each symbol. A slot and its
pilots are freed by ls_map_hist_free, oldest first. A release is applied
within five cycles of its pulse, and releases that arrive back to back are
applied one every four cycles. Until it is applied the slot and its pilots
still count as in use, so a late release can only delay an admission.

The table below gives the slot parameters. A fully allocated 128-point data
symbol at the densest pilot layout and without nulls has 32 pilots and 96
data REs, so the data RE buffer holds 8 * N_max / 96 such symbols (341 in
the large build, 170 in the small one) and the history N_max/8. With
W = M - 3 there are N_max/8 slot numbers, so the capacity of the two stores
and not the numbering limits a run of such symbols. SLOT_LIMIT bounds the
symbols that hold a slot at once to what mrx_tfit can queue (section
10.7.10). The ML record and burst-end queues of mrx_ffit are sized for the
same bound (section 10.8.6.4), so a held LLR sink ends in drops at this unit
and never in an overflow further on.

=========== ========= ========= ==============================================
Parameter   Large     Small     Meaning
=========== ========= ========= ==============================================
SLOT_W      9         8         width of a slot number
SLOT_LIMIT  127       127       slots in use at most, at most 2^SLOT_W
=========== ========= ========= ==============================================

A symbol that fails any rule is dropped whole. Event MAP_DROP is pulsed once,
and one marker (the descriptor with DROP set) is passed to mrx_ls in place of
the frame. Every later frame of a symbol that was not admitted (its FRAME and
SYMBOL differ from those of the last admitted symbol) is returned to the FFT
without reads and without a beat to mrx_ls. A marker that arrives from the
FFT is passed on with DROP set in the same way. A skip descriptor is returned
without reads or beats.

10.5.8 Link to mrx_ls
~~~~~~~~~~~~~~~~~~~~~

The link is valid only, because mrx_ls accepts a beat on every cycle. Every
frame is one START beat, its pilots in subcarrier order and one END beat,
and a marker is one MARKER beat. The table below lists the signals.

=================== ====== =====================================================
Signal              Width  Meaning
=================== ====== =====================================================
map_ls_valid        1      beat valid
map_ls_type         2      0 PILOT, 1 START, 2 END, 3 MARKER
map_ls_ant          2      antenna of the frame
map_ls_desc         176    descriptor (START, END and MARKER)
map_ls_first        1      first antenna frame of the symbol (START)
map_ls_slot         W      history slot (START and END)
map_ls_base         M+2    pilot store address of the first pilot (START)
map_ls_stride       6      pilots per allocated cluster (START)
map_ls_layer        1      layer (PILOT)
map_ls_seq          3      sequence value p (PILOT)
map_ls_data         32     pilot RE (PILOT)
=================== ====== =====================================================

The stride is the number of pilots of row r inside a cluster for a data
symbol and S for a preamble.

10.5.9 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mrx_map uses no cfg word. The table below lists its status words. The words
not listed read as zero.

===== ====================================================================
Word  Content
===== ====================================================================
0     data RE buffer write pointer (bits M+3:0)
1     history slots in use (bits W:0) and next slot (bits W+15:16)
2     history pilots in use (bits M+2:0)
3     frames mapped, wrapping 32-bit count
4     symbols dropped, wrapping 32-bit count
===== ====================================================================

10.5.10 Frame pipeline and rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mrx_map works on two frames at once. A front stage takes the next frame,
decides its admission, counts its allocated REs (one cycle per 32 clusters
below NUM_CLUSTERS) and starts its cluster scan in the cycle of the
decision, while the run stage still reads the frame before. The run stage
starts a frame's reads once its RE count is known and the cluster queue
holds at least 32 reads (one cluster for S = 32, two for S of 16 or more,
three for S of 11 or more and four below), or holds one cluster while the
scan is on its last word of 32 clusters, or its scan has ended. The
longest search between two allocated clusters, 15 empty words, ends before
those reads do, and on the last word the scan queues a cluster every cycle,
so every frame is read on consecutive cycles, one RE per clock, and
map_fft_left counts down from the frame's RE count to one on its last read.
The first read is issued in the cycle of the start decision. When the
mapper is idle and the clusters fit in one word, the first read request of
a frame comes five cycles after its take (test_map_take_to_read, make
test). A mapped frame that waits is taken in the cycle of the END token of
the frame before. When the first RE of the waiting frame is not a pilot
(a data symbol whose pattern row has no pilot at position 0), its START
beat leaves with that RE, and its first read follows the last read of the
frame before after one cycle. Otherwise a START token takes the next cycle,
and two cycles pass. A frame therefore takes its number of allocated REs
plus one or two cycles when the next mapped frame is waiting, and plus
three cycles when the next frame is a marker or is dropped. A first
antenna frame whose previous symbol's first frame has not closed its counts
waits for that close, which adds about ten cycles per frame when only one
antenna is active, well inside the symbol period of 4(N + G) cycles per
frame. Unallocated clusters cost no read cycle, only one scan cycle per 32
clusters without an allocated one.

The table below gives the cycles per frame measured by the map_frame_rate
test (test_map_frame_rate, make test) at N = 128 with every subcarrier
allocated and no pilot at position 0, against the share of a symbol period
that each frame may take with all antennas active. A pilot at position 0
adds one cycle per frame.

===== ================ =========== =========== =========== ===========
Build Cycles per frame G = N/4     G = N/8     G = N/16    G = N/32
===== ================ =========== =========== =========== ===========
Large 129              160         144         136         132
Small 129              320         288         272         264
===== ================ =========== =========== =========== ===========

10.5.11 Clock gating
~~~~~~~~~~~~~~~~~~~~

The gate of mrx_map (index 13) is enabled in every cycle of fft_map_valid,
tbl_req_valid, eq_rebuf_rd_en, ls_map_hist_free and map_fft_done. Every
table request enables it, whatever its table, so that no decode of
tbl_req_id reaches the enable. The unit's own busy terms (a frame held or in
flight, a table response, a data RE buffer write and a pending slot release)
enter through a register on the free-running clock that holds the previous
cycle's enable condition, so the gate stays open for one cycle after the
last work. A busy term can only rise after a clocked cycle, so the held
enable covers every busy cycle, and the bound checker asserts this on the
free-running clock. The layout check runs on the ungated clock.

The map_tables_while_idle test (make test) writes and reads table entries
one at a time with the gate closed and checks that a request for another
unit's table is not answered. Frames, data RE reads and slot releases then
reach the unit after pauses. The test counts, for each of the inputs that
enable the gate, the cycles in which it found the gate closed, requires at
least one for each, and checks the beats, the data RE buffer and the
admission after the releases against the model.

The table below gives the enabled fraction of cycles measured by the
map_gate_activity test (make test) with every tenth cluster of 16
subcarriers allocated, N = 512, G = N/8, all antennas active and one frame
per antenna every symbol period. The requirements set 15 % for mrx_map
through mrx_llr.

=========== ==================
Build       Enabled cycles
=========== ==================
Large       10.2 %
Small       5.1 %
=========== ==================

The power_duty_continued test (make test) measures every gate of mrx_map
through mrx_llr in steady operation. It sends three continued frames, each
of one skip symbol and ten data symbols, with LB = 2, LA = 1, one pilot per
layer, cluster and symbol (P = 2, the layers swapping positions from row to
row), every antenna active and the sink always ready. The enabled-cycle
counters are read at the cycle in which mrx_map takes the middle frame's
first data symbol and again ten symbol periods later. The table below gives
the layouts and the MAP gate's figures. The figures of the other units in
the same runs are given in sections 10.6.7 and 10.7.9, and the requirements
set 15 % for every one of them.

===== ===== ============================= ========= =========
N     G     Allocated clusters            Large     Small
===== ===== ============================= ========= =========
128   N/32  1 of 10, 12 subcarriers       22.3 %    14.1 %
256   N/8   1 of 16, 16 subcarriers       12.5 %    7.9 %
512   N/8   3 of 32, 16 subcarriers       14.2 %    9.3 %
===== ===== ============================= ========= =========

With one allocated cluster the MAP gate is open for 118 cycles per symbol
period at 128 points and 144 at 256 points in the large build, nearly all
of it a fixed cost. Each antenna frame adds its admission and RE count, the
read latency of the FFT slot and the write-back to its reads, and the data
RE reads of mrx_eq keep the gate open for two cycles per data RE. The
128-point figure of the large build misses the target.
