.. ============================================================================
.. signoff.rst : ASAP7 synthesis, layout and gate-level checks
.. ============================================================================

=============================
Malambo-RX Sign-off Datasheet
=============================

1 Design
========

Every top of Malambo-RX, whether mrx_top or a unit top such as mrx_fft, is
taken through the OpenROAD flow scripts on the ASAP7 PDK from one
configuration (syn/config.mk) and one constraint file (syn/constraint.sdc).
The top is chosen by DESIGN_NAME (TOP in make), the build by BUILD (large or
small) and the parameter set by SIZE (full or reduced). The file list and
top parameters come from the same .f lists as lint, through
scripts/design_files.sh. The define MRX_SRAM_MACROS selects the synthesis
view of mrx_ram_sp and mrx_ram_1r1w, which tiles every writable array over
4,096 bits from the platform macros named by MRX_MACROS in syn/config.mk.
The simulation models of these macros are in syn/macros.

The table below lists the flow settings that differ from the platform
defaults.

====================== ===================== ==========================================
Setting                Value                 Reason
====================== ===================== ==========================================
SYNTH_HDL_FRONTEND     slang                 same parser as lint
SYNTH_ARGS             -noabc                mapping is left to the flow's own
                                             timing-driven ABC script
SYNTH_HIERARCHICAL     1                     modules above 1,000 NAND2
                                             equivalents keep their hierarchy,
                                             so clean-up and ABC see one module
                                             at a time
ABC_AREA               1 (mrx_top only)      the speed script spends about 20
                                             minutes of ABC on mrx_eq alone
ADDER_MAP_FILE         empty                 adders keep the Kogge-Stone carry map
                                             instead of chains of full-adder cells
SYNTH_MEMORY_MAX_BITS  32768                 constant tables are inferred as ROMs
                                             and become logic
CORNERS                WC BC                 WC is SS at 0.63 V and 100 C, BC is FF
                                             at 0.77 V and 25 C
CORNER                 WC                    timing-driven steps use the slow corner
CORE_UTILIZATION       35 %
PLACE_DENSITY          0.60
MACRO_PLACE_HALO       4 um by 4 um          a 2 um halo left pockets beside the
                                             macros that hold repair could not use
CTS_ARGS               platform arguments    adds -no_insertion_delay (no
                       and two more          delay-buffer chains between macro, gate
                                             and register trees) and
                                             -distance_between_buffers 30 (a buffer
                                             every 30 um of tree wire), below
SKIP_CTS_REPAIR_TIMING 1                     the CTS repair runs in the hook below,
                                             after the port clock is derived
POST_CTS_TCL           syn/post_cts.tcl      port delays referenced to the flop with
                                             the median clock arrival (section 2.2)
GDS_ALLOW_EMPTY        fake.*                the fakeram macros have no layout
====================== ===================== ==========================================

By default the clock-tree builder treats macro clock pins and clock gates
as sinks with an internal insertion delay: it builds them trees of their
own, hangs the register trees below one buffer of them, and pads the shorter
branch with chains of delay buffers. The fakeram models declare no insertion
delay (no clock-tree path in their Liberty), and their setup and hold are
referenced to the clock pin, so there is nothing to make up. On mrx_cp the
chains (49 buffers) put the flops' clock far behind the 450 ps of the port
clock and left macro clock pins later than the registers that drive them
(section 4.2, run 7). With -no_insertion_delay every sink of a clock net is
in one balanced tree without chains. The macro clock pins sit at the far end
of the tall fakeram7 macros, and without a buffer distance the tree reached
them over single wires of up to 170 um; -distance_between_buffers 30 puts
a buffer on every 30 um of tree wire. Together they cut the hold buffers of
CTS by a quarter on mrx_cp (section 4.2). Hold is still checked at both
corners and repaired. CTS_ARGS repeats the platform's arguments
(-sink_clustering_enable and -repair_clock_nets), since it replaces them.

The table below lists the parameter sets. The reduced set exists for the
layout of units too large for one run of about two hours, at about 30,000
cells routed per hour. It has the same values as the small build, which lint
and elab check for every top (make lint, make elab), so it is a configuration
that the RTL supports as shipped, but it is timed at the clock of the build
it is given with, 491.52 MHz for BUILD=large. Only the parameters that the
top has are passed (mrx_fft takes only FFT_LOG2_MAX, mrx_fe only NUM_ANT,
mrx_llr only NUM_LAYER). A reduced run works in build/flow/<top>_<build>_reduced.

============== ======= ========= ============ =========================================
Set            NUM_ANT NUM_LAYER FFT_LOG2_MAX Use
============== ======= ========= ============ =========================================
large full     4       2         12           the large build, 491.52 MHz
small full     2       1         11           the small build, 245.76 MHz
large reduced  2       1         11           layout of large units at 491.52 MHz
============== ======= ========= ============ =========================================

Only RVT cells are used, as in the platform default. The raised memory
limit admits large ROMs, so make synth checks the flow's memory listing
itself and fails on any writable array over 4,096 bits (one that bypasses
the RAM wrappers).

2 Constraints
=============

2.1 Clocks
----------

The table below lists the clocks. ASAP7 times are in picoseconds.

====== ====== ====================== ====================== ===================
Clock  Port   Large build            Small build            Domain
====== ====== ====================== ====================== ===================
clk    clk    2034 ps (491.52 MHz)   4069 ps (245.76 MHz)   core
pclk   pclk   1017 ps (983 MHz)      2034.5 ps (491.52 MHz) APB side of bridge
====== ====== ====================== ====================== ===================

The clk periods are the specified frequencies rounded down to a whole
picosecond. pclk is timed at half the clk period, the fastest pclk that the
Malambo-RX Interface Datasheet (section 2.3) allows, so every slower pclk is
covered. pclk is declared only on tops that have the port (mrx_ctl and
mrx_top).

2.2 Port budgets
----------------

Every port other than a clock has a maximum and a minimum delay. The APB
ports (s_apb_*), presetn and presetn_quiet_n belong to pclk. Every other
port is timed against clk_port, a virtual copy of clk whose source latency
of 450 ps stands for the clock-tree insertion delay of the neighbouring
units that drive and receive these ports. Referenced to the ideal edge of
clk, every input flop needed hundreds of picoseconds of hold buffers that
the assembled block does not need. One latency value serves launch and
capture, because an early and a late value on the same clock add their
difference as skew to every feed-through and output hold check. The table
below gives the budgets as a share of the clock period that lies outside
the top.

=================== ============= ============= ==============================
Port group          Max delay     Min delay     Note
=================== ============= ============= ==============================
Data inputs         30 %          0 %           70 % of the period inside
Data outputs        75 %          0 %           25 % of the period inside
Resets              5 %           0 %           rst_n, presetn and the quiet
                                                resets (\*_quiet_n), timed
                                                as data
Gate enable outputs 15 %          0 %           gate_en\* of a unit
Gate enable input   90 %          0 %           gate_en of mrx_ctl
=================== ============= ============= ==============================

Every input is driven by BUFx2_ASAP7_75t_R, and every output carries 3.9 fF
(about four buffer inputs). The units are laid out one by one, so these
budgets are the only timing contract of a unit link, which joins one
output to one input. The output may take 25 % of the period and the input
70 %, so a link between two units that each meet their budgets meets in the
assembled block if the wire and any top-level logic between the two ports
take at most the remaining 5 % (101.7 ps in the large build) and the
reference flops of the two units (see below) are clocked at the same time.
The top-level logic on a link is the OR of the units' events and table
responses. The minimum delays are zero on both sides, so an output
promises exactly the hold time that an input assumes, and each unit meets
hold on its own ports against the clock edge. Neither side keeps a margin
for skew between the trees of two units, for setup or for hold, so that
skew is left to the clock tree of the assembled block. The larger outside
share goes to the outputs, which suits outputs that leave from registers,
while an input may still pass through logic before its first register.

A combinational path from a data input to a data output of the same unit
is left less than nothing (30 % plus 75 % of the period), so any such
feed-through fails its unit run, as it should, because it would stretch a
link across three units. The resets are the exception. The rst_n of a
unit is a leaf flop of the reset tree (section 2.5), and a quiet reset is
the reset port through one AND gate of mrx_reset, so little of the period
lies outside, and their paths to gate enables and masked outputs keep 20 %
of it. The pclk ports take the same shares of the pclk period.

The gate enables are the other exception. A unit forms its exported gate_en
from registered signals, its input valids among them, through one wide OR
of a few cells (section 2.4), and mrx_ctl registers it behind one AND gate
for the enabled-cycle counters, so the path spans three units. mrx_ctl
keeps 10 % of the period for its gate_en input, and a unit's gate_en must
leave by 85 % of the period, which holds the 30 % of its input valids and
leaves 5 % for each of the two wires.

While clk is ideal (synthesis and placement) it carries the same 450 ps as
network latency, so the port paths are timed as they will be once the tree
is built, and clock-tree synthesis replaces that value with the propagated
tree.

From clock-tree synthesis on, the port clock follows the unit's own tree.
The 450 ps suits a unit whose tree is about that deep, such as mrx_cp, but
a small unit's tree is shallower, and its paths from early flops to output
ports then need hold buffers to wait for the port clock (section 4.2, run
9: 6,193 buffers on mrx_fe reduced). In the assembled block both ends of a
unit-to-unit path hang from the same tree, so the port clock should arrive
when the unit's own flops are clocked, at each corner.

