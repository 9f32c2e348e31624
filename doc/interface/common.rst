.. ============================================================================
.. common.rst : common library section of the interface datasheet
.. ============================================================================

Every unit builds its memories, clock gates, synchronizers and shared
arithmetic from the modules below, so the behaviour at these boundaries is
the same everywhere. Each module has its own test in dv/units.

11.1 Memories
-------------

mrx_ram_sp is a single-port RAM and mrx_ram_1r1w a RAM with one read port
and one write port. A read returns its word on the second rising edge after
the request, and the word is held until the next read completes. There is
no write mask. A read of the 1R1W RAM at the address written in the same
cycle returns the old word.

Both wrappers have a behavioural view for simulation. With MRX_SRAM_MACROS
defined, an array of more than 4,096 bits is tiled from the ASAP7 macros in
the table below, and smaller arrays stay in flops. An address row selects
one tile row, and its read data is registered like the behavioural view.

============== ==================== ==========================================
Wrapper        Macro                Used for
============== ==================== ==========================================
mrx_ram_sp     fakeram7_2048x39     depth of 2,048 words or more
mrx_ram_sp     fakeram7_256x32      smaller depths
mrx_ram_1r1w   fakeregfile_128x64   every depth
============== ==================== ==========================================

Simulation models of these macros are in syn/macros and are used by the
wrapper tests in both views.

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
