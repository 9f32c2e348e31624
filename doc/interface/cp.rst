.. ============================================================================
.. cp.rst : cp section of the interface datasheet
.. ============================================================================

10.3 mrx_cp
-----------

mrx_cp frames the derotated sample stream into symbols, cuts the FFT window
of every non-skip symbol out of each active antenna, stores the windows in
one window FIFO per antenna and hands them to the FFT in symbol order and,
within a symbol, in ascending antenna order. It captures the descriptor of
every symbol and owns no table.

The unit has four parts. The framer follows the sample index, runs the frame
start handshake with mrx_sync and mrx_ctl and marks every fe beat with the
windows it belongs to. One lane per antenna writes marked samples into its
window FIFO. The window queue keeps each symbol's descriptor, the peak of
each of its windows and its drop state. The interleaver reads the queue and
streams windows or markers to the FFT.

10.3.1 Ports
~~~~~~~~~~~~

The table below lists the ports beyond the unit shell. Link signals are
defined in sections 5.1 to 5.4.

===================== ====== ========= ========================================
Port                  Dir    Width     Description
===================== ====== ========= ========================================
fe_*                  in               fe link (5.1)
sync_start_valid      in     1         frame start found (5.2)
sync_start_index      in     32        first prefix sample of symbol 0
sync_step_valid       in     1         timing step request
sync_step             in     2         -1 (2'b11) or +1 (2'b01), others ignored
cp_framing            out    1         high from an accepted start to frame end
cp_frame_end          out    1         pulse after the last symbol of a frame
cp_frame_req          out    1         frame start request (5.3)
ctl_frame_*, act_*    in               frame answer and active set (5.3)
sched_rd_*            out/in           schedule read, data two cycles later
desc_capture_valid    out    1         a non-skip descriptor was captured
desc_capture_bank     out    1         its bank
pm_ant_active         in     A         antennas the power manager keeps on
lane_rst_n            in     A         reset of lane a from the reset tree
cp_fft_*, fft_cp_*    out/in           FFT link (5.4)
gate_en               out    A+1       bit 0 CP, bit 1+a CP_LANEa
events                out    32        CP_DROP (index 4), FRAME_END (index 16)
===================== ====== ========= ========================================

10.3.2 Framing
~~~~~~~~~~~~~~

Symbol j of a frame occupies samples [s_j, s_j+G+N) and
s_(j+1) = s_j + G + N + step_j. Its window is [s_j+G-off, s_j+G-off+N), where
off is WIN_OFFSET. N, G and off are taken from act_tmpl when the frame is
accepted and hold for the whole frame. The framer counts positions inside a
symbol from the fe beats, so the sample index must advance by exactly one
between distinct indices while a frame is framed. At least one antenna must
therefore run while framing.

A frame starts as follows:

1. sync_start_valid is taken only while no frame is framed or requested. A
   start index at or before the last index seen on the fe link is dropped
   and counted in STS1, with no request.
2. cp_frame_req is pulsed. An answer with ctl_frame_ok low ends the attempt
   and framing waits for the next start.
3. An accepted frame arms the framer, and entry 0 of the schedule is read
   from the frame's bank. Symbol 0 begins on the fe beat whose index equals
   the start index. If that index passes while the request is pending, or
   before the schedule entry has returned, the start is dropped and counted
   in STS1.

A step request is applied to the end of the current symbol if it is pulsed
no later than the clock on which the fe beat of sample s_j+G+N-2 is
presented, and otherwise to the end of the next symbol. A later request
before the same boundary replaces an earlier one.

When the last symbol of a frame begins, a frame with act_continue set pulses
cp_frame_req at once, and the answer describes the next frame. The next
frame begins on the sample after the last symbol, with no search and no
start index. cp_frame_end is pulsed on that sample. If act_continue was
clear or the answer was not ok, cp_framing falls on that sample and mrx_sync
searches again.

Event FRAME_END is pulsed with every cp_frame_end, and also in the cycle
after an accepted start is dropped in step 3. Every accepted frame therefore
raises exactly one FRAME_END, which mrx_ctl uses for STATUS.RUNNING and the
AGC.

