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

With INPUT_REG = 1 the wrapper registers the address, enable, write flag and
write data in front of the macros, and registers the read data after the
tile select. The macro adds its own read register between the two, so the
word is valid on the third rising edge after the request is presented at
the wrapper's ports. INPUT_REG = 0 leaves out the input registers, and the
word is valid on the second edge. The table below gives the step of a read
at each rising edge, numbered from the first edge after the request is
presented.

============= ================== ================== ============
Setting       Request registered Macro read         rdata valid
============= ================== ================== ============
INPUT_REG = 1 edge 1             edge 2             edge 3
INPUT_REG = 0 none               edge 1             edge 2
============= ================== ================== ============

The Malambo-RX Architecture, section 9, says that a read takes two clocks.
It counts from the wrapper's input registers, which present the request to
the macros, to the output register. A unit computes its address in one cycle
and presents it at the wrapper's input, so its own read pipeline counts
three clocks from that address. Writes take effect in the array one clock
later with the input registers, and reads are delayed by the same clock, so
the order of reads and writes seen at the ports is unchanged.

INPUT_REG = 1 is the setting that meets the timing rules of the
architecture. INPUT_REG = 0 keeps the former two-clock read for instances
that have not been converted yet.

Both wrappers have a behavioural view for simulation, with the same latency
as the macro view. With MRX_SRAM_MACROS defined, an array of more than
4,096 bits is tiled from the ASAP7 macros in the table below, and smaller
arrays stay in flops. The address row selects one tile row, and the tile
select after the macro read register picks that row's word. The input
registers are replicated per tile column and per group of up to eight tile
rows, and every tile has its own enable register, so no register drives more
than eight macros.

The tile of mrx_ram_sp is chosen from the word width and the depth as the
table below gives, in that order.

============== ==================== ==========================================
Wrapper        Macro                Used for
============== ==================== ==========================================
mrx_ram_sp     fakeram7_2048x39     depth of 2,048 words or more
mrx_ram_sp     fakeram7_64x256      words of 128 bits or more, depth up to 64
mrx_ram_sp     fakeram7_256x256     words of 128 bits or more, other depths
mrx_ram_sp     fakeram7_256x32      every other array
mrx_ram_1r1w   fakeregfile_128x64   every array
============== ==================== ==========================================

Simulation models of these macros are in syn/macros and are used by the
wrapper tests in both views and with both settings of INPUT_REG.

11.2 FIFO
---------

mrx_fifo is a first-word fall-through FIFO of DEPTH entries (a power of
two). s_ready is low only while it is full, m_valid is high while it holds a
word, and level counts the words held. A word written into an empty FIFO is
visible on m_data in the next cycle. Reset empties it. The exactly-once
property of the FIFO is proved unbounded (dv/formal/fifo).

11.3 Clock gate and synchronizer
--------------------------------

mrx_clock_gate holds a latch that is transparent while clk is low and gates
clk with it, so an enable that settles during the low phase takes effect at
the next rising edge. test_enable forces the gate open. The race check runs
in Verilator and in Icarus.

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
