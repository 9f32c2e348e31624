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
The top is chosen by DESIGN_NAME and the build by BUILD (large or small). The
file list and top parameters come from the same .f lists as lint, through
scripts/design_files.sh. The define MRX_SRAM_MACROS selects the synthesis
view of mrx_ram_sp and mrx_ram_1r1w, which tiles every writable array over
4,096 bits from the platform macros named by MRX_MACROS in syn/config.mk.
The simulation models of these macros are in syn/macros.

The table below lists the flow settings that differ from the platform
defaults.

===================== ===================== ==========================================
Setting               Value                 Reason
===================== ===================== ==========================================
SYNTH_HDL_FRONTEND    slang                 same parser as lint
SYNTH_ARGS            -noabc                mapping is left to the flow's own
                                            timing-driven ABC script
SYNTH_HIERARCHICAL    1                     modules above 1,000 NAND2
                                            equivalents keep their hierarchy,
                                            so clean-up and ABC see one module
                                            at a time
ABC_AREA              1 (mrx_top only)      the speed script spends about 20
                                            minutes of ABC on mrx_eq alone
ADDER_MAP_FILE        empty                 adders keep the Kogge-Stone carry map
                                            instead of chains of full-adder cells
SYNTH_MEMORY_MAX_BITS 32768                 constant tables are inferred as ROMs
                                            and become logic
CORNERS               WC BC                 WC is SS at 0.63 V and 100 C, BC is FF
                                            at 0.77 V and 25 C
CORNER                WC                    timing-driven steps use the slow corner
CORE_UTILIZATION      35 %
PLACE_DENSITY         0.60
MACRO_PLACE_HALO      4 um by 4 um          a 2 um halo left pockets beside the
                                            macros that hold repair could not use
GDS_ALLOW_EMPTY       fake.*                the fakeram macros have no layout
===================== ===================== ==========================================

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
pclk   pclk   10000 ps (100 MHz)     10000 ps (100 MHz)     APB side of bridge
====== ====== ====================== ====================== ===================

The clk periods are the specified frequencies rounded down to a whole
picosecond. pclk is declared only on tops that have the port (mrx_ctl and
mrx_top).

2.2 Port budgets
----------------

Every port other than a clock has a maximum and a minimum delay. The APB
ports (s_apb_*) and presetn belong to pclk. Every other port is timed
against clk_port, a virtual copy of clk whose source latency of 450 ps
stands for the clock-tree insertion delay of the neighbouring units that
drive and receive these ports. Referenced to the ideal edge of clk, every
input flop needed hundreds of picoseconds of hold buffers that the assembled
block does not need. One latency value serves launch and capture, because
an early and a late value on the same clock add their difference as skew to
every feed-through and output hold check. The table below gives the budgets
as a share of the clock period.

=================== ============= ============= ==============================
Port group          Max delay     Min delay     Note
=================== ============= ============= ==============================
Data inputs         30 %          5 %
Data outputs        30 %          0 %           the receiving input's budget
                                                holds its own hold share
rst_n, presetn      40 %          5 %           timed as data
=================== ============= ============= ==============================

Every input is driven by BUFx2_ASAP7_75t_R, and every output carries 3.9 fF
(about four buffer inputs). Because unit budgets are applied to every port
of a unit top, a unit run also times its links to neighbouring units, which
are flop-to-flop paths once the block is assembled. While clk is ideal
(synthesis and placement) it carries the same 450 ps as network latency, so
the port paths are timed as they will be once the tree is built, and
clock-tree synthesis replaces that value with the propagated tree.

2.3 Timing exceptions
---------------------

The constraint file contains one exception, listed in the table below.

=========================================== ===================================
Exception                                   Reason
=========================================== ===================================
set_clock_groups -asynchronous clk and pclk the APB bridge crosses each control
                                            bit through mrx_sync2, and its
                                            address and data words are held
                                            stable for the whole four-phase
                                            handshake
=========================================== ===================================

Note that STA does not check the crossing itself. Its safety rests on the
handshake described in the Malambo-RX Interface Datasheet, section 2.1
(APB bridge).

2.4 Clock gates
---------------

