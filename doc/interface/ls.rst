.. ============================================================================
.. ls.rst : ls section of the interface datasheet
.. ============================================================================

10.6 mrx_ls
-----------

mrx_ls turns every pilot from mrx_map into a raw least-squares estimate,
writes it into the pilot history and tells mrx_tfit when each antenna frame
opens, when each of its pilots is written and when it is complete. It also forms the common phase error (CPE) of every data symbol
from the fitted lines that mrx_tfit returns, and passes it to mrx_eq as an
angle and a phasor.

10.6.1 Ports
~~~~~~~~~~~~

The unit has the shell ports clk, rst_n, scan_enable, the status field ports
of section 6.6, events and gate_en, and no table. It receives the link from
mrx_map described in section 10.5.8 and returns ls_map_hist_free. The tfit
link is that of section 5.6 and the CPE link that of section 5.7. The table
below lists the widths that those sections leave open. W is SLOT_W, the width
of a history slot number (section 10.5.7).

===================== ====== ======= ==========================================
Port                  Dir    Width   Description
===================== ====== ======= ==========================================
ls_tfit_valid         out    1       an antenna frame or marker is complete
ls_tfit_open          out    1       an antenna frame is opened
ls_tfit_pilot         out    1       one pilot of the open frame is written
ls_tfit_desc          out    176     descriptor of the frame or marker
ls_tfit_ant           out    2       its antenna
ls_tfit_slot          out    W       its history slot (0 for a marker)
tfit_hist_rd_en       in     1       history read request
tfit_hist_rd_ant      in     2
tfit_hist_rd_slot     in     W
tfit_hist_rd_cluster  in     9       ordinal among the allocated clusters
ls_hist_rd_data       out    128     lane i in bits 32i+31:32i
ls_hist_rd_ready      out    1       a history read may be requested
tfit_hist_free        in     1       releases the oldest slot
ls_map_hist_free      out    1       tfit_hist_free, one cycle later
tfit_ls_valid         in     1
tfit_ls_ant           in     2
tfit_ls_fit           in     32      fitted line at the symbol, 16-bit I/Q
tfit_ls_raw           in     32      raw estimate of the same pilot
tfit_ls_last          in     1       last beat of the antenna
tfit_ls_empty         in     1       the antenna has no pilot (also last)
ls_eq_cpe_valid       out    1
eq_ls_cpe_ready       in     1
ls_eq_cpe_angle       out    16      CPE, 2^16 per turn
ls_eq_cpe_phasor      out    32      exp(-j*angle), signed 2.14 I/Q
ls_ffit_valid         out    1       ML link beat (10.6.6)
ls_ffit_type          out    2       0 PILOT, 1 START, 2 END, 3 MARKER
ls_ffit_ant           out    2       antenna of the frame
ls_ffit_first         out    1       first antenna frame of the symbol
ls_ffit_layer         out    1       layer of the pilot
ls_ffit_desc          out    176     descriptor (START, END and MARKER)
ls_ffit_raw           out    32      raw estimate (PILOT)
ffit_ls_cpe_valid     in     1       CPE sums of an ML data symbol
ffit_ls_cpe_x         in     37      sum X
ffit_ls_cpe_y         in     37      sum Y
===================== ====== ======= ==========================================

10.6.2 Raw estimate
~~~~~~~~~~~~~~~~~~~

A pilot y of layer l with sequence value p gives the raw estimate
y * conj(exp(j*pi*p/4)) * RBOOSTl in two rounded steps. The 8-PSK point is
(C, S) with C and S from the table below.

======= ========= =========
p       C         S
======= ========= =========
0       16384     0
1       11585     11585
2       0         16384
3       -11585    11585
4       -16384    0
5       -11585    -11585
6       0         -16384
7       11585     -11585
======= ========= =========

