.. ============================================================================
.. ffit.rst : ffit section of the interface datasheet
.. ============================================================================

10.8 mrx_ffit
-------------

mrx_ffit fits a line along frequency through the stream values of each
allocated cluster, separately for every antenna and layer, and delivers the
channel matrix of every data RE to mrx_eq in symbol, cluster and subcarrier
order. It starts a cluster as soon as mrx_tfit has written that cluster's
stream values for every active antenna, so the equalizer trails the last
antenna's fit. It reads the stream buffer of mrx_tfit through the link of
10.7.6, frees each stream slot after its last read, and runs on the FFIT
gate.

10.8.1 Weight sets
~~~~~~~~~~~~~~~~~~

The present streams of layer l form the 8-bit mask PRESENT and not LAYER1
(layer 0) or PRESENT and LAYER1 (layer 1), in stream order, as given with the
symbol's record. The mask selects a weight set through FFIT_MASK. A set holds
an intercept weight wA and a slope weight wB per stream. The channel of
antenna a and layer l at cluster position x (0 to S - 1) is A + x*B, where A
and B are the weighted sums of that antenna's stream values. A layer without
streams needs a valid set for mask 0 with zero weights.

When either layer's mask has no valid set, every cluster of the symbol is
erased: ffit_eq_erase is set, H is zero and one ERASE event is raised per
cluster. Data symbols in FIT_MODE 2 take their channel from the ML RAM
instead (10.8.6).

10.8.2 Tables
~~~~~~~~~~~~~

Both tables are double-banked, and every request is answered three cycles
after it is presented. A read of an unused index returns zero and a write to
it is ignored. The table below lists their layout.

============= ================= ====== ========================================
Table         Index             Bits   Content
============= ================= ====== ========================================
FFIT_WEIGHT   set*16 + 2s       31:0   wA of stream s, signed, 24 fraction bits
FFIT_WEIGHT   set*16 + 2s + 1   31:0   wB of stream s, signed, 24 fraction bits
FFIT_MASK     layer*256 + mask  6:0    bit 6 valid, bits 5:0 set (0 to 63)
============= ================= ====== ========================================

In the small build the layer-1 entries are kept and not used.

The unit snoops bits 1:0 of PATTERN (0x11) index row*32 + position. The data
positions of a symbol are the positions x below S whose type is data in the
symbol's row, and the pilot positions of an ML data frame (10.8.6.2) are
also taken below S only. Positions at or above S are never used, and the
streams of a symbol come with its record from mrx_tfit, which counts only
positions below S (section 10.7.1).

10.8.3 Arithmetic
~~~~~~~~~~~~~~~~~

Shifts round as in 10.7.4. For each antenna and layer the sums SA and SB of
wA*v and wB*v over the NS streams (16-bit I/Q values v, zero for absent
streams) are exact. Then A8 = sat(SA >> 16, 32) and B8 = sat(SB >> 16, 32),
and the channel at position x is h = sat((A8 + x*B8) >> 8, 16) for I and Q.

The weights carry 24 fraction bits because the line is extrapolated to
positions outside the pilots, where a weight error is multiplied by up to 31
positions and eight full-scale streams. With weights rounded to nearest, the
error of h against the exact least-squares line is below 0.82 LSB for any
weight set and any 16-bit stream values, and is below 1 LSB after clamping the
exact line to the 16-bit range. No intermediate saturates for weight sets of
a least-squares line. The largest error measured over every mask of eight
streams, in a spread layout and one with all pilots at positions 24 to 31, is
0.57 LSB for uniform stream values up to 8000, 16000 and 32767 (make test,
full_range_lstsq).

10.8.4 Output
~~~~~~~~~~~~~

Each data symbol sends one beat per data RE of its allocated clusters, with
the subcarrier FIRST_SC + c*S + x, the cluster's noise estimate from
mrx_tfit and the channel of every antenna and layer. Antennas outside
ANT_MASK carry zero. A DROP marker, a preamble, and a data symbol without
allocated clusters or without a data position in its row send one beat with
sos, eos and marker set. Beats advance at most one per clock.

A stream slot is freed once the last cluster of the symbol has been read,
which is usually before the last beats are sent. mrx_tfit can then give the
slot to a later symbol and clear its tfit_ffit_done and tfit_ffit_final. From
the free on, the unit therefore ends the symbol on the number of clusters it
has read and ignores the progress of that slot. This holds for any sequence of
FFT sizes and cluster counts, including a small symbol after a large one.

