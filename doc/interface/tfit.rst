.. ============================================================================
.. tfit.rst : tfit section of the interface datasheet
.. ============================================================================

10.7 mrx_tfit
-------------

mrx_tfit fits a least-squares line along time through every pilot stream of
every allocated cluster and antenna, evaluates it at the data symbol, and
writes the stream values into a stream buffer of two symbol slots that
mrx_ffit reads. The residual of each fit is formed in the same pass and
gives the cluster noise estimate. The unit reads the pilot history of mrx_ls
and never holds up mrx_map. It runs on the TFIT gate.

10.7.1 Streams and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~

A stream is a distinct (position, layer) pair, at a position below the
CLUSTER_SIZE S of the symbol's descriptor, that holds a pilot in at least
one of the four rows of the PATTERN table of the symbol's bank. Streams are
numbered from 0 in ascending order of position, with layer 0 before layer 1
at one position, and the capacity rules allow at most eight (NS). The
history returns the pilots of one row in ascending position order, so pilot
k of row r belongs to the k-th stream of that row. Rows at and past P take
part in the stream list, so they must hold no pilot position below S that
rows 0 to P - 1 lack. Positions at or above S may hold any type, as in the
layout check of section 10.5.3. The unit keeps its own copy of PATTERN from
the table writes and derives the stream list of every position again within
70 cycles of a write. Each symbol then takes the streams and row pilots
below its own S, so one bank serves frames of different S.

Symbols are grouped into fit segments. A data symbol in FIT_MODE 0 or 1 starts
a segment when SEG_START is set or when the symbol before it ended a segment.
A segment ends at a data symbol with BURST_END or FRAME_LAST set, before a
data symbol with SEG_START set, and before any DROP marker, preamble or
symbol in FIT_MODE 2. The last data symbol of a frame ends its segment
whatever the kind of the frame's later symbols. When it carries neither flag
and skip symbols follow it, mrx_cp sends the burst-end marker of section
10.3.3 right after it, and no skip symbol adds a term to any window. The
notice of that marker arrives after the symbol's last antenna frame, and la
of the segment's last LA symbols is clipped from then on. The window of data symbol m is [m - LB, m + LA]
clipped to its segment. In this section lb and la are the clipped lookback
and lookahead, W = lb + la + 1 is the window length, window term i (0 to
W - 1) is symbol m - lb + i and its time is t = i - lb. The pattern row of a
symbol is BURST_SYM mod P.

The fit of m for antenna a starts once mrx_ls has opened antenna a's frame
of symbol m + la (ls_tfit_open, section 10.6.3), so the fit runs while that
frame is mapped. Its read of the last window term for each cluster, or
pair of clusters in pair mode, waits until the frame's pilots up to the end
of the last of those clusters are written. The last term's read of ordinals
o to o + k - 1 is held until ls_tfit_pilot has counted (o + k) * t pilots
of the open frame, where t is
the number of pilots per cluster of the frame's pattern row, and the hold
ends at once when the frame's END notice (ls_tfit_valid) arrives. Every
other window symbol is complete by then, because mrx_ls writes frames in
symbol order and, within a symbol, in antenna order. When the segment end
is known before m + LA has arrived, la is already clipped, so every
remaining fit of the segment starts without waiting for a later symbol.
Fits run in symbol order and, within a symbol, in ascending order of the
antennas in ANT_MASK.

10.7.2 Shape selection
~~~~~~~~~~~~~~~~~~~~~~

Each stream of a symbol has its own shape, which selects its weights and its
noise scale. The shape depends on la, lb, the stream's layer and its pilot
timing relative to m, given by the 4-bit mask rot. Bit k of rot is set when
the stream has a pilot in row (row(m) + k) mod P. Because P is fixed per
bank, rot together with la and lb gives the exact pilot times of the window.
The shape is

  shape = (BASE[la * 16 + lb] + CLASS[layer * 16 + rot]) mod 256

with BASE and CLASS read from TFIT_SHAPE. The unit counts the window pilots n
of every stream. A stream with n = 0 is absent, its value is zero and its
bit in the present mask is clear. Only streams with n of 3 or more
contribute a residual.

10.7.3 Tables
~~~~~~~~~~~~~

Every table is double-banked, and the descriptor's BANK selects the bank of a
symbol. A read returns the stored bits (sign-extended for weights) and zero
elsewhere. Unlisted indices 0 to 127 of TFIT_SHAPE and 0 to 31 of
TFIT_RECIP hold what is written and are never used. Every other unlisted
index is answered and ignored. Every request is answered four cycles after
it is presented.

The table below lists the TFIT_WEIGHT (0x1C) layout.

============== ========== ======================================================
Index          Bits       Content
============== ========== ======================================================
shape*32+2i    23:0       slope weight wa of term i, signed, 18 fraction bits
shape*32+2i+1  23:0       intercept weight wb of term i, signed, 18 fraction bits
============== ========== ======================================================

