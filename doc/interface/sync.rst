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
corrected as well. While mrx_cp frames, tracking keeps the symbol timing
and the carrier offset locked (10.2.8). Both correlators then run only in
short windows around the expected symbol boundaries and frame starts, and
both are clock-gated outside their windows.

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
cp_frame_end        in     1      end of a frame, not used
act_num_symbols     in     9      NUM_SYMBOLS of the active set (5.3)
sync_start_valid    out    1      frame start found (section 5.2)
sync_start_index    out    32     sample index of the frame start
sync_step_valid     out    1      timing step request (10.2.8)
sync_step           out    2      -1 (2'b11) or +1 (2'b01)
sync_nco_valid      out    1      sync_nco_delta is valid
sync_nco_delta      out    32     NCO correction C to mrx_fe
tbl_req_*           in            table requests (section 5.10)
tbl_rsp_valid       out    1      answer to a SYNC_SEQ request
tbl_rsp_rdata       out    32     read data
gate_en             out    2      bit 0 SYNC_CP, bit 1 SYNC_XC
events              out    32     SYNC_LOST at 9, SYNC_FOUND at 14, others 0
=================== ====== ====== =============================================

sync_nco_delta carries the whole correction C in 2^-32 cycle per sample,
not an increment. mrx_fe adds it to its NCO_FREQ word (10.1.5) and keeps it
until the next pulse.

10.2.2 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control words are listed in the table below. Words 7 and 12 to 15 are
reserved.

====== ================ ====== ===============================================
Word   Field            Bits   Meaning
====== ================ ====== ===============================================
0      FRAMING_EN       0      1: acquire, 0: stop at once and stay idle
0      TRACK_EN         1      1: track while mrx_cp frames (10.2.8)
0      CP_SHIFT         7:4    right shift to 8-bit CP samples
0      CP_METRIC_SHIFT  11:8   right shift of P and E to 16 bits
0      XC_SHIFT         15:12  right shift to 4-bit XC samples
0      ANT_MASK         19:16  antennas used by both correlators
1      CP_WINDOW        23:0   CP candidate periods per attempt, at least 1
1      CP_SYMBOLS       27:24  symbol periods summed per CP candidate
                               (10.2.5), 0 and 1 mean one
2      CP_THRESH        15:0   CP acceptance, unsigned 0.16
3      XC_START         23:0   XC window start after the CP window
4      XC_WINDOW        23:0   XC window length in periods, above 255
5      XC_THRESH        15:0   XC acceptance, unsigned integer
6      FRAME_TIMEOUT    23:0   periods after the start index to wait for
                                cp_framing
8      TRACK_CP_WINDOW  11:0   W, CP window half-width in samples
9      TRACK_XC_WINDOW  11:0   V, XC window half-width in periods
10     FREQ_P           3:0    proportional shift p, 15 turns the path off
10     FREQ_I           7:4    integral shift i, 15 turns the path off
10     STEP_LIMIT       15:8   T, accumulator limit for a step, 0: no step
11     TRACK_LOST       7:0    missed frames to SYNC_LOST, 0: never
====== ================ ====== ===============================================

The status words are listed in the table below. Words 14 and 15 read zero.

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
9      TRACK_TIME      bits 15:0 e of the last tracked CP search, 31:16 A
10     TRACK_COUNT     bits 15:0 tracked CP searches, 23:16 frames missed in a
                       row, bit 24 last CP peak accepted, bit 25 tracking
11     TRACK_FREQ      integrator I
12     TRACK_SYMBOL    s of the symbol the tracker is in
13     TRACK_XC        bits 15:0 e of the last accepted XC peak, 31:16 tracked
                       XC searches
====== =============== ========================================================

Signed fields are two's complement. Counters wrap. Every status word reads
zero from the first cycle after reset until the unit writes a result.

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
7    WAIT      waiting for cp_framing to rise, tracking when TRACK_EN is set
8    FRAMING   waiting for cp_framing to fall, tracking when TRACK_EN is set
==== ========= ================================================================