The stream values of a cluster are read as soon as tfit_ffit_done counts
it, and its cluster word, which carries the noise estimate and the cluster
index, NOISE_LAG (16) cycles after the count, the earliest cycle that
10.7.6 allows. A delay line of the counts on the free-running clock gives
the count of NOISE_LAG - 1 cycles before, so the read leaves from a flop in
that cycle. The cluster's coefficients are written once its sums and its
word are both in, and the sums hold until then. With four streams and the
equalizer ready the first RE beat leaves 25 cycles after the count, 9
cycles after the word is read (make test, trailing_latency). Without the
lag the sums would allow the beat 16 cycles after the count, so the word
sets the start of a cluster that mrx_ffit reads as soon as it is counted.
When the coefficient buffer is empty, the first RE of a cluster is issued
in the cycle its coefficients are written.

No output of the unit depends combinationally on a data input, except
gate_en (10.8.5). The RE pipeline stalls on the spare register of a two-beat
output skid buffer, so eq_ffit_ready reaches only the output and spare
registers. A beat that finds the output held waits in the spare register.

10.8.5 Control and status
~~~~~~~~~~~~~~~~~~~~~~~~~

The unit uses no control word. The table below lists its status words, and
words not listed read zero.

===== ====== ==================================================================
Word  Bits   Content
===== ====== ==================================================================
0     31:0   symbols sent to mrx_eq (wraps)
1     31:0   clusters erased by a missing weight set (wraps)
2     31:0   ML passes completed (wraps)
3     31:0   ML_DROP pulses (preambles without a usable bank) (wraps)
4     1:0    ML banks owned (bit b for bank b)
5     31:0   noise estimate of the last ML burst
===== ====== ==================================================================

The unit pulses event ML_DROP (index 6) once for every preamble symbol that
finds no usable bank, and ERASE as described in 10.8.1.

The FFIT gate enable is the OR of registered signals only. The valids and
strobes of the links (tfit_ffit_valid, tfit_ffit_progress, tbl_req_valid and
ls_ffit_valid, all flops of their senders) and the unit's own pulse flops
(ffit_tfit_free, ffit_ls_cpe_valid and the ERASE and ML_DROP events) enter it
directly. Every other term is a decode of the unit's state and enters
through a register on the free-running clock that holds the previous
cycle's enable condition, so the gate stays open one cycle after the last
work. These are a symbol in progress that does not wait for mrx_tfit, the
busy terms of the tables and of ML smoothing (intake, passes, CPE sums and
noise), an ML read in flight and the release of an ML burst record.

A symbol waits for mrx_tfit while the next cluster is not yet written and
nothing is in flight, or while an empty symbol waits for tfit_ffit_final.
tfit_ffit_done and tfit_ffit_final are levels without a valid, so they are
registered on the free-running clock, the wait is judged on the same clock
by the hold register, and the gate closes a cycle after the wait begins. The
gate opens on tfit_ffit_progress, in the cycle the new level arrives, and
the hold register keeps it open in the next cycle, when the registered level
is used, so the latency above holds. A beat held for mrx_eq keeps the gate
open, because eq_ffit_ready is not registered. ffit_tfit_rd_en and
ffit_tfit_crd_en leave from flops that are set from the next state of the
coefficient reader, so they can enter the enable of mrx_tfit and keep the
timing of the reads. A cluster whose word waits for the lag keeps the gate
open, which costs at most NOISE_LAG cycles per cluster. The bound checker
asserts on the free-running clock that every busy cycle has the gate open,
that ffit_tfit_rd_en equals the decode of the reader's state, and that no
cluster word is read earlier than NOISE_LAG cycles after its count.

The idle_before_fit test (make test) takes a record, holds the unit with no
cluster written for 2,000 cycles with the gate closed, then writes every
cluster and the final flag in one cycle and checks every beat against the
model. The links_wake_idle_unit test writes and reads table entries after
pauses and then fits two records, one after the other, whose clusters are
written 400 cycles apart. A record offered while another is being fitted
keeps the gate open, because it is a wake term. The test counts, for
tfit_ffit_valid, tfit_ffit_progress and tbl_req_valid, the cycles in which
the input found the gate closed, requires at least one for each, and checks
the beats against the model and the table reads against the words written.
The record_wakes_idle_unit test offers a record to the unit with its gate
closed, and ml_pass_with_link_idle runs the ML passes of a burst with every
link idle, checks that the gate closes after them and that ls_ffit_valid
found the gate closed at least once.