Each mrx_clock_gate is mapped to a negative-level latch (DLLx1_ASAP7_75t_R)
and an AND2 cell, and the gated clock is propagated through the AND2 by STA.
A latch that borrows time reports exactly zero slack. The reports therefore
list the worst latch check on a line of its own and give the worst other
check (flop, output and clock-gating checks) as the setup slack.

3 Running the flow
==================

Each target works in build/flow/<top>_<build>, with TOP and BUILD as make
variables. The table below lists the targets.

========== ==================== ==============================================
Target     Script               Result
========== ==================== ==============================================
make synth scripts/synth.sh     synthesis and STA of the netlist at WC, with
                                cells, area, registers, macros, the cells
                                and macros of each instance under the top
                                and the worst setup path
make pnr   scripts/pnr.sh       the whole flow to the final layout, then STA
                                with OpenRCX parasitics at WC and BC, routed
                                nets and router DRC count
make gls   scripts/gls.sh       Icarus simulation of the netlist from unknown
                                state through reset
========== ==================== ==============================================

make pnr fails unless every net is routed, the router leaves no DRC
violation, check_setup finds no unclocked or unconstrained point and no
setup or hold slack is negative at either corner. make gls
uses the ASAP7 RVT cell models and empty.v of the platform, the macro models
of syn/macros and a testbench syn/<top>_gls_tb.v. It holds every input idle,
asserts both resets for 16 pclk cycles and fails if any control output, or
any configuration word, is unknown in the 64 clk cycles after reset. Only
mrx_ctl has such a testbench so far.

The synthesis figures are taken before placement, with ideal clocks and no
wire load. They show where the logic depth lies and not the final timing.

4 Results
=========

4.1 Unit synthesis
------------------

The unit tops that existed and passed lint were synthesized for the large
build. The table below gives the figures printed by make synth TOP=<unit>
BUILD=large at the WC corner. Setup slack is the worst of every check
other than latch borrowing, and internal slack is the worst
register-to-register path. Flops counts every sequential cell, the
clock-gate latches included.

======== ======== ========= ====== ========== ======== ========= ========
Unit     Cells    Cell area Flops  Macros     Macro    Setup     Internal
                  (um2)                       area     slack     slack
                                              (um2)    (ps)      (ps)
======== ======== ========= ====== ========== ======== ========= ========
mrx_ctl  75859    9313      8129   5          1545     79.1      501.2
mrx_fft  83000    12175     12732  31         23028    142.4     465.3
mrx_cp   30862    4311      5595   21         55596    290.0     968.7
mrx_fe   58212    7604      n/a    0          0        105.0     374.8
mrx_eq   240948   32302     20966  0          0        176.5     250.9
mrx_map  49847    6202      5490   68         230315   -517.6    -517.6
mrx_ls   88887    9948      5740   512        143819   -5703.4   -5703.4
mrx_tfit 266306   34381     27530  160        69933    -675.8    -190.3
mrx_llr  87241    11859     12299  2          562      274.8     701.1
======== ======== ========= ====== ========== ======== ========= ========

Every clock-gate latch in these units reports zero slack, which means it
borrows time within its limit. mrx_ctl, mrx_ls and mrx_tfit contain no
latch. The table below names the worst path behind each slack figure.

======== ======== ==================================== ==========================================================
Unit     Slack    Startpoint                           Endpoint
======== ======== ==================================== ==========================================================
mrx_ctl  setup    eq_llr_marker (port)                 u_dma.u_regs.drops_reg[31]
mrx_ctl  internal u_power.u_antsel.snap_shift_reg[0]   u_power.u_antsel.eff_reg[3][26]
mrx_fft  setup    cp_fft_desc[17] (port)               fft_cp_ready (port)
mrx_fft  internal g_stage[6].g_twiddle.u_twiddle       g_stage[6].g_twiddle.u_twiddle.rr_high_reg[28]
                  .operand_re_reg[3]
mrx_cp   setup    rst_n (port)                         gate_en[1] (port)
mrx_cp   internal g_lane[2].u_lane.free_ptr_reg[2]     g_lane[2].u_lane.u_ram.g_macro.u_macro.g_rows[0]
                                                       .g_cols[0].g_deep.u_tile/addr_in[1]