Terms 14 and 15 of a shape are unused. The weights are the rows of
(A^T A)^-1 A^T for the times t of the shape's pilots, with zero for the terms
without a pilot, so the intercept is the line at m. A one-pilot shape has an
intercept weight of 1 and a slope weight of 0.

The table below lists the TFIT_SHAPE (0x1D) layout.

============== ========== ======================================================
Index          Bits       Content
============== ========== ======================================================
la*16+lb       7:0        BASE, la 0 to 6, lb 0 to 13
128+layer*16+r 7:0        CLASS of layer 0 or 1 and rot r
============== ========== ======================================================

The table below lists the TFIT_SCALE (0x1E) and TFIT_RECIP (0x1F) layouts.

======== ============== ====== =================================================
Table    Index          Bits   Content
======== ============== ====== =================================================
SCALE    shape          17:0   noise scale of the shape, unsigned, 14 fraction
                               bits (normally 1 / (n - 2) in the noise unit)
RECIP    d (1 to 14)    19:0   1/d, unsigned, 18 fraction bits
RECIP    32+k-1         19:0   1/k for k = 1 to 32, unsigned, 18 fraction bits
======== ============== ====== =================================================

The unit also snoops writes of two tables of mrx_map. From PATTERN (0x11) it
takes bits 1:0 of index row*32 + position, of which a symbol uses the
positions below its S (10.7.1). From CLUSTER (0x10) it takes bit 0
of index c as the allocation flag of cluster c, and cluster ordinals count
the allocated clusters from 0 to NUM_CLUSTERS - 1.

10.7.4 Arithmetic
~~~~~~~~~~~~~~~~~

Raw pilots p are 16-bit I/Q. Every right shift by s below rounds by adding
2^(s-1) before an arithmetic shift (ties toward plus infinity), and sat(x, w)
clamps to the signed w-bit range. Each stream is summed over the window terms
that hold its pilot, with slope weights wa, intercept weights wb and times t.
The residual sums use the pilots relative to the stream's first window pilot
c (q = p - c), because sums of the raw pilots would cancel to a few bits at
30 dB SNR. The table below gives the arithmetic, in which every sum is exact.

==================== ==========================================================
Quantity             Definition
==================== ==========================================================
A, B                 sum of wa*p and sum of wb*p (I and Q separately)
SWA, SWB             sum of wa and sum of wb
value v              sat((B >> 18), 16), zero for an absent stream
a6, b6               sat(((A - c*SWA) >> 12), 24), sat(((B - c*SWB) >> 12), 24)
SP, STP, SQ          sum of q, sum of t*q and sum of qI^2 + qQ^2
X                    a6I*STPI + a6Q*STPQ + b6I*SPI + b6Q*SPQ
R                    max(0, min(SQ*64 - X, 2^42 - 1))
Rs                   min((R * SCALE[shape]) >> 14, 2^46 - 1)
==================== ==========================================================

The cluster sum Q adds Rs over every stream with n >= 3, first over the
streams of one antenna in stream order and then over the antennas in
ascending order, and is clamped to 2^43 - 1 after every addition. k counts
those terms. The noise estimate is min((Q * RECIP[32 + k - 1]) >> 24,
2^32 - 1). When k is zero the cluster keeps the last estimate
formed with k above zero for its cluster index c, in any earlier symbol,
segment or frame, and takes NOISE_FLOOR (zero-extended) only when it has had
no such estimate since reset. A segment of two symbols has no residual at
all, and the floor would make its LLRs overconfident. Symbols in FIT_MODE 1
and 2 leave the kept estimates unchanged.

With SCALE = 1/(n - 2), RECIP as listed and pilots of about 4096 LSB, the estimate must be within 1% of the mean over the cluster's
streams and antennas of the exact least-squares residual divided by n - 2,
from 0 to 30 dB SNR. The largest error measured is 0.04%, at 30 dB (make
test, noise_versus_snr).

In FIT_MODE 1 each stream takes the nearest window pilot at or before m (term
i1) and the nearest after m (term i2). With both, the intercept weights are
2^18 - f at i1 and f at i2, where f = (lb - i1) * RECIP[i2 - i1], and zero
elsewhere. With only one of them, that term gets 2^18. The slope weights are
zero, no residual is formed, and the noise estimate is NOISE_FLOOR.

Data symbols in FIT_MODE 2 are not fitted. Their record carries no stream
and the erase flag, and mrx_ffit sends them with the channel, noise and CPE
of ML smoothing (10.8.6), or erases their clusters when the burst has no
usable bank. They are counted in status word 0.

10.7.5 Link to mrx_ls
~~~~~~~~~~~~~~~~~~~~~