A window that ends after the frame (off = 0 after a step of -1) completes on
the next sample. After an offset change between continued frames the first
window of the new frame can begin on the last sample of the previous window,
and that sample is then written into both windows.

10.3.3 Descriptor capture
~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor is formed on the first sample of every symbol. It copies
act_tmpl and replaces the fields in the table below. desc_capture_valid is
pulsed for every captured non-skip symbol, and skip symbols leave no trace
after the framer.

============ ==================================================================
Field        Value
============ ==================================================================
SYMBOL       symbol index in the frame
KIND         schedule entry bits 1:0
PRE_LAYER    schedule entry bit 2
BURST_START  schedule entry bit 3
BURST_END    schedule entry bit 4
USER         schedule entry bits 8:5
MOD0, MOD1   schedule entry bits 10:9 and 12:11
REPORT       schedule entry bits 15:13
BURST_SYM    0 at a burst start, otherwise the previous symbol's value plus 1
STEP_ACC     0 at a burst start, otherwise the previous value plus the step at
             the boundary before this symbol, saturated to -8 and +7
SEG_START    set on a burst start, when a step was applied since the last
             captured symbol, when ANT_MASK differs from the last captured
             symbol, or on the first symbol after a dropped or lost symbol
ANT_MASK     pm_ant_request AND fe_running on the symbol's first sample
DROP         0 (1 on a marker)
FRAME_LAST   set on the last symbol of the frame
reserved     0
============ ==================================================================

BURST_SYM and STEP_ACC advance on every symbol, skip symbols included, and
they carry over from one frame to the next. SEG_START after a drop is set on
the FFT link when the next symbol is issued, because the drop can be found
after that symbol has been captured.

A skip symbol has no descriptor downstream, so a burst whose last data or
preamble symbol carries neither BURST_END nor FRAME_LAST would never end in
the later units. The framer therefore keeps the burst open from a captured
symbol without either flag until a symbol with one of them is captured, and
the first skip symbol that starts while the burst is open closes it. That
skip is captured with an empty mask (desc_capture_valid is pulsed) and leaves
on the FFT link as one marker beat, right after the windows of the symbol
before it. Its descriptor is the skip's own with the changes in the table
below. The skips after it send nothing. Section 6.5 forbids a skip symbol
between two data or preamble symbols of one burst, so the marker follows
the frame's last data or preamble symbol. Framing stops only at a frame end (10.3.2),
so the end of framing needs no marker of its own. The marker is captured
in the cycle after the skip starts and never waits for a queue entry,
because a symbol that leaves its burst open is captured only if it leaves
one entry free (10.3.6).

============ ==================================================================
Field        Value in the burst-end marker
============ ==================================================================
KIND         0 (skip), which no other descriptor downstream of mrx_cp carries
BURST_START  0
BURST_END    1
REPORT       0
ANT_MASK     0
DROP         1, set by the interleaver as on every marker
============ ==================================================================

The marker raises no CP_DROP and is not counted in STS2 or STS3, and STS5
counts it. Later units handle it as any DROP marker, so it ends the fit
segment in mrx_tfit (section 10.7.1) and the ML burst in mrx_ffit (section
10.8.6.4), and it retires on its bank in mrx_llr like every marker.

10.3.4 Window FIFO
~~~~~~~~~~~~~~~~~~

Each antenna has a window FIFO of 2*N_max samples in one single-port RAM of
four-sample words (mrx_ram_sp, N_max/2 words of 128
bits). Writes take priority over reads. A read lands in the lane's four-word
output buffer three clocks after it is issued, and a read is issued only
while the buffered words and the reads in flight number fewer than four. A
word counts against the FIFO until its last sample has been popped from the
output buffer, so space returns one word at a time as the FFT reads. A
marker beat makes the lanes that committed the dropped window skip its
words, and words that had already landed behind them are read again from
the RAM, which still holds them because landed words are counted. Windows
are stored back to back, and a window is committed to the reader when its
last word is written.

The window queue keeps each entry's descriptor and status in two RAMs with
one read and one write port (mrx_ram_1r1w, 64 entries),
so the descriptor of the next window is ready three clocks after the
interleaver fetches it. The table below gives the macros of these arrays.

