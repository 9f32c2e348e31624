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
address order into one half of the output ping-pong buffer, so mrx_map reads
bins in natural order. The pipeline runs on after a frame's last sample
until the frame is written, so a frame never waits for the next one.

10.4.1 Ports
~~~~~~~~~~~~

The unit has the shell ports clk, rst_n, scan_enable, cfg, sts, events and
gate_en (one bit, gate FFT), the input link of section 5.4 and the output
link of section 5.5. It owns no table. The table below lists the link ports.
M is FFT_LOG2_MAX.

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
fft_map_valid     out    1      head entry presented to mrx_map
fft_map_half      out    1      half holding the frame
fft_map_ant       out    2      antenna
fft_map_desc      out    176    descriptor
fft_map_marker    out    1      the entry is a marker
fft_map_exp       out    5      frame exponent E, two's complement
map_fft_done      in     1      returns the presented entry
map_fft_rd_en     in     1      read request
map_fft_rd_half   in     1      half read
map_fft_rd_addr   in     M      FFT bin k
fft_map_rd_data   out    32     Y[k], two cycles after the request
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

10.4.3 Input and ready rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window is accepted on its sof beat, and its remaining N - 1 samples must
follow on consecutive cycles. A marker is accepted on its single beat and
takes no half. fft_cp_ready is high on a sof beat when every condition in
the table below holds, and it is low while rst_n is asserted.

========================= ====================================================
Condition                 Applies to
========================= ====================================================
no window is being input  windows and markers
an output entry is free   windows and markers (four entries)
a half can be claimed     windows (section 10.4.5)
the bypass rule holds     windows smaller than N_max
FFT_LOG2 is 7 to M        windows (other sizes are never accepted)
========================= ====================================================

A window of 2^L points may follow an earlier window of 2^K points, K > L,
only after the earlier window has left the stages that the smaller one
bypasses. Its sof beat is accepted no earlier than B(K, L) + 1 cycles after
the eof beat of the larger window, where B(K, L) is the sum over d = L to
K - 1 of t(d), and t(d) = 2^d + 2, plus 7 when d is even and at least 2. For
4096 points followed by 128 points the wait is 3993 cycles. A window of the
same or a larger size may follow at once.

10.4.4 Latency
~~~~~~~~~~~~~~

The first bin of a window is written N + 2L + 7 floor((L - 1)/2) + 6 cycles
after its sof beat. When the window's entry is at the head of the output
queue, fft_map_valid rises N + 2L + 7 floor((L - 1)/2) + 7 cycles after its
eof beat. The table below gives both figures. The last column is checked
by ``make test`` (test_ready_rule_and_latency, for 128 and N_max points).

====== ======================== =========================
Size   First write after sof    fft_map_valid after eof
====== ======================== =========================
128    169                      170
256    299                      300
512    564                      565
1024   1078                     1079
2048   2111                     2112
4096   4161                     4162
====== ======================== =========================

10.4.5 Output buffer and ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each half of the ping-pong buffer is one single-port RAM of N_max words. An
output queue of four entries keeps windows and markers in the order they
were accepted. A window's entry claims a half when it is accepted, its bins
are written in bit-reversed order, and the entry is presented on
fft_map_valid once its last bin is written and every earlier entry has been
returned. A marker's entry is presented as soon as the entries ahead of it
are returned, with fft_map_exp at zero. mrx_map returns the presented entry
by a one-cycle pulse on map_fft_done, which also releases the half. The
presented fields stay stable until that pulse.

The half named by fft_map_half is owned by mrx_map from the first cycle of
fft_map_valid up to and including the cycle of map_fft_done, and by the FFT
otherwise. A read request is served only for the half that mrx_map owns, and
fft_map_rd_data then returns the word of map_fft_rd_addr exactly two cycles
after the request. A request for the other half or during a marker is
ignored, and the read data is then undefined. A write reaches a half only
while the frame that holds it first has not been presented, so the FFT never
writes a half owned by mrx_map and two frames never write one half between
two returns. SymbiYosys proves these rules without a depth bound on the
isolated ownership logic (``make formal``), and the bound checker asserts
them in every simulation. The same proof and checker also cover progress of
a returned half: in the cycle after map_fft_done returns a frame, no write
to its half is held back, whichever frame holds the half next. The response
bound is one cycle, and the proof is unbounded.