A history read of slot s and cluster ordinal o returns four consecutive
pilots of the slot, starting at the first pilot of allocated cluster o
(section 10.6.3). When every row of the PATTERN table holds at most two
pilots and NS is at most four, the unit runs in pair mode. It then reads
ordinals 0, 2, 4 and so on, and takes the pilots of cluster o + 1 from the
lanes past the stride of each window symbol, so one read carries four window
terms also for two-pilot rows. The last cluster of an odd count is read
alone. A pair of a fit that waits for the pilots of its open frame
(10.7.1) is read as two single clusters, o and then o + 1, when the pilot
count of that frame does not yet cover cluster o + 1 as the pair's reads
begin, so cluster o is fitted as soon as its own pilots are written. The
pairs after it keep their ordinals. Lanes past the pilots of the clusters
being fitted are ignored.

The read request leaves from registers (tfit_hist_rd_en, tfit_hist_rd_ant,
tfit_hist_rd_slot and tfit_hist_rd_cluster). The reader decides a read in a
cycle in which ls_hist_rd_ready is high, and the read leaves in the next
cycle, which that ready grants (10.6.3). Reads therefore stay back to back
while ls_hist_rd_ready stays high, and the history data reaches the lanes
five cycles after the decision, one more than the delay of mrx_ls. A read
of the last window term that waits for pilots (10.7.1) is released in the
cycle of the ls_tfit_pilot pulse or END notice that completes its count,
so it leaves in the next cycle, the first that 10.6.3 allows, and the
register adds no cycle to it.

For each data symbol in FIT_MODE 0 and each active antenna, the unit sends
one tfit_ls beat per pilot of the symbol's own row, in cluster order and then
pilot order, with the stream value v as tfit_ls_fit and the raw pilot at t = 0
as tfit_ls_raw. tfit_ls_last marks the antenna's last beat. An antenna with
no pilot in the row, and every antenna of a symbol in FIT_MODE 1 or 2, sends
one beat with tfit_ls_empty and tfit_ls_last set. The beats of one antenna
never interleave with those of another. The unit holds each beat until the
next one is known, so that it can mark the last. When a later cluster of the
same antenna is already known as a cluster's reads end (the second cluster
of a split pair, or the next entry of the cluster walk), the held beat
leaves two cycles after that cluster's finisher pass instead, because the
later cluster's beats follow it. The link has no ready, and
tfit_hist_rd_cluster is 9 bits wide.

One tfit_hist_free pulse is sent for every symbol that arrived with a history
slot (every notice without DROP), in arrival order, once no later window can
read it and the END notice of its first antenna frame has arrived, because
mrx_map writes the slot's pilot count only when that frame ends. A symbol's
notices for several antennas count as one symbol, so mrx_ls must release
the symbol's slots of every antenna on one pulse.

10.7.6 Stream buffer and link to mrx_ffit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer has two slots, used in turn. A data symbol takes the next slot
before its first fit and waits while mrx_ffit still owns it, so a slot is
never overwritten. Stream s of allocated cluster ordinal o is stored at
address o*NS + s, with antenna a in bits 32a+31:32a of the read word. A
cluster word holds the cluster index c in bits 40:32 and the noise estimate
in bits 31:0.

The table below lists the link signals. FL is FFT_LOG2_MAX. Both read ports
return data three cycles after the request, and a read is never refused or
delayed. Each port must see its reads in runs of at most eight consecutive
cycles, and every run must be followed by at least four cycles without a
read on that port. mrx_ffit reads NS streams of one cluster in one run and
one cluster word per cluster, and then waits for its own pipeline, so it
keeps to this rule. The writes of the fit use the cycles between the runs
(section 10.7.12).

A cluster counts in tfit_ffit_done once the stream values of every active
antenna are in the stream buffer. Its cluster word comes from the noise
stages of 10.7.4 and is offered at most 16 cycles after the count. A
cluster word may therefore be read only from the 16th cycle (NOISE_LAG)
after the first cycle in which tfit_ffit_done counts its cluster, and a read
at or after that cycle always returns it. The stream values of a counted cluster
can be read at once.

===================== ======== ================================================
Signal                Width    Meaning
===================== ======== ================================================
tfit_ffit_valid       1        a symbol record is offered
ffit_tfit_ready       1        the record is taken
tfit_ffit_desc        176      descriptor
tfit_ffit_info        25       record fields, see the next table
tfit_ffit_done        2x10     per slot, clusters whose stream values are
                               written for every active antenna (slot 1 in
                               bits 19:10)
tfit_ffit_final       2        per slot, every stream value and cluster word
                               of the symbol is written
tfit_ffit_progress    1        high for one cycle whenever a count of
                               tfit_ffit_done steps or a bit of
                               tfit_ffit_final rises
ffit_tfit_rd_en       1        stream read
ffit_tfit_rd_slot     1
ffit_tfit_rd_addr     FL-1     o*NS + s
tfit_ffit_rd_data     32*A     stream values of every antenna
ffit_tfit_crd_en      1        cluster word read
ffit_tfit_crd_slot    1
ffit_tfit_crd_addr    FL-3     ordinal o
tfit_ffit_crd_data    41       cluster index and noise
ffit_tfit_free        1        releases the oldest slot held by mrx_ffit
===================== ======== ================================================