The first step gives u = (sat(rnd(yI*C + yQ*S)), sat(rnd(yQ*C - yI*S))) and
the second gives the estimate (sat(rnd(uI*R)), sat(rnd(uQ*R))), where R is
RBOOST of the layer (unsigned 2.14), rnd divides by 2^14 and rounds to
nearest with ties away from zero, and sat limits to [-32768, 32767]. Note
that the first step saturates, so a pilot above 32767/sqrt(2) at an odd p
is clipped before the boost is removed.

Every multiplier of the unit takes its operands from registers that load
only with a valid input, so the operands hold while the multiplier has no
work (operand isolation). The bound checker asserts this for each
multiplier stage.

10.6.3 Pilot history
~~~~~~~~~~~~~~~~~~~~

The history of each antenna is a circular store of 4 * N_max raw estimates.
Eight consecutive pilot addresses form one 256-bit word (pilot a is lane
a mod 8 of word floor(a/8)), and the words are held in two single-port
banks by word parity, so any four consecutive pilots lie in at most one word
of each bank. The slots are allocated by mrx_map by the actual pilot count
of each symbol (section 10.5.7). At the densest layout the store holds 16
data symbols of N_max points or N_max/8 data symbols of 128 points. The
slot table holds the base and stride of 128 slots, at the low seven bits of
the slot number, written by the START beat of the first antenna frame of
the slot. mrx_map hands out slot numbers in turn and holds at most
SLOT_LIMIT slots in use (section 10.5.7), so with SLOT_LIMIT at most 127 a
slot that can still be read keeps its entry. A frame writes its pilots from
the slot base upwards in the order they arrive, so the pilots of allocated
cluster j of a data symbol lie at base + j * stride to
base + j * stride + stride - 1 in ascending position order.

A read of slot s and cluster j returns the estimates at addresses
base + j*t + i (modulo 4 * N_max) in lane i, four cycles after the request,
where t is the stride for a data slot and 4 for a preamble slot. In a data
slot the lanes at and above the stride therefore hold the first pilots of
the following clusters, so a slot with a stride of one or two returns two
or four clusters in one read. Past the last pilot of a slot the lanes hold
whatever the store contains. A preamble slot is read in groups of four
pilots, and the 9-bit cluster field reaches its first 2048 pilots only.
ls_hist_rd_ready is a register that grants the next cycle. A request may be
made in cycle k + 1 when ls_hist_rd_ready is high in cycle k, and
tfit_hist_rd_en must be low in every cycle that follows a cycle in which
ls_hist_rd_ready is low. A requester can therefore register its request.
Read data always arrives at the fixed delay, in request order. A pilot may
be read from the cycle after its ls_tfit_pilot pulse.

Pilots are assembled into words, because the macros have no write mask. A
word leaves for the write queue of its bank when its lane 7 is written or
when a notice (START, END or MARKER) follows its last pilot. The lanes below
the first pilot of a frame are filled from the last word that the same
antenna flushed. mrx_map places every slot directly after the previous one,
so those lanes hold the antenna's pilots of the previous slot, and a word is
never written partly. A base that does not follow the antenna's previous
frame must be a multiple of eight, otherwise the lanes below it in its
first word are lost.

Each bank's port serves one read or one write per cycle, and a read has
priority. A queued word is written in any cycle in which the read at the
port does not need its bank. The queue holds four words. ls_hist_rd_ready
is low in every cycle in which a queue holds two words or more, or a word
that has waited eight cycles. It is formed from the next state of the
queues, so it shows them as they stand in its own cycle. A read that
reaches the port takes it in the cycle after its request, so when a queue
reaches that state in cycle k, the port is free of reads in cycle k + 2.
Two flushes into one bank are at least two cycles apart, and three are at
least five cycles apart, so a queue never holds more than three words and
no pilot is lost. mrx_map is never held up. A read sees the newest copy of
each word, whether it is in the bank, in a queue or still being assembled.
The queues and the word being assembled are looked up in the cycle after
the read reaches the port. A word of a bank that the read needs cannot be
written in that cycle, so every copy that the port missed is still there,
and a later copy only adds lanes.

