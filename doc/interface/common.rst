.. ============================================================================
.. common.rst : common library section of the interface datasheet
.. ============================================================================

Every unit builds its memories, clock gates, synchronizers and shared
arithmetic from the modules below, so the behaviour at these boundaries is
the same everywhere. Each module has its own test in dv/units.

11.1 Memories
-------------

mrx_ram_sp is a single-port RAM and mrx_ram_1r1w a RAM with one read port
and one write port. Read data is held until the next read completes. There
is no write mask. A read of the 1R1W RAM at the address written in the same
cycle returns the old word.

The wrapper registers the address, enable, write flag and write data in
front of the macros, and registers the read data after the tile select. The
macro adds its own read register between the two, so the word is valid on
the third rising edge after the request is presented at the wrapper's ports.
The table below gives the step of a read at each rising edge, numbered from
the first edge after the request is presented.

========== ======================
Edge       Step
========== ======================
1          request registered
2          macro read
3          rdata valid
========== ======================

The Malambo-RX Architecture, section 9, says that a read takes two clocks.
It counts from the wrapper's input registers, which present the request to
the macros, to the output register. A unit computes its address in one cycle
and presents it at the wrapper's input, so its own read pipeline counts
three clocks from that address. Writes take effect in the array one clock
later than they are presented, and reads are delayed by the same clock, so
the order of reads and writes seen at the ports is unchanged.

The wrappers have no reset, and their input registers are data registers.
At power-up and in the first clock of a reset they can still apply the last
request presented to them, so no unit relies on a word of an array until it
has written that word after its reset.

Both wrappers have a behavioural view for simulation, with the same latency
as the macro view. With MRX_SRAM_MACROS defined, an array of more than
4,096 bits is tiled from the ASAP7 macros in the table below, and smaller
arrays stay in flops. The address row selects one tile row, and the tile
select after the macro read register picks that row's word. The input
registers are replicated per tile column and per group of up to eight tile
rows, and every tile has its own enable register, so no register drives more
than eight macros.

mrx_ram_sp takes the tile that gives the fewest macros for its width and
depth, and of tiles with equal counts the one of smaller area. A tile is a
candidate only if the macros it needs hold at most four times the bits of
the array, except fakeram7_256x32, which is always one. mrx_ram_1r1w always
uses the register-file macro. The table below lists the macros in order of
area.

============== ==================== ==========================================
Wrapper        Macro                Area (um x um)
============== ==================== ==========================================
mrx_ram_sp     fakeram7_256x32      8.36 x 42.0
mrx_ram_sp     fakeram7_64x256      33.25 x 46.8
mrx_ram_sp     fakeram7_256x256     33.25 x 84.0
mrx_ram_sp     fakeram7_2048x39     20.33 x 166.6
mrx_ram_1r1w   fakeregfile_128x64   8.36 x 33.6
============== ==================== ==========================================

Simulation models of these macros are in syn/macros and are used by the
wrapper tests in both views.

11.2 FIFO
---------

mrx_fifo is a first-word fall-through FIFO of DEPTH entries (a power of
two). s_ready is low only while it is full, m_valid is high while it holds a
word, and level counts the words held. A word written into an empty FIFO is
visible on m_data in the next cycle. m_valid is driven from a flop that is
set from the next-state pointers, so a user can take it into a clock-gate
enable. Reset empties it. The exactly-once
property of the FIFO is proved unbounded (dv/formal/fifo).

11.3 Clock gate and synchronizer
--------------------------------

mrx_clock_gate holds a latch that is transparent while clk is low and gates
clk with it, so an enable that settles during the low phase takes effect at
the next rising edge. test_enable forces the gate open. The race check runs
in Verilator and in Icarus.

mrx_clock_gate_hold wraps mrx_clock_gate for the units whose enable is a
wake term and a busy term. Its enable is high while rst_n is low, in every
cycle with wake or pulse high, and in the cycle after every cycle with wake
or busy high, through a flop on the free-running clock that resets low. The
busy term therefore never reaches the gate latch combinationally.

mrx_sync2 is a two-flop synchronizer with a reset value parameter. It is the
only path by which a signal crosses between clk and pclk.

11.4 Leading-zero count
-----------------------

mrx_lzc is combinational. count is the number of leading zeros of value, and
equals WIDTH when value is zero, which also sets zero.

11.5 CORDIC
-----------

mrx_cordic accepts one input per clock and has a fixed latency of STAGES + 5
clocks. In rotation mode it rotates (x, y) by in_angle with unit gain. In
vectoring mode out_angle is atan2(y, x) and out_x is the magnitude, also
with unit gain. The datapath carries two guard bits and four fraction bits,
the gain is corrected by a constant rounded to 16 bits, and the outputs are
rounded to nearest with ties away from zero and saturated. The data and the
magnitude are within 2 LSB, and the angle within 2 + 2 * 2^16 / (2 * pi * r)
LSB for a vector of length r. The full arithmetic is given with the
derotator of mrx_fe.

11.6 Reciprocal
---------------

mrx_recip is the table-seeded reciprocal with one Newton step used by the
equalizer. Its arithmetic and error bound are given in section 10.9.4.

11.7 Reset wrapper
------------------

mrx_reset takes one synchronous reset port into its domain. It registers
the port in a root flop and distributes it through branch flops to
NUM_LEAVES leaf flops, each of which drives the reset input of one unit or
lane. The depth is fixed at three flops, so every leaf equals the port
delayed by exactly three clocks. A branch drives at most eight leaves, and
the root drives the branches, a hold flop and the gate in front of the
quiet flops, so a tree serves up to 48 leaves within the bound of eight
loads per flop. The bound checker of the wrapper fails on more. The
replicated flops carry the keep attribute, because synthesis would
otherwise merge flops with equal inputs back into one.

Each of the NUM_QUIET quiet outputs is the AND of the port and a quiet flop
of its own, and the quiet flops load the AND of the port, the root and the
hold flop. A quiet output is therefore the AND of the port and of the port
delayed by one, two and three clocks. It is low in the cycle the port falls,
stays low until the leaves have risen, and is high only while every leaf is
high. Section 2.3 lists how mrx_top connects the leaves and quiet outputs of
both domains, with at most eight loads on each quiet output.