A CP or XC peak below its threshold returns to START. In WAIT, an fe beat
whose index exceeds sync_start_index by more than FRAME_TIMEOUT returns to
START, which covers a start that mrx_cp dropped. In FRAMING, cp_framing
falling (a frame ended without CONTINUE) returns to START. FRAMING_EN low
returns to IDLE from any state without a pulse. The searches advance only
with fe beats, so a stream that stops leaves the unit in its state.

10.2.5 CP autocorrelator
~~~~~~~~~~~~~~~~~~~~~~~~

Only beats of antennas in ANT_MASK and fe_running are used. Each part of a
sample is reduced to x = sat8(d >>> CP_SHIFT). For every antenna and period
j,

* c(j) = x(j) * conj(x(j-N)), with both parts exact,
* e(j) = abs(x(j))^2 + abs(x(j-N))^2.

A search is set by its origin q, the first period whose product it sums,
and its number of candidates K. P(k) and E(k) are the sums of c and e over
the periods max(q, k-G+1) to k and over the used antennas. The candidates
are the periods k = q + G - 1 + m with m from 0 to K - 1. For each,
Ps = sat16(P >>> CP_METRIC_SHIFT) per part and
Es = min(E >> (CP_METRIC_SHIFT+1), 65535), so Es is half the energy. The
CORDIC of 10.1.5 in vectoring mode gives abs(Ps) and its angle t in 2^-16
turn. The peak is the first candidate with the largest abs(Ps), and it is
accepted when abs(Ps) * 2^16 >= Es * CP_THRESH.

The running sums need x(j-N) for every summed period, so every sample from
q - N on must have been taken. Every antenna keeps its taken samples in a
ring of 2 N_max samples, four to a 64-bit word of one single-port RAM
(mrx_ram_sp), at the index modulo 2 N_max. The ring
does not depend on N or G, and a search can use samples that were taken for
an earlier one. A sample k uses x(k-N), x(k-G) and x(k-N-G) from the ring.

The port is shared by time. Each taken beat makes at most one access, chosen
by its lane k mod 4, as the table below lists. A read lands three clocks
later, as the beat reaches the stage that selects its delayed samples, and
serves the next word of the antenna.

====== ============================================================
Lane   Access in the clock of the taken beat
====== ============================================================
0      write of the gathered word, if it holds unwritten samples
1      read of the word of x(k-N) for the next word
2      read of the word of x(k-G) for the next word
3      read of the word of x(k-N-G) for the next word
====== ============================================================

Every taken sample is placed in a gather word of its antenna. A clock on
which no beat is taken writes a gather word that holds unwritten samples, so
a word cut by the end of a window reaches the RAM before the next window.
The gather keeps its samples after that write, and a later beat of the same
word is merged before the word is written again. At G = 4 the x(k-G) word of
the next word is the gathered word itself, which is taken from a copy made on
lane 3 instead of from the RAM.

A tracking search sums x(q-N) from its first beat q, which opens a new window
after a gap in which no beat is taken, so no lane slot has read its word. On
a tracking arm each antenna therefore reads the word of x(q-N), and the next
word when q is not a word start, on clocks without a taken beat of that
antenna. The reads start after the first untaken beat at least eight periods
past q - N and the write of the gather word, and land before q is taken
because the gap is at least N/2 periods. Products that are not summed (before
q for x(k-N), before q + G for the other two) may use stale words.

A search evaluates only candidates of beats taken after it was armed, so a
search that is abandoned while its beats are still in the pipeline leaves no
trace in the next one.

In acquisition the search begins on the first used beat of the lowest used
antenna after START, with index s0, and takes every period from s0 to its
last period, so every period is summed whole. Its origin is q = s0 + N
and K = CP_WINDOW. When the last period has been evaluated and the peak
is accepted, C is increased by t * 2^(16 - log2 N) with t signed, which is
the fractional offset t / 2^16 subcarriers, and sync_nco_valid is pulsed.