The table below gives the read delay at each step, in cycles after the
request.

====== ===================================================================
Cycle  Step
====== ===================================================================
1      slot table entry registered, first pilot address presented to the
       wrappers
2      queued and assembled words looked up
3      lane sources decoded to one-hot selects
4      bank words valid in the wrappers' output registers, lanes selected
       and merged with the queued copies on ls_hist_rd_data
====== ===================================================================

The notices to mrx_tfit keep the order of the map_ls beats. ls_tfit_open
pulses once per START from mrx_map, after every pilot of the frames before
it is written and before the first pilot of its own frame. ls_tfit_pilot
pulses once per pilot, one cycle after the pilot is presented to the
history. ls_tfit_valid pulses once per END, after the last pilot of the
frame, and once per marker. ls_tfit_desc, ls_tfit_ant and ls_tfit_slot
belong to the latest ls_tfit_open or ls_tfit_valid pulse, and two of these
pulses never fall in one cycle.

The bound checker asserts that every read finds the table entry of its own
slot, that a queue holds at most three words, that a word that has waited
eight cycles is written within two more, that a bank's port never has a
read and a write in one cycle, that ls_hist_rd_ready is low exactly while
a queue holds two words or a word that has waited eight cycles, and that
no read is requested in the cycle after ls_hist_rd_ready is low. The last
two run on the free-running clock. The ls_hist test (make test) drives
random frames of zero to 300 pilots with reads at the write frontier against
a timed model, and reads back every pilot of the live slots.

10.6.4 Common phase error
~~~~~~~~~~~~~~~~~~~~~~~~~

The CPE of data symbol m is formed from the tfit_ls beats of m. mrx_ls expects
the beats of every data symbol that mrx_map admitted, in symbol order, in
every FIT_MODE, with the antennas of ANT_MASK in ascending order. Every beat
belongs to the oldest admitted data symbol that is not yet retired, also
after that symbol's CPE has been formed. A beat that arrives while no
admitted data symbol is unretired is ignored, and the bound checker flags
it as an error. Up to 256 admitted data symbols can wait.

For every beat that is not empty, with fit f and raw estimate r, the unit
forms the terms below. Every shift is arithmetic, so each term is rounded to
nearest.

::

    x = (rI*fI + rQ*fQ + 128) >> 8
    y = (rQ*fI - rI*fQ + 128) >> 8
    p = (fI*fI + fQ*fQ + 128) >> 8

When one antenna is active, X and Y sum x and y over every beat of it, and
the CPE is formed at its last beat.

Otherwise the lower antennas of a symbol are those of ANT_MASK below the
highest. Two more terms are formed for every beat that is not empty, with
d = r - f and u = x - p:

::

    e = (dI*dI + dQ*dQ + 128) >> 8
    q = u*u

Over the beats of the lower antennas that are not empty the unit sums x and
y into X_L and Y_L, p into P_L and e into E_L, and counts them in n_L. Over
the beats of the highest antenna that are not empty it sums x, y, p and q
into X_H, Y_H, P_H and Q_H, and counts them in n_H. t is the number of
pilots per cluster in the symbol's pattern row, which is the stride of its
history slot (10.6.3), so the first t beats of the highest antenna are the
pilots of its first allocated cluster. mrx_tfit fits that cluster before
mrx_ffit can offer the symbol's first H beat (10.7.11). At the t-th beat of
the highest antenna, or at its last beat if that comes first, the unit
chooses the sums of the CPE from the sums up to that beat:

* When P_L >= 8 * E_L and 16 * n_H * P_L >= n_L * P_H, every antenna takes
  part, and the CPE is formed at that beat from X = X_L + X_H and
  Y = Y_L + Y_H.
