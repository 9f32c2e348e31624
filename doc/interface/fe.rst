.. ============================================================================
.. fe.rst : fe section of the interface datasheet
.. ============================================================================

10.1 mrx_fe
-----------

mrx_fe takes one AXI4-Stream per antenna, removes the DC offset of every
antenna, measures its power and derotates all antennas by one common NCO.
Each antenna has a lane with a 16-entry input FIFO, a DC filter and a power
meter. A shared part joins the lanes into sample periods, advances the NCO
once per period and derotates one sample per clock through a pipelined
CORDIC. Sample k of every running antenna therefore leaves with the same
phase, and all of them leave before sample k+1 (section 5.1).

10.1.1 Ports
~~~~~~~~~~~~

The table below lists the ports beyond the unit shell. Widths use
A = NUM_ANT.

=================== ====== ====== =============================================
Port                Dir    Width  Description
=================== ====== ====== =============================================
s_axis_ant_tdata    in     32*A   antenna a in bits 32a+31:32a (section 3.1)
s_axis_ant_tvalid   in     A
s_axis_ant_tready   out    A
lane_rst_n          in     A      reset of lane a from the reset tree
rst_quiet_n         in     1      quiet reset of s_axis_ant_tready
pm_ant_active       in     A      applied power state from mrx_ctl
sync_nco_valid      in     1      load sync_nco_delta
sync_nco_delta      in     32     NCO correction from mrx_sync
fe_*                out           fe link (section 5.1)
gate_en             out    A+1    bit 0 FE, bit 1+a FE_LANEa
events              out    32     STALL0 to STALL(A-1) and DC_CLIP
=================== ====== ====== =============================================

10.1.2 Control and status words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control words are listed in the table below. Words 2 to 15 are
reserved. Each lane registers DC_ENABLE and DC_SHIFT, so they apply to the
samples it accepts from the clock on which the new word reaches it. POWER_LOG2
applies to the next sample of each lane, and NCO_FREQ as given in 10.1.5.

====== ========== ====== ==================================================
Word   Field      Bits   Meaning
====== ========== ====== ==================================================
0      DC_ENABLE  0      1: DC removal on, 0: output equals input
0      DC_SHIFT   7:4    k of the DC filter, coefficient 2^-k
0      POWER_LOG2 11:8   the power window holds 2^POWER_LOG2 samples
1      NCO_FREQ   31:0   frequency word F in 2^-32 cycle per sample
====== ========== ====== ==================================================

The status words are listed in the table below. Words of absent antennas
read zero.

====== ============ ===========================================================
Word   Name         Meaning
====== ============ ===========================================================
0-3    POWER[a]     mean sample energy of the last complete window of lane a
4-7    DC[a]        DC value subtracted from lane a's last sample, I in 15:0,
                    Q in 31:16
8-11   ACCEPTED[a]  beats accepted on antenna a since reset, including those
                    discarded while it was powered down
12     INDEX        index of the next sample period
13     FREQ         frequency word in use, NCO_FREQ plus the sync correction
14     PHASE        NCO phase of the next sample period
15     LANES        bits 3:0 running, 7:4 joining, 11:8 powered up
====== ============ ===========================================================

Every status word reads zero from the first cycle after reset, except the
running and powered-up bits of LANES, which then equal pm_ant_active
(section 10.1.4).

10.1.3 Input lanes
~~~~~~~~~~~~~~~~~~

A lane holds at most 16 accepted samples, counting the FIFO and the two
stages in front of it. tready is low while the lane holds 16 samples or
rst_n is asserted, and never otherwise. The lane forms that count for the
next clock from its own registers, the pop of its head and the beat taken
in this clock, and registers the compare, so tready is formed from flops
and the reset masks alone, and a lane can still take a beat on every clock. Every
clock with tvalid high and tready low outside reset pulses STALLa. A
powered-down antenna keeps tready high and its accepted beats are
discarded.

The DC filter of a lane keeps a 32-bit signed accumulator acc, which holds
the DC estimate scaled by 2^k and is zero after reset. For each sample x
entering the lane, with I and Q treated alike,