**Accumulation over symbols.** An acquisition search sums the CP metric of
each candidate over L symbol periods of the search set, with L = CP_SYMBOLS
(0 is taken as 1). The reset value 0 gives one period, the search described
above. With L above one, candidate m in period l, for l from 0 to L - 1, is
the period

  k(l, m) = q + G - 1 + l (N + G) + m.

Ps and Es are formed for every k(l, m) as above, and candidate m is judged
on the sums

* Pa(m) = sat16(sum over l of Ps(k(l, m))), per part,
* Ea(m) = min(sum over l of Es(k(l, m)), 65535),

which take the place of Ps and Es in the magnitude, the angle and the
acceptance. The candidates are m from 0 to Ka - 1 with
Ka = min(CP_WINDOW, N + G, 256), and the peak index is k(L - 1, m) of the
first candidate with the largest abs(Pa). The search takes every period up
to k(L - 1, CP_WINDOW - 1), its last period, so CP_WINDOW should not exceed
Ka. The sums of the first L - 1 periods are kept in a 256-entry RAM, which
is where the limit of 256 candidates comes from. Firmware raises
CP_METRIC_SHIFT by about log2 L, so that the sum of L scaled values keeps
inside 16 bits.

The metric of the true boundary has the same angle in every period, 2 pi
times the fractional offset, so its terms add in phase for every offset,
including one near half a subcarrier, where an average of angles would
wrap. A data candidate adds with a random phase, so the peak grows about
sqrt(L) times faster than the data candidates. A timing drift moves the
boundary by a few samples over L periods at most, which broadens the peak
without moving its angle. The search assumes L whole periods of N + G
samples. A frame boundary inside the span, with a gap, a frame of another N
or G, or a start without a prefix, puts the later periods off the boundary,
so they add like data candidates. The peak then weakens and may fail
CP_THRESH, in which case acquisition starts again. A tracking search
(10.2.8) always covers the windows of one symbol, whatever CP_SYMBOLS,
because the timing loop acts on every symbol and the frequency loop
integrates the angles itself.

CP_SYMBOLS = 8 is recommended for guards of 16 samples or less, where a
single period often peaks on a data candidate (10.2.10). Longer guards need
no accumulation.

10.2.6 Cross-correlator
~~~~~~~~~~~~~~~~~~~~~~~

The XC window begins at k0 = s0 + N + G - 2 + (L - 1)(N + G) + CP_WINDOW +
XC_START, which is the last period of the CP search plus XC_START, and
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
beat per clock. Only beats of periods inside the window are taken. The first
255 periods of the window fill the history, so the candidates are the
periods with k - k0 in [255, XC_WINDOW). The peak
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

10.2.8 Tracking
~~~~~~~~~~~~~~~

Tracking follows the frames that mrx_cp frames from a start found by
acquisition. It runs in WAIT and FRAMING if TRACK_EN is set on the
sync_start_valid pulse, and it stops when the state leaves them or TRACK_EN
is cleared. An armed search is then abandoned.

**Symbol timing.** The tracker keeps its own copy of the symbol boundaries.
Symbol 0 of the first frame starts at s_0 = sync_start_index, and

  s_(j+1) = s_j + N_j + G_j + step_j,

where step_j is the step the tracker requested for the end of symbol j (0 if
none). The tracker enters symbol j+1 on the first fe beat whose index equals
s_(j+1). A frame has the act_num_symbols value seen on the beat that enters
its first symbol, and the next frame begins right after its last symbol, as
for a continued frame (10.3.2). The first frame has the N and G of the
search set held for the attempt, and every later frame those of the set held
for it as described below.