Every symbol gives one record, in symbol order, except that the records of a
run of DROP markers are sent as 10.7.10 describes. The record of a data symbol is
offered once its slot is taken, before its fits end. Its slot's
tfit_ffit_done and tfit_ffit_final are cleared when the slot is taken, and
the clear raises no tfit_ffit_progress. The table below lists the fields of
tfit_ffit_info.

====== ========= ==============================================================
Bits   Field     Meaning
====== ========= ==============================================================
0      MARKER    no stream slot and no RE (DROP marker, preamble or other kind)
1      ERASE     FIT_MODE 2, every cluster erased
2      SLOT      stream slot of the symbol
4:3    ROW       pattern row of the symbol
8:5    NS        number of streams
16:9   PRESENT   streams with at least one window pilot
24:17  LAYER1    streams of layer 1
====== ========= ==============================================================

The TFIT gate enable is the OR of registered signals only. The strobes and
valids of the links (ls_tfit_valid, ls_tfit_open, ls_tfit_pilot,
tbl_req_valid, the two read enables and ffit_tfit_free, which are flops of
their senders, and tfit_ffit_valid) enter it directly. tfit_ffit_valid is
the record queue's m_valid, which mrx_fifo drives from a flop (section
11.2), so it can also enter the enable of mrx_ffit. Every
internal busy term enters through a register on the free-running clock that
holds the previous cycle's enable condition, so the gate stays open one
cycle after the last work. This is exact: a busy term can only rise after a
clocked cycle, and a clocked cycle with every term low leaves the unit idle.

A fit whose read of the last window term is held for pilots of the open
frame (10.7.1) raises no busy term once no term, stream or cluster word of
the fit is in flight. Only a pilot count or the END notice can end the
hold, and both open the gate, so the gate is closed while the fit waits.

The bound checker asserts on the free-running clock that every cycle with a
busy term has the gate open, that a closed gate finds the reader either done
or held in this way, that tfit_ffit_progress marks exactly the cycles in
which a count steps or a final flag rises, and that the cluster word of
every counted cluster is offered within NOISE_LAG cycles of its count.

The reads_wake_idle_unit test (make test) sends three symbols as notices
alone and three more as frames opened and written pilot by pilot, with 20
to 40 cycles between pilots and 200 cycles between antennas. mrx_ffit reads
each final slot only after a wait of 300 cycles, and table entries are
written and read after pauses. The test counts, for each link input that
enables the gate, the cycles in which it found the gate closed and
requires at least one for each. Records, beats and every value read are
checked against the model, and the table reads against the words written.

10.7.7 Antenna SNR to mrx_ctl
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For antenna selection the unit reports the signal and residual power of
every fitted antenna. Once per data symbol in FIT_MODE 0 and active antenna,
after the antenna's last cluster has been fitted, tfit_snr_valid is high for
one cycle. The signal is the sum over every stream of every allocated
cluster of vI^2 + vQ^2, with v the stream value written to the stream
buffer. The residual is the sum of min(R >> 6, 2^32 - 1), where R >> 6
truncates, over the streams with n >= 3 (section 10.7.4), before SCALE is
applied. Both are in squared LSBs of 16-bit I/Q and saturate at 2^32 - 1. An
antenna none of whose streams has a residual sends no report, and the
consumer keeps its previous SNR. Reports follow the order of the fits. The
link has no ready. The table below lists its signals.

================= ===== ========================================================
Signal            Width Meaning
================= ===== ========================================================
tfit_snr_valid    1     one report
tfit_snr_ant      2     antenna a
tfit_snr_signal   32    signal power of antenna a, unsigned
tfit_snr_resid    32    residual power of antenna a, unsigned
================= ===== ========================================================

10.7.8 Control and status
~~~~~~~~~~~~~~~~~~~~~~~~~

The unit uses no control word and raises no event. The table below lists its
status words, and words not listed read zero.

===== ====== ==================================================================
Word  Bits   Content
===== ====== ==================================================================
0     31:0   data symbols fitted (wraps)
1     31:0   cycles a fit waited for a free stream slot (wraps)
2     0      symbol queue overflow (sticky until reset)
2     16:8   symbols held in the queue
===== ====== ==================================================================

10.7.9 Throughput
~~~~~~~~~~~~~~~~~