=============== ===================== ================== ===== =====
Array           Words x bits          Macro              Large Small
=============== ===================== ================== ===== =====
Window FIFO     A x N_max/2 x 128     fakeram7_2048x39   16
Window FIFO     A x N_max/2 x 128     fakeram7_256x256         8
Descriptors     64 x 176              fakeregfile_128x64 3     3
Status          64 x (17 A + 2)       fakeregfile_128x64 2     flops
=============== ===================== ================== ===== =====

A window that finds its FIFO full when it writes a word is discarded, and its
write pointer returns to the window start. The whole symbol is then dropped
as described in 10.3.5.

10.3.5 Dropped symbols
~~~~~~~~~~~~~~~~~~~~~~

A symbol is dropped for every antenna when one of its windows cannot be
completed. It keeps its queue entry and is sent to the FFT as one marker beat
with DROP set, so every later unit sees it in order. Lanes still writing the
symbol discard their windows, and lanes that have already committed them skip
them when the marker is issued. STS2 counts the dropped symbols. The table
below lists the causes.

================= ============================================================
Cause             Condition
================= ============================================================
overflow          a lane finds its window FIFO full when it writes a word
missed sample     a lane in ANT_MASK delivers no beat for a sample of its window
================= ============================================================

A lane in ANT_MASK must deliver every sample of its window. The framer keeps
the set of lanes that delivered the current sample index, and when the next
index arrives it compares that set with the mask of every window that the
previous sample belonged to. A lane that is missing drops the window's symbol,
and from that sample on the lane gets no further beat of the window, so a gap
never enters its FIFO. This covers a lane that mrx_fe stops part way
through a window and single missing samples. A lane that returns inside the
window is not written again until the next symbol. A change of the power
manager's request never causes such a gap, because mrx_ctl keeps an antenna
powered while it is in cp_ant_hold (10.3.9).

The check runs when a later index arrives, which relies on the rule of 10.3.2
that at least one antenna runs while a frame is framed. If every lane stops,
the open window waits until samples resume.

Event CP_DROP is pulsed once for every dropped symbol and once for every
symbol lost for want of a window queue entry (10.3.6). Up to three drops and
one loss can be found in the same cycle, and they are queued so that each
leaves as its own pulse on consecutive cycles.

10.3.6 Window queue and interleaver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window queue holds 64 symbols. Each entry keeps the descriptor, the peak
of every window (the largest abs(I) or abs(Q) in it) and the drop state, and
it holds up to 64 windows per antenna. An entry is reserved when the
descriptor is captured. A non-skip symbol that leaves its burst open
(BURST_END and FRAME_LAST clear) is captured only while at least two entries
are free, and any other non-skip symbol while one is free. The queue
therefore holds at most 63 entries while a burst is open, and the burst-end
marker of 10.3.3 always finds the last one. A symbol that finds too few free
entries is lost. It is neither captured nor sent as a marker, CP_DROP is
pulsed and STS3 counts it. desc_capture_valid is pulsed only for a symbol
that has taken an entry, and every such symbol reaches the FFT link exactly
once, as its windows or as a marker. mrx_ctl therefore never counts a lost
symbol as in flight on its bank.

The interleaver issues symbols in capture order. A complete symbol is sent
as one window per antenna of ANT_MASK in ascending order, each starting with
a sof beat that waits for fft_cp_ready and followed by N - 1 samples on
consecutive clocks. The next window can start on the clock after an eof. A
dropped symbol, a symbol whose ANT_MASK is empty and the burst-end marker of
10.3.3 are sent as one marker beat with DROP set, and the last two raise no
CP_DROP.

10.3.7 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mrx_cp reads no cfg word, since every frame parameter arrives in act_tmpl.
The status words are listed in the table below. Counters wrap.

====== ======= =================================================================
Word   Bits    Meaning
====== ======= =================================================================
STS0   0       cp_framing
STS0   1       a window is being written
STS0   15:8    queue entries reserved and not yet read by the interleaver
STS1   15:0    frame starts dropped because their index had passed
STS2   15:0    symbols dropped for window FIFO overflow or a missed sample
STS3   15:0    symbols lost for want of a window queue entry
STS4   31:0    windows sent to the FFT
STS5   15:0    markers sent to the FFT
====== ======= =================================================================