**CP search per symbol.** Symbol j gets one CP search with origin
q_j = s_j + N_j - W and K = 2W + 1, so its candidates are the periods
s_j + N_j + G_j - 1 + m for m from -W to W, centred on the last sample of
the symbol. The autocorrelator takes the beats of the periods in
[s_j - W, s_j + G_j + W) and [s_j + N_j - W, s_j + N_j + G_j + W), the prefix
and its copy. While the tracker is in symbol j it takes a beat whose period
lies in either window of symbol j or in the first window of symbol j+1, and
no other beat. The search of symbol j is armed when the result of the search
of symbol j-1 is known, and the search of symbol 0 on the start pulse, whose
index must therefore lie at least W + 8 periods ahead of the pulse. The
timing error of the search is

  e_j = kp - (s_j + N_j + G_j - 1),

where kp is the period of its peak, so e_j lies in [-W, W]. W must keep
2W + G <= N/2 for every tracked N and G. The result of a search is known
within 49 clocks of the beat of its last candidate, one of them for the
input register of 10.2.9.

**Timing loop.** The tracker keeps a signed 16-bit accumulator A, which is 0
when tracking begins, and d, the step it requested from the previous search
(0 at first). With T = STEP_LIMIT, each search j with an accepted peak
computes the limited error c_j, which is e_j - d clipped to the range -1 to
+1, then A' = sat16(A + c_j), and then

* d_j = +1 and A = A' - T if T > 0 and A' >= T,
* d_j = -1 and A = A' + T if T > 0 and A' <= -T,
* d_j = 0 and A = A' otherwise.

A search whose peak is not accepted leaves A unchanged and gives d_j = 0.
The term -d removes the step that has been requested but is not yet seen in
e_j. The clipping keeps a single outlying peak from forcing steps. At 256
points and G = N/8 the CP peak of a data symbol falls several samples from
the boundary now and then, and a search over an empty skip symbol can
accept a peak anywhere within W. Added in full, such an error forced about
e_j / T steps in a row, which the loop then took back, so the symbol start
dithered around a slow drift. A persistent error moves the symbol start by
at most one sample per T searches, which is the fastest drift that tracking
follows. A nonzero d_j is sent on sync_step_valid and sync_step when the result
is known. The request reaches mrx_cp after sample s_j + N_j + G_j - 2, so
mrx_cp applies it at the end of symbol j+1 (10.3.2), and step_(j+1) = d_j,
also when symbol j+1 is the first symbol of the next frame. A result that is
known only after the tracker has entered symbol j+2 sends no step.

**Frequency loop.** The integrator I is set to C when tracking begins. Each
search j with an accepted peak and CP angle t updates

* u = t * 2^(16 - log2 N_j), with t signed, modulo 2^32,
* I = I + (u >>> i) modulo 2^32, unless i = 15,
* C = I + (u >>> p) modulo 2^32, or C = I if p = 15,

where >>> is an arithmetic shift (rounded down), i = FREQ_I and p = FREQ_P.
sync_nco_valid is pulsed with sync_nco_delta = C, and CORRECTION shows C.
u is the residual offset measured by the search in 2^-32 cycle per sample,
so i = 0 with p = 15 removes it within one symbol.

**Search set of the next frame.** When the result of the search of symbol j
is known and symbol j+1 is the last symbol of its frame, the tracker holds
the search set (srch_*). mrx_ctl drives the committed set there, or the
active set if none is committed, which is the set that it takes for the
next frame on the request mrx_cp sends when symbol j+1 begins (5.3). The
held N and G become those of the next frame when the tracker enters it, and
the held bank, SEQ_LEN and FRAME_OFFSET are those of the XC search for its
start. Firmware therefore commits the set of a frame before the
second-to-last symbol of the frame before it begins, and does not commit
again until that frame has started. Every tracked frame must have at least
two symbols.

**XC search per frame start.** At the same moment the start of the next
frame, S = s_(j+1) + N_(j+1) + G_(j+1) + d_j, is known. The cross-correlator
is armed with the held set for the expected peak

  kp0 = S + 256 - SEQ_LEN - FRAME_OFFSET,