mrx_fe   setup    cfg[32] (port)                       freq_reg[31]
mrx_fe   internal g_lane[0].u_lane.dc_shift_reg[1]     g_lane[0].u_lane.dc_acc_q_reg[31]
mrx_eq   setup    rst_n (port)                         gate_en (port)
mrx_eq   internal u_gram/phase_reg                     u_gram/g_two_layers.g_minor[1].q_iq_r2[31]
mrx_map  setup    _87503_ (flop)                       u_rebuf.g_ant[0].u_ram.g_macro.u_macro.g_rows[0]
                                                       .g_cols[0].g_deep.u_tile/addr_in[10]
mrx_ls   setup    _165067_ (flop)                      u_hist.g_bank[2].u_ram.g_macro.u_macro.g_rows[0]
                                                       .g_cols[0].u_tile/raddr_in[6]
mrx_tfit setup    ffit_tfit_rd_addr[0] (port)          g_stream[0].u_stream_ram.g_macro.u_macro.g_rows[0]
                                                       .g_cols[0].u_tile/raddr_in[0]
mrx_tfit internal u_datapath.valid_d2_reg[1]            u_datapath.snap_sum[6][393]
mrx_llr  setup    rst_n (port)                         gate_en (port)
mrx_llr  internal u_demap.scale_reg[0][112]            u_demap.low_r8[1][26]
======== ======== ==================================== ==========================================================

Every unit above except mrx_map, mrx_ls and mrx_tfit has
positive slack at 491.52 MHz before placement. The mrx_eq row is from
make synth TOP=mrx_eq BUILD=large on commit cde2f2a, the first unit run
with hierarchical synthesis, after its sums were split so that no stage
adds more than two 32-bit operands. The run took 24 minutes with a peak of
1.4 GB, and 20 of those minutes were spent in ABC (11.5 for mrx_eq_gram and
5 for mrx_eq_norm). A flattened run of the unit had been stopped after 50
minutes. Flattened, the whole unit of about 240,000 cells goes to ABC as
one netlist, and ABC's run time grows faster than the netlist does. That
run was not repeated, so this cause is inferred and not measured. The
worst internal path starts at the phase register of mrx_eq_gram, which
spends 300 ps in its buffer tree before the operand multiplexer of a
minor product. The mrx_fe row is from
make synth TOP=mrx_fe BUILD=large after its DC control word was
registered in the lane, under the port clock of section 2.2, so the cell
count includes that change and the flop count was not recorded. It had
missed by 49.4 ps on the path from that word into the DC accumulator. The
smallest other margins are the combinational rst_n to gate_en path of
mrx_eq (176.5 ps) and a combinational path from the
cp_fft_desc input to the fft_cp_ready output of mrx_fft (142.4 ps), which
spends 60 % of the period in port budgets. The rst_n to gate_en paths of
mrx_cp and mrx_llr are also combinational from input to output, because
each exported gate enable includes !rst_n.

mrx_tfit has the only failing register-to-register paths. The residual
noise stage, which missed by 358.4 ps, was split (a registered reciprocal
lookup and four partial products over two adder stages) and now has
279.8 ps of slack. The worst path is now in the stream sums of the time-fit
datapath, from valid_d2_reg into snap_sum, at -190.3 ps, and three residual
paths still miss by 86.6 to 142.5 ps (the 54-bit residual subtract and the
sum shifts). All mrx_tfit figures are from make synth TOP=mrx_tfit
BUILD=large after that change.

The mrx_map and mrx_ls figures, and the port figure of mrx_tfit, are
dominated by wiring, not logic. In each, a RAM address reaches many macro
pins through one unbuffered gate or port, which STA charges with its full
load before placement buffers the net.
In mrx_map the net has 64 loads and costs 2.07 ns after logic that
arrives at 435.1 ps. In mrx_ls it has 128 loads and costs 4.2 ns after
logic that arrives at 930.5 ps. In mrx_tfit the ffit_tfit_rd_addr input
drives 128 macro pins directly and costs 2.05 ns.

