.. ============================================================================
.. fft.rst : fft section of the interface datasheet
.. ============================================================================

10.4 mrx_fft
------------

mrx_fft is a radix-2^2 single-path delay-feedback (SDF) pipeline after He and
Torkelson ("A New Approach to Pipeline FFT Processors"). It
transforms one antenna window of N = 2^L points (L from FFT_LOG2, 7 to
FFT_LOG2_MAX) at one sample per clock, with block floating point per frame.
The pipeline has one butterfly stage per power of two below N_max. A frame of
N points enters at the stage whose delay is N/2 and bypasses the stages
above it, so its latency follows its own N. For odd log2 N the first stage
of the frame is a plain radix-2 stage followed by a full twiddle, and the
remaining stages form radix-2^2 pairs. Results are written in bit-reversed
address order into one of three output slots, so mrx_map reads bins in
natural order. The pipeline never stops inside a frame. It runs on after a
frame's last sample until the frame is written, and a window that cannot
yet enter waits in the window FIFO of mrx_cp.

10.4.1 Ports
~~~~~~~~~~~~

The unit has the shell ports clk, rst_n, scan_enable, the status field ports
of section 6.6, events and gate_en (one bit, gate FFT), the input link of
section 5.4 and the output link of section 5.5. It owns no table. The table
below lists the link ports. M is FFT_LOG2_MAX.

================= ====== ====== ===============================================
Port              Dir    Width  Description
================= ====== ====== ===============================================
cp_fft_valid      in     1      input beat valid
fft_cp_ready      out    1      a sof beat of the presented size is accepted
cp_fft_sof        in     1      first sample of a window
cp_fft_eof        in     1      last sample of a window
cp_fft_marker     in     1      marker beat without samples
cp_fft_ant        in     2      antenna, valid on sof
cp_fft_desc       in     176    descriptor, valid on sof
cp_fft_peak       in     16     largest abs(I) or abs(Q) of the window
cp_fft_data       in     32     time sample
fft_map_valid     out    1      oldest entry presented to mrx_map
map_fft_ready     in     1      mrx_map takes the presented entry
fft_map_slot      out    2      slot holding the frame
fft_map_ant       out    2      antenna
fft_map_desc      out    176    descriptor
fft_map_marker    out    1      the entry is a marker
fft_map_exp       out    5      frame exponent E, two's complement
map_fft_done      in     1      releases the oldest slot held by mrx_map
map_fft_left      in     M+1    reads of that slot up to its release
map_fft_rd_en     in     1      read request
map_fft_rd_slot   in     2      slot read
map_fft_rd_addr   in     M      FFT bin k
fft_map_rd_data   out    32     Y[k], three cycles after the request
================= ====== ====== ===============================================

10.4.2 Arithmetic
~~~~~~~~~~~~~~~~~

Every value below is an integer. round(v / 2^s) denotes rounding to nearest
with ties away from zero, which for an integer v and s >= 1 is
(v + 2^(s-1) - [v < 0]) >> s with an arithmetic shift. The datapath carries
I and Q as 18-bit two's complement values (W = 18).

**Input normalization.** Let c be the leading-zero count of the 16-bit peak
P (c = 16 for P = 0). The input shift is s = min(15, max(0, c - 1)). Each
sample x of the window becomes z = x * 2^(s+1) in both I and Q. The peak must
bound every sample of its window, so the normalized components stay within
[-2^16, 2^16). A sample above the peak overflows the datapath and is not
detected by the unit, so the bound checker asserts abs(I) <= P and
abs(Q) <= P on every sample of every window (a contract on mrx_cp).

**Stages.** Stages are numbered by their delay exponent d, so stage d has
delay 2^d. A frame of size 2^L uses stages d = L-1 down to 0 in that order,
and position p (0 to N-1) is the index of a value in its stream. At stage d
the value at position p with bit d of p equal to 0 is a, and the value at
p + 2^d is b. Odd stages are first stages of a radix-2^2 pair. An even stage
d is the second stage of a pair when d < L-1, and a plain radix-2 stage when
d = L-1, which happens only for odd L. In a second stage, b is first
multiplied by -j when bit d+1 of p is 1 (I' = Q, Q' = -I). Every stage
then computes, separately for I and Q,