from which the rule of 10.2.7 gives S. Its window is [kp0 - 255 - V,
kp0 + V], so the candidates are the periods kp0 - V to kp0 + V, and the
search otherwise works as in 10.2.6 with the held bank and SEQ_LEN. A
continued frame whose sequence follows its own prefix therefore has
FRAME_OFFSET = -(G + SEQ_LEN - 1). The window must open at least W + 64
periods after s_(j+1), and a window that opens earlier is not searched, so
its frame counts as neither found nor missed. A frame whose search accepts
a peak is found, and TRACK_XC shows kp - kp0. COARSE and C are left
unchanged. When the search of the previous frame start, with its
acceptance, has not ended by then, no search is armed and the frame counts
as neither found nor missed. The first frame has no XC search, since
acquisition has just found it.

**Sync lost.** A frame whose XC search accepts no peak is missed. When
TRACK_LOST is not 0 and the number of frames missed in a row reaches it,
SYNC_LOST is pulsed and the count restarts from 0. A found frame clears the
count. LOST_CONTINUE in the CONTROL register of mrx_ctl decides what follows
(6.3). At 1, framing and tracking continue. At 0, mrx_ctl clears FRAME_EN
and refuses the continuation request of the current frame, so mrx_cp stops
framing at its end, cp_framing falls and mrx_sync returns to START.
Acquisition then runs again, and mrx_ctl rejects its frame starts until
firmware sets FRAME_EN.

10.2.9 Clock gates and operand isolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both gate enables are formed from registers only, so no test on fe_index
reaches a gate. Every input of the CP autocorrelator passes one register on
the free-running clock, so it works one clock after the beats and arms that
the tracker and the state machine see. The lane and window test of each
beat is registered beside it, and the SYNC_CP gate is enabled on the clock
on which the autocorrelator receives a beat that passed the test, on its
arming clock and while its pipeline holds a beat, which ends at most 48
clocks after the last beat taken. The test leaves out the end of an
acquisition search, so the gate also opens for the beats between that end
and the search result. The gate is also enabled while a gather word holds
unwritten samples, and from a tracking arm until the window-start reads of
10.2.5 have landed, which for the first search of a tracking run covers the
periods between the start pulse and its first window.

The cross-correlator takes each beat into a register on the free-running
clock, together with its window test, and the SYNC_XC gate is enabled on the
clock after every taken beat, on an arming clock and while its pipeline or
the acceptance step holds work, which ends at most 160 clocks after the last
beat taken. A SYNC_SEQ table request is registered on the free-running clock
in the same way and opens the gate on the next clock, so the answer still
comes two clocks after the request. Beats outside the windows of 10.2.5,
10.2.6 and 10.2.8 are not taken, so neither gate opens for them. Both gates
are forced on while rst_n is asserted. The state machine and the tracker run
on the free-running clock.

Every multiplier takes its operands from registers that load only on the
clock before the multiplier's valid, so they hold while it is idle. The
table below lists them. The bound checker asserts for each that its data
operands are unchanged on every clock with its valid low.

================ ====================================== =====================
Multiplier       Operands                               Valid
================ ====================================== =====================
CP products      x(k), x(k-N) of a new pair             pair enters the sums
CP products      x(k-G), x(k-N-G) leaving the sums      same
CP limit         Es of a candidate, CP_THRESH           CORDIC output
XC taps          sample history of one antenna, taps    tap stage
XC squares       segment sums of one antenna            square stage
Frequency cross  two neighbouring segment sums          pair stage
Frequency limit  E of the peak, XC_THRESH               limit step
================ ====================================== =====================

10.2.10 Verification
~~~~~~~~~~~~~~~~~~~~

The unit tests run with ``python3 -m pytest dv/units/sync``. Acquisition is
checked against the model of 10.2.5 to 10.2.7. The tracking tests
(test_sync_track.py) drive continued frames of 256 points with the fe NCO
emulated by the testbench. A model written from 10.2.8 replays the symbol
starts, the windows, the searches and both loops on the driven samples. The
cases are listed in the table below.