* d = acc >>> k, cut to 16 bits (arithmetic shift, so rounded down),
* y = x - d, saturated to [-32768, 32767], and DC_CLIP is pulsed when
  either part saturates,
* acc = acc + x - (acc >>> k), modulo 2^32.

With DC_ENABLE at 0, d is zero and acc is held at zero.

The power meter adds e = yI^2 + yQ^2 over consecutive windows of
2^POWER_LOG2 lane samples and sets POWER[a] to the sum shifted right by
POWER_LOG2 when a window completes. The window count restarts when the lane
is powered up. POWER[a] is below 2^31 and is zero after reset.

10.1.4 Sample periods and power states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shared part emits a sample period when every running lane holds a
sample for it. The samples of a period leave on consecutive clocks in
ascending antenna order, and the next period can follow on the next clock,
so four running lanes carry one sample per clock without a bubble. The index
of a period is the count of periods since reset. After reset every antenna
is running and its first sample is index 0, whatever the mask was before
the reset and for a reset of any length. mrx_fe takes the applied mask's
reset value (every antenna) in reset instead of sampling the port, because
the applied mask takes that value on the same edge as mrx_fe, and the port
is sampled again from the first cycle after reset.

pm_ant_active is the applied mask of the power manager (section 6.10), which
falls only after mrx_cp has received the last sample of every window that
holds the antenna. A lane leaves the running set on the first clock after
its pm_ant_active bit falls. A period in progress then completes without
it, and its FIFO content is left in place and discarded later. While the bit is low the
lane gate gets no enabled cycle. The DC accumulator keeps its value across
the power-down, and the power window restarts on power-up.

When the bit rises again the lane is flushed on that clock and joins as
follows. The index of its first kept sample is taken from the accepted-beat
counter, which counts every beat, so it matches the index the sample would
have had without the power-down. A lane whose head is ahead of the next
period waits, and enters the running set at the period whose index equals
its head. A lane that lags discards its samples below the next period's
index and holds the barrier until it has the sample of that period, so the
running lanes take up the lag in their FIFOs. A lag of more than 16 samples
stalls them, as it does while the lane runs. When no lane is running, the
index jumps to the head of the lowest joining lane that is ahead. The NCO phase does not advance across
such a jump. mrx_cp uses a returning antenna from the next symbol start, as
section 5.1 and fe_running allow.

10.1.5 NCO and derotator
~~~~~~~~~~~~~~~~~~~~~~~~

The frequency word is F = NCO_FREQ + C, modulo 2^32, where C is the last
value of sync_nco_delta (zero after reset). The phase of period k is
phi(k+1) = phi(k) + F, modulo 2^32, with phi(0) = 0 after reset, where F is
the word in use when period k is issued. A word loaded by sync_nco_valid or
written to NCO_FREQ is in use two clocks later.

Sample k is rotated by the 16-bit angle
a(k) = ((2^32 - phi(k)) + 2^15) >> 16, modulo 2^16, in units of 2^-16 turn,
which is minus the phase rounded to 16 bits. The output is x * exp(j*2*pi*a/2^16)
with unit gain, computed by the rotation mode of the common CORDIC with 16
micro-rotations. A tone of F * 2^-32 cycles per sample therefore leaves as
a constant.

The CORDIC works as follows. The input is folded into [-90, 90) degrees by
negating x and y and adding half a turn to the angle, and is then carried
with 2 guard and 4 fraction bits through 16 stages of x' = x -/+ (y >>> i),
y' = y +/- (x >>> i). The angle is carried with 4 fraction bits, and its
stage constants are atan(2^-i) rounded to that precision. A micro-rotation
turns counterclockwise when the residual angle is zero or positive
(rotation) or y is negative (vectoring), and clockwise otherwise. The angle
is rounded half up: 2^3 is added before its four fraction bits are dropped.
The result is multiplied by the inverse growth K = 39797 * 2^-16 (for 16
stages), rounded to nearest with ties away from zero and saturated to 16
bits. Each output part is within 2 LSB of the exact rotation of the input,
when the exact result is inside the 16-bit range. Inputs with a magnitude
above 32767 saturate. In vectoring mode the magnitude is within 2 LSB and
the angle within 2 + 2 * 2^16 / (2*pi*abs(v)) LSB of 2^-16 turn for a vector
of length abs(v). The CORDIC test checks these bounds over random vectors in
every quadrant, near zero and at full scale.