* Otherwise the lower antennas are left out. The CPE is formed from
  X = X_H and Y = Y_H at the first beat of the highest antenna, from the
  t-th on, after which n_H >= 4 and P_H * P_H >= 2^12 * Q_H hold, or at its
  last beat.

The first test takes the lower antennas only when they carry signal and at
least 1/16 of the fit power per beat of the highest antenna's first
cluster. A lower antenna without signal still shows a fit power of about
w * s2 per beat, where s2 is its noise variance and w is the weight that its
fit gives the symbol's own pilot (the intercept weight at t = 0, 10.7.3),
because the fit follows the noise of that pilot. Those terms point at angle
0, so a sum of them pulls the CPE towards 0. Its residual is about
(1 - w) * s2 per beat, so P_L >= 8 * E_L leaves such antennas out wherever
w is below 8/9. A window of two terms gives w = 1, where every fit passes
through its own pilot and the CPE of every antenna is 0 up to noise. The
three-term windows (-3, -2, 0) and (0, 2, 3) of PERIOD 3 and (-4, -3, 0) and
(0, 3, 4) of PERIOD 4, which occur at a burst's edges, give w = 13/14 and
25/26, and there lower antennas without signal still take part. Healthy
lower antennas pass the test from about 7 dB pilot SNR at w = 0.3 and about
8.7 dB at w = 0.08 when the symbol has no turn of its own. A turn raises
that SNR (to about 10 dB at 20 degrees and w = 0.3), and beyond about 29
degrees at w = 0.3, or 22 degrees at w = 0.08, no SNR passes it. With
antennas of similar power above that SNR every antenna takes part, so the
CPE is not left to the highest antenna's first cluster.

The second test bounds the angle noise of the highest antenna's sum when it
stands alone. u is the part of the residual along the fit, which carries
the noise but, unlike e, not the symbol's own turn (only in the second
order). The angle of the sum therefore has a standard deviation near
sqrt(Q_H) / P_H, at most 1/64 rad when the test holds, so a first cluster
in a deep frequency-selective fade does not decide the CPE alone. q is
kept exact, because a rounded square of the small u of such a cluster
would be 0. Q_H has n_H degrees of freedom, so the test is taken only from
four beats on.
A healthy highest antenna with four pilots per cluster passes it within its
first cluster from about 26 dB pilot SNR at w = 0.3 and needs about 15
pilots at 20 dB.
Below that, with fewer than four pilots per cluster, and for every symbol
whose antennas are all below the SNR of the first test, a CPE without the
lower antennas waits for later clusters of the highest antenna, and at 128
and 256 points it can then hold the equalizer past the latency target
(10.7.11). Where lower antennas pass the first test with little signal
(about 7 to 10 dB over a few pilots) and the highest antenna's first
cluster is weak, every antenna takes part and the CPE carries the angle
noise of those few pilots, several degrees at 128 points, although the
highest antenna would decode the symbol alone.

The sums have the widths below. At N_max = 4096 with the densest pilots
every antenna sends at most 1024 beats that are not empty, so the lower
antennas send at most 3072. Each x and y lies within +-2^23, each p is at
most 2^23, each e is below 2^25, u lies within +-2^24 and each q is at most
2^48. X and Y over the 4096 beats of four antennas therefore stay within
+-2^35, P_L is at most 3 * 2^33, E_L stays below 3 * 2^35, P_H is at most
2^33 and Q_H is at most 2^58, so none of them can overflow. The ML sums of
mrx_ffit have the width of X and Y.

======= ======== =================================
Sum     Width    Kind
======= ======== =================================
X, Y    37       signed
P_L     35       unsigned
E_L     37       unsigned
P_H     34       unsigned
Q_H     59       unsigned
n_L     12       unsigned
n_H     11       unsigned
======= ======== =================================