One history read is issued per clock in every cycle that ls_hist_rd_ready
grants, so the registered request of 10.7.5 keeps a run of reads back to
back. The operands of every multiplier
hold in the cycles that carry no window term or stream through its stage. A
cluster takes max(W, NS, 1) read cycles per antenna, and in pair mode a
pair, or a cluster read alone, takes max(W, 2*NS, 1), so that the finisher
has let go of the previous pair. A pair is read as two single clusters
only while the fit waits for the pilots of its open frame (10.7.5), when
the reads keep pace with the map pass rather than with the read slots. The
cluster walk looks at the allocation flags of eight clusters per cycle, so a
group of eight without an allocated cluster costs one cycle, and it hands
over both clusters of a pair at once. The walk of a job starts as soon as
the job is taken, so the walk of a symbol's first antenna runs during its
weight setup, and its entries wait in the walk queue behind the previous
job's end.

Each of the two banks of the weight cache keeps the window it was loaded
for, given by FIT_MODE, BANK, CLUSTER_SIZE, la, lb, PERIOD and the pattern
rows of the window terms. A symbol whose window equals that of a bank fits
with that bank and reads no table. Any other symbol loads its weights into
the bank that the previous symbol does not use, while the previous symbol's
last antenna is fitted. A write to PATTERN or to any table of 10.7.3, in
either bank, and the stream list derivation that follows a PATTERN write
make both banks load again. With P of 1 or 2 the windows of a burst repeat
every P symbols, so only the symbols with clipped windows and the first
full windows load weights.

The reads of an antenna start as soon as the previous antenna's reads have
been issued, but never less than 12 cycles after the previous start or
after the previous antenna's last held read (10.7.1), so that an antenna's
partial noise sum of a cluster is written before the next antenna reads it.
A symbol's first antenna waits until the previous symbol has drained
completely, which with the antenna changes adds about 47 cycles per symbol.
The reciprocal and noise stages of 10.7.4 run only for the clusters of a
symbol's last antenna, because a cluster of an earlier antenna ends with
the write of its partial noise sum.

The table below gives the fit time of one fully allocated symbol with a
14-symbol window (LB = 9, LA = 4) and four antennas, measured as the spacing
of consecutive symbols fitted back to back (make test, fit_rate). The map
passes are four times the REs of one antenna, and T = 4(N + G) is 640, 1280
and 2560 clocks at G = N/4 and 528, 1056 and 2112 clocks at G = N/32.

=============================================== ======== ======== ========
Layout                                          N = 128  N = 256  N = 512
=============================================== ======== ======== ========
16-subcarrier clusters, two pilots per row      275      499      947
16-subcarrier clusters, four pilots per row     495      943      1839
8-subcarrier clusters, two pilots per row       499      947      1843
Map passes, 16-subcarrier clusters              512      1024     2048
Map passes, 8-subcarrier clusters               512      1024     2048
=============================================== ======== ======== ========

Every measured value is below T at every listed guard and within 64 cycles
of the map passes, the limits that fit_rate checks.

The table below gives the enabled fraction of the TFIT gate in the runs of
the power_duty_continued test (make test) described in section 10.5.11.

===== ===== ========= =========
N     G     Large     Small
===== ===== ========= =========
128   N/32  41.4 %    19.9 %
256   N/8   19.6 %    9.3 %
512   N/8   14.7 %    6.8 %
===== ===== ========= =========

With one allocated cluster the gate is open for about 227 cycles per symbol
period at 128 points and 233 at 256 points in the large build (108 and 111
in the small build), nearly all of it a fixed cost per antenna job. While a
job waits for the pilots of its cluster the gate opens only for the pilot
counts and the END notice. The reads, the read tags and the residual
pipeline then keep it open for about 45 cycles per antenna, of which about
20 follow the last read (the finisher, the residual stages up to the write
of the partial noise sum, and the held cycle). Symbols whose window is not
in the weight cache add the weight setup of about 43 cycles. These cycle
counts were measured before a waiting fit read the first cluster of a pair
alone (10.7.5) and were not measured again. The large build misses the
target of 15 % at 128 and 256 points, and the small build at 128 points.

10.7.10 Symbol queue
~~~~~~~~~~~~~~~~~~~~

The symbol queue holds 256 entries, from the oldest symbol that a window can
still read to the newest notice. A DROP marker joins the marker run at the
tail of the queue unless the job has already reached that run, so a run of
consecutive markers takes one entry however long it is. The entry counts the
markers of each bank in 32 bits. When the job reaches it, the entry sends
one record per marker, those of bank 0 first, each with the descriptor of
the run's first marker and its own BANK. Downstream units use only BANK and
DROP of a marker record.

The queue never overflows. An entry with a history slot stays until its slot
is freed, and mrx_map admits a symbol only while fewer than 127 slots are in
use (section 10.5.7), so at most 127 entries hold slots. The runs lie in the
128 gaps before, between and after them. Two runs share a gap only when the
job had reached the first when the second began, which can happen in the
gap of the job alone, so at most 129 entries are runs and 127 + 129 = 256.
A run the job has passed leaves the queue at a later retirement, which waits
for history reads in flight and for a read of the entry's flags (one entry
every three cycles at most), so it ends well within one symbol period, the
shortest spacing of two notices. A run splits only past 2^32 - 1 markers of
one bank, more than 70 minutes of symbols at the shortest symbol period of
528 clocks, so no stall of the LLR sink can fill the queue. Status word 2
still flags a lost notice.