10.8.6 ML smoothing
~~~~~~~~~~~~~~~~~~~

A burst whose symbols carry FIT_MODE 2 is an ML burst. It begins with M
preamble symbols of every layer of the build (M = ML_M + 1), in any order of
layers, followed by its data symbols, and it ends at the first symbol with
BURST_END or FRAME_LAST. A preamble carries a pilot of layer PRE_LAYER on
every RE of the allocated clusters. The unit receives the raw estimate of
every pilot of an ML burst from mrx_ls (10.6.6), applies the phase ramp,
and accumulates the ramped estimates of the M preambles of a layer into one
bank of the ML RAM, per antenna and layer. After the M-th preamble of a
layer, one streaming pass per antenna smooths the sums through the
square-root raised-cosine filter of the second reference document (sections
3, 4 and 6) and writes the result back in place. The data symbols of the
burst then read their channel from the bank at the equalizer's pace, and
their CPE and noise estimate come from the same bank (10.8.6.6).

10.8.6.1 ML_TAPS table
^^^^^^^^^^^^^^^^^^^^^^

ML_TAPS (0x26) is double-banked like every table, and the BANK field of the
burst's first symbol selects the set. Requests are answered three cycles
after they are presented. Bits not listed read as zero, and a tap reads back
sign-extended from bit 15. The table below
lists the layout.

========== ======= ===========================================================
Index      Bits    Content
========== ======= ===========================================================
0          4:0     Q, oversampling factor, 2 to 16 (0: no filter loaded)
0          13:8    K, half length, the filter has 2K + 1 taps
0          24:16   ROLLOFF, the roll-off factor times 256 (0 to 256)
1          15:0    RAMP, phase ramp per subcarrier, 2^16 per turn
2          15:0    NOISE_SCALE, noise scale mantissa, unsigned
2          21:16   NOISE_SHIFT, noise scale exponent (10.8.6.5)
16 + t     15:0    tap W[t] for t = 0 to 2K, signed, 15 fraction bits
========== ======= ===========================================================

Tap W[t] is the filter value at subcarrier distance d = t - K, and the
unit uses the taps as loaded. The filter is the sampled square-root raised
cosine of the reference document (equation 13, scaled so that the sum of
its squares is one)::

  w(d) = (sin(pi*(1-b)*d/Q) + 4*b*(d/Q)*cos(pi*(1+b)*d/Q)) /
         (sqrt(Q) * pi*(d/Q) * (1 - (4*b*d/Q)^2)),

with b = ROLLOFF/256, w(0) = (1 - b + 4*b/pi)/sqrt(Q), and the limit of the
expression where its denominator vanishes. Cut to 2K + 1 taps it is no
longer orthogonal, and at K = 2Q its smoothing returns a flat channel with
an error of -14 to -49 dB of the channel power (-18 dB at roll-off 0.25).
Firmware therefore corrects the samples branch by branch. For r
from 0 to Q - 1 the branch B_r holds the distances d with abs(d) <= K and
d mod Q = r, and its taps x are the values nearest to w in least squares
for which the sums over B_r of d^p*x(d) are 1/sqrt(Q) for p = 0 and zero
for p = 1 to P - 1::

  x = w - V^T (V V^T)^-1 (V w - e),   W[t] = round(32768 * x(t - K)),

where the rows of V are d^p over B_r for p = 0 to P - 1, e = (1/sqrt(Q),
0, ..., 0), and round is to nearest with ties away from zero. P is 3 for
K = 2Q and 5 for the longer sets. A branch of the longer sets holds five
to seven taps, so the correction fixes most of it and the taps depend
only a little on the roll-off.

A set serves a delay span of L samples when, with the span centred by
RAMP (10.8.6.2), every path within L/2 samples of the centre comes back
with an error below -40 dB of its power in centre subcarriers. The table
below gives the span that each set accepted by rule R8 serves, at every
roll-off. The worst-case delay span L_s for which RAMP is loaded must not
exceed it. A channel at the centre of the span comes back below -75 dB
(K = 2Q) or -70 dB (the longer sets).