The macro counts of mrx_map and mrx_ls are large. The history RAM of mrx_ls
holds 65,536 words of 32 bits in 512 fakeregfile_128x64 macros, each half
used because the tiles are 64 bits wide, and mrx_map uses 68
fakeram7_2048x39 macros. In both units the macros take 14 times or more
the area of the standard cells, so the size and tiling of these RAMs need
a second look.

The mrx_fft figures come from the same flow steps and report script run by
hand before scripts/synth.sh was complete. The mrx_ctl row is from make
synth TOP=mrx_ctl BUILD=large with the report DMA and the power manager in
place, under the port clock of section 2.2. It passes the writable-array
check. Before the cfg bank was cut to the defined bits and the schedule
moved into a RAM of two fakeram7_256x32 macros, the unit had 109,088 cells
and 19,839 flops. Of its 8,129 flops, 3,444 are in the report DMA. A run
before the ideal clk carried the port latency showed -298.9 ps from the
rst_n port, an artefact of that constraint. mrx_tfit, after its
interpolation factor path was pipelined, its 37- and 44-bit window sums
were split into adds of at most 32 bits and its table RAMs took registered
inputs, gives 325,370 cells, 160 macros, +25.8 ps internal slack and
-675.8 ps from the ffit_tfit_rd_addr port to its stream RAM (make synth
TOP=mrx_tfit BUILD=large on the commit before its stream RAM took
registered inputs as well). Before these changes it gave -50.2 ps internal
and -1576 ps at that port. The table row above still holds the earliest
run, as do the rows of every other unit except mrx_eq.

4.2 Layout
----------

No layout has completed. make pnr TOP=mrx_cp BUILD=small was run six
times to prove the flow on a unit with macros. The table below gives how far
each run went. The first two runs predate the port clock of section 2.2.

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
===== ============================== ============== =============================================

Run 6 passed clock-tree synthesis with 1,247 hold buffers and global
routing with 1,437 more, with no setup violation at WC after either step.
Its hold repairs sit mainly on macro data inputs, whose clock pins see a
longer insertion delay than the flops that drive them. Run 6 is the best
result so far, and its settings (MACRO_PLACE_HALO = 4 4, CORE_UTILIZATION =
35) are now the defaults of config.mk.

4.3 Gate-level check
--------------------

The table below gives the result of make gls TOP=mrx_ctl BUILD=large on
the synthesized netlist of the large build.

======== ========= ====================================================
Unit     Netlist   Result
======== ========= ====================================================
mrx_ctl  synthesis pass, every control output and configuration word
                   known in the 64 clk cycles after reset
======== ========= ====================================================

The same testbench with rst_n never asserted was run once on this netlist
as a probe, and it failed on unknown outputs, so the check can fail.

4.4 Whole-block synthesis
-------------------------

make synth TOP=mrx_top was run for the first time. The table below lists
every attempt, with the commit it ran on. Times are wall-clock on a shared eight-core machine, and memory is the
peak resident size of the run.

===== ======= ========================== ======= ====== =====================================
Build Commit  Flow                       Time    Memory Result
===== ======= ========================== ======= ====== =====================================
small 51d9f8b flattened, speed script    36 min  5.9 GB stopped by hand in the register
                                                        clean-up after techmap (opt -fast),
                                                        ABC not reached
large 63ce111 hierarchical, area script  102 min 6.8 GB netlist and database written, STA
                                                        report stopped at its start
===== ======= ========================== ======= ====== =====================================

The flattened small run spent its last 18 minutes in one opt -fast pass
over the gate-level netlist. Each of its rounds took about two minutes and
removed registers, and after ten rounds it was still removing them. Bits
that become constant only at gate level move one pipeline level per round,
which would explain the count, but the removed registers were not listed.
The hierarchical flow of section 1 keeps each module apart, but opt -fast
still sweeps the whole design in every round, so the same clean-up took
30 minutes of the large run as well, in 14 rounds. ABC then mapped 261
modules in 40 minutes, mrx_eq_gram in about two minutes against 11.5
minutes with the speed script in the unit run of section 4.1, and
mrx_sync_xc in less than six minutes.

