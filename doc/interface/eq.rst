.. ============================================================================
.. eq.rst : eq section of the interface datasheet
.. ============================================================================

10.9 Equalizer (mrx_eq)
-----------------------

mrx_eq equalizes one data RE every two clocks by unbiased MMSE. For each RE
it takes the channel matrix H (NUM_ANT x NUM_LAYER) and the cluster's noise
estimate from mrx_ffit, reads the received vector y of every antenna from the
data RE buffer in the same order, removes the common phase error of the
symbol and sends the layer symbols with their post-equalization SINR to
mrx_llr. The arithmetic is exact integer arithmetic up to one common
normalization per RE, followed by 16-bit products and the reciprocal unit of
10.9.4. It has no table and one control word (10.9.7).

10.9.1 Ports
~~~~~~~~~~~~

The table below lists the ports beyond the unit shell (clk, rst_n,
scan_enable, the field ports of section 6.6, events, gate_en).
A = NUM_ANT, L = NUM_LAYER and M = FFT_LOG2_MAX. gate_en has one bit, the
EQ gate, and events carries RANK.

=================== === ========== ============================================
Port                Dir Width      Meaning
=================== === ========== ============================================
ffit_eq_*           in             link 5.9 (eq_ffit_ready is an output)
ls_eq_cpe_valid     in  1          link 5.7
eq_ls_cpe_ready     out 1
ls_eq_cpe_angle     in  16         not used by the arithmetic
ls_eq_cpe_phasor    in  32         exp(-j*angle), I and Q signed 2.14
eq_rebuf_rd_en      out 1          data RE buffer read, link 5.8
eq_rebuf_rd_addr    out M+3        RE address in the circular buffer
eq_rebuf_rd_ptr     out M+4        release pointer, modulo 16 * N_max
map_rebuf_rd_data   in  32*A       y of antenna a in bits 32a+31:32a
eq_llr_*                           link to mrx_llr (10.9.5)
eq_dma_sinr_pending out 1          wake of the report DMA gate (10.9.5)
=================== === ========== ============================================

10.9.2 Operation
~~~~~~~~~~~~~~~~

Beats from mrx_ffit are taken in order. eq_ffit_ready is high while the
intake register is empty, except in the clock after a take, so the link
carries at most one beat every second clock. A beat enters the pipeline in
the clock of its take when the pipeline can accept it then and took no beat
in the clock before. Otherwise it waits in the intake register and enters
in a later clock, so the pipeline also takes at most one beat every second
clock, and the products of each RE are formed for half of the antennas in
each of two clocks. For a beat that carries an RE the next address of the
data RE buffer is read in the clock after it enters the pipeline. The read address starts at 0 after reset and
advances by one per RE, modulo 8 * N_max. The release pointer counts the REs
whose data have returned, modulo 16 * N_max, so every RE before it is free.
Marker beats take no read and pass through the pipeline in order with the
REs.

A data symbol (KIND data) whose descriptor has DROP clear consumes exactly
one CPE phasor from mrx_ls. Its first beat waits in the intake register
until the phasor has arrived, and this applies also when the symbol arrives
as a single marker beat because all its clusters were erased. Dropped symbols and preambles
consume no phasor. The phasor rotates z of every RE of the symbol.

Antennas whose ANT_MASK bit is clear are treated as absent, so their H and y
are replaced by zero before any arithmetic. The erase flag, the cluster
index, the cluster and symbol boundaries and the descriptor pass through to
mrx_llr unchanged. Backpressure from mrx_llr stops new beats by a credit
count against the output FIFO, so the arithmetic pipeline itself never
stalls. The operands of every multiplier hold in the cycles in which no RE
passes its stage, so an idle or half-rate pipeline does not toggle them.

Each pipeline stage holds at most one 16x16 multiply or one add of two
32-bit operands. The power, correlation, cross and minor sums reach 35 bits,
so they are carried as a 17-bit low part with its carries and a high part,
and the parts are joined one stage later. The normalization shift of step 3
is taken from the bit lengths of p(0) + s2 and p(1) + s2, each formed in
parts and counted alone, because the larger total has the larger bit length.