10.3.8 Clock gates
~~~~~~~~~~~~~~~~~~

The CP gate is enabled by an fe beat, a sync start, a frame answer, or any
framing, queue or interleaver work in progress. A lane gate is enabled by a
marked beat of its antenna or by data or work held in the lane. A lane whose
antenna is outside every ANT_MASK therefore sees no enabled cycle once its
FIFO is empty. A powered-down antenna is outside the ANT_MASK of every
symbol captured after its power-down, so its lane gate stays off from the
cycle in which the FFT has read its last window, and the interleaver gives
it no FFT slot.

10.3.9 Power hold
~~~~~~~~~~~~~~~~~

mrx_ctl powers an antenna while pm_ant_request or cp_ant_hold holds it
(section 6.10). cp_ant_hold is the OR of the ANT_MASK of the current symbol,
from its first sample until the next symbol starts or framing stops, and
the mask of the window that is being written. It is driven from registers,
so it holds an antenna from the cycle after the symbol start that put it in
ANT_MASK. A request that falls inside a symbol therefore removes the antenna
from the next symbol's ANT_MASK, and mrx_fe stops its lane only after the
last sample of the last window that contains it has reached the framer. No
symbol is dropped for a change of pm_ant_request. A request that rises
inside a symbol takes effect at the first symbol start at which fe_running
holds the antenna.

cp_sym_start is pulsed for one cycle in the cycle after every symbol start
of the framer, skip symbols and lost symbols included.
mrx_ctl runs antenna selection on it.

10.3.10 Verification
~~~~~~~~~~~~~~~~~~~~

The unit tests run with ``python3 -m pytest dv/units/cp``. A scoreboard built
from the framing rules above checks that every sample reaches the FFT link
exactly once for each window that contains it, with its antenna, index,
descriptor and window peak, and that nothing else reaches the link. The
cases cover skip and preamble symbols, continued frames of 512, 128, 512 and
2048 points, steps of -1 and +1 with the window at both ends of the prefix,
antenna mask changes including an empty mask, overflow drops under a stalled
FFT, reset under traffic, a first-cycle start after reset, passed and
rejected starts, bursty fe beats, and a 4096 to 128 to 4096 point change at
G = N/32 with the FFT holding smaller windows back. Two further cases cover
the drop rules of 10.3.5 and 10.3.6. In the first, the FFT is stalled until
the window queue is full, and the test checks that the number of
desc_capture_valid pulses equals the number of symbols that reach the link as
windows or markers, and that STS2, STS3 and the CP_DROP pulses agree with
them. In the second, a lane in ANT_MASK stops in the middle of a window,
misses three samples in the middle of a window, misses only the last sample
and misses only the first sample, and each of these symbols must leave as a
marker while the others are sent whole. A third case changes pm_ant_request
inside windows and prefixes, with a model of mrx_ctl and mrx_fe that powers
a lane down only when neither the request nor cp_ant_hold holds it, and
checks that no symbol is dropped and that ANT_MASK changes only at symbol
starts. The frame cases count one FRAME_END per accepted frame, also for an
accepted start whose index passes before the answer. A further case ends
two continued frames in one and three skip symbols after a burst left open
and checks the burst-end marker of 10.3.3: one per open burst, with its
descriptor, within one symbol period of the skip's start, and with no
CP_DROP. Five cases hold the FFT so that the queue fills while a burst of
68 data symbols is open and would hold 63 or 64 entries when the first
closing skip starts, with one or two closing skips. An entry is freed
during the skips, and the continued frame starts with the next burst. In
the fifth, the open burst's frame is in FIT_MODE 2 and the continued frame
in FIT_MODE 0 starts with a skip, during which two entries are freed.
Each case checks that exactly one burst-end marker leaves, with the
descriptor of its own skip, after every item of the burst and before the
next burst, that every burst on the link ends before the next one starts,
and that the counts of captures, drops, losses and CP_DROP pulses agree.

