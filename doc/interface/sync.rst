.. ============================================================================
.. sync.rst : sync section of the interface datasheet
.. ============================================================================

10.2 mrx_sync
-------------

mrx_sync acquires the frame timing and the carrier offset from the
derotated fe stream. A cyclic-prefix (CP) autocorrelator gives a coarse
symbol boundary and the fractional offset, which is corrected in the NCO of
mrx_fe at once. A cross-correlator then searches for the loaded sync
sequence in the corrected stream. Its peak sets the frame start, and the
phase progression of its segment sums gives the integer offset, which is
corrected as well. Tracking is not built yet. Its control words are
reserved in 10.2.2 and sync_step_valid stays low.

10.2.1 Ports
~~~~~~~~~~~~

The table below lists the ports beyond the unit shell. Widths use
A = NUM_ANT.

=================== ====== ====== =============================================
Port                Dir    Width  Description
=================== ====== ====== =============================================
fe_*                in            fe link (section 5.1)
srch_fft_log2       in     4      FFT_LOG2 of the search set
srch_guard          in     2      GUARD of the search set
srch_bank           in     1      table bank of the search set
srch_frame_offset   in     16     FRAME_OFFSET, signed
srch_seq_len        in     9      SEQ_LEN
cp_framing          in     1      mrx_cp is framing (section 5.2)
cp_frame_end        in     1      end of a frame, not used by acquisition
sync_start_valid    out    1      frame start found (section 5.2)
sync_start_index    out    32     sample index of the frame start
sync_step_valid     out    1      timing step, held low
sync_step           out    2      held at 0
sync_nco_valid      out    1      sync_nco_delta is valid
sync_nco_delta      out    32     NCO correction C to mrx_fe
tbl_req_*           in            table requests (section 5.10)
tbl_rsp_valid       out    1      answer to a SYNC_SEQ request
tbl_rsp_rdata       out    32     read data
gate_en             out    2      bit 0 SYNC_CP, bit 1 SYNC_XC
events              out    32     SYNC_FOUND at index 14, other bits 0
=================== ====== ====== =============================================

sync_nco_delta carries the whole correction C in 2^-32 cycle per sample,
not an increment. mrx_fe adds it to its NCO_FREQ word (10.1.5) and keeps it
until the next pulse.

10.2.2 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control words are listed in the table below. Words 8 to 11 are reserved
for tracking and have no effect. Words 7 and 12 to 15 are reserved.

====== ================ ====== ===============================================
Word   Field            Bits   Meaning
====== ================ ====== ===============================================
0      FRAMING_EN       0      1: acquire, 0: stop at once and stay idle
0      TRACK_EN         1      reserved for tracking
0      CP_SHIFT         7:4    right shift to 8-bit CP samples
0      CP_METRIC_SHIFT  11:8   right shift of P and E to 16 bits
0      XC_SHIFT         15:12  right shift to 4-bit XC samples
0      ANT_MASK         19:16  antennas used by both correlators
1      CP_WINDOW        23:0   CP candidate periods per attempt, at least 1
2      CP_THRESH        15:0   CP acceptance, unsigned 0.16
3      XC_START         23:0   XC window start after the CP window
4      XC_WINDOW        23:0   XC window length in periods, above 255
5      XC_THRESH        15:0   XC acceptance, unsigned integer
6      FRAME_TIMEOUT    23:0   periods after the start index to wait for
                                cp_framing
8      TRACK_CP_WINDOW  23:0   reserved for tracking
9      TRACK_XC_WINDOW  23:0   reserved for tracking
10     TRACK_GAIN       23:0   reserved for tracking (loop gains)
11     TRACK_LOST       7:0    reserved for tracking (frames to SYNC_LOST)
====== ================ ====== ===============================================

The status words are listed in the table below. Words 9 to 15 read zero.

====== =============== ========================================================
Word   Name            Meaning
====== =============== ========================================================
0      STATE           bits 3:0 state (10.2.4), bits 31:16 attempts since reset
1      CP_PEAK         index of the last CP peak
2      CP_POLAR        bits 15:0 peak magnitude, 31:16 peak angle
3      XC_PEAK         last sample index of the sequence at the XC peak
4      XC_METRIC       M at the XC peak
5      XC_ENERGY       E at the XC peak
6      COARSE          bits 15:0 coarse angle, 31:16 integer offset (signed)
7      CORRECTION      correction C last sent
8      START           last sync_start_index
====== =============== ========================================================

10.2.3 SYNC_SEQ table
~~~~~~~~~~~~~~~~~~~~~

SYNC_SEQ (id 0x04) holds 256 entries per bank. Entry j carries the sequence
sample s(j) with I in bits 3:0 and Q in bits 7:4, both two's complement.
Bits 31:8 are ignored on write and read as zero. Indices from 256 upward
answer with zero and ignore writes. Every request for the id is answered by
one tbl_rsp_valid pulse two clocks after it. The search uses the bank of
the search set held for the attempt.

10.2.4 Acquisition sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Acquisition starts when FRAMING_EN is set and repeats until a start is
found. The states are numbered as in STATE.

==== ========= ================================================================
Code State     Action
==== ========= ================================================================
0    IDLE      FRAMING_EN is low
1    START     C = 0 is sent, the search set is held, the CP search is armed
2    CP        CP search (10.2.5), then the fractional correction
3    XC        XC search (10.2.6)
4    FREQ      acceptance and coarse frequency (10.2.7)
5, 6 APPLY     integer correction, sync_start_valid and SYNC_FOUND
7    WAIT      waiting for cp_framing to rise
8    FRAMING   waiting for cp_framing to fall
==== ========= ================================================================

