# ============================================================================
# constraint.sdc : clocks and port budgets for every Malambo-RX top
# ============================================================================

current_design $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Budgets (ps, or share of the clock period)
# ----------------------------------------------------------------------------
set clk_period       $::env(MRX_CLK_PERIOD)
set pclk_period      10000
set data_max_share   0.30
set data_min_share   0.05
set output_min_share 0.00
set reset_max_share  0.40
set reset_min_share  0.05
set driving_cell     BUFx2_ASAP7_75t_R
set output_load      3.9

# Clock-tree insertion delay of the neighbouring units that drive and
# receive the data ports
set insertion_delay  450

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# Data ports are timed against a virtual copy of clk that carries the
# insertion delay of the neighbouring units. Referenced to the ideal edge,
# every input flop needed hundreds of picoseconds of hold buffers that the
# assembled block does not need. One value serves launch and capture, since
# an early and a late value on the same clock add their difference as skew
# to every feed-through and output hold check.
create_clock -name clk_port -period $clk_period
set_clock_latency -source $insertion_delay [get_clocks clk_port]

# After clock-tree synthesis syn/post_cts.tcl moves every delay on clk_port
# to clk, referenced to the clock pin of a flop with the median arrival, so
# the port clock then follows the unit's own tree at each corner.

# While clk is ideal (synthesis and placement) it carries the same delay as
# network latency, so the ports are not charged for a tree that is not built
# yet. Clock-tree synthesis propagates clk and drops this value.
set_clock_latency $insertion_delay [get_clocks clk]

set pclk_port [get_ports -quiet pclk]
if { [llength $pclk_port] > 0 } {
  create_clock -name pclk -period $pclk_period $pclk_port

  # The APB bridge crosses every control bit through mrx_sync2, and its
  # address and data words are held stable for the whole four-phase
  # handshake, so no path between clk and pclk is timed.
  set_clock_groups -asynchronous -group [get_clocks {clk clk_port}] -group [get_clocks pclk]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set clock_ports  [get_ports -quiet {clk pclk}]
set reset_ports  [get_ports -quiet {rst_n presetn}]
set apb_ports    [get_ports -quiet {s_apb_* presetn}]

proc port_names { ports } {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

set skip_names [port_names [concat $clock_ports $reset_ports]]
set apb_names  [port_names $apb_ports]

set clk_data_inputs  {}
set pclk_data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if { [lsearch -exact $skip_names $name] >= 0 } {
    continue
  }
  if { [lsearch -exact $apb_names $name] >= 0 } {
    lappend pclk_data_inputs $port
  } else {
    lappend clk_data_inputs $port
  }
}

set clk_outputs  {}
set pclk_outputs {}
foreach port [all_outputs] {
  if { [lsearch -exact $apb_names [get_full_name $port]] >= 0 } {
    lappend pclk_outputs $port
  } else {
    lappend clk_outputs $port
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
proc budget_inputs { ports clock period max_share min_share } {
  if { [llength $ports] == 0 } {
    return
  }
  set_input_delay -max [expr { $period * $max_share }] -clock $clock $ports
  set_input_delay -min [expr { $period * $min_share }] -clock $clock $ports
}

# The receiving unit's input budget already holds its own hold share, so an
# output's minimum delay is zero and is not counted twice.
proc budget_outputs { ports clock period max_share min_share } {
  if { [llength $ports] == 0 } {
    return
  }
  set_output_delay -max [expr { $period * $max_share }] -clock $clock $ports
  set_output_delay -min [expr { -$period * $min_share }] -clock $clock $ports
}

budget_inputs  $clk_data_inputs  clk_port $clk_period  $data_max_share  $data_min_share
budget_outputs $clk_outputs      clk_port $clk_period  $data_max_share  $output_min_share
budget_inputs  $pclk_data_inputs pclk $pclk_period $data_max_share  $data_min_share
budget_outputs $pclk_outputs     pclk $pclk_period $data_max_share  $output_min_share

# Resets are synchronous, so they are timed as data with a larger outside share
budget_inputs  [get_ports -quiet rst_n]   clk_port $clk_period  $reset_max_share $reset_min_share
budget_inputs  [get_ports -quiet presetn] pclk $pclk_period $reset_max_share $reset_min_share

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell $driving_cell [concat $clk_data_inputs $pclk_data_inputs $reset_ports]
set_load $output_load [all_outputs]