* position p: round((a + b) / 2)
* position p + 2^d: round((a - b) / 2)

**Twiddles.** After every even stage d >= 2 each value at position p is
multiplied by w(e * 2^(10-d)), where e is

* e = 2 * (p mod 2^d) * bit_d(p) when d = L-1 (radix-2 stage)
* e = (p mod 2^d) * r(q) otherwise, with q = (p >> d) mod 4 and
  r(0..3) = 0, 2, 1, 3.

The twiddle table holds w(i) = C(i) + j S(i) for i from 0 to 4095 with
C(i) = round(2^14 cos(2 pi i / 4096)) and S(i) = round(-2^14 sin(2 pi i /
4096)), both rounded to nearest with ties away from zero. The product of z
and w is formed exactly and then rounded,

* I = round((z_I C - z_Q S) / 2^14)
* Q = round((z_I S + z_Q C) / 2^14)

No stage or product can overflow W bits, so no intermediate saturation is
present. Stage 0 is never followed by a twiddle.

**Output order and exponent.** After stage 0 the value at position p is the
bin k = bitrev_L(p), the L-bit reversal of p. This value Z[k] approximates
the DFT X[k] = sum_n x[n] exp(-j 2 pi n k / N) as X[k] = Z[k] * 2^E, where
the frame exponent is E = L - s - 1 (from -9 to 11). E is reported on
fft_map_exp.

**Output scaling.** The output is Y[k] = sat(round(Z[k] / 2^r)) with
r = FFT_SHIFT - E, so that Y[k] approximates X[k] / 2^FFT_SHIFT. For r <= 0
the value is shifted left by -r exactly, and for r >= 19 the rounded value is
0. sat() clamps each component to [-32768, 32767]. A bin is clipped when its
I or Q was clamped, and each clipped bin pulses event CLIP once.

**Choice of FFT_SHIFT.** The input power of a symbol lands in its K occupied
subcarriers (allocated clusters times S), so the rms of an occupied bin
before the shift is N * A / sqrt(K), where A is the rms input level that
the AGC holds. Firmware must set FFT_SHIFT to the smallest value that brings
this rms to 8192 or below, that is::

  FFT_SHIFT = max(0, ceil(log2(N * A / (8192 * sqrt(K)))))

For the nominal AGC level of 12 dB below full scale (A = 8231) and every
subcarrier occupied this is floor(log2(N) / 2) + 1. Each 6 dB of higher
input level adds one. The table below gives the result of the bit-true
model for the nominal level, a two-layer 256-QAM burst of four symbols on
four antennas through the vehicular A profile at 30 dB, 16-subcarrier
clusters covering the band and the given share of them allocated. It lists
the clipped share of the occupied bins and their rms power relative to full
scale, at the rule's FFT_SHIFT and at one less. The figures were measured by
``make test`` (model test test_fft_shift_rule_does_not_clip).

====== ========== ========= ======== ========= ============ ==========
N      Allocated  FFT_SHIFT Clipped  Bin rms   Clipped at   Bin rms at
                                               one less     one less
====== ========== ========= ======== ========= ============ ==========
128    all        4         0        -14.9 dB  0.146 %      -8.9 dB
128    3/4        4         0        -13.8 dB  0.651 %      -7.8 dB
128    1/10       6         0        -18.1 dB  0            -12.1 dB
256    all        5         0        -18.0 dB  0            -12.0 dB
256    3/4        5         0        -16.8 dB  0            -10.8 dB
256    1/10       6         0        -15.0 dB  0.195 %      -9.0 dB
512    all        5         0        -15.0 dB  0.085 %      -9.0 dB
512    3/4        5         0        -13.7 dB  0.407 %      -7.7 dB
512    1/10       7         0        -16.8 dB  0            -10.8 dB
1024   all        6         0        -18.0 dB  0            -12.0 dB
1024   3/4        6         0        -16.7 dB  0            -10.7 dB
1024   1/10       7         0        -13.8 dB  0.326 %      -7.8 dB
2048   all        6         0        -15.0 dB  0.052 %      -9.0 dB
2048   3/4        6         0        -13.7 dB  0.248 %      -7.7 dB
2048   1/10       8         0        -17.1 dB  0            -11.1 dB
4096   all        7         0        -18.0 dB  0            -12.0 dB
4096   3/4        7         0        -16.7 dB  0            -10.7 dB
4096   1/10       8         0        -14.1 dB  0.255 %      -8.1 dB
====== ========== ========= ======== ========= ============ ==========