10.1.6 Timing
~~~~~~~~~~~~~

The derotator has a fixed latency of 21 clocks (16 stages plus 5). Ahead of
it a sample passes the lane input register, the DC stage, the FIFO and the
lane select, and waits in the FIFO until every running lane holds its
period, so the latency from tready to fe_valid is not fixed. Consumers
place samples by fe_index only.

10.1.7 Clock gates and events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane gate of antenna a is enabled while its pm_ant_active bit is high
and the antenna presents a beat, the lane has a sample in flight or in its
FIFO, or on the flush clock of a power-up. The FE gate is enabled while a
lane holds a sample, a period or derotation is in flight, or a lane is
changing power state. The frequency word and the sync correction live on
the free-running clock so a period that follows an idle stretch already
uses the current F. Every enable is forced on while rst_n is asserted.

The power meter squares its operands from the DC output register, which
loads only with a sample, so the multipliers hold their inputs while the lane
is idle. The bound checker asserts this on every clock without a sample.

STALLa and DC_CLIP are one-clock pulses registered on the free-running
clock. DC_CLIP is the OR over the powered-up lanes and counts one per
clipped sample clock.

10.1.8 Verification
~~~~~~~~~~~~~~~~~~~

The unit tests run with ``python3 -m pytest dv/units/fe`` and compare every
fe beat with the NumPy model of this section. The bound checker runs in
every unit and top-level test. It states the AXI4-Stream source rules of
the antenna inputs (tvalid held and tdata stable while tready is low) as
assumptions and asserts the receiving side:

* tready is low while rst_n or rst_quiet_n is low,
* outside reset and the quiet reset, tready equals "lane powered down or holding fewer than 16
  samples", with the lane's occupancy counted from its own pushes, pops and
  flushes,
* a lane never presents a sample it has not accepted,
* one accepted sample per run, picked by an LFSR, stays in its lane and
  leaves it once, in order, and with its data when DC removal was off as it
  was accepted,
* in the first cycle after reset every status word reads zero except LANES,
  whose running and powered-up bits are all set.

The case short_reset_power_state resets the unit for one to four cycles
with DC removal running and one antenna powered down, while pm_ant_active
takes the applied mask's reset value (all ones) on the first reset edge. It
checks the status words in the first cycle after each reset and that the
first samples after it leave as index 0 of every antenna, equal to the
model.

The same properties are proved by ``make formal`` and ``make ci``
(dv/formal/fe) on mrx_fe with two antennas, with the source rules as
assumptions. The lanes never branch on sample data, so each antenna carries
a one-bit payload, and the tracked sample is the only one of its antenna
with a payload of 1. A sample
that is lost, duplicated or reordered then leaves the lane with the wrong
payload at some pop. DC removal is held off so that a lane passes its
samples unchanged. The clock gates are replaced by an always-open stand-in,
and the proof asserts instead that both gates are enabled on every clock
that moves a sample into, through or out of a powered lane and on every
flush. A powered-down lane is frozen on purpose, and its content is flushed
before it runs again. The bound checker asserts the same gate enables
outside reset, with the lane's busy flag in place of its input and DC valid
registers.

The proof closes by k-induction and holds without bound. Its induction
depth, engines and times, and the step at which its cover is reached, are
given in the sign-off datasheet, section 4.6.

The induction closes because the harness also proves lane invariants: the
reference occupancy equals the samples in the input register, the DC stage
and the FIFO, and every held sample of the tracked antenna sits at its
position from the FIFO head with a payload of 1 exactly where the tracked
sample is. The covers show that a full lane and the tracked sample leaving
it are reachable under the assumptions.