A symbol in FIT_MODE 0 or 1 whose first beat is empty has no pilot in its
row or is in FIT_MODE 1. Its CPE is formed at that beat with X = Y = 0, and its later
beats only retire it. Such a symbol's beats come only after each antenna's
whole fit (10.7.5), but the first antenna's fit ends about one map pass per
later antenna before the symbol's first H beat, so the CPE does not hold up
the equalizer. A symbol is retired at the last beat of its highest active
antenna, and every beat of it before that still belongs to it after its
CPE has been formed. An empty beat adds nothing, and it still forms the CPE
when it is the forming beat.

When FIT_MODE is 1, or X and Y are both zero, the angle is 0 and the phasor
is exactly 16384 + j0. Otherwise the pair is negated when X is negative,
which turns it by half a turn, and both values are then shifted
arithmetically by the same amount, right or left, so that the bit length of
abs(X) OR abs(Y) becomes 14. One vectoring CORDIC pass of 16
micro-rotations turns the shifted pair onto the x axis and gives the angle
atan2(Y, X). Every micro-rotation also turns a second vector in the same
direction. It starts at (16384/K, 0), where K is the gain of the 16
micro-rotations and the start is rounded to 1/16, or at its negative after
the half turn. It therefore ends at the phasor exp(-j*angle) in 2.14, and
no second pass is needed. When no earlier CPE waits, the CPE is offered to
mrx_eq 23 cycles after the beat that forms it, or 27 cycles after the last
beat of the lower antennas if that is later. The ls_cpe_delay test (make
test) checks a CPE of every antenna, one of the highest antenna's first
cluster alone, one formed at an empty first beat and one of a single
antenna. The output queue holds eight CPEs.

For a data symbol in FIT_MODE 2 the beats of mrx_tfit are empty, and X and
Y are instead the sums that mrx_ffit sends for that symbol on the
ffit_ls_cpe link (10.8.6.6), one pair per admitted data symbol in symbol
order. Such a symbol's CPE is formed at its first beat and waits there for
its pair, and the CPEs of later
symbols wait behind it, so they still leave in symbol order. Up to 256
formed sums can wait for a pair.

The angle must be within 4 LSB of atan2(Y, X) * 2^16 / (2*pi), and each
phasor component within 8 LSB of 16384 * cos(atan2(Y, X)) and
-16384 * sin(atan2(Y, X)). The ls_cpe_float test (make test) checks both
bounds on 60 random symbols per build, at angles in all four quadrants.
The tests below (make test) check the sums, the choice of sums and the beat
that forms the CPE against the unit model. Every test in the table but
ls_cpe_one_antenna and ls_cpe_rounding holds the beats of the highest
antenna after the beat that forms the CPE, so that the CPE must leave
before them.

=========================== ==================================================
Test                        Case
=========================== ==================================================
ls_cpe_every_antenna        healthy antennas of similar power, every antenna
                            takes part
ls_cpe_faded_lower          lower antennas 40 dB down, the highest antenna's
                            first cluster alone
ls_cpe_notched_first        lower antennas left out and the highest
                            antenna's first cluster 20 dB down, formed past
                            the t-th beat by the second test
ls_cpe_turned               healthy antennas with turns of 0 to 15 degrees,
                            formed at the t-th beat
ls_cpe_cut_window           lower antennas of noise through fits with an own
                            weight of 5/6 (25/26 in the small build) at the
                            densest pilots, left out
ls_cpe_pilot_free           symbols without pilots and symbols in FIT_MODE 1,
                            formed at the first beat with a zero CPE, between
                            symbols with pilots
ls_cpe_empty_first_beat     an empty highest antenna after lower antennas
                            with pilots
ls_cpe_bursts_dr02          two bursts with a phase error per symbol
ls_cpe_one_antenna          one antenna, formed at its last beat
ls_cpe_rounding             terms whose fraction decides the angle
=========================== ==================================================

10.6.5 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mrx_ls uses no cfg word. The table below lists its status words. The words
not listed read as zero.