The pipeline has two entries. The terms that depend on H alone (p, c, the
minors, the shift, u, v and D of steps 2 to 5) start in the clock after the
beat is taken. z starts when y returns from the data RE buffer, four clocks
later, with its own copy of H, and it meets the channel terms after the
rotation of step 4. The reciprocals of step 7 therefore start while z is
still being formed. u(l) is formed in the adder tree of the squared minors,
where s2' p'(l) takes the place of the two pairs that four antennas do not
have. An RE leaves the pipeline 23 clocks after it enters it, which is 23
clocks after its take when it does not wait in the intake register. The
last step of 10.9.3 (rounding, saturation and the SINR word) has no register
of its own. Its result is loaded into the output register in that cycle when
the output FIFO is empty and the register is free, and is presented to
mrx_llr in the next. Otherwise it enters the FIFO. Every output of the link
to mrx_llr, eq_ffit_ready and eq_ls_cpe_ready leaves a flop, masked only by
rst_n.

10.9.3 Arithmetic
~~~~~~~~~~~~~~~~~

In this section >> is an arithmetic right shift (rounding toward minus
infinity), sat16 clamps to [-32768, 32767] and every component of a complex
value is treated separately. H and y are in FFT output units, so y = H x + n
with x on the unit-power constellation of 1.1. h(a,l) is the channel of
antenna a and layer l and conj is the complex conjugate. The steps below
define every output bit.

1. The noise power is s2 = max(ffit_eq_noise, NOISE_FLOOR), both unsigned
   in squared FFT output LSBs (the units of ``|y|^2``). NOISE_FLOOR may be zero.
   A residual formed from pilot estimates in channel units is smaller than
   the noise of y by the square of the pilot boost, so that factor must be
   part of the noise scale of mrx_tfit.

2. The exact integer Gram terms, correlation terms and 2x2 minors are
   formed::

     p(l)   = sum over a of |h(a,l)|^2
     c      = sum over a of conj(h(a,0)) * h(a,1)          (L = 2)
     z(l)   = sum over a of conj(h(a,l)) * y(a)
     m(a,b) = h(a,0) * h(b,1) - h(a,1) * h(b,0), a < b      (L = 2)

3. One shift normalizes the RE. With t = max(p(0), p(1)) + s2 (p(0) + s2
   for L = 1), the shift is s = max(0, bitlength(t) - 15), and::

     p'(l) = p(l) >> s      s2' = s2 >> s       c' = c >> s
     m'    = m >> s         z'(l) = sat16(z(l) >> (s + 2))

   The noise power also keeps a mantissa of its own for the SINR, because
   at high SNR s2' has only a few bits. With sn = max(0, bitlength(s2) - 15)
   it is s2m = s2 >> sn, and ds = s - sn.