After the job moves to the next symbol, the unit loads that symbol's entry
and the window fields of the symbol six places ahead before it offers the
job, which takes up to eight cycles when they come from the queue RAM.

The marker_flood and marker_banks tests (make test) send 40 and 30 markers,
of both banks, while the fits wait for a stream slot. The queue_deep test
(make test) holds the stream slots while 127 one-symbol segments and 127
markers arrive, and checks that the queue reaches at least 248 entries.

10.7.11 Latency
~~~~~~~~~~~~~~~

The fit of symbol n for antenna a runs while mrx_map maps antenna a of
symbol n + LA. The equalizer takes the first H beat of symbol n once
mrx_ffit has it, which needs the symbol's first cluster fitted for every
antenna and its cluster word, and once the symbol's CPE is known. The table
below gives where the clocks go between the last sample of symbol n + LA and
the last LLR of symbol n, for the worst symbol at 128 points and G = N/32
(T = 528, target 2T = 1056) with four antennas, every 16-subcarrier cluster
allocated, two 256-QAM layers, LA = 1 and the sink always ready. The pattern
has PERIOD 2 and four, two or one pilots per cluster and row, which leaves
96, 112 or 120 data REs per symbol. With four pilots both layers have two on
every row, and with one or two, layer 0 takes the even rows and layer 1 the
odd rows, so the fit runs in pair mode. The three clock columns are headed
by the data RE count. Every row is reported by
test_latency_sink_ready[large-7], [large-7-pilots2] and [large-7-pilots1]
(make test) from the unit handshakes at the top level. The last column gives
the interval of the timeline of the Malambo-RX Architecture, section 5,
which leaves out pipeline delays.

================================================ ===== ===== ===== ===========
Event                                            96    112   120   Timeline
================================================ ===== ===== ===== ===========
mrx_map takes the FFT frame of antenna 0, n + LA 321   321   321
mrx_map starts antenna 0 of n + LA               328   328   328   256
mrx_map starts antenna 3 of n + LA               721   721   721   640
first pilot of antenna 3 of n + LA in history    732   734   738
history read of the last window term, cluster 0  745   743   739
last tfit_ls beat of antenna 2 for n             752   746   736
first cluster of n counted in tfit_ffit_done     771   765   755
cluster word of the first cluster offered        787   781   771
CPE of n offered to mrx_eq                       787   785   777   about 640
first H beat of n offered and taken by mrx_eq    796   790   780   from 640
mrx_map ends antenna 3 of n + LA                 850   850   850   768
every cluster of n fitted                        903   897   887
last RE of n enters mrx_eq                       986   1012  1018
last RE of n leaves mrx_eq                       1012  1038  1044
last LLR of n leaves mrx_llr                     1038  1066  1073  1056 at most
================================================ ===== ===== ===== ===========

The first window of symbol n + LA enters the FFT about 42 clocks after its
last sample, and the FFT presents it to mrx_map 152 clocks after its last
window sample. mrx_map then reads its frames back to back, at 130 clocks
per frame against the FFT's 129, so the last antenna's map pass starts 81
clocks after 5N. The fit of cluster 0 reads its last window term once the
cluster's own pilots are in the history. In pair mode the first cluster is
read alone (10.7.5), which saves the 16 clocks of cluster 1's map pass. The
cluster counts 16 to 26 clocks after the first read of cluster 0, once the
last antenna's stream values are written, and its cluster word, which
carries the noise estimate of 10.7.4, follows 16 clocks later. mrx_ffit reads the streams on the count
and the word at the lag of 10.7.6, and offers the first H beat 9 clocks
after the word is offered. The CPE is known 3 to 9 clocks before that beat, so the
cluster word and mrx_ffit, not the CPE, set the start of the equalizer.
From there the equalizer pass of 2 clocks per data RE sets the end,
followed by 26 clocks in mrx_eq and 26 to 29 in mrx_llr, which sends the
beats of the last cluster's second layer after that cluster's last RE.

The table was measured before mrx_map read a frame in 129 clocks and
started 5 clocks after the take, and before mrx_eq and mrx_llr lost two
stages each. With those, the last LLR leaves 1029, 1057, 1064 and 1081
clocks after the reference sample with 96, 112, 120 and 128 data REs
(1.949, 2.002, 2.015 and 2.047 symbol periods, test_latency_sink_ready,
make test), so the target is met with 96 data REs and missed by 1, 8 and
25 clocks. With two 256-QAM layers the LLR port carries two beats per data
RE, so it is busy for as long as the equalizer pass (10.9.6), and the last
LLR leaves about 2D + 50 clocks after the first H beat. A symbol of a row
without pilots (128 data REs) has its CPE from the first beat (10.6.4), so
its first H beat sets its start as for the others.