A symbol whose level rises above the AGC's hold between frame boundaries,
or a frame that allocates fewer subcarriers than its FFT_SHIFT was chosen
for, can clip, and the CLIP event counts it.

10.4.3 Input and admission rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window is accepted on its sof beat, and its remaining N - 1 samples must
follow on consecutive cycles. A marker is accepted on its single beat and
takes no slot. Frames claim the output slots in turn, 0, 1, 2, 0 and so on
from reset, so the slot of the next window is known before it is offered.
Let F(L) be the cycles from the sof beat of a window of 2^L points to the
write of its first bin (section 10.4.4). A sof beat is admissible in a cycle
when every condition in the table below holds for it.

========================== =====================================================
Condition                  Applies to
========================== =====================================================
no window is being input   windows and markers
no marker is queued        markers (a marker waits for the one before it)
its slot is released       windows: the slot is neither claimed by an earlier
in time                    window nor held by mrx_map, or it is the slot that
                           mrx_map reads now (the oldest it holds) and
                           map_fft_left is not zero and map_fft_left + 4 is at
                           most F(L)
the bypass rule holds      windows smaller than N_max
FFT_LOG2 is 7 to M         windows (other sizes are never accepted)
========================== =====================================================

fft_cp_ready is high in a cycle exactly when, in the previous cycle, the
same sof beat was offered, was not accepted and was admissible. It is low
while rst_n is asserted. A window that waits for its slot is therefore
accepted no later than two cycles after the map_fft_done that releases the
slot, once its other conditions hold, and every condition only clears while
the beat is held. When mrx_map reads without gaps, a window is admitted
before the release, and mrx_map's last read comes at least six cycles
before the window's first write. Frames never wait for an output queue
entry, because the queue of four entries holds at most three windows and
one marker.

A window of 2^L points may follow an earlier window of 2^K points, K > L,
only after the earlier window has left the stages that the smaller one
bypasses. The bypass rule holds B(K, L) + 1 cycles after the eof beat of the
larger window, where B(K, L) is the sum over d = L to K - 1 of t(d), and
t(d) = 2^d + 1, plus 4 when d is even and at least 2, so its sof beat is
accepted no earlier than B(K, L) + 2 cycles after that eof beat. For 4096
points followed by 128 points B is 3981. A window of the same or a larger
size may follow at once, one cycle after the eof beat at the earliest.

``make test`` checks the ready rule on every cycle of every FFT unit test
against the bench's own copy of this rule (test_fft), and the bound checker
asserts it with the bound of two cycles.

10.4.4 Latency
~~~~~~~~~~~~~~

Each butterfly stage adds one clock to its delay of 2^d, each twiddle
multiplier four, the input normalization two and the output scaling three.
The first bin of a window is written F(L) = N + L + 4 floor((L - 1)/2) + 4
cycles after its sof beat. When the window's entry is the oldest in the
output queue, fft_map_valid rises N + L + 4 floor((L - 1)/2) + 5 cycles
after its eof beat. The table below gives both figures. The last column is
checked by ``make test`` (test_admission_and_latency, for 128 and N_max
points).

====== ======================== =========================
Size   First write after sof    fft_map_valid after eof
====== ======================== =========================
128    151                      152
256    280                      281
512    541                      542
1024   1054                     1055
2048   2083                     2084
4096   4132                     4133
====== ======================== =========================

10.4.5 Output slots and ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slot is one single-port RAM of N_max words behind its own wrapper, so a
bit-reversed write and a natural-order read never share a macro. An output
queue of four entries keeps windows and markers in the order they were
accepted. A window's entry is presented once its last bin is written and
every earlier entry has been taken, and a marker's entry as soon as the
entries ahead of it are taken. The presented fields stay stable until
mrx_map takes the entry.