After the tree is built, and before any hold repair, syn/post_cts.tcl
(the flow's POST_CTS_TCL hook) reads the late arrival of the rising clk
edge at the clock pin of every flop at each corner, on placement
parasitics. Clock-gate latches, macros and pclk flops are left out. It
takes the median at each corner and chooses as reference the flop whose
arrival is nearest to both medians, relative to each. Every clk_port delay
then moves to clk with that flop's clock pin as its reference pin
(set_input_delay and set_output_delay -reference_pin), with the budgets of
the table above unchanged. STA takes the port clock edge from the clock's
arrival at the reference pin at each corner, so one constraint serves both
corners. set_clock_latency cannot do this, because the flow times both
corners with one set of constraints. The arrivals, the medians and the
reference are written to mrx_port_clock.txt in the reports directory.

The median is taken because the clock branches split the flops into a few
tight groups. On the CTS database of run 10 (section 4.2) the flops of
mrx_fe formed three: 133 on the ungated clock (such as accepted_reg and
sts_freq), 1,856 behind the two lane gates and 2,327 behind the unit gate,
most of them in u_rotator. The median lies in the largest group, where most
port paths start and end, while the mean falls between the groups, where no
flop sits. Flops outside the median's group keep their real skew to the
port clock, and their port paths are repaired like any other path with
skew.

The written constraints of CTS and of every later stage carry the
reference pin, so global routing, detailed routing and the final STA each
take the port clock from the tree as it then stands. The reference is not
chosen again, so after routing it can lie a little off the median of the
routed tree (section 4.2 gives both). The flow's own CTS repair runs before
its hook, so it is skipped (SKIP_CTS_REPAIR_TIMING = 1), and the hook runs
the same repair, legalization and placement check after moving the port
delays. The same setting serves every unit.

2.3 Timing exceptions
---------------------

The only paths between clk and pclk are those of the APB bridge, and the
constraint file bounds them with the exceptions in the table below. The
clocks are not declared asynchronous, because a clock group would make
every crossing path false and leave the bounds unchecked.

============================================ ==================================
Exception                                    Reason
============================================ ==================================
set_max_delay -ignore_clock_latency of one   the request payload (address,
clk period from pclk to clk and clk_port     write data, write flag and strobe
                                             check) is launched no later than
                                             the request and captured two clk
                                             edges after the request can first
                                             be seen by mrx_sync2
set_max_delay -ignore_clock_latency of one   the response data and error flag
pclk period from clk and clk_port to pclk    are launched with the acknowledge
                                             and captured two pclk edges after
                                             the acknowledge can first be seen
                                             by mrx_sync2
set_false_path -hold between the two clocks  the clocks have no edge relation,
in both directions                           so a hold check across them has
                                             no meaning
============================================ ==================================

Each bound is one period of the capturing clock measured from the launching
clock pin, so the payload is settled one period before it is captured. The
inputs of the synchronizers (the request, the acknowledge and the two reset
indications) fall under the same bounds, which also limits the skew between
a request or acknowledge and the data that goes with it. A bound on a
synchronizer input only shortens its latency and takes nothing from the
synchronizer's resolution time, which is the full clk or pclk period from
its first to its second flop. Note that STA does not check the handshake
itself. Its safety rests on the protocol described in the Malambo-RX
Interface Datasheet, section 2.1 (APB bridge).

2.4 Clock gates
---------------

Each mrx_clock_gate is mapped to a negative-level latch (DLLx1_ASAP7_75t_R)
and an AND2 cell, and the gated clock is propagated through the AND2 by STA.
A latch that borrows time reports exactly zero slack. The reports therefore
list the worst latch check on a line of its own and give the worst other
check (flop, output and clock-gating checks) as the setup slack.

Every gate enable is formed from registered signals through at most one
gate. fft_map_valid, which enters the mrx_map enable, is a flop of
mrx_fft_slots loaded from the next queue state. The report DMA loads its
two wakes into free-running flops a cycle ahead, from the first-beat flag of
mrx_ffit, eq_dma_sinr_pending and the DMA enable of the next cycle. Every
enable is forced on from the unit's own rst_n input, which is a leaf flop of
the reset tree (section 2.5), and never from the rst_n port, so no path runs
from the port through logic to a gate enable or a gate latch. In a unit run
the unit's rst_n is still a port and keeps the budget of section 2.2, so the
unit tables of section 4.1 can still show a path from rst_n to gate_en that
mrx_top does not have.

2.5 Reset tree
--------------

rst_n and presetn each enter through one mrx_reset and a registered tree of
fixed depth three (root, branch and leaf flops), with a leaf for every unit
and every antenna lane of mrx_fe and mrx_cp (19 leaves in the large build,
15 in the small and one in the APB domain). The bound is eight loads per
tree flop, so before placement each tree net is a flop driving at most
eight flop or gate inputs, well inside the clock. The reset port itself
drives the root flop, the gate in front of the quiet flops and one AND gate
per quiet output (three in the core domain, one in the APB domain), and
each quiet output drives at most eight masking gates. The quiet outputs are
the only paths from a reset port into the block: they reach port outputs
through one masking gate, and inside the block only the two
core-in-reset and acknowledge flops of the APB bridge. Each leaf drives
only the rst_n input of its unit or lane, and the buffering of that net
inside the unit is left to synthesis. The release latency is three cycles
of the domain's clock, and the outputs under quiet follow the port in the
same cycle (Malambo-RX Interface Datasheet, section 2.3).

3 Running the flow
==================

Each target works in build/flow/<top>_<build> (build/flow/<top>_<build>_reduced
for SIZE=reduced), with TOP, BUILD and SIZE as make variables, for example
make pnr TOP=mrx_fe BUILD=large SIZE=reduced. The table below lists the
targets.

========== ==================== ==============================================
Target     Script               Result
========== ==================== ==============================================
make synth scripts/synth.sh     synthesis and STA of the netlist at WC, with
                                cells, area, registers, macros, the cells
                                and macros of each instance under the top,
                                the worst setup path, the worst input,
                                output, crossing and pclk paths and the
                                count of failing ends
make pnr   scripts/pnr.sh       the whole flow to the final layout, then STA
                                with OpenRCX parasitics at WC and BC, routed
                                nets and router DRC count, and the row of the
                                layout table (scripts/pnr_report.py)
make gls   scripts/gls.sh       Icarus simulation of the netlist from unknown
                                state through reset, then the top-level test
                                end_to_end with the netlist in place of the
                                unit's RTL
========== ==================== ==============================================

make pnr fails unless every net is routed, the router leaves no DRC
violation, check_setup finds no unclocked or unconstrained point and no
setup or hold slack is negative at either corner. It also prints the
reference flop and clock arrivals of the port clock (section 2.2), and
fails if the CTS step wrote none. Its last lines are the
row of the layout table (section 4.2), printed by scripts/pnr_report.py,
which can also be run on its own on any flow directory (--work). The script
reads the final summary of syn/report.tcl (cells, macros, routed and
unrouted nets, worst setup and hold slack at WC and BC), the router's DRC
count (5_2_route.json), the utilization (6_report.json) and the elapsed time
and peak memory of every step log, and fails if any file or line it reads is
missing. Its time is the sum of the step times and its memory the largest
step's peak.

make gls takes the final netlist (6_final.v) where the layout has written one
and the synthesis netlist (1_2_yosys.v) otherwise. STAGE=synth or
STAGE=final chooses, and WORK names a flow directory of another clone. It
runs two checks.

* The reset check runs one generic bench, syn/mrx_gls_tb.v, for every top.
  scripts/gls.sh writes its port handling from the port list of the
  netlist's top module: every input other than clk, pclk, rst_n and presetn
  is held at zero, both resets are held for 16 pclk cycles, and the check
  fails if any control output is unknown in the 64 clk cycles after reset.
  Control outputs are all outputs except payload and status words. Payload
  is an output that begins with the prefix of an output qualifier
  (<prefix>_valid, _tvalid, _en or _pready: cp_fft_data beside
  cp_fft_valid, sched_rd_addr beside sched_rd_en; for an AXI channel,
  m_axi_awaddr beside m_axi_awvalid), and read data (names ending in
  rd_data or rdata). Qualifiers and configuration words (cfg_*) are always
  control outputs. Status words (sts_*) hold the values of the last event
  for software; each one still unknown at the end is named in a note, and
  does not fail the check. The script prints which outputs it left out.
  It uses the ASAP7 RVT cell models and empty.v of the platform and the
  macro models of syn/macros. GLS_NO_RESET=1 never asserts the resets, a
  probe that must fail.
* The top-level check puts the netlist in place of the unit's RTL inside
  mrx_top and runs the test end_to_end of dv/top/test_top.py at 128 points
  in Verilator, which compares every LLR with the bit-true model. A
  generated wrapper with the unit's RTL header (parameters and ports)
  instantiates the renamed netlist, so mrx_top is unchanged. The platform's
  combinational cell models are used as they are. Its sequential models are
  UDP tables that Verilator does not read, so syn/asap7_seq_models.v gives
  two-state models of the flops and latches. The bound checkers of the
  unit's own modules are left out, since they look inside the RTL. A
  reduced netlist runs in the small build of mrx_top, whose parameters it
  has. Only the RTL's signals are public to the bench, through a Verilator
  control file that the script writes in place of the runner's
  --public-flat-rw, so Verilator can fold the netlist's nets instead of
  keeping each one as a variable with a VPI entry. The model is compiled
  with OPT_FAST=-O1 instead of the default -Os, a shorter compile of the
  flattened netlist for a slightly slower run (section 4.3). The check
  passes only when the results file of the run shows end_to_end run and
  passed, because outside pytest the cocotb runner returns without reading
  it. GLS_TOP=0 skips this check.

Both checks read a copy of the netlist under build/gls without
physical-only cells (the masters declared in the platform's empty.v: taps,
fillers and decaps) and without supply ports and pins (VDD and VSS),
because these cells have no function and the cell models have no supply
pins. The script prints how many of each it removed, and each result names
the netlist it was given. The flow writes 6_final.v without physical-only
cells and supply pins already, so for a final netlist the copy is the same
file.

The synthesis figures are taken before placement, with ideal clocks and no
wire load. They show where the logic depth lies and not the final timing.

4 Results
=========

4.1 Unit synthesis
------------------

The unit tops were synthesized for the large build with make synth
TOP=<unit> BUILD=large, and the table below gives the figures it printed at
the WC corner, with the commit each run was made on. Setup slack is the
worst of every check other than latch borrowing, and internal slack is the
worst register-to-register path. Flops counts every sequential cell, the
clock-gate latches included. A negative slack is a miss. Every row is
timed with the port budgets of section 2.2.

======== ======= ======== ========= ====== ====== ======== ========= ========
Unit     Commit  Cells    Cell area Flops  Macros Macro    Setup     Internal
                          (um2)                   area     slack     slack
                                                  (um2)    (ps)      (ps)
======== ======= ======== ========= ====== ====== ======== ========= ========
mrx_ctl  ab963b8 68026    9166      9076   5      1545     109.9     663.1
mrx_fe   57c2c7f 62824    8096      6459   0      0        239.9     587.2
mrx_sync ae5339b 382030   48467     29679  10     27658    57.0      190.5
mrx_cp   ae5339b 34498    4968      6631   21     55596    9.8       978.4
mrx_fft  ae5339b 98781    13533     11744  14     40143    18.0      581.4
mrx_map  65a0698 42984    5586      5980   72     231438   225.7     692.3
mrx_ls   b3d4c45 148265   19400     17590  29     97628    84.7      376.2
mrx_tfit 4229e43 361557   46872     39876  32     62799    57.6      411.0
mrx_ffit 1b90fc9 665628   81754     52683  37     113175   8.9       78.2
mrx_eq   091b778 245059   32447     20058  0      0        99.7      176.0
mrx_llr  a2a86f7 82800    10884     10065  2      562      28.2      408.4
======== ======= ======== ========= ====== ====== ======== ========= ========

mrx_ffit was synthesized again on 77684d6, after the count delay line of
its cluster-word lag (10.7.6 of the interface datasheet) was added, and
misses by 39.4 ps on the feed-through from rst_n to ffit_tfit_ready, whose
AND gate sits behind a tree of seven buffers on rst_n. Its row above is
that of 1b90fc9, which met. mrx_tfit was synthesized on the split pairs
and the cluster-word forwarding (363,114 cells, +57.6 ps) but not after
its last two commits. The paths of the rows above that changed were not
entered in the path table below, which keeps the paths of the earlier
runs.

Every clock-gate latch reports zero slack, which means it borrows time
within its limit. The table below names the worst path behind each slack
figure.

======== ======== ==================================== ==========================================================
Unit     Slack    Startpoint                           Endpoint
======== ======== ==================================== ==========================================================
mrx_ctl  setup    u_bridge.pready_reg                  s_apb_pready (port)
mrx_ctl  internal u_power.u_antsel.op_x_reg[2]         u_power.u_antsel.pp_low_reg[31]
mrx_fe   setup    active_reg[3]                        s_axis_ant_tready[3] (port)
mrx_fe   internal g_lane[0].u_lane.dc_out_q_reg[2]     g_lane[0].u_lane.square_q_reg[31]
mrx_sync setup    fe_index[0] (port)                   u_xc.x0_index_reg[29]
mrx_sync internal u_track.active                       u_xc.x2_re_reg[65]
mrx_cp   setup    u_interleave.tail_reg[1]             sts_queue_level[6] (port)
mrx_cp   internal g_lane[1].u_lane.open_entry[0]       g_lane[1].u_lane.commit_ptr_reg[10]
mrx_fft  setup    rst_n (port)                         fft_cp_ready (port)
mrx_fft  internal g_stage[2].g_twiddle.u_twiddle       g_stage[2].g_twiddle.u_twiddle.ir_high_reg[28]
                  .operand_im_reg[6]
mrx_map  setup    rst_n (port)                         map_fft_ready (port)
mrx_map  internal u_front.front_desc[82]               u_output.u_context.storage[0][20]
mrx_ls   setup    u_cpe.u_out.read_ptr_reg[1]          ls_eq_cpe_phasor[10] (port)
mrx_ls   internal u_cpe.b0_fit_reg[21]                 u_cpe.product_qq_reg[31]
mrx_tfit setup    u_stream.read_position_reg[0][6]     tfit_ffit_rd_data[10] (port)
mrx_tfit internal u_datapath.u_lanes                   u_datapath.u_lanes.square_q_reg[2][33]
                  .lane_center_q_reg[2][3]
mrx_ffit setup    rst_n (port)                         ffit_tfit_ready (port)
mrx_ffit internal u_emit.p1_position_reg[1]            u_emit.p2_slope_reg[184]
mrx_eq   setup    rst_n (port)                         eq_llr_valid (port)
mrx_eq   internal u_gram.phase_reg                     u_gram.g_minor[1].product_q_qi_reg[30]
mrx_llr  setup    u_out_fifo.read_ptr_reg[1]           m_axis_llr_tuser[30] (port)
mrx_llr  internal side_tag_reg[0][94]                  u_demap.mult_grid_product_reg[0][29]
======== ======== ==================================== ==========================================================

The table below gives the wall-clock time and the peak resident memory of
each make synth run of the first table. The runs on ae5339b and ab963b8
ran two at a time and shared the machine with other simulation and layout
jobs (a load average of 12 to 34 on 8 cores), as did the runs on 4bc5036
(a load average of 4 to 24) and those on 57c2c7f, 1fb1ac1, 5ac4af7 and
1b90fc9 (13 to 38, the mrx_ffit run with two cores), so their times are
longer than on a quiet machine. The mrx_ls run on 500b397 used two cores beside
a whole-block synthesis and the CI run (a load of 13 to 16), and the time
and memory of the run on 4229e43 were not recorded (n/r). Every run ended with exit status 0, so each
passed the writable-array check of section 1.

======== ======= ====== ======
Unit     Commit  Time   Peak
                 (min)  memory
                        (GB)
======== ======= ====== ======
mrx_ctl  ab963b8 7      0.6
mrx_fe   57c2c7f 6      0.6
mrx_sync ae5339b 53     2.0
mrx_cp   ae5339b 2      0.5
mrx_fft  ae5339b 10     0.8
mrx_map  1fb1ac1 3      0.5
mrx_ls   500b397 21     0.9
mrx_tfit 4229e43 n/r    n/r
mrx_ffit 1b90fc9 83     3.3
mrx_eq   57c2c7f 38     1.4
mrx_llr  f50ae65 7      0.7
======== ======= ====== ======

No unit misses under the port budgets of section 2.2.

The misses of earlier runs were mended as follows.

* mrx_tfit missed by 173.5 ps on 5ac4af7 at tfit_hist_rd_en, a
  feed-through from ls_hist_rd_ready, because the history read rule
  forbade a request in a cycle in which that ready was low. mrx_ls now
  registers a ready that grants the next cycle (interface datasheet,
  section 10.6.3), and mrx_tfit registers its request. On 4229e43 the unit
  meets with +57.6 ps, from a read position register of the stream buffer
  to tfit_ffit_rd_data[10], and its history request leaves registers with
  at least +399.2 ps.
* mrx_ls missed by 28.7 ps at 128 ends on 4229e43 (15.7 ps on 8ae329c),
  from the source registers of the history read to ls_hist_rd_data through
  the lane merge. The lane sources are now decoded to one-hot selects a
  stage earlier, so the last stage is an AND-OR of the wrapper outputs and
  registers, and on 500b397, with the CPE decision of section 10.6.4 of
  the interface datasheet, the unit meets with +83.7 ps, from the CPE
  output queue to ls_eq_cpe_phasor[10].

* mrx_fe missed by 60.6 ps at 3 ends on 591567e, from the write pointer of
  a lane FIFO through the level and depth compare of the lane to
  s_axis_ant_tready. Each lane now forms its sample count of the next
  clock and registers the compare, and on 57c2c7f the unit meets with
  +239.9 ps, from active_reg[3] to s_axis_ant_tready[3].
* mrx_eq missed by 315.8 ps at eq_ffit_ready, a feed-through from
  ffit_eq_sos, and by 46.5 ps to 49.8 ps at 111 eq_llr bits behind the
  read multiplexer of its output FIFO. Beats from mrx_ffit now land in an
  intake register whose empty flag is the ready, and every eq_llr output
  leaves an output register, which adds two clocks to the unit. On
  57c2c7f it meets with +171.9 ps, from rst_n to eq_llr_valid.
* mrx_llr missed by 231.0 ps on ae5339b at llr_eq_ready, a feed-through
  from eq_llr_marker. The ready now comes from flops alone, and on f50ae65
  the unit meets with +16.6 ps, from the read pointer of its output FIFO
  to m_axis_llr_tuser[30].
* mrx_ffit missed by 92.7 ps on bc48144 from the tfit_ffit_done[10] port
  through the issue logic of mrx_ffit_emit to the valid flag of the ML CPE
  queue. tfit_ffit_done and tfit_ffit_final are now registered, the CPE
  queue feeds a two-entry front buffer that pops on its own count, and the
  equalizer link has an output skid buffer. On 1b90fc9 the unit meets with
  +8.9 ps, from rst_n to ffit_tfit_ready.

mrx_ctl meets on every path. Its chk_bank and chk_cluster_size outputs
leave flops of mrx_ctl_frame that are loaded at the frame request, and are
no longer the worst output. The worst setup path is in the pclk domain,
from pready_reg to s_apb_pready (+109.9 ps with pclk at 1017 ps), and the
worst input path runs from gate_en[0] to its capture register in the event
block (+156.5 ps). The bounded crossing meets with +1,830.1 ps from pclk
to clk (a request write flag into its capture register) and +831.9 ps from
clk to pclk (the response error flag into pslverr_reg). The worst
register-to-register path is in antenna selection (+663.1 ps). make synth
TOP=mrx_ctl BUILD=small on ab963b8 (58,957 cells, 8,349 flops, 5 min,
0.6 GB) meets on every path with +360.0 ps, from gate_en[0] to its capture
register. With pclk at 2034.5 ps its pclk domain meets with +363.5 ps
(from presetn_quiet_n to s_apb_pready) and the crossing with +3,865.1 ps
and +1,849.4 ps.

mrx_sync meets with +57.0 ps on the path from fe_index[0] to the x0
registers of the cross-correlator intake (x0_index_reg), through one
32-bit subtraction (a ripple chain of 20 majority cells), the take term and
the register enable. That margin is taken before placement with an ideal
clock, so the layout can still lose it. The sts_xc_peak output now leaves
a register, and the worst output path, from the register sts_start[4] to
sync_start_index[4], meets with +344.6 ps. The worst register-to-register
path runs from the tracking active flag to the x2 products of the
cross-correlator (+190.5 ps).

mrx_cp meets with +9.8 ps on the path from the tail pointer of its
interleaver (u_interleave.tail_reg[1]) to the output sts_queue_level[6].
The margin is taken before placement with an ideal clock, so the layout can
still lose it. Its worst register-to-register path meets with +978.4 ps.
mrx_fft meets with +18.0 ps on the path from the rst_n port to
fft_cp_ready, the ready that is held low while the unit is in reset, and
internally with +581.4 ps in the twiddle multiply of stage 2. mrx_fe,
mrx_eq and mrx_llr meet internally with +587.2 ps in a squaring register of
lane 0, +233.8 ps from the phase register of mrx_eq_gram into a product
register of the minor terms, and +520.1 ps from a side tag register into a
product of the demapper's multiplier grid.

The mrx_ls row was made on 4bc5036 under the earlier budgets. The
gate-hold module of that commit forms the exported enable as !rst_n OR the
wake terms OR the hold register, so a unit run can show a path from the
rst_n port to gate_en. In mrx_top the unit's rst_n is a leaf of the reset
tree (sections 2.4 and 2.5). mrx_ls meets with +438.7 ps on the path from
the rst_n port through an inverter and an OR3 to gate_en, and internally
with +483.2 ps in its CPE block. The pilot history sits on two single-port
banks of 256-bit words (28 fakeram7_2048x39) and is 50,912 cells. mrx_map
meets on 1fb1ac1 with +222.6 ps from the rst_n port to map_fft_ready, and
its layout check now registers the masked pilot masks ahead of its counts
(+1,074.0 ps into the first stage). The worst register-to-register path of
mrx_map runs from a front descriptor register to the context store of the
output stage (+693.4 ps), and that of
mrx_tfit from a lane centre register to a square register (+411.0 ps).

The mrx_ffit row comes from make synth on 1b90fc9. Its worst setup path is
ffit_tfit_ready, which is rst_n AND a flop (+8.9 ps), and its worst
register-to-register path runs between two pipeline stages of the slope
computation of mrx_ffit_emit (+78.2 ps). The later commit 1c7d537 widens
the ML CPE sums by one bit and was not synthesized.

The earlier runs below are kept for the changes they led to. Each is from
make synth TOP=<unit> BUILD=large.

* mrx_ctl on 5dae461 (67,975 cells), the first run under the budgets of
  section 2.2, missed by 5.9 ps at chk_cluster_size[0]. The path ran from
  cand_committed_reg of mrx_ctl_frame, which selects the shadow or the
  active set for the frame-start checks, through seven buffers of its
  fan-out and the AO21 of the selection to the port, 514.4 ps against the
  508.5 ps that an output keeps. The chk_* outputs are now loaded into
  flops at the frame request.
* mrx_sync on 5dae461 (379,058 cells) missed by 205.5 ps on 20 bits of
  sts_xc_peak, which was formed at the port as xc_peak_index - SEQ_TAPS +
  seq_len_reg, a 32-bit add behind the peak_index register of the
  cross-correlator. The word now leaves a register of its own. The
  fe_index path met with +4.9 ps on that run.
* mrx_ffit on 9a558d4 missed in three places, 332 endpoints in all (TNS
  -163,791 ps). The projection routing of the ML filter, a chain of ten
  terms from the p3 to the p4_sum registers, missed by 803.4 ps and was
  rebuilt as one AND-OR selection per lane and one add. The filter
  accumulator missed by 163 ps, a product register by 4.7 ps, and the path
  from the tfit_ffit_done port through the issue logic to gate_en by
  329 ps. The run also failed the writable-array check on a 4,224-bit
  line of the pass, now one vector.
* mrx_ffit on 257a36c passed the writable-array check and met on every
  register-to-register path (+254.3 ps), and only the path from the
  tfit_ffit_done port through the issue logic to the gate enable missed
  (-258.0 ps). Commit 538cd7f moved that decision into registers on the
  free-running clock.
* mrx_ffit on 8ecb1ee (588,925 cells) met with +51.2 ps on the path of the
  current miss and +185.0 ps internally, in 80 minutes with a peak of
  2.1 GB.
* mrx_tfit on 703c001 (358,501 cells) met with +390.0 ps on the same
  register-to-register path, and every port path had more slack. mrx_eq on
  703c001 (241,914 cells) met with +224.9 ps on the path from the phase
  register of mrx_eq_gram into a product register of the first slot and
  layer, and every port path had more slack.
* mrx_tfit on 8ecb1ee (358,353 cells) met with +363.1 ps on the rst_n to
  gate_en path and +390.0 ps internally. The run before it met with only
  +40.4 ps on a combinational gate enable from the queue tail, and a run
  before that missed by 675.8 ps with the ffit_tfit_rd_addr port on 128
  macro pins.
* mrx_eq on a71cc2e (241,812 cells) met with +176.9 ps on the rst_n to
  gate_en path and +258.8 ps internally. The run on cde2f2a was the first
  unit run with hierarchical synthesis.
* mrx_ctl on e7c240d (68,015 cells) met with +279.2 ps on the rst_n to
  gate_en_dma path and +694.8 ps internally. mrx_fe on e7c240d (62,457
  cells) met with +381.7 ps on the rst_n to gate_en[0] path and +555.3 ps
  internally. mrx_fft on e7c240d (98,557 cells) met with +239.1 ps on the
  rst_n to gate_en path and +646.2 ps internally.
* mrx_map on e7c240d (41,646 cells) met with +299.9 ps on the rst_n to
  gate_en path and +534.6 ps internally. Before the registered RAM wrappers
  it had a 64-load address net of 2.07 ns.
* mrx_sync on c2a2af1 (378,046 cells) missed by 85.1 ps on the fe_index
  path, with the start subtraction and the window compare in series. A run
  before that, with the cross-correlator history still an array, failed the
  writable-array check (8,192 bits).
* mrx_ls on e7c240d (132,635 cells) met with +350.1 ps on the rst_n to
  gate_en path and +542.0 ps internally, in the scaling of a raw pilot
  estimate. mrx_llr on e7c240d (86,282 cells) met with +202.8 ps on the
  rst_n to gate_en path and +532.2 ps internally.
* mrx_ls on dbf5113 (127,999 cells) met with +292.4 ps and +515.8 ps.
  Before the 256-bit banks the pilot history had 512 register-file macros
  and missed by 5,703.4 ps on an address net of 128 macro pins.
* mrx_fft on ad62c6d met with +184.3 ps and +601.4 ps, and on a71cc2e,
  after the pipeline lost one register per butterfly stage and three per
  twiddle, with the slacks of the e7c240d run. An earlier run, before
  scripts/synth.sh was complete, had 83,000 cells and 31 macros and met
  with +142.4 ps on the path from cp_fft_desc[17] to fft_cp_ready.
* mrx_ctl on 82bda7b (67,731 cells) met with +309.7 ps, and on 3f66dec
  (67,877 cells) with +302.3 ps and +624.5 ps. On 3f66dec its flops were
  in the report DMA (4,353, of which 1,171 in the write skid), the power
  manager (1,630), the event block (1,341), the schedule (755) and the
  smaller blocks. Before its fields were cut to the defined bits it had
  109,088 cells and 19,839 flops.
* mrx_llr, flattened on a commit that was not recorded, had 87,241 cells,
  12,299 flops, +274.8 ps and +701.1 ps. mrx_fe and mrx_cp were also run
  on commits that were not recorded (58,212 and 30,862 cells).

4.2 Layout
----------

Each unit is laid out on its own with the parameter set chosen in the table
below: the full large build where the unit has fewer than about 50,000
cells, else the reduced set of section 1, which is timed at the same
491.52 MHz. The cell counts are those of section 4.1, except the reduced
ones, which are from make synth SIZE=reduced on ad62c6d (mrx_fe and
mrx_llr) and on 4bc5036 (mrx_ctl and mrx_fft). A run should stay
within about two hours, at about 30,000 cells routed per hour.

======== ======= ============= ======= ============================================
Unit     Cells   Set           Reduced Reason
                               cells
======== ======= ============= ======= ============================================
mrx_cp   34,041  large full            below 50,000 cells
mrx_map  41,439  large full            below 50,000 cells; its 72 macros (231,438
                                       um2) make a die of about 820 um at 35 %
mrx_fe   62,484  large reduced 39,623  NUM_ANT=2 halves the lanes
mrx_ctl  67,975  large reduced 59,458  NUM_ANT=2 and NUM_LAYER=1
mrx_llr  85,373  large reduced 103,228 NUM_LAYER=1 does not shrink it (below)
mrx_fft  98,781  large reduced 95,473  FFT_LOG2_MAX=11 drops one radix stage and
                                       halves the twiddle tables
mrx_ls   133,270 large reduced         still above one run
mrx_eq   241,216 large reduced         still far above one run
mrx_tfit 358,364 large reduced         still far above one run
mrx_sync 379,058 large reduced         still far above one run
mrx_ffit 605,460 large reduced         still far above one run
======== ======= ============= ======= ============================================

The reduced mrx_llr (103,228 cells, make synth SIZE=reduced on ad62c6d) has
more cells than the full row of section 4.1 (85,373 cells on 4bc5036). The
two runs also differ in their RTL, because the demapper had twelve stages on
ad62c6d and has eight since e7c240d. With one layer the cluster RAM (64 entries
of 48 bits, 3,072 bits) falls under the 4,096-bit rule and becomes 16,477
cells of flops instead of two macros. The reduced set therefore does not
bring mrx_llr within one run.

For the five largest units the reduced set is the smallest that the RTL
supports as shipped. Their tops have no sequence length or window
parameter; a smaller layout would need one (for example the length of
the cross-correlator window of mrx_sync or the ML pass of mrx_ffit).

The layout table has one row per run that reached the end of the flow, as
printed by scripts/pnr_report.py: the unit, the parameter set, standard
cells, macros, utilization (%), routed nets, nets left open, router DRC
count, the worst setup (WNS) and hold (WHS) slack in ps at WC and at BC
after extraction (latch borrowing excepted, section 2.4), time (the sum of
the step times), peak memory (the largest step's) and the commit. Two runs
have reached the end of the flow, both of mrx_fe.

======== ============= ====== ====== ===== ======= ==== ==== ======= ======= ======= ======= ======= ======= =======
Unit     Set           Cells  Macros Util  Routed  Open DRC  WC WNS  WC WHS  BC WNS  BC WHS  Time    Memory  Commit
======== ============= ====== ====== ===== ======= ==== ==== ======= ======= ======= ======= ======= ======= =======
mrx_fe   large reduced 44690  0      38.7  44641   0    0    81.7    80.2    367.0   -38.4   171 min 14.6 GB e7c240d
mrx_fe   large reduced 39386  0      36.1  39328   0    0    350.4   47.6    494.1   9.0     79 min  12.9 GB 707ab43
======== ============= ====== ====== ===== ======= ==== ==== ======= ======= ======= ======= ======= ======= =======

The mrx_fe run on 707ab43 meets sign-off: every net is routed, the router
leaves no violation, setup and hold hold at WC and BC, and check_setup
reports nothing. It is the first run with the port clock referenced to a
flop of the unit's own tree after CTS (section 2.2, WC median 372.4 ps, BC
226.0 ps), and it used the port budgets that 707ab43 carried, before the
composed split of section 2.2. Its worst BC hold path runs from the
sts_powered[1] register to period_index_reg[20] (+9.0 ps).

The mrx_fe run on e7c240d meets every check but one: every net is routed, the router
leaves no violation, setup holds at both corners and hold at WC, and
check_setup reports nothing, but hold misses at BC by 38.4 ps on the path
from the sts_index[28] register to its output port. That register's clock
arrives at 203 ps at BC, against the 450 ps of the port clock (section
2.2), and the hold buffers that CTS added (section 4.2, run 10) did not
cover the difference at this corner. It is the port-clock cause described
for run 9 below, so the unit does not pass sign-off.

Earlier runs of mrx_cp, and the runs of this release that did not finish,
are listed below. Runs 1 to 6 are of mrx_cp in the small build and predate
this release; the first two also predate the port clock of section 2.2.
Runs 7 and 8 are of mrx_cp in the large build, run 9 of mrx_fe, run 11 of
mrx_cp with the reduced set, run 12 of mrx_map with the full set and run 13
of mrx_cp with the full set (run 10 is the mrx_fe row of e7c240d above).
The router's memory grew from 9.4 GB at 10 % of the first iteration to
18.5 GB at 60 % and 21.5 GB in the second iteration, so on a 23 GB
machine mrx_cp needs the machine to itself, and whether it then fits is
not known.

===== ============================== ============== =============================================
Run   Settings                       Stopped in     Cause
===== ============================== ============== =============================================
1     ideal-edge ports, 40 %         CTS            6,909 hold buffers, 105 not legalized
2     ideal-edge ports, 30 %         placement      5 flops of lane 0 not legalized beside macros
3     port clock 500/900 ps early    CTS            maximum buffer count reached after 7,381 hold
      and late                                      buffers, the early/late skew on every output
4     port clock 700 ps, output      CTS            3,469 hold buffers, mostly at macro data
      minimum delay -5 %                            inputs, 30 not legalized
5     port clock 450 ps, output      floorplan      the cells did not fit beside the macros with
      minimum delay 0, halo 8 um                    a halo of 8 um
6     as 5, halo 4 um, 35 %          detailed route stopped by hand at 40 % of the first
                                                    iteration (1,684 violations, 15 GB) to free
                                                    the machine
7     as 6, large build, ad62c6d     global route   stopped by hand after CTS to restart with the
                                                    clock-tree settings below: 4,355 hold
                                                    buffers, 49 delay buffers, clock latency
                                                    448 to 998 ps at WC
8     as 7 with the clock-tree       detailed route two attempts: the first (4 threads) killed
      settings of section 1,                        by the kernel at 14.1 GB when the machine
      a7bf9ea, from the placement                   ran out of memory; the second (2 threads)
      of run 7                                      stopped by hand at 10 % of the first
                                                    iteration (1,221 violations, 15.4 GB), as
                                                    it could not finish in the time left
9     mrx_fe, large reduced,         detailed route stopped at 20 % of the first iteration
      617e6fb, from its make synth                  (0 violations, 7.9 GB and growing), after
      SIZE=reduced netlist                          CTS (6,193 hold buffers at status outputs)
                                                    and global routing (setup and hold met)
11    mrx_cp, large reduced,         detailed route stopped by hand at 40 % of the first
      15a69f9, composed port                        iteration (1,936 violations, 18.0 GB) to
      budgets, derived port clock                   keep memory for the test runs beside it,
                                                    after CTS (1,127 hold buffers, 49,470
                                                    cells) and global routing (setup -3.2 ps,
                                                    hold -2.8 ps before repair)
12    mrx_map, large full, ae5339b,  detailed route stopped by hand at 10 % of the first
      composed port budgets, derived                iteration (991 violations, 20.0 GB) when the
      port clock                                    machine ran out of memory beside the test
                                                    runs, after CTS (1,993 hold buffers) and
                                                    global routing, where setup missed by 661.4
                                                    ps at 237 ends (worst
                                                    u_check.layer0_counts_reg) and hold met after
                                                    675 more hold buffers
13    mrx_cp, large full, ac15798,   detailed route stopped by hand in the second iteration at
      composed port budgets, derived                21.5 GB with 1 GB of the machine left, after
      port clock, 4 threads                         CTS (5,145 hold buffers), global routing
                                                    (setup -109.5 ps at 37 ends before repair,
                                                    met after it, hold -1.2 ps at 4 ends after
                                                    746 more hold buffers) and a first
                                                    iteration that left 8,138 violations, about
                                                    60 minutes after the start
===== ============================== ============== =============================================

Clock tree. Run 7 (the settings of run 6 on the large build) showed where
the hold repairs came from. The tree builder had given the macro clock pins
and the clock gates their own trees and padded the register branch of the
root with a chain of 22 delay buffers, and 49 in all, which put the flops'
clock at up to 998 ps at WC, against the 450 ps of the port clock. Its hold
repair then buffered 522 input-port endpoints at WC by up to 293 ps, besides
364 macro data inputs and 353 flop pairs at BC. On the placement of run 7,
the settings below were tried up to the hold repair of CTS. Violators are
the hold-violating endpoints before repair, at WC or BC, and the macro
column counts those at macro data inputs (BC and WC).

=============================================== ====== ========= ======== ========= ========
Clock-tree arguments (besides the platform's)   Delay  Violators Worst    Macro     Hold
                                                bufs             hold(ps) inputs    buffers
=============================================== ====== ========= ======== ========= ========
none (as runs 6 and 7)                          49     1,215     -293.4   364, 62   4,266
-no_insertion_delay                             0      1,181     -240.8   603, 190  3,975
-no_insertion_delay -distance_between_buffers   0      1,190     -192.1   565, 184  3,266
30 (adopted)
none, with a modelled macro clock insertion     44     1,123     -310.2   182, 0    3,770
delay of 100 ps (Liberty clock-tree path)
=============================================== ====== ========= ======== ========= ========

The skew of run 12 was studied on a new placement of mrx_map (make synth
and the flow's place target on 8ae329c), with CTS run on it and stopped
before its repair, except in the last row. The table below gives the WC
clock arrival of the 201 flops on the free-running branch (the check
counters) and of the gated flops, minimum, median and maximum in ps, and
the worst setup slack before repair.

=========================================== ====================== ====================== ==========
Setting                                     Free-running branch    Gated branch           Setup (ps)
=========================================== ====================== ====================== ==========
Arguments of section 1                      672 / 701 / 778        1,695 / 1,744 / 2,180  -1,615.5
Arguments of section 1 and -balance_levels  672 / 701 / 778        1,695 / 1,744 / 2,180  -1,615.5
Without -no_insertion_delay                 1,785 / 1,794 / 1,825  1,773 / 1,828 / 2,248  -2,156.9
Section 1 and a post-CTS branch balance     1,742 / 1,771 / 1,869  1,705 / 1,754 / 2,190  -1,161.7
=========================================== ====================== ====================== ==========

This OpenROAD build reports -balance_levels as obsolete, and it changes
nothing. Without -no_insertion_delay the tool delays each clock
gate's latch about 1 ns behind its AND gate, which breaks the gate. The
branch balance, a step that inserts a buffer chain ahead of every branch
more than 15 ps early, brings the two branches together, but after the
CTS repair (2,339 hold buffers) setup still missed by 381.5 ps at the
gating check of a clone of the MAP gate's AND that placement had made,
and hold by 568.7 ps at the same cell at BC, where the moved clock pin sat
on one long wire. The gated tree is 18 to 19 buffers deep (median 1.75 ns
against a period of 2.034 ns), so every enable path into a gate latch
loses that delay. The step is not part of the flow on main, and global
routing was not run on this placement.

The adopted settings (section 1) remove the delay-buffer chains and the
deep input-port violations they caused, and cut the worst hold violation
before repair from -293.4 to -192.1 ps and the hold buffers by a quarter. They do
not remove the repairs at macro data inputs, which have two other causes.
The fakeram Liberty is the same at both corners, so its 50 ps hold at BC
exceeds the clock-to-output of the wrapper register that drives each input
(about 50 ps with its wire), even with no skew. And the macro clock pins
sit at the far end of the tall fakeram7_2048x39 macros (20 by 167 um), so
the tree reaches them over long wires: with -no_insertion_delay alone the
worst pin saw 315 ps of wire delay and 747 ps of slew. A modelled insertion delay of
100 ps, which makes the tree builder lead the macro pins by that much,
halves the macro violations, but the same builder then pads the register
branches again and the port violations return, so it was not adopted.
Balancing the trees of the two gating levels of mrx_cp (core gate, then a
gate per lane) would remove most of the remaining flop pairs;
-balance_levels changed nothing here.

Run 8 took the placement of run 7 (34,206 cells after synthesis, 21
macros, a die of 419.6 um by 419.6 um at 35 %) through CTS and global
routing with the adopted settings. CTS inserted 3,348 hold buffers (4,355
in run 7) and met hold, with a clock skew of 474 ps at WC between the
gating levels. Global routing found no setup violation and repaired 394
hold endpoints, the worst of them at output ports (cp_fft_desc, sched_rd_en,
cp_ant_hold), with 1,142 more buffers, leaving two endpoints at -0.6 ps on
estimated parasitics. The design then held 70,390 instances, tap cells
included, at 36.0 % utilization, of which standard cells are 5.5 %.

Detailed routing is what stops the mrx_cp layout. Its first attempt, with
four threads, was killed by the kernel at 14.1 GB at the start of the first
iteration, when the shared machine ran out of memory. The second, with two
threads, grew from 2.7 GB to 15.4 GB within the first 10 % of the first
iteration and held there, and routed about 10 % of that iteration every
13 minutes (1,221 violations at 10 %). Most of the die is macro and empty
core: the standard cells cover 5.5 % of it, and the core is twice the area
of the macros with their halos. In run 9, on a die of 125 um without
macros, the router's memory also grew with its progress, from 1.5 GB to
7.9 GB over the first 20 % of the first iteration.

Router memory. The first iteration of detailed routing routes every part of
the die, and later iterations only the parts that still hold violations.
The router cuts the die into tiles of 7 by 7 routing cells (gcells), puts
the tiles into four interleaved sets so that no two neighbours are routed
at the same time, and routes each set in batches of at most 1,024 tiles on
its threads. A routed tile keeps its own design-rule checker, which holds
every shape of the tile and of a 2 um margin around it, and its nets, until
the whole batch has been routed and written back. This was read in the
OpenROAD source of the router (src/drt/src/dr, FlexDR.cpp and FlexDR.h) in
its current form, not in the 26Q2 build that the flow runs. The memory
therefore grows with the tiles routed up to the end of a batch, and its
peak is the largest batch times the memory of one tile. The thread count
does not change it, and neither detailed_route nor the flow
(DETAILED_ROUTE_ARGS) has a setting for the batch size. The gcells are
0.57 um on this platform (220 by 220 on the die of run 10, read from its
global-routing database). The table below applies this reading to runs
8, 9 and 10. The memory of one tile is the growth over the tiles routed,
and the figures of run 10 are those that the router prints.

===== ======== ======== ========== ============== ========================== ========
Run   Unit     Die (um) Tiles      Largest batch  Growth                     Per tile
===== ======== ======== ========== ============== ========================== ========
8     mrx_cp   419.6    106 by 106 1,024 (9.1 %)  2.7 to 15.4 GB by 10 %,    12.4 MB
                                                  then flat
9     mrx_fe   125.0    32 by 32   256 (25 %)     1.5 to 7.9 GB by 20 %      31 MB
10    mrx_fe   125.8    32 by 32   256 (25 %)     1.5 to 8.7 GB by 30 %,     28 MB
                                                  peak of 11.9 GB
===== ======== ======== ========== ============== ========================== ========

Run 8 stopped growing where its first batch ended, as the reading expects.
Run 10 grew by 7.2 GB over its first batch, not at all from 30 to 40 %,
and by about 1 GB over each later set, to a peak of 11.9 GB in the first
iteration. The later growth is probably the wires of the finished sets,
which stay in the design, and freed memory that is not handed back, but it
was not measured apart. Run 10 also showed that the router counts no
violation until a batch has been written back. It reported none at 10 and
20 % and 1,544 at 30 %, so the zero of run 9 at 20 % said nothing about
the routing.

For mrx_cp the reading means that a smaller die does not lower the peak.
Any die wider than 64 tiles (about 255 um) fills batches of 1,024 tiles,
and the macros of mrx_cp keep its core wider than that at any utilization
up to 80 % (a core of about 275 um). Its instances take about 60,500 um2,
53,400 um2 of them in its 16 fakeram7_2048x39 macros. A higher
CORE_UTILIZATION (45 to 50 %, a core of about 350 um) would cut the tiles
by about a third, and the routing time with them, but not the peak of
about 15 GB, which may rise with more cells in each tile. Two changes would
lower the peak, and neither has been tried. The iteration that routes
every tile can be run with smaller tiles through the router's single-step
mode (detailed_route -single_step_dr, then drt::step_dr once for each
iteration of its schedule), which for tiles of 3 gcells about halves the
area that each tile keeps, margin included. Otherwise the unit must be
routed where about 20 GB are free.

Run 9 laid out mrx_fe with the reduced set from its make synth SIZE=reduced
netlist (39,623 cells, no macros) on 617e6fb, a die of 125.0 um by 125.0
um. It passed CTS and global routing, with no setup violation and hold met
(41 more hold buffers), at 38.7 % utilization and 45,769 instances, and its
detailed routing was stopped before it finished, at 20 % of the first
iteration, with no violation so far; the router's memory had grown from 1.5
GB to 7.9 GB over those 20 %, at four threads. Its CTS inserted 6,193 hold
buffers (8.7 % of the area) for 508 endpoints, the worst of them status
outputs (sts_accepted, sts_power) that missed hold by up to 304.9 ps. The
unit's own clock tree is shallow: its flops see 74 to 417 ps of clock
latency, the status registers at the early end, so a path from such a flop
to an output port had to wait for the 450 ps at which the port clock
captures it. The fixed insertion delay of the port clock (section 2.2) fits
a unit whose tree is about that deep, such as mrx_cp, and not a small one;
in the assembled block both ends of such a path hang from the same tree.
The flow now references the port clock to the unit's own tree after CTS
and before hold repair (section 2.2). Its effect on run 10 is given at the
end of this section.

Run 10 laid out mrx_fe again with the reduced set, on e7c240d (which gives
every antenna lane a reset port of its own), with make pnr TOP=mrx_fe
BUILD=large SIZE=reduced and four threads, on a die of 125.8 um by 125.8
um. Its synthesis reported 40,263 cells. CTS found 546 hold-violating
endpoints, the worst again a status output (sts_accepted[50] at -294.9 ps),
and inserted 6,317 hold buffers. Global routing left no overflow (201,386
um of wire on 44,568 nets) and no setup violation, and met hold on
estimated parasitics after 72 more buffers for 68 endpoints, at 38.7 %
utilization and 46,494 instances. The flow up to global routing took 54
minutes at a peak of 1.4 GB. Pin access, which the flow runs in global
routing and again at the start of detailed routing, took 24.7 minutes in
the first and 14.7 in the second on the shared machine. detailed_route has
an option that skips its own pass (-no_pin_access), but whether it then
reuses the access points of global routing has not been checked. The
first iteration of
detailed routing took 29 minutes and left 9,434 violations, most of them
end-of-line keep-out, recheck and spacing markers on M2 and M3, at a peak
of 11.9 GB. Three more iterations took the violations to 1,014, 577, 3 and
then none, and detailed routing took 111 minutes in all at a peak of 15.0
GB (the flow's figure for the step). The whole flow took 171 minutes of
step time, its row is in the layout table above, and its one miss is the
BC hold of an output port.

Port clock from the unit's tree. The port clock of section 2.2 was tried on
run 10 without a new layout, so the layout table keeps the row of run 10.
First, the flow's CTS step alone (do-4_1_cts) was run again on the
placement of run 10 (3_place.odb, e7c240d) with syn/post_cts.tcl. It chose
stage_data_reg[19] as the reference flop, whose clock arrived at 417.9 ps at
WC and 259.6 ps at BC on placement parasitics, against medians of 418.0 and
259.6 ps over 4,316 flops. The table below compares its hold repair with
that of run 10, which timed the ports against the fixed 450 ps on the same
placement and tree.

=============================================== ============== ==============
Hold repair of the CTS step                     Run 10, 450 ps Derived
=============================================== ============== ==============
Endpoints violating hold before repair          546            282
Worst hold slack before repair (ps)             -294.9         -152.9
Total negative hold slack before repair (ps)    -79,009.7      -22,836.4
Hold buffers inserted                           6,317          1,034
Cell area added by the repair                   8.7 %          1.4 %
Worst setup slack after repair, WC (ps)         53.2           255.4
Worst hold slack after repair, WC (ps)          88.1           51.0
Worst setup slack after repair, BC (ps)         343.5          435.3
Worst hold slack after repair, BC (ps)          1.8            0.4
Step time, peak memory                          5.2 min,       6.5 min,
                                                0.77 GB        0.76 GB
=============================================== ============== ==============

Step times are wall-clock on the shared machine, and the new step also
writes its step report a second time, after the repair in its hook. The
slack after repair is from STA of each CTS database on placement parasitics
(for run 10, its 4_cts.odb timed again, below). The worst endpoints left
before repair are register inputs behind the unit gate (head_index_reg,
sts_phase) and status outputs (events, sts_accepted, sts_freq), and they
were not broken down further. The one such path checked after repair
(sts_freq[8] to sts_phase[11]) starts on the ungated clock, which leads the
reference by about 280 ps at WC. Setup gains 202 ps at WC because the worst
setup path, the feed-through from rst_n to gate_en[0], no longer carries
the seven hold buffers that it had in run 10. The constraints written by
the step carry the reference pin on all 1,094 port delays, and they read
back and write out again unchanged, with check_setup reporting nothing.
Global routing, detailed routing and the final STA have not been run after
this CTS step.

Second, run 10's own databases were timed again in OpenROAD, with the port
delays as run 10 wrote them (450 ps) and with the same delays referenced to
stage_data_reg[19]. This is an STA re-timing of run 10, not a layout run:
the CTS database holds the 6,317 hold buffers of run 10's CTS, and the
final one also the 72 of its global routing, so the derived rows show the
margins of run 10's layout under the new constraint, not those of a layout
made with it. The CTS database was timed on placement parasitics, the final
one with its SPEF. The table below gives the worst setup and hold slack at
each corner (latch borrowing excepted, section 2.4), the worst hold slack
of the port paths and the count of endpoints that miss hold at BC. No
endpoint misses setup, or hold at WC, in any row.

=========== ========= ======= ======= ======= ======= ========= ========= =========
Database    Port      WC WNS  WC WHS  BC WNS  BC WHS  Port hold Port hold BC hold
            clock                                     WC        BC        misses
=========== ========= ======= ======= ======= ======= ========= ========= =========
4_cts.odb   450 ps    53.2    88.1    343.5   1.8     205.3     1.8       0
4_cts.odb   derived   53.2    88.1    343.5   35.3    146.4     120.6     0
6_final.odb 450 ps    81.7    80.2    367.0   -38.4   249.5     -38.4     269
6_final.odb derived   81.7    80.2    367.0   29.7    155.4     126.0     0
=========== ========= ======= ======= ======= ======= ========= ========= =========

The 450 ps rows of the final database repeat the layout table's figures of
run 10, and show that its BC hold miss covers 269 endpoints, not only
sts_index[28]. The routed tree is faster than the estimate on placement
parasitics: the median flop clock fell from 418.0 to 377.5 ps at WC and
from 259.6 to 215.4 ps at BC, which widened the gap to the fixed 450 ps
after routing. With the reference pin the port clock moves with the tree,
and sts_index[28] meets hold at BC by 208.5 ps. Setup is set in every row
by the feed-through from rst_n to gate_en[0], whose two ends share the port
clock, and the worst internal paths are the same in all rows (setup 291.8
ps at WC and hold 44.1 ps at BC on the final database). The derived rows
give up input hold margin, because the port clock now arrives at the
reference flop's time. A layout made with the 1,034 buffers of the new
CTS step, instead of run 10's 6,389, should be expected to keep less hold
margin than these rows show, and it has not been made.

4.3 Gate-level check
--------------------

The table below gives both checks of make gls (section 3) on the newest
netlist of each unit, with the commit it was made from. Reset is the reset
check, with the number of control outputs checked, and Top is the
top-level run of end_to_end at 128 points with the netlist in place of the
unit's RTL (every LLR equal to the bit-true model). Time is the wall time
of the whole make gls run and Memory its largest process, both on a
machine shared with other jobs (a load of 13 to 30 on 8 cores).

======== ============= ======= ======= ========== ============== ======= ======
Unit     Set           Commit  Cells   Reset      Top            Time    Memory
                                                                 (min)   (GB)
======== ============= ======= ======= ========== ============== ======= ======
mrx_map  large full    8ae329c 41,836  pass, 52   pass           4       1.0
mrx_cp   large full    8ae329c 34,498  pass, 48   pass           6       0.8
mrx_fe   large full    57c2c7f 62,824  pass, 42   pass           11      1.4
mrx_ctl  large full    8ae329c 68,026  pass, 501  pass           25      1.5
mrx_llr  large full    8ae329c 85,373  pass, 36   pass           19      1.8
mrx_fft  large full    8ae329c 98,781  pass, 35   pass           15      2.1
mrx_ls   large full    8ae329c 129,505 pass, 38   pass           10      2.6
mrx_eq   large full    57c2c7f 244,326 pass, 38   not completed  41      2.6
mrx_tfit large full    5ac4af7 361,305 pass, 39   not run        3       3.7
mrx_sync large full    8ae329c 382,030 pass, 40   not run        1       3.9
mrx_ffit large full    703c001         pass, 41   not run
======== ============= ======= ======= ========== ============== ======= ======

Every reset check passes with no status word left unknown, and every
top-level run that finished passed. The netlists of 57c2c7f and 5ac4af7
were made from the same unit and common RTL as 8ae329c. The mrx_ffit row
is the reset check of the earlier release table, on a netlist that
predates the current RTL of the unit, and its top-level check has not
been run. The top-level run of mrx_eq was stopped after 37 minutes, still
in Verilator's parse of the netlist, when the machine ran short of memory,
so it counts as not completed. Those of mrx_tfit and mrx_sync were not
started. A top-level run of a netlist above about 130,000 cells has not
finished on this machine. mrx_ls and mrx_tfit have changed since these
netlists (the CPE decision of section 10.6.4 of the interface datasheet
and the registered history request), and were not checked again.

Payload is left out of the check because its qualifier says when it is
meaningful. With every output of the netlist checked instead, the payload
of mrx_fe (fe_ant, fe_index, fe_data and fe_running) and cp_fft_desc of
mrx_cp stay unknown after reset while fe_valid and cp_fft_valid are known
and low. fe_running belongs to the valid-only link of the Malambo-RX
Interface Datasheet, section 5.1, so the check treats it as payload of
fe_valid like the other fields of that link.

The name rule leaves out three outputs of mrx_tfit that have no valid of
their own: tfit_ffit_done and tfit_ffit_final are levels and
tfit_ffit_progress is a strobe (Malambo-RX Interface Datasheet, section
10.7.6). They begin with the prefix of tfit_ffit_valid, so the check treats
them as its payload. In a probe outside make gls, which reports every
output at the end of the same bench, all three are known on the 4bc5036
netlist of mrx_tfit. On its 703c001 netlist bits 1 and 11 of tfit_ffit_done
(bit 1 of each slot's count) stayed unknown from the start. Traced back
from the D input of the slot 0 flop, that netlist formed its next value
during reset as q AND NOT q through two cells. That is zero in silicon but
stays unknown in a zero-delay gate simulation that starts from an unknown
state, so the unknown came from the simulation and not from the design (the
slot 1 flop was not traced). Whether it appears depends on how the logic is
mapped, so the check cannot be extended to tfit_ffit_done without that
risk.

Run with GLS_NO_RESET=1 on the mrx_cp synthesis netlist of e7c240d, the
check failed with every control output unknown in all 64 cycles, so it can
fail. The same probe on the mrx_map synthesis netlist of 4bc5036 failed in
all 64 cycles too. The old mrx_ctl bench (syn/mrx_ctl_gls_tb.v) is replaced by the
generic one, which checks the same outputs of mrx_ctl except
s_apb_pslverr, now APB payload beside s_apb_pready.

On the earlier netlists of 4bc5036 and e7c240d, sts_dc of mrx_fe and
eleven status words of mrx_sync (the CP and cross-correlation peaks, metrics and angles, the start
index, the tracking time and symbol) stay unknown until their first event,
because their registers had no reset. The RTL now resets them, and the
unit tests and bound checkers require every status word of both units to
read zero in the first cycle after reset. make synth TOP=mrx_fe BUILD=large
and make gls TOP=mrx_fe BUILD=large with GLS_TOP=0 on 49905d7 pass with all
42 control bits known, and sts_dc is known. They report bits 28 to 30 of
ACCEPTED[2] (sts_accepted) unknown, because that netlist forms their next
value during reset as NOR(NOT q, q), which is zero in silicon (traced from
the D input of the bit 28 flop), as with tfit_ffit_done above. The previous
netlist of 40e5d15 showed the same on bits 27 to 30 and had sts_dc known
too. The same two targets with TOP=mrx_ctl on 3d01b95 pass with all 501
control bits known, with the bridge's four-phase core-in-reset exchange,
whose echo synchronizer has no core reset. With TOP=mrx_sync on 9b8d7a8
they pass with all 40 control bits known and no status word unknown.

The top-level check (section 3) was run on the two netlists in the table
below, each in place of its unit's RTL inside mrx_top of 703c001, with make
gls TOP=mrx_fe BUILD=large SIZE=reduced STAGE=final and make gls TOP=mrx_cp
BUILD=large STAGE=synth, WORK naming the flow directory that holds the
netlist. The mrx_fe netlist is the final one of the layout in section 4.2,
made on e7c240d. rtl/fe has changed since (the resets of the status words
and the power state after reset), and rtl/common has not. The
mrx_cp netlist comes from make synth TOP=mrx_cp BUILD=large on 703c001.
Build is the Verilator build of the model and run the wall-clock time of
end_to_end, both on the shared eight-core machine at a load average of 15
to 25.

====== ======================= ======= ======= ====================== ====== ===== ========== ======
Unit   Netlist                 Commit  mrx_top Cells                  Build  Run   Simulated  Result
====== ======================= ======= ======= ====================== ====== ===== ========== ======
mrx_fe reduced, final          e7c240d small   44,690                 316 s  25 s  94,983 ns  pass
mrx_cp large, synthesis        703c001 large   34,041 and 21 macros   350 s  38 s  138,976 ns pass
====== ======================= ======= ======= ====================== ====== ===== ========== ======

In both runs every LLR was equal to the bit-true model. Reruns on the same
models, with the build reused, took 40 to 103 s of run time as the load
changed. The final mrx_fe
netlist holds its clock tree and hold buffers as cells, and it has no
physical-only cells or supply pins, so the script removed none. An earlier
run on the mrx_cp synthesis netlist of run 8 (ad62c6d), with every signal
public and the model compiled at -Os, took a Verilator build of about two
hours. The script of that time reported it as a pass without reading the
test's results (see the planted faults below), so it is not counted here.

The compile setting was chosen on the mrx_fe run, which passed with each of
the three settings in the table below, run one after another on the same
machine.

======== ====== ======
OPT_FAST Build  Run
======== ====== ======
-Os      828 s  21 s
-O0      164 s  219 s
-O1      316 s  25 s
======== ====== ======

-O1 gives the shortest total and runs nearly as fast as -Os, which matters
for the larger netlists and longer tests.

Because the bit-true chain of end_to_end starts at the FFT window, it is
fed with the samples that leave mrx_fe on the fe link. Every unit after
mrx_fe is therefore compared bit for bit through the LLRs, while the output
of mrx_fe is compared with the test's front-end model within the CORDIC's
2 LSB, with DC removal off, together with its count of sample periods and
the frame start that mrx_sync finds. A netlist fault of mrx_fe that stays
within 2 LSB, or lies in a function that end_to_end leaves off such as DC
removal, does not fail this check.

The faults in the table below are deliberate test bugs. Each was applied
to a copy of a netlist outside the repository and run with make gls, and
each made make gls fail. The faults of the mrx_fe row and the last row fail
a check of the Python testbench, which the script sees only in the results
file. The mrx_fe fault was first run before the script read that file, and
the script then reported a pass although the test had failed. The other
three fail a bound checker, which stops the simulator. Each fault was
caught before the LLR comparison, so none of them shows that comparison
failing on a netlist.

=============== ========================================= ===========================================
Netlist copy    Deliberate test bug                       How end_to_end failed
=============== ========================================= ===========================================
mrx_fe final    output buffer of fe_data[20] replaced by  fe link off the front-end model by 17.20 LSB
                an inverter
mrx_cp          flop of cp_fft_data[5] replaced by an     offer_stable of the mrx_fft checker
synthesis       inverting flop, so its hold path inverts
                too
mrx_cp          cp_fft_data[5] inverted after its flop,   sample_within_peak of the mrx_fft checker
synthesis       hold path unchanged
mrx_cp          cp_fft_data[0] inverted after its flop,   sample_within_peak of the mrx_fft checker
synthesis       hold path unchanged
mrx_cp          I and Q of cp_fft_data swapped between    hard decisions of symbol 1 differ from the
synthesis       the interleaver and the port              sent bits
=============== ========================================= ===========================================

4.4 Whole-block synthesis
-------------------------

make synth TOP=mrx_top was run with the hierarchical flow of section 1 for
both builds. The table below lists every attempt, with the commit it ran
on. Times are wall-clock on a shared eight-core machine, and memory is the
peak resident size of the run.

===== ======= ========================== ======= ======= =====================================
Build Commit  Flow                       Time    Memory  Result
===== ======= ========================== ======= ======= =====================================
small 51d9f8b flattened, speed script    36 min  5.9 GB  stopped by hand in the register
                                                         clean-up after techmap (opt -fast),
                                                         ABC not reached
large 63ce111 hierarchical, area script  102 min 6.8 GB  netlist and database written, STA
                                                         report stopped at its start
large 41cf44e hierarchical, area script  103 min 12.5 GB netlist and STA report written,
                                                         writable-array check failed
small 257a36c hierarchical, area script  65 min  8.6 GB  netlist and STA report written,
                                                         writable-array check passed
large 703c001 hierarchical, area script  152 min 11.7 GB netlist and STA report written,
                                                         writable-array check passed
small 7c0e000 hierarchical, area script  109 min 8.1 GB  netlist and STA report written,
                                                         writable-array check passed
large 28eb54a hierarchical, area script  143 min 6.9 GB  netlist and STA report written,
                                                         writable-array check passed
===== ======= ========================== ======= ======= =====================================

The large run on 28eb54a holds the final reset tree, the gate-hold module
and every registered wake and port of section 4.1 except those merged
after it: the CPE decision bounds of mrx_ls, the registered history
request of mrx_tfit with the one-hot lane selects of the history read of
mrx_ls, and the leading-zero count of mrx_eq_solve. Its memory is the
peak of the Yosys step, with a machine shared by other synthesis and
simulation jobs. It has 2,672,511 standard cells (324,351 um2), 210,228
flops and latches and 222 macros (630,544 um2), and every path meets at
WC before placement: the worst setup slack is +26.6 ps, from a read
pointer of the output FIFO of mrx_llr to m_axis_llr_tdata[31], the worst
internal path +32.2 ps, again from the tracking state of mrx_sync into a
product register of its cross-correlator, the worst latch check +272.1 ps
at the lane gate of mrx_fe, and check_setup reports nothing. The
pclk-to-clk and clk-to-pclk crossings have +1,856.0 ps and +837.4 ps.
The cells per unit were mrx_ffit 858,837, mrx_tfit 438,561, mrx_sync
392,523, mrx_eq 352,054, mrx_ls 147,999, mrx_fft 137,186, mrx_llr 99,954,
mrx_ctl 83,172, mrx_fe 78,608, mrx_map 45,317, mrx_cp 37,111 and the top
and its reset wrappers 1,189.

The two last runs hold the reset tree of section 2.5 and every registered
clock-gate enable but those of the final commit. The large run on 703c001
predates the common gate-hold module, the registered fill flag of
mrx_fifo and the registered wakes of mrx_map and the report DMA (commit
4bc5036), and the small run on 7c0e000 predates the module and the two
wakes. The table below gives their figures as printed by make synth. The
areas are the Liberty areas summed by the report script.

=========================== ========================== ===========================
Figure                      Large, 703c001, 491.52 MHz Small, 7c0e000, 245.76 MHz
=========================== ========================== ===========================
Standard cells              2,615,335                  1,863,704
Standard cell area (um2)    322,542                    231,651
Registers                   206,841 flops and latches  172,777 flops and latches
Macros                      222                        94
Macro area (um2)            630,544                    211,448
Setup slack, WC (ps)        +58.0                      +1,032.9
Internal setup slack (ps)   +58.0                      +2,172.8
Latch setup slack (ps)      +275.3                     +672.1
check_setup report lines    0                          0
=========================== ========================== ===========================

In the large build every path meets at WC before placement. The worst
runs from the tracking state of mrx_sync (u_track/active) through its
buffer tree and the take logic of the cross-correlator into a product
register of its x2 stage (+58.0 ps), the internal path that the unit run
of mrx_sync found at +187.2 ps with no wire load on the tracking flag's
fan-out. The worst port path and the worst latch path are well inside the
period (the latch check is that of the lane gate of mrx_fe, +275.3 ps).
Inside the assembled block the unit links are register to register, so
the port path of the mrx_ffit unit run that misses by 6.8 ps (section 4.1,
tfit_ffit_done with 30 % of the period as input delay) meets here. The
cells per unit were mrx_ffit 783,561, mrx_tfit 436,067, mrx_sync 393,781,
mrx_eq 353,721, mrx_ls 156,322, mrx_fft 136,912, mrx_llr 104,401, mrx_ctl
84,850, mrx_fe 80,867, mrx_map 46,825, mrx_cp 36,151 and the top and its
reset wrappers 1,877.

In the small build every path meets at 245.76 MHz before placement. The
worst path runs from the rst_n port to s_axis_ant_tready[0] (+1,032.9 ps),
the worst internal path is again the cross-correlator of mrx_sync
(+2,172.8 ps), and the lane gate of mrx_fe sets the latch figure. Its
macros per unit are mrx_tfit 24, mrx_map 17, mrx_ffit 13, mrx_cp 11,
mrx_fft 9, mrx_ls 9, mrx_sync 6 and mrx_ctl 5, and its largest units are
mrx_tfit (407,604 cells), mrx_ffit (401,853) and mrx_sync (355,260).

The large run on 41cf44e was the last before the memory and port changes
of this release and the reset tree. It had 2,735,004 standard cells
(333,576 um2), 208,222 registers and 863 macros (753,675 um2), and missed
with -734.3 ps (rst_n port to a read pointer of the ML CPE queue of
mrx_ffit), -382.6 ps internally (the ML filter of mrx_ffit, since
rebuilt) and a total negative slack of -4,630,768 ps. Of the 3,014 failing
endpoints that a report_checks run by hand listed, 3,008 started at the
rst_n port, which then reached 405 loads through one unbuffered net. Its
writable-array check failed on three flop arrays, changed afterwards (the
cross-correlator's tap lines, the slot table of the pilot history and a
delay line of the ML pass).

4.5 Macros per unit
-------------------

The table below gives the macros of each unit in the large build, as
counted in the make synth TOP=mrx_top BUILD=large netlists of section 4.4:
on 41cf44e, before the memory changes of this release, and on 703c001,
the current count, which the run on 28eb54a repeats unit by unit. The last column is the estimate of the Malambo-RX
Architecture, section 5.

======== ========== ========== ============ ==========================================
Unit     41cf44e    703c001    Architecture Arrays
======== ========== ========== ============ ==========================================
mrx_ctl  5          5          none listed  schedule RAM and DMA FIFO
mrx_fe   0          0          none listed
mrx_sync 8          10         8            CP delay lines, one single-port ring per
                                            antenna, CP accumulation 2
mrx_cp   21         21         16           window FIFO 16 fakeram7_2048x39, window
                                            queue
mrx_fft  14         14         18           delay lines and three output slots
mrx_map  72         72         72           data RE buffer 64, tables 4, history slot
                                            counts 4
mrx_ls   512        29         32           pilot history 28 fakeram7_2048x39 in two
                                            banks of 256-bit words, ML CPE sums 1
mrx_tfit 160        32         14           stream banks 8, symbol queue 1, cluster
                                            words 2, weights 8, noise scales 2, partial
                                            noise sums 8, weight cache 3
mrx_ffit 69         37         32           ML RAM 32 fakeram7_2048x39, weights 1,
                                            masks 4
mrx_eq   0          0          none listed
mrx_llr  2          2          none listed
Total    863        222        about 190    limit 250
======== ========== ========== ============ ==========================================

The large build keeps within the limit of 250. Three arrays still depart
from the rule of the Architecture, section 5, or from its estimate. The
partial noise sums of mrx_tfit (512 words of 81 bits, 41 kbit) stay on a
1R1W register file, because each cluster reads and writes its word within
a few cycles of the next cluster's read and a single-port form was not
designed. Its weights take eight fakeram7_2048x39 with 24-bit words in
39-bit tiles, where four terms per word would need five. The mrx_cp count
exceeds the estimate by its window queue's five register-file macros, and
the mrx_sync count by the two register files of the CP accumulation.

4.6 Proofs
----------

make formal runs every SymbiYosys proof of dv/formal, and make ci runs the
same set through make formal-ci and FORMAL_CI. Each proof works on one
block at small sizes, with its neighbours replaced by assumptions, and
passes only when its status file reads PASS. An undecided, timed-out or
crashed proof fails the target. Every proved property is also a concurrent
assertion of a bound checker of dv/sva that the Verilator tests run.

The table below lists the proofs. The processor time is user plus system
time of scripts/formal.sh, the script behind make formal and make
formal-ci, run on one proof at a time at nice 5 on an 8-core machine
shared with other jobs, Yosys preparation included.

======================= ===================================== =========== ============ =========
Proof                   Property                              Depth       Engine       Time (s)
======================= ===================================== =========== ============ =========
mrx_fifo_once           a chosen word of mrx_fifo leaves      unbounded   abc pdr      4
                        once, in order, with its data, and
                        the occupancy equals the count
mrx_fe_axis             tready rule of each antenna input, a  unbounded   smtbmc yices 10
                        tracked sample leaves its lane once   (6-step
                        and in order, and both clock gates    induction)
                        are enabled on every move and flush
mrx_fe_axis_cover       a full lane, and the tracked sample   40          btor btormc  22
                        leaving a full lane
mrx_cp_window_once      a tracked sample and its twin reach   27          abc bmc3     401
                        the FFT link once each, at antenna
                        and position, or leave in a marker,
                        no other beat carries the one-bit
                        payload, and streams are contiguous
                        with a held sof beat stable
mrx_cp_window_bmc       the same with the full 32-bit         24          abc bmc3     148
                        payload compared
mrx_cp_window_cover     the cases of the cover table below    27          btor btormc  18
mrx_fft_slots_ownership no write to a slot that mrx_map owns, unbounded   smtbmc yices 12
                        no read of a slot that the FFT owns,  (8-step
                        every write in the slot claimed at    induction)
                        acceptance, at the RAM pins
mrx_fft_slots_order     admitted entries are taken once each, unbounded   smtbmc yices 4
                        in admission order                    (8-step
                                                              induction)
mrx_fft_slots_bound     a waiting window is accepted within   unbounded   smtbmc yices 6
                        two cycles of its slot's release      (8-step
                                                              induction)
mrx_fft_slots_cover     the cases of the cover table below    28          btor btormc  6
mrx_ffit_ml_banks_bmc   an ML bank is written only while      32          abc bmc3     99
                        owned, and never while a data symbol
                        of its burst may read it
mrx_ffit_ml_banks_cover the case of the cover table below     32          btor btormc  61
======================= ===================================== =========== ============ =========

Run one at a time, the twelve proofs took 791 s of processor time
together. make formal-ci with FORMAL_JOBS=2 at nice 5 passed all twelve in
475 s of wall time and 839 s of processor time on the same machine, under
a load average of about 9. The fe proof and the FFT slot proofs close by
k-induction because their harnesses also prove invariants that place every
held sample, or tie the slot pointers, owner masks, queued entries and
windows in the pipeline to reference counts. The window FIFO harness keeps
its induction invariants (define PROOF_INVARIANTS), but a 2-step induction
run with them still started from unreachable states of the window queue
and its fetch pipeline, so the window FIFO checks are bounded. The ML bank
check is bounded too, because an 8-step induction run of it failed from an
unreachable state in which a bank is written while data symbols read it.

Each bounded depth is chosen so that a cover of the same harness reaches,
within it, the whole of the behaviour that the property is about at the
proof's sizes. The covers of the fe and FFT slot harnesses show that the
unbounded proofs reach a full lane, slot reuse and early admission. The
table below gives the covers and the step at which btormc reached each.

============================ ===================================================== =====
Proofs                       Case reached by the cover                             Step
============================ ===================================================== =====
mrx_fe_axis                  full lane, and the tracked sample leaving it          20
mrx_cp_window_once, bmc      tracked sample on the link                            17
                             its symbol leaves as a marker                         20
                             next symbol accepted after the sample was seen        22
                             twin at position 0 of the next window                 23
                             whole 4-sample window of both lanes on the link       26
mrx_fft_slots_ownership,     frame admitted into a slot that mrx_map still reads   18
order, bound                 fourth frame writes its last bin into a reused slot   27
mrx_ffit_ml_banks_bmc        bank claimed, released and claimed again              15
============================ ===================================================== =====

The window FIFO harness runs two lanes at N_max = 16 with windows of 4 and
8 samples. Depth 27 holds the smallest window of both lanes from its first
beat to its last beat on the link, with its interleave, the sample that it
shares with the next window and the start of the next symbol. The full
payload costs more solver time per step, so its comparison of the data
stops at 24, which still holds the tracked sample, its twin and the next
symbol, but not the end of the second lane's window. The ML harness holds
a whole ownership of a bank and the claim that follows it within 32
cycles. The FFT slot harness runs three slots of four words with a write
latency of six cycles.

The bounded checks leave the following uncovered.

* No window of 8 samples ends on the link within 27 cycles, and a second
  whole window of both lanes, which reuses the lane buffers and the link,
  needs 36. With abc bmc3 the one-bit check took about twice as long for
  each step past step 20, so a depth of 36 does not fit the CI time.
* The full data word is compared to depth 24 only, and beyond it the
  one-bit payload stands for it, which holds because the lanes and the
  interleaver never branch on sample data.
* A read of an ML bank by data symbols may lie past depth 32. The bound
  checker asserts the read rule in every simulation.

5 Known limitations
===================

The items below were not run or did not pass.

* mrx_top has no make pnr figure. The whole-block synthesis (section 4.4)
  ran on 703c001 (large) and 7c0e000 (small), before the common gate-hold
  module, the registered fill flag of mrx_fifo and the registered wakes of
  the final RTL (4bc5036).
* The small build was synthesized as a whole block, and as a unit only
  for mrx_cp, as part of the layout runs in section 4.2, and for mrx_ctl
  (section 4.1).
* With the port budgets of section 2.2, three unit runs miss at
  491.52 MHz (section 4.1). mrx_fe misses by 60.6 ps from a lane FIFO's
  write pointer to s_axis_ant_tready, mrx_eq by 315.8 ps on a feed-through
  from ffit_eq_sos to eq_ffit_ready and by up to 49.8 ps on its eq_llr
  outputs behind the read pointer of its output FIFO. mrx_ffit misses by 300.3 ps at ffit_tfit_ready and by
  173.3 ps from the tfit_ffit_done port to the valid flag of the ML CPE
  queue, and its RTL has changed since without a new run. Each needs an
  RTL fix.
* mrx_cp meets by only 9.8 ps, mrx_fft by 18.0 ps and mrx_sync by 57.0 ps
  (section 4.1). The margins are taken before placement with an ideal
  clock, and the layout can still lose them.
* The rows of mrx_map, mrx_ls and mrx_tfit in section 4.1, the whole-block
  runs of section 4.4 and every layout run of section 4.2 predate the port
  budgets of section 2.2 and the pclk of section 2.1, and have not been
  rerun with them.
* The port budgets leave no margin for skew between the clock trees of two
  units, for setup or for hold (section 2.2), and the assembled block's
  tree has not been built.
* make pnr has reached the end of the flow on one unit only, mrx_fe with
  the reduced set (section 4.2, run 10 on e7c240d), and no unit passes
  sign-off. Run 10 routed every net with no router violation and met setup
  at both corners and hold at WC, but missed hold at BC by 38.4 ps on the
  output port sts_index[28].
* The port clock derived from the unit's own tree (section 2.2) has not
  been through a whole layout. Its figures in section 4.2 come from the CTS
  step alone on the placement of run 10 and from STA of run 10's databases,
  and global routing, detailed routing and the final STA have not run with
  it.
* Hold is not checked at synthesis, because clocks are ideal there.
* STA bounds the data paths of the clk to pclk crossing (section 2.3), but
  no CDC tool is run on it.
* make gls ran its reset check on the synthesis netlist of every unit
  (section 4.3, the commits of section 4.1), and its top-level test on the
  final netlist of run 10 (mrx_fe, reduced) and the synthesis netlist of
  mrx_cp on 703c001 only. The netlists of the other units have not been
  run inside mrx_top, and no laid-out netlist of another unit exists.
* Detailed routing needs more memory than one run can have beside other
  jobs. mrx_cp passed 14 GB within the first iteration, and mrx_fe reduced
  peaked at 15.0 GB (section 4.2).