================================ =============================================
Case                             Checked
================================ =============================================
track_drift_and_offset           timing drifts late by 3 and then early by 5
                                 samples while the offset moves by 0.05
                                 subcarrier. Every step, NCO word, symbol
                                 start, accumulator and XC error equals the
                                 replay, symbol starts stay within 2 samples
                                 of the truth, C ends within 0.02 subcarrier
gates_follow_windows             gate cycles against the window beats of the
                                 replay, no gate cycle between windows, no XC
                                 gate cycle before the acquisition window
sync_lost_and_restart            SYNC_LOST after every TRACK_LOST missed
                                 frames with framing going on, then a new
                                 attempt when cp_framing falls
frame_end_then_reacquire         cp_framing falls while a CP search is open,
                                 the next acquisition matches the model and
                                 finds a true frame start
size_change_between_frames       continued frames change from 256 to 128
                                 points with the search set presented before
                                 the second-to-last symbol, and the replay
                                 holds across the change
xc_window_too_early              continued frames that keep the acquisition
                                 FRAME_OFFSET are not searched, with no
                                 SYNC_LOST and CP tracking going on
status_cleared_by_reset          every status word reads zero in the first
                                 cycle after the power-up reset (random flop
                                 contents) and after a one-cycle reset that
                                 follows an acquisition and tracked frames
================================ =============================================

The CP delay lines are checked by test_sync_line.py, which compares every
delayed sample of a summed product with the driven stream as the beat
leaves stage 3, and the acquisition with the model of 10.2.5 to 10.2.7. Its
cases are listed in the table below.

================================ =============================================
Case                             Checked
================================ =============================================
guard_four_all_antennas          128 points at G = 4 on every antenna of the
                                 build, where x(k-G) of a word start comes
                                 from the gather copy. Delayed samples, start,
                                 XC metric and energy and both NCO steps equal
                                 the model, the start is within 2 samples of
                                 the truth, and the integer offset rounds the
                                 residual left by the fractional step
one_antenna_every_clock          the top antenna alone with one beat per clock,
                                 at 128 points with G = 4 and at 256 points
                                 with G = 32, with the same checks, and the
                                 total correction within a quarter subcarrier
                                 of the offset at G = 32
guard_four_accumulated           128 points at G = 4 on every antenna with
                                 CP_SYMBOLS = 8, with the checks of
                                 guard_four_all_antennas, the CP peak and
                                 fractional step equal to the model and the
                                 total correction within a quarter subcarrier
                                 of an offset of 0.48 subcarrier
one_antenna_accumulated          the top antenna alone with one beat per clock,
                                 at 128 points with G = 4 and CP_SYMBOLS = 8,
                                 with the checks of guard_four_accumulated at
                                 an offset of -0.48 subcarrier
test_guard_four_fraction         the model alone over 100 acquisitions at 128
                                 points, G = 4, two antennas and 12 dB, with
                                 CP_SYMBOLS = 8, none of which may miss by a
                                 quarter subcarrier
test_guard_four_single           the same 100 acquisitions with one symbol
                                 period, which print their misses
================================ =============================================

With a guard of four samples the CP sum of one period has four products per
antenna, and its largest value often falls on a data candidate. The table
below gives the fractional error of the model over the 100 acquisitions of
both cases (make test). test_guard_four_single keeps the pass rule of the
accumulated case and is an expected failure.

============================ ========== ====================== ===============
Case                         CP_SYMBOLS Misses of 1/4 or more  Std. deviation
============================ ========== ====================== ===============
test_guard_four_single       1          37 of 100              0.240 subcarrier
test_guard_four_fraction     8          0 of 100               0.004 subcarrier
============================ ========== ====================== ===============

The replay takes the peak period and angle that the design reports for each
search, checks them against its own search (equal period unless the two best
candidates are within 4 LSB, angle within the CORDIC tolerance of 10.1.5),
and computes the loops from them, so the loop arithmetic is compared exactly.
The FFT window moving across the prefix boundary after steps is a property of
mrx_cp, listed among its cases in 10.3.9, and is not checked here.