A CP or XC peak below its threshold returns to START. In WAIT, an fe beat
whose index exceeds sync_start_index by more than FRAME_TIMEOUT returns to
START, which covers a start that mrx_cp dropped. In FRAMING, cp_framing
falling (a frame ended without CONTINUE) returns to START. FRAMING_EN low
returns to IDLE from any state without a pulse. The searches advance only
with fe beats, so a stream that stops leaves the unit in its state.

10.2.5 CP autocorrelator
~~~~~~~~~~~~~~~~~~~~~~~~

Only beats of antennas in ANT_MASK and fe_running are used. The search
begins on the first such beat of the lowest used antenna after START, with
index s0, and every period from there is summed whole. Each part of a
sample is reduced to x = sat8(d >>> CP_SHIFT). For every antenna and period
j with j - s0 >= N,

* c(j) = x(j) * conj(x(j-N)), with both parts exact,
* e(j) = abs(x(j))^2 + abs(x(j-N))^2.

P(k) and E(k) are the sums of c and e over the periods k-G+1 to k and over
the used antennas. They are kept as running sums, with a delay line of N
samples and one of G sample pairs per antenna in 1R1W RAM. The candidate
periods are those with k - s0 - (N+G-1) in [0, CP_WINDOW). For each,
Ps = sat16(P >>> CP_METRIC_SHIFT) per part and
Es = min(E >> (CP_METRIC_SHIFT+1), 65535), so Es is half the energy. The
CORDIC of 10.1.5 in vectoring mode gives abs(Ps) and its angle t in 2^-16
turn. The peak is the first candidate with the largest abs(Ps), and it is
accepted when abs(Ps) * 2^16 >= Es * CP_THRESH.

When the last candidate has been evaluated and the peak is accepted,
C is increased by t * 2^(16 - log2 N), which is the fractional offset
t / 2^16 subcarriers, and sync_nco_valid is pulsed.

10.2.6 Cross-correlator
~~~~~~~~~~~~~~~~~~~~~~~

The XC window begins at k0 = s0 + N + G - 2 + CP_WINDOW + XC_START and
covers the periods [k0, k0 + XC_WINDOW). XC_START must cover the fe
latency (10.1.6) and the FIFO depth so that the window holds only samples
derotated with the new C. Each part of a sample is reduced to
r = sat4(d >>> XC_SHIFT). The sequence is used in S = floor(SEQ_LEN / 32)
whole segments of 32 samples, and SEQ_LEN must be at least 64. For period k,
antenna a and segment s < S,

  seg(a, s, k) = sum over j from 32s to 32s+31 of r_a(k-255+j) * conj(s(j)),

with exact integer parts. The metric is M(k), the sum of the squared parts of
every seg over segments and used antennas, and E(k) is the sum of
abs(r_a(k-255+j))^2 over j < 32S and the used antennas. One antenna sample is
correlated against all 256 taps in one clock, and the correlator takes one
beat per clock. The first 255 periods of the window fill the history, so
the candidates are the periods with k - k0 in [255, XC_WINDOW). The peak
kp is the first candidate with the largest M, and its segment sums are
kept for every antenna. It is accepted when M >= (E >> 2) * XC_THRESH.

10.2.7 Integer offset and frame start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase progression is taken from the kept segment sums as

  F = sum over antennas and s from 0 to S-2 of
  (seg(s+1) * conj(seg(s))) >>> 4, per part.

F is shifted right by max(0, 17 - z), where z is the leading-zero count of
the OR of the one's-complement magnitudes of its parts, and the CORDIC gives
its angle u in 2^-16 turn. The coarse offset is u * N / 2^21 subcarriers,
unambiguous within N/64, and the integer offset is
i = (u + 2^(t-1)) >>> t with t = 21 - log2 N, rounded half up. C is
increased by i * 2^(32 - log2 N) and sync_nco_valid is pulsed, together
with sync_start_valid and SYNC_FOUND. The start index is
kp - 256 + SEQ_LEN + FRAME_OFFSET, the peak's last sequence sample plus the
signed offset. Because the result is known only after the XC window has
closed, FRAME_OFFSET must place the start after the window end, or mrx_cp
drops it (section 10.3) and the timeout restarts the search.

The samples seen by the cross-correlator already carry the fractional
correction, so the residual offset is close to an integer and i is the
coarse estimate rounded. Subtracting the fractional CP estimate from it
again, as the architecture text reads, would count that correction twice
and is not done.

A 256-sample sequence limits the accuracy at large N. The standard
deviation of the coarse estimate is about 0.4 subcarrier divided by the
square root of the combined SNR at 4096 points, so a whole subcarrier is
resolved reliably only at moderate SNR there. The metric loses less than
1 dB for a residual offset of up to N/128 subcarriers.

10.2.8 Clock gates
~~~~~~~~~~~~~~~~~~

The SYNC_CP gate is enabled on an fe beat during the CP state, on the arming
clock and while the CP pipeline holds work. The SYNC_XC gate is enabled on
an fe beat during the XC state, while the XC pipeline or the frequency step
holds work, and on a SYNC_SEQ table request. Both are forced on while
rst_n is asserted. The state machine runs on the free-running clock.
