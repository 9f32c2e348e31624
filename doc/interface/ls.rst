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
ffit_ls_cpe_x         in     36      sum X
ffit_ls_cpe_y         in     36      sum Y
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

The history of each antenna is a circular store of 4 * N_max raw estimates,
held in four RAM banks so that pilot address a is word floor(a/4) of bank
a mod 4. The slots are allocated by mrx_map by the actual pilot count of
each symbol (section 10.5.7). At the densest layout the store holds 16 data
symbols of N_max points or N_max/8 data symbols of 128 points. Each of the
2^W slot numbers has an entry in the slot table with its base and stride,
written by the START beat of the first antenna frame of the slot. A frame
writes its pilots from the slot base upwards in the order they arrive, so
the pilots of allocated cluster j of a data symbol lie at base + j * stride
to base + j * stride + stride - 1 in ascending position order.

A read of slot s and cluster j returns the estimates at addresses
base + j*t + i (modulo 4 * N_max) in lane i, four cycles after the request,
where t is the stride for a data slot and 4 for a preamble slot. In a data
slot the lanes at and above the stride therefore hold the first pilots of
the following clusters, so a slot with a stride of one or two returns two
or four clusters in one read. Past the last pilot of a slot the lanes hold
whatever the store contains. A preamble slot is read in groups of four
pilots, and the 9-bit cluster field reaches its first 2048 pilots only.
Reads may be issued on every cycle, and a read of a pilot in the cycle it is
written returns the old value. A pilot may be read from the cycle after its
ls_tfit_pilot pulse.

The notices to mrx_tfit keep the order of the map_ls beats. ls_tfit_open
pulses once per START from mrx_map, after every pilot of the frames before
it is written and before the first pilot of its own frame. ls_tfit_pilot
pulses once per pilot written into the history, one cycle after the write
is presented to the store. ls_tfit_valid pulses once per END, after the
last pilot of the frame is written, and once per marker. ls_tfit_desc,
ls_tfit_ant and ls_tfit_slot belong to the latest ls_tfit_open or
ls_tfit_valid pulse, and two of these pulses never fall in one cycle.

10.6.4 Common phase error
~~~~~~~~~~~~~~~~~~~~~~~~~

The CPE of data symbol m is formed from the tfit_ls beats of m. mrx_ls expects
the beats of every data symbol that mrx_map admitted, in symbol order, in
every FIT_MODE, with the antennas of ANT_MASK in ascending order. A beat that
arrives while no admitted data symbol waits for its CPE is ignored, and the
bound checker flags it as an error. Up to 32 admitted data symbols can wait. The summed
antennas are those of ANT_MASK except the highest, or the only one when one
is active. For every beat of a summed antenna that is not empty the terms
below are added, with fit f and raw estimate r.

::

    X += floor((rI*fI + rQ*fQ) / 256)
    Y += floor((rQ*fI - rI*fQ) / 256)

X and Y are 36 bits wide and cannot overflow. When FIT_MODE is 1, or X and Y
are both zero, the angle is 0 and the phasor is exactly 16384 + j0.
Otherwise X and Y are shifted arithmetically by the same amount, right or
left, so that the bit length of |X| OR |Y| becomes 14, and the vectoring
CORDIC gives the angle atan2(Y, X) of the shifted pair. The phasor is the
rotating CORDIC applied to (16384, 0) with the negated angle. The CPE leaves
when the last beat of the highest summed antenna has arrived, without waiting
for the beats of the last antenna, and the symbol is retired at the last beat
of the highest active antenna. The output queue holds eight CPEs.

For a data symbol in FIT_MODE 2 the beats of mrx_tfit are empty, and X and
Y are instead the sums that mrx_ffit sends for that symbol on the
ffit_ls_cpe link (10.8.6.6), one pair per admitted data symbol in symbol
order. Such a symbol's CPE waits for its pair, and the CPEs of later
symbols wait behind it, so they still leave in symbol order. Up to eight
formed sums can wait for a pair.

The angle must be within 4 LSB of atan2(Y, X) * 2^16 / (2*pi), and each
phasor component within 8 LSB of 16384 * cos(atan2(Y, X)) and
-16384 * sin(atan2(Y, X)). The ls_cpe_float test (make test) checks both
bounds on 60 random symbols per build.

10.6.5 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mrx_ls uses no cfg word. The table below lists its status words. The words
not listed read as zero.

===== ====================================================================
Word  Content
===== ====================================================================
0     pilots written, wrapping 32-bit count
1     CPEs sent, wrapping 32-bit count
2     data symbols waiting for their CPE (bits 5:0)
===== ====================================================================

10.6.6 Link to mrx_ffit
~~~~~~~~~~~~~~~~~~~~~~~

Every frame of a symbol in FIT_MODE 2 is forwarded to mrx_ffit as it is
written into the history. The link is valid only. A frame is one START
beat, one PILOT beat per pilot with its raw estimate of 10.6.2 in
subcarrier order, and one END beat, and a DROP marker is one MARKER beat.
The beats keep the order of the map_ls beats and leave a fixed number of
cycles after them. Symbols in other fit modes send nothing on the link.