The table below gives the largest latency of any symbol, in symbol periods
after the last sample of symbol n + LA, measured by test_latency_sink_ready
with four frames at G = N/4 to N/32 and the sink always ready. The layouts
are those of the table above with four pilots per cluster and row in the
large build, and 14-subcarrier clusters with two pilots per row in the small
build. The target is 2 at every size and guard. At 128 points in the large
build the four guards give 1.622, 1.804, 1.906 and 1.966, so the margin at
G = N/32 is 18 clocks. The entries up to 1024 points run in make test. The
2048- and 4096-point entries run in make test-long. They were measured
before the first cluster of a pair was read alone and the cluster word was
read at the lag of 10.7.6, changes that made every entry measured since
then earlier.

======= ======= ============== ==============
Build   N       G = N/4        G = N/32
======= ======= ============== ==============
large   128     1.622          1.966
large   256     1.461          1.772
large   512     1.382          1.675
large   1024    1.341          1.626
large   2048    1.323          1.604
large   4096    1.312          1.590
small   128     1.234          1.500
small   512     1.014          1.230
small   2048    0.964          1.169
======= ======= ============== ==============

The table below gives the same figures at 128 points for the layouts with
two and one pilots per cluster and row, and for one whose even rows carry
one pilot of each layer (two of layer 0 in the small build) and whose odd
rows carry none, so that its odd symbols have 128 data REs. They are
measured by test_latency_sink_ready[large-7-pilots2], [large-7-pilots1],
[large-7-pilots0] and the same entries of the small build (make test). The
large build misses the target at G = N/32 with all three and at G = N/16
with 128 data REs. The 128-data-RE rows are those of the pilot-free odd
symbols, whose CPE waits for the fit of the highest antenna (10.6.4).

======= ======== ======== ======== ========
Build   Data REs G = N/4  G = N/16 G = N/32
======= ======== ======== ======== ========
large   112      1.666    1.958    2.019
large   120      1.677    1.971    2.032
large   128      1.870    2.202    2.271
small   112      1.252    1.472    1.521
small   120      1.262    1.485    1.534
small   128      1.461    1.715    1.769
======= ======== ======== ======== ========

With the worst allocation, every subcarrier in 32-subcarrier clusters with
one pilot per row (N - N/32 data REs), 256-QAM on every layer, LB 4, LA 1
and G = N/32, the largest latency is 1.893, 1.789 and 1.736 at 256 to 1024
points in the large build, and 1.400, 1.300 and 1.249 in the small build
(test_worst_allocation, make test). The make test-long entries gave 1.714
and 1.698 at 2048 and 4096 points in the large build and 1.228 at 2048
points in the small build, measured before the changes named above.

After a decrease of the FFT size the latency exceeds the target for as long
as the windows of the smaller frame wait for the FFT (section 10.4.6). The
first 128-point symbol after a 2048-point frame at G = N/4 is late by 13.19
symbol periods in the large build and 5.99 in the small build, and after a
4096-point frame at G = N/32 by 36.45.

At the end of a burst the fit has no lookahead symbol past the burst. The
reference sample of the burst's last LA symbols is still the last sample of
symbol n + LA, which past the burst lies in the following symbols. Counted
so, the test_burst_end case below left symbols 5, 6 and 7 at 2.19, 2.61 and
3.04 symbol periods in the large build and symbol 7 at 2.11 in the small
build. Counted from the last sample of the burst's last symbol, which is
stricter, the tail fits run one after another once the burst end is known,
so each of these symbols leaves later against that sample than the one
before, and the last ones exceed the target. The table below gives the
latency of the last symbol of a burst counted this stricter way, and how
many of the burst's symbols exceed the target. The LA 1 rows come from
test_worst_allocation (make test up to 1024 points, make test-long above)
and the LA 6 rows from test_burst_end (make test-long), in which an
eight-symbol burst at G = N/8 with every cluster of 16 allocated and four
pilots per row is followed by a 128-point frame. The make test-long rows
were measured before the changes named above.

======= ======= === ================ ================ ==========
Build   N       LA  Allocation       Late symbols     Last symbol
======= ======= === ================ ================ ==========
large   256     1   worst, N/32      last 1 of 6      2.413
large   512     1   worst, N/32      last 1 of 6      2.285
large   1024    1   worst, N/32      last 1 of 6      2.218
large   2048    1   worst, N/32      last 1 of 3      2.189
large   4096    1   worst, N/32      last 1 of 3      2.170
large   4096    6   four pilots, N/8 last 6 of 8      4.265
small   256     1   worst, N/32      none of 6        1.908
small   512     1   worst, N/32      none of 6        1.789
small   1024    1   worst, N/32      none of 6        1.728
small   2048    1   worst, N/32      none of 3        1.701
small   2048    6   four pilots, N/8 last 4 of 8      3.052
======= ======= === ================ ================ ==========

