.. ============================================================================
.. llr.rst : llr section of the interface datasheet
.. ============================================================================

10.10 Demapper and output (mrx_llr)
-----------------------------------

mrx_llr turns the layer symbols and SINRs from mrx_eq into max-log LLRs of
8 bits and sends them on the LLR output port (3.2). A cluster is collected
in one half of a two-cluster buffer while the other half is demapped, one
layer of one RE per clock, layer 0 first. With two layers, layer 0 of a
cluster is demapped while the cluster is still arriving, and layer 1 once
its last RE is in. The LLRs are packed into 64-bit beats and pass an output
FIFO of 16 beats, which decouples the equalizer from the decoder's ready. It
has no table and no control word.

With two 256-QAM layers and one RE every two clocks the port carries one
beat per clock. make test (dv/units/llr/test_llr.py, full_rate) measured
0.980 beats per clock over 1024 REs of 32-RE clusters with the sink always
ready, pipeline fill included. With the sink always ready, the last LLR beat
of a symbol of 32-RE clusters left mrx_llr 69 clocks (large build) and 68
clocks (small build) after mrx_eq took the symbol's last H beat, as measured
by make test (dv/units/eq/test_eq_llr.py, latency).

10.10.1 Ports
~~~~~~~~~~~~~

The table below lists the ports beyond the unit shell (clk, rst_n,
scan_enable, the status field ports of section 6.6, events, gate_en). gate_en
has one bit, the LLR gate, and events carries LLR_SAT.

================== === ====== =================================================
Port               Dir Width  Meaning
================== === ====== =================================================
eq_llr_*           in         link from mrx_eq (10.9.5), llr_eq_ready is out
m_axis_llr_tdata   out 64     LLR i in bits 8i+7:8i
m_axis_llr_tkeep   out 8
m_axis_llr_tlast   out 1
m_axis_llr_tuser   out 32     fields of 3.2
m_axis_llr_tvalid  out 1
m_axis_llr_tready  in  1
retire_valid       out 1      one pulse per descriptor that leaves
retire_bank        out 1      BANK of that descriptor
================== === ====== =================================================

10.10.2 Packets
~~~~~~~~~~~~~~~

Every cluster of a data symbol gives one packet per layer, layer 0 first.
A packet holds q LLRs per RE, with q = 2, 4, 6 or 8 for MOD 0 to 3 of its
layer. LLR j of RE i of the packet is byte i*q + j of the packet, counted
from byte 0 of the first beat, so an RE may straddle two beats. A packet of
n REs takes ceil(n*q/8) beats. TKEEP is all ones except on a partial last
beat, where it marks the low (n*q) mod 8 bytes. TLAST is set on the last
beat of every packet. TUSER
carries FRAME, SYMBOL, USER, the cluster index and the layer, EOS on the
last packet of the symbol (layer L - 1 of its last cluster) and ERASE on
every packet of an erased cluster, whose LLRs are all zero.

A marker beat (a dropped symbol, a preamble or a symbol with no RE) gives no
packet.

10.10.3 Retirement
~~~~~~~~~~~~~~~~~~

retire_valid pulses once per descriptor with its BANK. A symbol with REs
retires in the cycle after the last beat of its EOS packet is taken by the
sink. A marker retires in the cycle after it is taken from mrx_eq, or one
cycle later when a symbol retires in that cycle. No further marker is taken
while a marker's pulse is pending.

10.10.4 LLR arithmetic
~~~~~~~~~~~~~~~~~~~~~~

Each RE and layer is demapped from X (I and Q, signed with 12 fraction
bits) and the SINR word {E, F} of 10.9.3, with m = MOD + 1 bits per axis
and the layer's modulation MOD0 or MOD1. I carries the even bits
b0, b2, ... and Q the odd bits b1, b3, ..., so the axis bits
(s, a1, ..., a(m-1)) of I are (b0, b2, b4, b6) and those of Q are
(b1, b3, b5, b7). In this section >> rounds toward minus infinity.

The two constants of each modulation are given in the table below, where
K = sqrt(2(4^m - 1)/3) is the scale from unit power to odd integer levels.

======= === ========================= ========================
MOD     m   KC = round(4096 K)         RK = round(65536 / K^2)
======= === ========================= ========================
QPSK    1   5793                      32768
16-QAM  2   12953                     6554
64-QAM  3   26545                     1560
256-QAM 4   53405                     386
======= === ========================= ========================

For each axis value Xa the grid value and the level metrics are::

  xg     = (Xa * KC) >> 14                    10 fraction bits
  c(L)   = L^2 * 1024 - 2 * L * xg            L = +-1, +-3, ..., +-(2^m - 1)
  Delta  = min of c(L) over levels whose bit is 1
           - min of c(L) over levels whose bit is 0

where the bits of level L follow the mapping of 1.1. Delta is the max-log
metric ``min |x - s1|^2 - min |x - s0|^2`` in grid units, positive when the
bit is more likely 0. It is scaled and saturated as::

  S      = (F * RK) >> 12
  Q      = S * Delta
  LLR    = clamp(Q >> (30 - E - LLR_SHIFT), -127, 127)

so one LLR step is 2^(4 - LLR_SHIFT) in natural units of the max-log
metric scaled by the SINR (LLR_SHIFT = 4 gives one step per nat). An LLR
whose value before the clamp lies outside [-127, 127] is saturated, and
event LLR_SAT pulses once for every layer of an RE with at least one
saturated LLR. The LLRs of an erased cluster are zero and are
never counted as saturated. A zero SINR gives zero LLRs.

10.10.5 Status
~~~~~~~~~~~~~~

The table below lists the status words. The other words read zero.

==== ==========================================================================
Word Content
==== ==========================================================================
0    beats sent since reset, wrapping
1    packets sent since reset, wrapping
==== ==========================================================================

10.10.6 Cluster buffer and backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two-cluster buffer is a RAM with one read and one write port
(mrx_ram_1r1w) of 64 words of 48 L bits. Cluster halves
alternate from half 0 after reset, and RE i of a half is at word 32 h + i.
Each half is read layer by layer in ascending RE order. A read returns three
clocks after it is issued and passes the seven stages of the demapper into
an entry FIFO of 32 entries ahead of the packer and the output FIFO. An entry
that finds the entry FIFO empty goes to the packer in the same cycle, and
enters the FIFO only when the packer does not take it there. An entry of
eight LLRs that finds the packer empty is written into the output FIFO as a
whole beat in that cycle, when the FIFO has room, and otherwise waits in the
packer.

A read is issued only while the entry FIFO has room for it and for every read
still in flight, so an issued read is never held or repeated. When the sink
holds m_axis_llr_tready low, the output FIFO and then the entry FIFO fill and
new reads stop, while the reads in flight complete into the entry FIFO. A test
with bursts of sink backpressure (issued_reads_complete) checks that the read
addresses issued equal the order above, each exactly once, that every issued
read lands in the entry FIFO or the packer, and that the reader waited for room
at least once. The buffer is two fakeregfile_128x64 macros in the large build
and flops in the small build.

10.10.7 Clock gate
~~~~~~~~~~~~~~~~~~

The LLR gate is enabled while mrx_eq offers a beat, and one clock after
every cycle in which a beat was offered or the unit was busy. The unit is
busy while a cluster half is full, layer 0 of an arriving cluster has REs
still to read, a read or demapped layer is in flight, an entry or a beat is
held, or a retirement or LLR_SAT pulse is pending. The gate therefore stays
open one clock after the last of these, and m_axis_llr_tready is not part of
the enable.
