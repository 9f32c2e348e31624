# ============================================================================
# constraint.sdc : clocks and port budgets for every Malambo-RX top
# ============================================================================

current_design $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Budgets (ps, or share of the clock period)
# ----------------------------------------------------------------------------
set clk_period        $::env(MRX_CLK_PERIOD)
set pclk_period       [expr { $clk_period / 2.0 }]
set input_max_share   0.30
set output_max_share  0.75
set reset_max_share   0.05
set gate_output_share 0.15
set gate_input_share  0.90
set hold_share        0.00
set driving_cell      BUFx2_ASAP7_75t_R
set output_load       3.9

# A unit link is one output and one input. The output keeps 25 % of the
# period and the input 70 %, so two units that meet their own budgets leave
# 5 % for the wire between their ports. An output promises to hold its value
# for exactly the time that every input assumes, and that time is zero, so
# each unit meets hold on its own ports against the clock edge.

# A unit's gate_en is formed from its input valids through one wide OR and
# is registered at the gate_en input of mrx_ctl, so that link spans three
# units. mrx_ctl keeps 10 % of the period, and the unit's gate_en must leave
# by 85 %, which still leaves 5 % on each of the two wires.

# The rst_n of a unit and the lane_rst_n of mrx_fe and mrx_cp are leaf
# flops of the reset tree, and a quiet reset is the reset port through one
# AND gate, so little of the period lies outside.
# Their feed-through to gate enables and masked outputs keeps 20 % of it.

# pclk is timed at the fastest rate that the Malambo-RX Interface Datasheet
# (section 2.3) allows, twice the rate of clk

# Clock-tree insertion delay of the neighbouring units that drive and
# receive the data ports
set insertion_delay   450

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

  # Crossing between clk and pclk. The request payload is launched no later
  # than the request and captured two clk edges after the first edge at which
  # the request synchronizer can see the request, and the response is
  # captured two pclk edges after the acknowledge can be seen. Each path is
  # therefore bounded by one period of the capturing clock, without clock
  # latency. The synchronizer inputs take the same bound, which also limits
  # the skew between a request and its payload. The clocks have no edge
  # relation, so hold is not checked across them.
  set_max_delay -ignore_clock_latency $clk_period \
    -from [get_clocks pclk] -to [get_clocks {clk clk_port}] \
    -comment "APB request payload and synchronizer inputs into the core"
  set_max_delay -ignore_clock_latency $pclk_period \
    -from [get_clocks {clk clk_port}] -to [get_clocks pclk] \
    -comment "core response and synchronizer inputs into the APB side"
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks {clk clk_port}]
  set_false_path -hold -from [get_clocks {clk clk_port}] -to [get_clocks pclk]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set clock_ports  [get_ports -quiet {clk pclk}]
# A quiet reset (*_quiet_n) of a unit top is the reset port through one AND
# gate of mrx_reset, so it is budgeted as a reset of its domain
set clk_resets   [get_ports -quiet {rst_n lane_rst_n* rst_quiet_n rf_*_quiet_n}]
set pclk_resets  [get_ports -quiet {presetn presetn_quiet_n}]
set reset_ports  [concat $clk_resets $pclk_resets]
set apb_ports    [concat [get_ports -quiet s_apb_*] $pclk_resets]

proc port_names { ports } {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

proc gate_ports { ports } {
  set gates {}
  foreach port $ports {
    if { [string match gate_en* [get_full_name $port]] } {
      lappend gates $port
    }
  }
  return $gates
}

set gate_inputs  [gate_ports [all_inputs]]
set gate_outputs [gate_ports [all_outputs]]

set skip_names [port_names [concat $clock_ports $reset_ports $gate_inputs]]
set apb_names  [port_names $apb_ports]
set gate_names [port_names $gate_outputs]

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
  set name [get_full_name $port]
  if { [lsearch -exact $gate_names $name] >= 0 } {
    continue
  }
  if { [lsearch -exact $apb_names $name] >= 0 } {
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

proc budget_outputs { ports clock period max_share min_share } {
  if { [llength $ports] == 0 } {
    return
  }
  set_output_delay -max [expr { $period * $max_share }] -clock $clock $ports
  set_output_delay -min [expr { -$period * $min_share }] -clock $clock $ports
}

budget_inputs  $clk_data_inputs  clk_port $clk_period  $input_max_share   $hold_share
budget_outputs $clk_outputs      clk_port $clk_period  $output_max_share  $hold_share
budget_inputs  $pclk_data_inputs pclk     $pclk_period $input_max_share   $hold_share
budget_outputs $pclk_outputs     pclk     $pclk_period $output_max_share  $hold_share

# Gate enable link to mrx_ctl
budget_inputs  $gate_inputs      clk_port $clk_period  $gate_input_share  $hold_share
budget_outputs $gate_outputs     clk_port $clk_period  $gate_output_share $hold_share

# Resets are synchronous, so they are timed as data
budget_inputs  $clk_resets       clk_port $clk_period  $reset_max_share   $hold_share
budget_inputs  $pclk_resets      pclk     $pclk_period $reset_max_share   $hold_share

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell $driving_cell [concat $clk_data_inputs $pclk_data_inputs $reset_ports \
  $gate_inputs]
set_load $output_load [all_outputs]