A window may claim a half that a frame still holds, so that a half is
written again soon after mrx_map returns it. This relies on the return
bound of section 10.4.6, which is the reset default. With LATE_CLAIM set, a
window claims only a half that no entry holds. A frame then holds its half
from its acceptance to its return, about 3N cycles, and two frames take
about 2.7N cycles in steady state.

10.4.6 Return bound
~~~~~~~~~~~~~~~~~~~

Unless LATE_CLAIM is set, mrx_map must pulse map_fft_done for a frame no
later than N + MAP_LAG cycles after the first cycle of its fft_map_valid,
and for a marker no later than MAP_LAG cycles after it. MAP_LAG is the
field of cfg word 0, and a field of 0 selects 5 cycles. A reader that issues
one request per cycle from the cycle after fft_map_valid rises and returns
the frame when the last read data has arrived holds a frame for N + 3
cycles. Reads issued up to and including the cycle of map_fft_done are
served.

The FFT keeps an upper bound on the return of every queued entry. An entry
is presented once its last bin is written and the entry ahead of it has
returned, so its bound is the later of these two times plus its own hold.
A window may claim a held half when the holder's bound falls before the
window's first write, and the half then passes from one frame to the next
on the return. Each half can carry one such claim at a time. The bound and
hold are taken at acceptance, so a change of MAP_LAG applies to later
windows.

When mrx_map breaks the bound, the late frame keeps its half, the writes of
the next frame into that half are dropped and counted in status word 4, and
ownership is never shared. The bins of that frame are then wrong. A mapper
that cannot keep the bound must run with LATE_CLAIM set or with a larger
MAP_LAG.

The table below gives the accepted window rate in cycles per window, with
windows offered back to back and a testbench mrx_map that reads one bin per
cycle and holds each frame for N + 3 cycles. The figures were measured by
``make test`` (test_default_throughput, test_default_rate_256,
test_default_rate_128 and test_fft_rate_128). The required rate is one
window per 4(N + N/8)/A cycles for A antennas at N_max, and one per
N + N/32 cycles for the steady state at guard N/32.

====== ====== ===================== ============== ==========
Build  Size   Reset default         LATE_CLAIM     Required
====== ====== ===================== ============== ==========
Large  4096   4100.0                5485.7         4608
Small  2048   2052.0                2754.3         4608
Both   256    260.0                 394.1          264
Both   128    132.0                 not measured   132
====== ====== ===================== ============== ==========

A larger MAP_LAG lowers the rate even when mrx_map returns early, because
a window is accepted only when the latest return that MAP_LAG allows still
frees its half in time. At 128 points the same testbench
mrx_map gives 134.2 cycles per window with MAP_LAG = 8, which misses the
132-cycle slot (test_fft_rate_128, kept as an expected failure). A
testbench mrx_map that returns every frame exactly at its bound (MAP_LAG of
3, 5 and 9) loses no write, and the rate is then one window per
N + MAP_LAG + 1 cycles (test_map_at_bound).

10.4.7 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FFT uses cfg word 0 with the fields in the table below. Other bits and
words are ignored.

====== ============ ===========================================================
Bits   Field        Meaning
====== ============ ===========================================================
0      LATE_CLAIM   claim only a half that no entry holds (section 10.4.5)
15:8   MAP_LAG      return bound of mrx_map beyond N, in cycles (0 selects 5)
====== ============ ===========================================================

The table below lists the status words. Words not listed read as zero, and
every count wraps at 32 bits and is cleared by rst_n.

===== ========================================================================
Word  Content
===== ========================================================================
0     frames whose last bin was written
1     clipped bins (also event CLIP)
2     markers accepted
3     bits 2:0 entries in the queue, bits 4:3 halves claimed, bit 5 a window
      is being input, bits 7:6 halves owned by mrx_map
4     writes dropped because a half was still held
===== ========================================================================

10.4.8 Memories and clock gating
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The feedback delay of stage d holds 2^d - 1 values of 36 bits. Delays above
4,096 bits (stages 7 and up) are single-port RAMs (mrx_ram_sp) of two-value
words, written on even cycles and read on odd cycles. Smaller delays are
flops. The unit's gate (FFT) is enabled while a window is offered or input,
until the last frame in flight has been written, and while mrx_map reads or
returns an entry. The pipeline state outside reset does not depend on the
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