The table below gives the Yosys statistics of the large netlist. The
cell count leaves out the macros, and the areas are Yosys's sums of the
Liberty areas.

=========================== ==========
Figure                      Large
=========================== ==========
Standard cells              2,679,708
Registers                   190,612 flops and 20 clock-gate latches
Macros                      1,286
Total area (um2)            1,007,285
Macro area (um2)            about 683,000
=========================== ==========

The STA report of make synth was first stopped at 4 GB by a memory guard
of the run that counted the threads of OpenROAD as separate processes. The
report alone was then rerun on the same database and stopped by hand
after six minutes at 12.1 GB resident, before it printed anything, so the
large netlist has no slack figure. The small build was not run with the
hierarchical flow.

4.5 Macros per unit
-------------------

The table below gives the macros of each unit in the large build. The
make synth column is counted in the make synth TOP=mrx_top BUILD=large
netlist of section 4.4, whose RAM wrappers still tiled from
fakeram7_2048x39, fakeram7_256x32 and fakeregfile_128x64 only. The next
column is the count of this commit, whose wrappers add the wide
single-port tiles (fakeram7_256x256 and fakeram7_64x256) and take the
fewest macros (doc/interface/common.rst, section 11.1). It was counted by
flattening each unit with Yosys and MRX_SRAM_MACROS defined, a command run
by hand and not a make target, except the mrx_tfit figure, which is from
make synth TOP=mrx_tfit BUILD=large. The last column is the estimate of the
Malambo-RX Architecture, section 5.

======== ========== =========== ============ ====================================
Unit     make synth This commit Architecture Note
======== ========== =========== ============ ====================================
mrx_ctl  5          5           none listed  schedule RAM and DMA FIFO
mrx_fe   0          0           none listed
mrx_sync 160        8           8            CP delay lines, one single-port ring
                                             per antenna
mrx_cp   21         21          16           window FIFO 16 fakeram7_2048x39
mrx_fft  33         14          18
mrx_map  68         68          72           not recounted after the data RE
                                             buffer moved to the new wrappers
mrx_ls   512        512         32           history still in four 1R1W banks
mrx_tfit 160        160         14
mrx_ffit 325        69          32
mrx_eq   0          0           none listed
mrx_llr  2          2           none listed
Total    1,286      859         about 190    limit 250
======== ========== =========== ============ ====================================

The pilot history of mrx_ls is still built from 1R1W register files,
against the rule of section 5 that only arrays of 16 kbit or less may use
them. mrx_tfit reads it on every cycle of a fit, so a single-port history
needs a schedule that fits the writes of mrx_ls between those reads, and
that has not been designed. mrx_tfit's 160 macros are its stream buffer
and weight tables, also still on 1R1W register files.

5 Known limitations
===================

The items below were not run or did not pass.

* mrx_top has no make pnr figure, and make synth finished its netlist for
  the large build only (section 4.4), without a slack figure. The small
  build was not
  run with the hierarchical flow, and its flattened run stalled in the
  register clean-up after techmap.
* No unit was synthesized for the small build, except mrx_cp as part of
  the layout runs in section 4.2.
* mrx_sync and mrx_ffit have no unit synthesis figure. The last make synth
  run of mrx_sync, flattened, was stopped in ABC after 31 minutes, and it
  was not rerun alone with the hierarchical flow. Its cross-correlator
  holds 774 of its 824 multiply-accumulate cells at word level, and in the
  whole-block run of section 4.4 ABC mapped it in less than six minutes
  with the area script.
* Unit rows other than mrx_eq come from flattened runs, so their cell
  counts and slacks are not exactly comparable with the hierarchical runs.
* make pnr has not passed on any top, so no figure for routed nets, router
  DRC or post-route slack exists (section 4.2).
* Hold is not checked at synthesis, because clocks are ideal there.
* The clk to pclk crossing is excluded from STA by the clock groups, and no
  CDC tool is run on it.
* make gls has a testbench for mrx_ctl only, and it was run on the
  synthesized netlist only. The top-level test of the synthesized netlist
  that a release needs has not been run.