============================== === ==================
K                              P   Served span L
============================== === ==================
2Q                             3   N/(6Q)
5Q <= 2K + 1 and K <= 3Q       5   2N/(7Q)
============================== === ==================

Firmware loads K = min(3Q, 32) for Q up to 13. For Q of 14 to 16 the
table's 65 taps cannot give every branch five, so it loads K = 2Q. The
longer sets serve about 1.7 times the span of K = 2Q, and both stay well
short of the (1 - b)*N/Q samples of the untruncated filter. The
test_ml_taps_reproduce_the_span test (make test) checks the served spans
and the centre for every Q of 2 to 16 and every K that R8 accepts, on a
grid of roll-offs.

The set is checked for the frame-start check of section 9 (rule R8). A
frame whose ML_TAPS set has Q = 0 always passes the check, and an ML burst
in it has no filter (10.8.6.4). Any other set is refused, and the frame
start rejected (event REJECT), when a condition in the table below holds.

==== ==========================================================================
Rule Condition that refuses a set with Q other than 0
==== ==========================================================================
R8   Q = 1 or Q > 16, or K < 2Q, or 2Q < K and 2K + 1 < 5Q, or K > 3Q,
     or K > 32, or ROLLOFF > 256, or 256 * Q <= 256 + ROLLOFF
     (the reference document's Q > 1 + roll-off)
==== ==========================================================================

mrx_ctl presents chk_bank as it does for mrx_map, and ffit_chk_ok is valid
two cycles after chk_bank is held. mrx_top combines it with map_chk_ok, so
a refused ML_TAPS set rejects the frame like a refused layout.

10.8.6.2 Subcarriers, ramp and accumulation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit gives every pilot its subcarrier sc = FIRST_SC + c*S + x from the
allocation (it snoops bit 0 of CLUSTER writes like mrx_tfit) and the
pattern. The k-th pilot of a preamble frame lies at position x = k mod S
of the allocated cluster with ordinal floor(k/S). The pilots of a data
frame lie, cluster by cluster, at the positions of its row whose PATTERN
type is 2 or 3, in ascending order.

The ramp moves the channel impulse response earlier by D samples, so that
the centre of the worst-case delay span falls on the time origin of the
filter. For a span of L_s samples, of which L_p precede the timing
reference (the reference document's gS and S), firmware loads

  RAMP = round(65536 * (L_s/2 - L_p) / N) mod 65536.

A pilot at subcarrier sc has the ramp index u(sc) = floor(((sc * RAMP) mod
65536) / 16). Its phasor (C, S) comes from the quarter-wave table
Q(v) = round(16384 * sin(2*pi*v/4096)) for v from 0 to 1024, held as a
generated constant table. With q = floor(u/1024) and v = u mod 1024 the
phasor is given in the table below.

===== =================== ===================
q     C                   S
===== =================== ===================
0     Q(1024 - v)         Q(v)
1     -Q(v)               Q(1024 - v)
2     -Q(1024 - v)        -Q(v)
3     Q(v)                -Q(1024 - v)
===== =================== ===================

The ramped estimate of a raw estimate r is

  x = (sat16(rnd14(rI*C - rQ*S)), sat16(rnd14(rI*S + rQ*C))),

where rnd14 divides by 2^14 and rounds to nearest with ties away from zero
and sat16 limits to [-32768, 32767].

The ML RAM holds the sum A(sc) of the ramped estimates of the preambles of
one layer, for every antenna, as 19-bit signed I and Q. The first preamble
of a layer in the burst writes its values, the next M - 1 add theirs. The
sum of eight 16-bit values lies within the 19-bit range, so A is exact. Preambles of a
layer beyond the M-th are ignored, and so is a preamble that follows a data
symbol of its burst or ends the burst, because the bank may already be read
or released by then. Pilots of a preamble frame of an
antenna outside ANT_MASK are never received, so every preamble of a burst
must carry the same ANT_MASK.

10.8.6.3 Smoothing pass
^^^^^^^^^^^^^^^^^^^^^^^

The pass of antenna a and layer l starts after the M-th preamble frame of
layer l and antenna a has been accumulated, and it runs over every
subcarrier sc from 0 to N - 1 of the burst's FFT size. In this section
rnd_s(z) = floor((z + 2^(s-1)) / 2^s), with ties toward plus infinity,
satW limits to the signed W-bit range, and I and Q are treated separately
with the same real tap. The steps below define every stored bit.

1. A subcarrier is allocated when it lies in an allocated cluster below
   NUM_CLUSTERS. The averaged input is
   v(sc) = sat16(rnd15(A(sc) * R_M)) on allocated subcarriers and 0
   elsewhere, and also 0 for sc outside [0, N), so gaps between allocated
   clusters contribute no terms. R_M = round(32768/M) is 32768, 16384,
   10923, 8192, 6554, 5461, 4681 and 4096 for M = 1 to 8.

2. Projection onto the reduced set. For every integer n with
   -K <= Q*n <= N - 1 + K,

     c(n) = sat18(rnd8(sum over t = 0 to 2K of rnd7(W[t] * v(Q*n - K + t)))).

   The sum is exact and fits 32 bits.

3. Re-expansion with the same filter. For every sc from 0 to N - 1,

     e(sc) = sat16(rnd8(sum over n with abs(sc - Q*n) <= K of
                        rnd7(W[sc - Q*n + K] * c(n)))).

4. Derotation by the phasor (C, S) of u(sc) from 10.8.6.2, with ties away
   from zero as there:

     h(sc) = (sat16(rnd14(eI*C + eQ*S)), sat16(rnd14(eQ*C - eI*S))).

5. h(sc) is written back in place of A(sc) (sign-extended to 19 bits). It is
   the channel estimate of antenna a and layer l at sc, in the units of the
   raw estimates of 10.6.2.

The 1/M scaling of the averaging is applied in step 1 rather than last,
because the 16-bit averaged input keeps every product of the pass within
16 x 18 bits. The order changes the result only by rounding.

The acceptance check compares the error of h against the true channel
with the filter-energy prediction, which is computed from the loaded taps
alone. With w[d] = W[d + K]/32768 for abs(d) <= K and zero elsewhere, and
every subcarrier allocated, the estimate at sc is the sum over k of
g(sc, k) * (the average of the M ramped raw estimates at k), with

  g(sc, k) = sum over n of w[sc - Q*n] * w[k - Q*n].

Its noise variance is therefore s^2/M * sum over k of g(sc, k)^2, where s^2
is the noise variance of one raw estimate (the FFT output noise divided by
the squared boost). For exactly orthogonal taps this equals s^2/M * (sum
over n of w[sc - Q*n]^2), equation 19 of the reference document. The taps
of 10.8.6.1 are close to orthogonal but not exactly, so the two differ
slightly, most at small roll-offs, and the check uses the first. The
prediction applies in centre subcarriers, at least 2K subcarriers from the
band edges and from any gap. The ramp does not change it, because the
noise is circular. Nearer to an edge the estimate loses part of the
channel, because the filter sees no values beyond it.

The table below gives the error variance against the true channel that
the ml_error_variance and ml_averaging tests (make test) measured in the
large build at N = 512, Q = 4, K = 8 and roll-off 0.5, for a flat channel,
in dB against the prediction. Each M uses one noise realization, scaled to
the SNR, so the figures of one M change with the SNR only by what the
SNR itself changes.

========= === ====== ====== =============================
SNR (dB)  M   RTL    Float  M x variance against M = 1
========= === ====== ====== =============================
0 to 20   1   +0.24  +0.21
30        1   +0.25  +0.21
0, 30     2   +0.17  +0.14  -0.07 (0 dB), -0.08 (30 dB)
0         4   +0.07  +0.03  -0.17
30        4   +0.08  +0.04  -0.16
========= === ====== ====== =============================

The test_ml_acceptance_bit_true test (make test) checks the same limits on
the bit-true pass for Q of 2, 4, 8 and 16 with roll-offs of 0.25, 0.5 and 1
(255/256 at Q = 2), M of 1 and 4 and SNRs of 0 to 30 dB, with channels of
three paths within N/(20Q) samples of the centre of the span.

10.8.6.4 Banks and bursts
^^^^^^^^^^^^^^^^^^^^^^^^^

The ML RAM has two banks of N_max x A x L entries. Both banks of one
antenna and layer share one single-port RAM (a sub-bank) with words of four
subcarriers. The bank is the top address bit and the word is floor(sc/4).
Subcarrier sc mod 4 takes bits 38i+37:38i of the word, with I in the low 19
bits of the field. A 152-bit word fills four fakeram7_2048x39 macros, so the
ML RAM of the large build takes 32 macros (make synth TOP=mrx_ffit
BUILD=large). The tiling rule of section 11.1 builds the small build's ML RAM
from 8 macros. The table below lists the rules of ownership.

=============================== ===============================================
Event                           Action
=============================== ===============================================
first symbol of an ML burst     the burst claims the bank after the last bank
                                claimed (bank 0 after reset), if that bank is
                                free, so a burst without a bank changes nothing
no free bank at the claim       the burst has no bank: every preamble symbol of
                                it pulses ML_DROP and is dropped, and its data
                                symbols are erased
ML_TAPS of the bank with Q = 0  the burst keeps its bank but has no filter: its
                                preambles pulse ML_DROP and its data symbols
                                are erased
a preamble of the burst arrives the burst's data symbols are erased (a lost
as a DROP marker                preamble), and its later preambles are not
                                accumulated
fewer than M preambles of some  the burst's data symbols are erased
layer before its first data
symbol
the burst's last symbol that    the bank is released, in burst order, once the
was not dropped has left        burst's last symbol (dropped or not) has
mrx_ffit towards mrx_eq         reached the unit on the ML link
=============================== ===============================================

A bank is therefore owned by its burst from the burst's first symbol until
its last data symbol has been equalized, and no preamble of a later burst
writes it in between. A data symbol of a burst with a bank is held until
every pass of the bank has ended, and so is the release of the bank, also
when the burst is erased, so a bank is never released while a pass still
writes it. The release takes effect one cycle after mrx_eq accepts the last
beat of the burst's last symbol that was not dropped, whatever the LLR sink
does later. An erased data symbol is sent as in 10.8.1 with
ffit_eq_erase set and H zero, so its LLRs are zero and carry the erasure
flag in TUSER. Such a symbol raises no ERASE event. A lost data symbol of
an ML burst passes as a marker and does not disturb the bank, and a lost
last data symbol still ends the burst and releases its bank in order.

SymbiYosys checks the ownership rule in ``make formal`` (dv/formal/ml) on
the ML path with two antennas, one layer and 128 points, with the RAM, the
pass datapath and the CPE sums left free and the ML link following the
framing of mrx_ls. A bank is written only while it is owned, and never
while a data symbol of a burst reads it. The check is bounded to 32 cycles.
A cover of the same harness reaches a bank claimed, released and claimed
again at step 15, so the depth holds a whole ownership of a bank and the
claim that follows it. A read of a bank by data symbols was not reached by
step 16 in a cover run outside ``make formal``, so the read rule may lie
past the depth, and it is asserted by the bound checker in every
simulation, like the write rule.

A DROP marker from mrx_tfit carries the descriptor of the first marker of
its run (10.7.10), so the unit never takes a burst end from it. Burst ends
come from the ML link of mrx_ls, which carries every symbol of an ML burst
with its own descriptor. A burst ends at its symbol with BURST_END or
FRAME_LAST set. When its last data or preamble symbol carries neither and
skip symbols follow, the burst-end marker of mrx_cp (section 10.3.3) comes
next on the ML link with BURST_END set, and the burst ends there as it does
at a lost last data symbol. The unit counts the ML symbols that were not
dropped, both as they arrive on that link and as they leave towards mrx_eq,
and each burst end is queued with the count at its last symbol. A burst is
released when the count of symbols that have left equals that value, and an
ML symbol is started only after every earlier burst end has been released,
so each data symbol reads the record of its own burst. A burst without a
bank is queued only when one of its data symbols was not dropped, so a run
of bursts lost whole while the sink is held occupies no queue entry.

The record queue and the burst-end queue hold 256 entries each. A symbol
in flight (counted on the ML link and not yet left towards mrx_eq) holds a
history slot until mrx_tfit has queued its record. The record queue of
mrx_tfit holds four records and the unit takes one more, so at most
127 + 4 + 1 = 132 symbols are in flight when mrx_map admits 127 slots
(section 10.5.7). Every queued burst has a symbol in flight, except the
newest burst and the two bursts that own the banks, so at most 135 bursts
are queued. The counts are 8 bits wide, and the equality match of a burst
end stays unambiguous because fewer than 256 symbols are in flight.
The ml_held_sink_many_bursts test (make test) holds the sink while 127 ML
symbols arrive in bursts of one preamble per layer and one data symbol, and
checks that every burst after the first two is queued and erased.

Each sub-bank's port alternates a read and a write-back during a pass, so
a sub-bank streams at most one value per clock. The pass processes two
values per clock in the large build (a word read every other clock) and one
in the small build (a word every fourth clock). The passes start in the
order of their preamble frames, and two passes of one bank overlap as
described in 10.8.6.7.

Because both banks share the port, a cycle of the port goes to the first
requester in the table below. A request that loses is held and repeated,
and nothing is lost or reordered.

======== ====================================================================
Priority Requester
======== ====================================================================
1        accumulation of a preamble word (read or write-back)
2        the pass, a write-back before a read
3        an RE read of the equalizer side, which takes every sub-bank at once
4        a CPE read
======== ====================================================================

Accumulation and the pass meet only when a later burst's preamble of an
antenna and layer arrives while the earlier burst's pass of that antenna
and layer still runs, for example with one active antenna and frames N
cycles apart. The pass then slows down without changing its result,
because its output moves in step with the values read. The equalizer side waits while any pass or
accumulation runs, which delays only the data symbols of the earlier burst.

10.8.6.5 Noise estimate
^^^^^^^^^^^^^^^^^^^^^^^

The noise estimate of an ML burst comes from the preamble residuals. Every
pass adds, over the allocated subcarriers, the squared difference between
its averaged input and its smoothed value before derotation:

  R += dI^2 + dQ^2,   d = (sat16(vI - eI), sat16(vQ - eQ)).

R is 48 bits wide, starts at zero with the burst and is exact. After the
last pass of the burst, with e = max(0, bitlength(R) - 16) and
m = floor(R / 2^e), the estimate is

  noise = min(floor(m * NOISE_SCALE * 2^e / 2^NOISE_SHIFT), 2^32 - 1).

Each residual has the expected value s^2/M times (1 - 2*g(sc, sc) + sum
over k of g(sc, k)^2), about s^2/M * (1 - 1/Q), and the equalizer expects
the noise of y, which is s^2 times the squared boost b^2. Firmware
therefore loads

  NOISE_SCALE * 2^-NOISE_SHIFT = M * b^2 / (n * J * (1 - 1/Q)),

where n is the number of allocated subcarriers and J the number of passes
(active antennas times layers). Every cluster of the burst's data symbols
carries this estimate on ffit_eq_noise, and mrx_eq applies NOISE_FLOOR as
usual. An erased burst carries zero.

10.8.6.6 Data symbols and their CPE
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A data symbol of an ML burst with a usable bank is sent like a fitted
symbol (10.8.4), with clusters, positions and subcarriers from its
mrx_tfit record, but H of antenna a and layer l at an RE is h(sc) of that
sub-bank. The symbol waits until every pass of its burst has ended and the
noise estimate is known. Every RE read of the ML RAM is issued only while
its result has a place in the output pipeline, and reads complete into a
skid buffer as deep as the read latency, so backpressure from mrx_eq stops
only new reads.

A timing step inside an ML burst needs no correction of the bank. The
tracker steps the window by the sample that the signal has moved, so the
data symbols after the step see the channel that the preambles saw, and
mrx_map leaves their REs unrotated (10.5.5).

For every data symbol of an ML burst that mrx_map admitted, the unit also
forms the sums of the common phase error and sends them to mrx_ls (10.6.6).
The summed pilots are every pilot of every antenna of ANT_MASK, in the order
in which the pilots arrive from mrx_ls. For every summed pilot the unit adds,
with the raw estimate r and the stored h of the pilot's antenna and layer at
its subcarrier,

  X += (rI*hI + rQ*hQ + 128) >> 8
  Y += (rQ*hI - rI*hQ + 128) >> 8

into 37-bit sums, where the shift is arithmetic, so each term is rounded to
nearest. A term lies within 2^23 in magnitude, so four antennas of 1,024
pilots cannot overflow the sums, which leave on the 37-bit ffit_ls_cpe_x and
ffit_ls_cpe_y. A symbol of an erased burst sends X = Y = 0.

A pilot is read only once the pass of its sub-bank has ended, so pilots that
arrive earlier wait in a queue of 64 pilots, which also holds one entry per
symbol end. Because the FFT delivers antenna frames at least N cycles apart,
the queue covers the wait at every size. An overflow is an error flagged by
the bound checker. A pass is pending from the end of its last preamble
frame, so a pilot of the next frame never reads its sub-bank before the
pass. The queue feeds a front buffer of two pilots that pops on its own
count, so the grant of the RAM port (priority 4 in 10.8.6.4) stops at the
front buffer.

The sums of a symbol leave after its last pilot has been read, once the END
of the highest antenna's frame has reached the queue. The ml_cpe_faded_lower
test (make test) logs the cycles from the END beat of the highest antenna's
frame on the ML link to the sums, with mrx_eq ready in every cycle. They are
15 cycles in the large build. In the small build they are 168 cycles for the
first data symbol, whose highest antenna's pilots wait for the last pass of
the burst, 85 cycles for the second, whose CPE reads yield to the RE reads of
the data symbols being sent (priority 3 in 10.8.6.4), and 15 cycles for the
third. The data symbol itself also waits for every pass of its burst.

The ml_cpe_faded_lower, ml_cpe_faded_first_pilot and ml_cpe_one_antenna
tests compare the sums with the unit model. ml_cpe_faded_first_pilot fades
the lower antennas by 60 dB and places a notch of the highest antenna's
channel on the first pilot of the symbol, and the angle of its sums must lie
within 0.05 rad of the phase that the pilots carry.

10.8.6.7 Timing and isolation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The re-expansion runs D = 80 values behind the projection, which covers
the largest filter (2K = 64) and the pipeline. A pass of one sub-bank reads
N/4 + 20 words, one every 4/V cycles, where V is two values per clock in
the large build and one in the small. The last 20 words are zero and are
not read from the RAM. They push the pass's last values through the
filter. The engine is therefore occupied for (N + 80)/V cycles by a pass,
and the pass ends about 40 cycles after its last read, when its last word
has been written back.

A pass starts when the last word of its preamble frame has been written
back and the engine is free. The engine is free for a pass of the same
bank as soon as the previous pass has issued its last read, so the next
pass's values follow the previous pass's 80 zero values, the two passes
overlap by the tail of the first, and the tail is paid once for a run of
passes. At most two passes are in flight, and each ends, and releases its
sub-bank, on its own. A pass of the other bank waits until every pass in
flight has ended. The overlap changes no stored value, because the zero
values separate the two passes by more than the filter span.

Antenna frames reach the unit at least N cycles apart, because the FFT
delivers one antenna frame per N cycles. With V = 2 a pass occupies the
engine for less than N cycles at every size, so passes never queue and the
last one ends about (N + 80)/2 + 40 cycles after its frame. With V = 1 the
two passes of the small build queue, and the last one ends about
2(N + 80) + 40 - N = N + 200 cycles after the last preamble frame. The last
pass of a burst therefore ends within 2N + D cycles after the last preamble
frame is mapped, at every size from 128 points.

The ml_pass_time and ml_pass_time_128 tests (make test) check this bound at
N = 512 and N = 128, with Q = 16, K = 32, M = 1, every subcarrier allocated,
the preambles of both layers in adjacent symbols and symbols 4(N + N/32)
cycles apart (G = N/32). A frame carries N pilots and two markers and is
followed by six idle cycles, so antenna frames are N + 8 cycles apart.
The table below gives the cycles they measured from the end of the last
preamble frame to the end of the last pass, against the bound of 2N + D.

===== ===== ======== ===== ==========================
Build N     Measured Bound Passes
===== ===== ======== ===== ==========================
Large 512   347      1104  8 (4 antennas x 2 layers)
Large 128   147      336   8 (4 antennas x 2 layers)
Small 512   741      1104  2 (2 antennas x 1 layer)
Small 128   325      336   2 (2 antennas x 1 layer)
===== ===== ======== ===== ==========================

The small build at 128 points has the least margin. Its filter already
processes one value per clock, so its parallelism cannot be reduced. A
filter of one value per clock in the large build would occupy the engine
for N + 80 cycles per pass, more than the N cycles between antenna frames,
so its eight passes would queue. The last one would end about
0.875N + 680 cycles after the last preamble frame, beyond the bound of
2N + D at every size up to 512 points, so the large build keeps two values
per clock.

Every multiplier of the unit takes its operands from registers that load
only with a valid input, so the operands hold while the multiplier has no
work (operand isolation). The bound checker asserts this for each
multiplier stage.