===== ====================================================================
Word  Content
===== ====================================================================
0     pilots written, wrapping 32-bit count
1     CPEs sent, wrapping 32-bit count
2     data symbols waiting for their CPE (bits 8:0)
===== ====================================================================

10.6.6 Link to mrx_ffit
~~~~~~~~~~~~~~~~~~~~~~~

Every frame of a symbol in FIT_MODE 2 is forwarded to mrx_ffit as it is
written into the history. The link is valid only. A frame is one START
beat, one PILOT beat per pilot with its raw estimate of 10.6.2 in
subcarrier order, and one END beat, and a DROP marker is one MARKER beat.
The beats keep the order of the map_ls beats and leave a fixed number of
cycles after them. Symbols in other fit modes send nothing on the link.

10.6.7 Clock gating
~~~~~~~~~~~~~~~~~~~

The gate of mrx_ls (index 14) is enabled in every cycle of map_ls_valid,
tfit_hist_free, tfit_ls_valid, ffit_ls_cpe_valid and ls_map_hist_free, all
of them flops of their senders. tfit_hist_rd_en is also a flop of mrx_tfit
but does not enter the enable. The request registers of the history (slot
table lookup, antenna and cluster) run on the free-running clock, and the
registered request enables the gate in the next cycle, which is the first
cycle that uses it. The gate therefore stays closed in the request cycle,
and the read delay of 10.6.3 is unchanged. The unit's own
busy terms (beats in every stage of the raw estimate pipeline, notices,
history reads and write queues, CPE work and a CPE waiting for mrx_eq) enter through a
register on the free-running clock that holds the previous cycle's enable
condition, so the gate stays open for one cycle after the last work. A CPE
waiting for eq_ls_cpe_ready keeps the gate open, because that ready is
decoded in mrx_eq. The CPE of an ML symbol keeps the gate open from the
first of its two inputs (the ML sums and the fitted beats) until the other
arrives. The bound checker asserts on the free-running clock that every
busy cycle has the gate open and that the cycle after every history read
request does.

A notice that finds the raw estimate pipeline and the notice queue empty
is sent to mrx_tfit in the next cycle instead of following a token through
the pipeline, which keeps the gate closed for the five cycles the token
would take. Notices of ML frames always take the token, because their beats
carry it to mrx_ffit. The order of the notices and pilots on the link is
the same either way.

The table below gives the enabled fraction of the LS gate in the runs of
the power_duty_continued test described in section 10.5.11.

===== ===== ========= =========
N     G     Large     Small
===== ===== ========= =========
128   N/32  28.2 %    13.6 %
256   N/8   13.3 %    6.5 %
512   N/8   12.8 %    5.0 %
===== ===== ========= =========

With one allocated cluster the gate is open for 153 cycles per symbol
period at 128 points and 164 at 256 points in the large build, nearly all
of it a fixed cost. Each antenna frame costs about 4 cycles for its START
notice, 8 per pilot (the raw estimate pipeline and the held cycle), 2 for
its END notice and about 8 for the history reads of its fit, and each
symbol about 30 cycles for its CPE (sums, normalization and the CORDIC
pass). The 128-point figure of the large build misses the target of 15 %.

The ls_links_wake_idle_unit test (make test) lets each input link reach the
unit after the gate has been closed for 30 cycles: frames of mrx_map for a
fitted and an ML symbol, fitted beats of mrx_tfit, a slot free and the ML
sums of mrx_ffit, which come ahead of the fitted beats of their symbol. The
map beats arrive 30 cycles apart, so each passes the raw estimate pipeline
alone. The test checks the notices, the ML beats, the freed slot and both
CPEs against the model, and that every ML beat leaves for mrx_ffit the same
number of cycles after it arrived. ls_read_wakes_idle_unit sends single history reads to the unit with
its gate closed and checks every lane against the model, and
ls_cpe_held_for_equalizer holds a CPE for 300 cycles before mrx_eq takes
it.