A slot is owned by the FFT from the acceptance of its window, or from the
release by mrx_map if that comes later, until mrx_map takes the entry. It is
owned by mrx_map from that take up to and including the cycle of its
map_fft_done. Every write of a window goes to the slot it claimed at
acceptance and is never held or dropped, and a read request is served only
for a slot that mrx_map owns. SymbiYosys proves the following at the
wrapper ports of the three slots, with slots of four words, the pipeline
replaced by a fixed write latency of six cycles and mrx_map by its read rule
of section 5.5 (``make formal`` and ``make ci``, three proofs):

* a slot is never written while mrx_map owns it, and never read while the
  FFT owns it;
* every write of an admitted window lands in the slot it claimed;
* mrx_map takes the admitted entries exactly once each, in admission order;
* a waiting window is accepted within two cycles after the release of its
  slot.

The proofs close by k-induction and hold without bound, because the harness
also ties the slot pointers, owner masks, queued entries and windows in
flight to reference counts. fft_map_valid is a flop loaded from the next
queue state, and every proof also asserts that it equals the valid and
complete flags of the head entry. Their induction depth, engine and time, and a
cover that reaches slot reuse and admission into a slot that mrx_map still
reads, are given in the sign-off datasheet, section 4.6.

The bound checker asserts the same properties in every simulation. The
wrapper registers every request of a slot for exactly one clock before it
reaches the macro pins, and reads and writes alike, so the order of accesses
at the macro pins is the order proved at the wrapper ports.

10.4.6 Rate
~~~~~~~~~~~

The table below gives the accepted window rate in cycles per window, with
windows offered back to back and a testbench mrx_map that reads every frame
without gaps and starts it three cycles after the previous release, as
mrx_map does. The required rate is one window per 4(N + N/8)/A cycles for A
antennas at N_max, and one per N + N/32 cycles for the steady state at
guard N/32. The figures were measured by ``make test`` (test_throughput,
test_rate_256 and test_rate_128). No window waited for a slot in these
runs, and none did with 128-point windows offered every 132 cycles
(test_three_slots_at_symbol_rate).

====== ====== ================ ==========
Build  Size   Cycles per frame Required
====== ====== ================ ==========
Large  4096   4097.0           4608
Small  2048   2049.0           4608
Both   256    257.0            264
Both   128    129.0            132
====== ====== ================ ==========

After a change from N_max to 128 points, the bypass rule holds the first
small window for about N_max cycles, and the small windows that follow wait
for their slots until mrx_map has read the last large frames, so the window
FIFO of mrx_cp holds the backlog (test_size_decrease_to_smallest).

The symbols after a size decrease miss the latency target of two symbol
periods (section 10.7.11) until that backlog has drained, because the one
FFT takes the windows of every antenna at one sample per clock. The table
below gives the latency of the 128-point symbols that follow a continued
frame of three data symbols (G = N/8, four clusters of 16), with LB 2, LA 1,
every antenna and the sink always ready. The wait is the time from the last
sample of a symbol to the end of its last window into the FFT, and the
latency less that wait stays below 0.83 symbol periods in every case.
The 2048-point rows were measured by make test and the 4096-point row by
make test-long (test_size_decrease and test_size_decrease_4096).

====== ============ ========= ================ ============= =============
Build  Change       Small G   Late symbols     Worst latency Worst wait
====== ============ ========= ================ ============= =============
Large  2048 to 128  N/4       first 69 of 96   15.19         14.70
Small  2048 to 128  N/4       first 11 of 96   7.99          7.88
Large  4096 to 128  N/32      all 96 of 96     38.45         37.63
====== ============ ========= ================ ============= =============

Latencies and waits are in symbol periods of the 128-point frame. The
excess falls from the first symbol on, by about 0.2 symbol periods per
symbol at 2048 points and G = N/4 in the large build and by about 0.027 at
4096 points and G = N/32, where the 96th symbol still leaves after 35.86.

