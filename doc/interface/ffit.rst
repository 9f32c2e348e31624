.. ============================================================================
.. ffit.rst : ffit section of the interface datasheet
.. ============================================================================

10.8 mrx_ffit
-------------

mrx_ffit fits a line along frequency through the stream values of each
allocated cluster, separately for every antenna and layer, and delivers the
channel matrix of every data RE to mrx_eq in symbol, cluster and subcarrier
order. It starts a cluster as soon as mrx_tfit has written that cluster for
every active antenna, so the equalizer trails the last antenna's fit. It
reads the stream buffer of mrx_tfit through the link of 10.7.6, frees each
stream slot after its last read, and runs on the FFIT gate.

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
cluster. Symbols in FIT_MODE 2 are erased the same way without the event,
because ML smoothing is not built yet.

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

The unit snoops bits 1:0 of PATTERN (0x11) index row*32 + position. The data
positions of a symbol are the positions x below S whose type is data in the
symbol's row.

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

The latency from the cycle a cluster's word is written for the last antenna
to its first RE beat is 14 cycles with four streams and the equalizer ready
(make test, trailing_latency). It includes one read cycle per stream.

10.8.5 Control and status
~~~~~~~~~~~~~~~~~~~~~~~~~

The unit uses no control word. The table below lists its status words, and
words not listed read zero.

===== ====== ==================================================================
Word  Bits   Content
===== ====== ==================================================================
0     31:0   symbols sent to mrx_eq (wraps)
1     31:0   clusters erased by a missing weight set (wraps)
===== ====== ==================================================================