In the LA 6 bursts the last six symbols leave 2.016, 2.466, 2.916, 3.365,
3.815 and 4.265 symbol periods after the last sample of the burst
(large build), so each adds about 0.45, and in the small build about 0.34.

No schedule of the fits and equalizer passes can meet the target for the
tail of such a burst in the large build, because the LLR port and the
burst's last symbol bound it. The fit of each of the last LA symbols needs
the pilots of the burst's last symbol on every antenna, and the FFT takes
the four windows of that symbol one after another once it has ended, so no
tail symbol can be equalized earlier than about 4N clocks after the burst's
last sample. With two 256-QAM layers every data RE takes two beats of the
LLR port, so the k-th tail symbol cannot leave earlier than
4N + 2kD clocks after that sample, while its target is kT' + 2T, where T'
is the symbol period of the symbols received after the burst. In the
test_burst_end case (N = 4,096, D = 3,072, T = 18,432, T' = 528) the bound
exceeds the target from k = 4 on, so at least the last three of the eight
symbols must be late whatever the design does inside the requirements'
port widths. The small build carries one beat per RE, so there the bound
is set by the equalizer's two clocks per RE (2N + 2kD against
kT' + 2T, late from k = 6 on). An equalizer of one RE per clock would
remove the small build's bound but not the large build's.


10.7.12 Memories
~~~~~~~~~~~~~~~~

Every array of more than 16 kbit is a single-port RAM whose port is shared
by its reader and its writer. The stream buffer has one bank per antenna,
each holding both slots in words of eight stream values (addresses 8w to
8w + 7 of one slot). The fit writes the values of an antenna in ascending
address order into an open word, which is written to its bank when the next
word starts, or earlier when a finished cluster or symbol waits for it. A
word that leaves before it is written waits in a queue of four words. The
cluster words have a single-port RAM of their own. A cluster word is
written in the cycle it is offered when the port is free and no older word
waits, and otherwise it waits in a queue of eight words in flops. Reads of
mrx_ffit always take the ports, and queued writes take the cycles between
reads. A read of a cluster word that is offered in the same cycle or still
queued is answered from the write port or the queue, so a word can be read
from the cycle in which it is offered. A cluster
counts in tfit_ffit_done once every value written up to the last value of
its last antenna has reached its bank, and a slot sets tfit_ffit_final only
once every value and cluster word of the symbol has reached its RAM, so a
read that the link allows always finds its data.

The table below lists the arrays of the unit and the macros they take in the
large build. Arrays of 4,096 bits or less stay in flops.

=================== ================= ============ ======================== ======
Array               Words x bits      Port         Macro                    Count
=================== ================= ============ ======================== ======
Stream banks        4 x 512 x 256     single       fakeram7_256x256         8
Cluster words       1,024 x 41        single       fakeram7_2048x39         2
Weights, slope      8,192 x 24        single       fakeram7_2048x39         4
Weights, intercept  8,192 x 24        single       fakeram7_2048x39         4
Noise scales        512 x 18          single       fakeram7_256x32          2
Symbol queue        256 x 246         single       fakeram7_256x256         1
Weight cache        32 x 192          1R1W         fakeregfile_128x64       3
Partial noise sums  512 x 81          1R1W         fakeregfile_128x64       8
Shapes              512 x 8           single       flops                    0
Queue flags         256 x 1           1R1W         flops                    0
=================== ================= ============ ======================== ======

The partial noise sums (41 kbit) are still a 1R1W array, against the rule
of the Malambo-RX Architecture, section 5, because each cluster reads and
writes its word within a few cycles of the next cluster's read.

make synth TOP=mrx_tfit BUILD=large gives 363,114 standard cells of
47,071 um2, 40,007 registers and the 32 macros above (62,799 um2). The
worst setup slack at the WC corner is +57.6 ps, on the path from a read
position register of the stream buffer to the tfit_ffit_rd_data output,
and no endpoint fails. The worst internal path has +372.5 ps, from a read
tag register to a lane centre register, and the worst input path +143.0 ps,
from ls_tfit_open to the gate latch. The history request outputs
(tfit_hist_rd_en and its fields of 10.7.5) leave from registers with at
least +399.2 ps, and the paths from ls_hist_rd_ready have +878.9 ps. The
cluster word read address reaches the forwarding compare of 10.7.12 with
+995.5 ps, and tfit_ffit_crd_data leaves its output select with +277.6 ps.
These port figures are the worst paths from or to each port in the same
synthesized netlist, reported by OpenSTA at the WC corner. The netlist is
that of the design before the write port forwarding of 10.7.12 and the
early tfit_ls beat after any cluster that a later one follows (10.7.5),
which add a 9-bit compare on the read address and one gate on a read tag,
and the synthesis was not run again after them.