No order of the windows through an FFT of one sample per clock meets the
target after such a change, because the work that falls due exceeds the
cycles available. When the last large symbol ends, the FFT still has its
four windows to transform (4N_old samples), and that symbol must leave
within 2T_old after the first small symbol has been received. In the
2048 to 128 case at G = N/4 (T_old = 9,216, T' = 640) that leaves the FFT
about 16,000 cycles for the large windows (8,192 samples) and for every
small window that falls due meanwhile (512 samples for each of about 23
symbols), about 19,950 samples in all. The same count holds for an FFT
that transforms the windows while they are received, because the last large
symbol's 4 N_old bins still leave one per clock after its last sample.

10.4.7 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FFT uses no cfg word. The LATE_CLAIM and MAP_LAG fields of earlier
versions are removed, and cfg word 0 is ignored. The table below lists the
status words. Words not listed read as zero, and every count wraps at 32
bits and is cleared by rst_n.

===== ========================================================================
Word  Content
===== ========================================================================
0     frames whose last bin was written
1     clipped bins (also event CLIP)
2     markers accepted
3     bits 2:0 entries in the queue, bits 5:3 slots claimed by windows, bit 6
      a window is being input, bits 9:7 slots owned by mrx_map, bits 11:10
      next slot to claim, bits 13:12 next slot to be released
4     cycles in which a window offered for admission waited for its slot
===== ========================================================================

10.4.8 Memories and clock gating
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The feedback delay of stage d holds 2^d - 1 values of 36 bits. Delays above
4,096 bits (stages 7 and up) are single-port RAMs (mrx_ram_sp) of two-value words, written on even cycles and read on odd
cycles. A read returns three clocks later on an even cycle, and an output
register supplies the last clock of the delay, so the pair read is the one
three words ahead of the pair being written. Smaller delays are flops. The
three output slots are single-port RAMs of N_max words of 32 bits, which is why fft_map_rd_data follows its request by three
cycles.

The table below gives the macros that the synthesis view of the RAM
wrapper (11.1) places for these arrays.

================ ================ ================= ===== =====
Array            Words x bits     Macro             Large Small
================ ================ ================= ===== =====
Delay, stage 11  1024 x 72        fakeram7_2048x39  2     0
Delay, stage 10  512 x 72         fakeram7_256x256  2     2
Delay, stage 9   256 x 72         fakeram7_256x256  1     1
Delay, stage 8   128 x 72         fakeram7_64x256   2     2
Delay, stage 7   64 x 72          fakeram7_64x256   1     1
Output slots     3 x N_max x 32   fakeram7_2048x39  6     3
Total                                               14    9
================ ================ ================= ===== =====

The unit's gate (FFT) is enabled while a window is offered or input, in a
cycle in which mrx_map releases a slot, and for two clocks after a read so
that its data reaches fft_map_rd_data. It is also enabled one clock after
every cycle in which the last frame in flight has not yet been written, an
entry waits at the output for mrx_map, or mrx_map holds a slot. These
conditions are the unit's own state, so the gate is open when mrx_map takes
an entry or reads a slot, and map_fft_ready and map_fft_rd_en are not part
of the enable. The pipeline state outside reset does not depend on the
contents of the delay lines, so they are not reset.

10.4.9 Accuracy
~~~~~~~~~~~~~~~

Each test frame is scaled with the smallest FFT_SHIFT that does not clip
(0 for tiny inputs) and Y * 2^FFT_SHIFT is compared with numpy.fft of the
same integer input. The table below gives the SQNR required by the unit
test and the values measured by ``make test`` (test_fft_sizes, one frame
each of full-scale uniform random I and Q and of a full-scale tone per size).
For tiny inputs (I and Q from -3 to 3) the output carries no fraction, so
the largest error per component is required to be at most 1.5 LSB. Every
output is also required to match the bit-true model of section 10.4.2
exactly.

====== ========= ============== ============== ============== ==============
Size   Required  Random, large  Random, small  Tone, large    Tiny, large
====== ========= ============== ============== ============== ==============
128    54 dB     73.6 dB        72.9 dB        79.2 dB        0.68 LSB
256    54 dB     69.4 dB        69.7 dB        73.2 dB        0.70 LSB
512    54 dB     66.5 dB        66.6 dB        66.9 dB        0.73 LSB
1024   54 dB     63.6 dB        63.4 dB        64.0 dB        0.82 LSB
2048   54 dB     60.4 dB        60.4 dB        69.7 dB        0.92 LSB
4096   54 dB     57.5 dB        not built      60.8 dB        1.29 LSB
====== ========= ============== ============== ============== ==============