The bound checker runs in every unit test. Besides stream stability,
contiguity and the lane pointer bookkeeping, it holds the exactly-once
property as concurrent assertions. It numbers captured symbols and the
symbols that start on the link, and asserts that no symbol starts on the
link without an outstanding capture. A free-running LFSR picks a marked
beat whenever no sample is being followed. The checker then asserts that
the sample appears on the link at most once, at its antenna and position in
the window and with its data, and that by the time the next symbol starts it
has appeared or its symbol has left as a marker. It also keeps the burst
state of the captured symbols and asserts that the queue is never full
while a burst is open, that every symbol starting while a burst is open is
captured or lost, and that a burst-end marker is captured only for an open
burst.

The proofs are run by ``make formal``, and by ``make ci`` through
``make formal-ci``. The proof of mrx_fifo (dv/formal/fifo) follows one
nondeterministically chosen word and shows without bound that it leaves
exactly once, in order, with its data, and that the occupancy never differs
from the count of accepted words. The harness of
the window FIFO and interleaver (dv/formal/cp) drives two lanes and the
interleaver at N_max = 16 with windows of 4 and 8 samples, random masks,
shared samples, overflow, drop requests for the open window at any sample
boundary and random ready, with the RAMs read in three clocks. It follows
one chosen sample with the same properties as the bound checker, and a
sample written into two windows is followed in both. It also checks stream
contiguity and stability while a sof beat is held. The exactly-once check
gives every beat a one-bit payload, 1 on the tracked beat and 0 elsewhere,
and asserts that no other position of the link carries a 1. The lanes and
the interleaver never branch on sample data, so this shows loss,
duplication and misplacement as the full word would. A second bounded check
keeps the full payload and compares the data. The harness numbers its
windows with four-bit sequence numbers, which wrap after 16 windows, so a
tracked sample is followed only until the first symbol after its own is
accepted on the link. A copy that appears later still carries the payload
bit and fails the check that no other position carries it. Every data beat
must also lie inside a window that the harness counts. Reset is held for two
clocks with no beat, so the unreset input registers of the RAM wrappers
load from reset state before the first beat.

Both checks are bounded. Their depths, engines and times, and the steps at
which a cover of the same harness reaches each case, are given in the
sign-off datasheet, section 4.6. The depth of the one-bit check holds one
whole window of 4 samples of both lanes, from its first beat to its last
beat on the link. It also holds the twin of a shared sample at position 0
of the next window, and the acceptance of the next symbol. It does not hold two whole windows,
so the reuse of the queue, the lane buffers and the link by a second window
lies beyond the bound. A check deep enough for a second window does not
finish within the CI time. No window of 8 samples ends on the link within
the bound. The full payload costs more solver time per step, so that check
stops earlier, and past its depth the one-bit payload stands for the data.

The unbounded proof does not close. Without a bound the property as first
written was false, because a window 16 windows after the tracked sample's
own carries the same sequence number. The harness therefore keeps
strengthening invariants (define PROOF_INVARIANTS) for the induction step.
Bookkeeping registers that the properties do not use record, for the last
eight entries, each window's length, mask and drop state and each lane's
window start and close. The invariants tie the harness's window to the
lanes and the window queue, the queue to the descriptor and status RAMs and
the issue registers, and the output register to the harness's position.
They lay out each lane's windows back to back from its read position and
place the tracked sample and its twin in the gather word, the RAM, the read
pipeline, the output buffer or the link register, with a payload of 1 there
and 0 in every other live location. With about 150 of them, the induction
step still starts from a state in which a window streams from a lane whose
output buffer is empty. Closing that needs a rate invariant, that the
buffered and in-flight words of the streaming lane cover its next pops
while a pop is taken every clock and word writes take the RAM port first,
which is not written. An attempt with abc pdr on the one-bit harness
without the invariants did not converge either. ``make formal`` does not
run the induction step or the invariants.

The invariant work showed one fault, found by reasoning from an induction
counterexample without a trace from reset, and it is fixed. A marker made a lane
skip the words of its dropped window and read again from the RAM the words
that had already landed behind them, but those landed words no longer
counted against the FIFO, so the writer could have overwritten their RAM
copies, and the occupancy could exceed the RAM. This needs a skip of fewer
words than the output buffer holds, so it needs windows of 12 samples or
fewer, which occur only in the proof. Landed words now count until popped
(10.3.4). The two lanes are driven directly, so the framer's detection of a
missed sample is covered by the unit tests and the bound checker only.