4. The CPE phasor w is applied as
   z''(l) = sat16((z'(l) * w) >> 14), where the complex product is formed
   as (zI*wI - zQ*wQ, zI*wQ + zQ*wI).

5. For L = 2 the terms below are formed. det(H^H H) is taken as the sum of
   the squared minors (the Cauchy-Binet formula), so it is never negative
   and is exactly zero for a channel of rank one::

     P     = sum over a < b of (mI'^2 + mQ'^2)
     g(l)  = p'(l) + s2'
     u(0)  = P + s2' * p'(0)          u(1) = P + s2' * p'(1)
     v(0)  = s2m * g(1)               v(1) = s2m * g(0)
     D     = P + s2' * p'(0) + s2' * p'(1) + s2' * s2'
     n(0)  = g(1) * z''(0) - c' * z''(1)
     n(1)  = g(0) * z''(1) - conj(c') * z''(0)

   For L = 1 the terms are u(0) = p'(0), v(0) = s2m, D = p'(0) + s2' and
   n(0) = z''(0). D is the determinant of the normalized G, u(l) / D is
   the bias of layer l and the unbiased symbol is 4 * n(l) / u(l). u, v and
   D fit in 32 unsigned bits.

   For L = 2 a layer is absent when p(l) is zero before normalization, as
   for every RE of a one-layer frame, whose second layer has no pilots.
   The other layer then takes the one-layer terms above with its own p'(l)
   and z''(l), D = p'(l) + s2', and the absent layer has u = 0. The two-layer
   terms would give the same ratio, but with s2' as a common factor of u
   and n that is zero whenever s2 is below 2^s.

6. The RE is rank-deficient when D is zero, or, for L = 2 with neither
   layer absent, when D < (g(0) * g(1)) >> RANK_LOG2, with the product
   taken in 32 bits and RANK_LOG2 from control word 0 (10 after reset).
   The reciprocals are taken of u(l) and v(l), and D only decides whether
   the RE is in range. The reciprocal unit accepts every nonzero 32-bit
   operand, so every D down to NOISE_FLOOR^L at the normalized scale is in
   range (D >= s2'^L always). D is zero only when s2 is below 2^s and the
   channel has rank below L at the normalized scale, which an estimated
   channel almost never has: the two layers of a rank-one channel are
   estimated from different pilots, so their columns differ by a few LSB
   and D stays a few LSB above zero. The threshold takes such a channel,
   whose determinant is a small fraction of the product of the diagonal
   terms of G, as rank-deficient too. A rank-deficient RE pulses event
   RANK once, and both its SINRs and its symbols are zero, so its LLRs are
   zero. Saturating a reciprocal instead would report a high SINR for a
   channel that cannot separate the layers.

7. With R(d) the reciprocal of 10.9.4 (mantissa r, shift e, normalized
   operand f and lz = 47 - e), the symbol of layer l is::

     n_norm = sat16((n(l) << lz_u) >> 17)
     X(l)   = sat16((n_norm * r_u) >> 16)

   where r_u, lz_u belong to R(u(l)). X is signed with 12 fraction bits, so
   X / 4096 is the unbiased symbol. When u(l) is zero, X(l) is zero.

8. The SINR of layer l is 2^ds * u(l) / v(l), formed from f_u (the
   normalized operand of R(u(l))) and R(v(l)) as follows. With
   Pr = f_u * r_v, k = lz_v - lz_u + ds, b = bitlength(Pr) - 1 and
   E0 = b + k - 30, the exponent E and fraction F are:

   * E = 15 and F = 4095 (saturated) when E0 > 15,
   * E = E0 and F = Pr >> (b - 11) when 0 <= E0 <= 15,
   * E = 0 and F = Pr >> (19 - k) when E0 < 0, or F = 0 when 19 - k >= 32.

   The SINR word is {E[3:0], F[11:0]} and its value is F * 2^(E-12), from
   2^-12 to 4095 * 2^3 (45.2 dB). It is zero when the RE is rank-deficient
   or u(l) is zero, and saturated when v(l) is zero with u(l) nonzero. The
   range is kept at 16 bits because the accuracy target covers an SNR of
   0 to 30 dB, and four antennas add at most 6 dB of array gain, so every
   SINR that the targets give is at least 9 dB below saturation. An RE above
   45.2 dB is demapped as at 45.2 dB. Because mrx_llr scales every metric
   by the SINR, a saturated word can only lower the magnitude of an LLR,
   never change its sign.

The float reference for verification is the unbiased MMSE estimate
x(l) = (G^-1 H^H y)(l) / (G^-1 H^H H)(l,l) and the SINR
1 / (s2 * (G^-1)(l,l)) - 1, with G = H^H H + s2 * I and y rotated by the
phasor. The table below lists the accuracy measured by make test
(dv/units/eq/test_eq.py) with channel entries of about 2^11 to 2^13 FFT
output LSBs. The SINR bound is the design's own and applies from -13 dB to
40 dB of float SINR, because the word saturates at about 45 dB.

================================= ============ ============ ============
Measure                           Target       Large (4x2)  Small (2x1)
================================= ============ ============ ============
Noiseless EVM against float       <= -40 dB    -61.1 dB     -69.8 dB
Noiseless EVM against sent points <= -40 dB    -60.8 dB     -67.0 dB
SINR against float, largest error <= 0.1 dB    0.004 dB     0.006 dB
================================= ============ ============ ============

10.9.4 Reciprocal (mrx_recip)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mrx_recip in the common library forms the reciprocal of an unsigned operand
d of IN_W bits (32 in mrx_eq) with a fixed latency of seven clocks. The
operand is normalized by its leading zeros, a 64-entry seed ROM indexed by
the six mantissa bits after the leading one gives a 10-bit estimate, and one
Newton step x1 = x0 * (2 - d * x0) refines it::

  lz     = leading zeros of d in IN_W bits
  f      = ((d << lz) mod 2^IN_W) >> (IN_W - 16)        16 bits, top bit set
  seed   = SEED[(f >> 9) mod 64]
  delta  = 2^16 - ((f * seed) >> 9)
  r      = min(((seed << 16) + seed * delta) >> 10, 65535)
  e      = IN_W + 15 - lz

  1 / d  ~  r * 2^-e

Entry i of the seed ROM is round(2^25 / (32768 + 512 i + 256)), the
reciprocal at the midpoint of its mantissa interval. The ROM module
mrx_recip_seed is generated by scripts/gen_recip_seed.py. The relative
error of r * 2^-e against 1/d is below 2^-13 for every nonzero operand, as
measured over all 2^15 mantissas by make test (dv/units/recip).

The table below lists the ports of mrx_recip.

============= === ======= =====================================================
Port          Dir Width   Meaning
============= === ======= =====================================================
clk, rst_n    in  1
in_valid      in  1       operand valid
in_value      in  IN_W    operand d
in_floor      in  IN_W    range floor
out_valid     out 1       seven clocks after in_valid
out_mantissa  out 16      r
out_shift     out SHIFT_W e
out_norm      out 16      f
out_low       out 1       d is zero or below in_floor
============= === ======= =====================================================

The mantissa and f are unspecified for a zero operand.

10.9.5 Link to mrx_llr
~~~~~~~~~~~~~~~~~~~~~~

The link is valid and ready, one beat per RE or marker, in the order of link
5.9. The table below lists its signals.

=============== ====== ========================================================
Signal          Width  Meaning
=============== ====== ========================================================
eq_llr_valid    1
llr_eq_ready    1
eq_llr_sos      1      first beat of a symbol
eq_llr_eos      1      last beat of a symbol
eq_llr_marker   1      beat without an RE
eq_llr_desc     176    descriptor, valid on sos
eq_llr_cluster  9      cluster index c
eq_llr_soc      1      first RE of a cluster
eq_llr_eoc      1      last RE of a cluster
eq_llr_erase    1      the cluster is erased
eq_llr_symbol   32*L   X of layer l in bits 32l+31:32l (I low, Q high)
eq_llr_sinr     16*L   SINR word of layer l in bits 16l+15:16l
=============== ====== ========================================================

eq_dma_sinr_pending goes to the report DMA (10.11.7), whose SINR record
opens on the take of a symbol's first beat by mrx_llr. It is a register,
high from the clock after the first RE of a symbol with REPORT bit 1 (SINR)
is accepted from mrx_ffit until the clock after that RE's beat is taken by
mrx_llr, and it stays high while any other such beat is inside the unit. It
is therefore high in every cycle in which such a first beat is offered on
the link and in the cycle before, because the RE spends more than one cycle
in the unit. The DMA registers the flag into its gate wake and relies on the
cycle before. Marker beats do not raise it.

10.9.6 Latency
~~~~~~~~~~~~~~

The pipeline delay of the unit is given in 10.9.2, and that of mrx_eq and
mrx_llr together in 10.10. Section 10.7.11 breaks down the latency of the
receiver from the last sample of a symbol to its last LLR.

A symbol of D data REs takes 2D clocks to pass the unit once its first H
beat is offered, because the unit takes one beat every second clock. With
two 256-QAM layers the LLR output port carries two beats per data RE at one
beat per clock, so it is busy for the same 2D clocks. A faster pass would
therefore move the last LLR of such a symbol earlier only by the second-layer
packet of its last cluster (10.10).

10.9.7 Control and status
~~~~~~~~~~~~~~~~~~~~~~~~~

The table below lists the control word. The other words are not used. A
change applies to the REs that reach the rank test two cycles later.

==== ====== =====================================================================
Word Bits   Content
==== ====== =====================================================================
0    3:0    RANK_LOG2, the rank threshold of 10.9.3 step 6 when RANK_OWN is set
0    4      RANK_OWN, when clear RANK_LOG2 is taken as 10
==== ====== =====================================================================

The table below lists the status words. The other words read zero.

==== ==========================================================================
Word Content
==== ==========================================================================
0    REs equalized since reset, wrapping
1    bit 0 waiting for a CPE phasor, bits 13:8 output FIFO level
==== ==========================================================================
