# ============================================================================
# report.tcl : cell, area and slack summary of one flow stage
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(MRX_STAGE)
set summary_file $::env(REPORTS_DIR)/mrx_${stage}_summary.txt
file delete -force $summary_file

# ----------------------------------------------------------------------------
# Load the stage
# ----------------------------------------------------------------------------
if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
  set corners {WC}
  set checks {max}
} elseif { $stage == "final" } {
  load_design 6_final.odb 6_final.sdc
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    error "no parasitics in $spef"
  }
  read_spef $spef
  set_propagated_clock [all_clocks]
  set corners {WC BC}
  set checks {max min}
} else {
  error "unknown stage $stage"
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0

# Counts per unit follow the first level of the instance name
array set unit_cells {}
array set unit_macros {}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { ![regexp {^\\?([^./\\]+)\\?[./]} [$inst getName] -> unit] } {
    set unit "(top)"
  }
  if { ![info exists unit_cells($unit)] } {
    set unit_cells($unit) 0
    set unit_macros($unit) 0
  }
  if { [$master isBlock] } {
    incr macros
    incr unit_macros($unit)
    set macro_area [expr { $macro_area + $area }]
  } elseif { ![string match {FILLER*} [$master getName]] &&
             ![string match {DECAP*} [$master getName]] &&
             ![string match {TAPCELL*} [$master getName]] } {
    incr cells
    incr unit_cells($unit)
    set cell_area [expr { $cell_area + $area }]
  }
}

set flops 0
foreach register [all_registers -cells] {
  if { ![[[sta::sta_to_db_inst $register] getMaster] isBlock] } {
    incr flops
  }
}

set lines {}
lappend lines [format "%-28s %s" "design" "$::env(DESIGN_NAME) ($::env(BUILD), $::env(SIZE), $stage)"]
lappend lines [format "%-28s %d" "standard cells" $cells]
lappend lines [format "%-28s %.1f" "standard cell area (um2)" $cell_area]
lappend lines [format "%-28s %d" "registers (flops, latches)" $flops]
lappend lines [format "%-28s %d" "macros" $macros]
lappend lines [format "%-28s %.1f" "macro area (um2)" $macro_area]
foreach unit [lsort [array names unit_cells]] {
  lappend lines [format "%-28s %d cells, %d macros" "unit $unit" $unit_cells($unit) $unit_macros($unit)]
}

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
if { $stage == "final" } {
  set routed 0
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
      continue
    }
    set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $terms < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    } else {
      incr routed
    }
  }
  lappend lines [format "%-28s %d" "routed nets" $routed]
  lappend lines [format "%-28s %d" "unrouted nets" $unrouted]
}

# ----------------------------------------------------------------------------
# Worst paths per corner
# ----------------------------------------------------------------------------
# A latch that borrows time reports exactly zero slack, so latch checks are
# listed on their own line and the worst other check is reported beside them
proc end_pin { end } {
  return [$end pin]
}

proc path_lines { end label } {
  set slack [sta::format_time [$end slack] 1]

  set start [get_full_name [[[$end path] start_path] pin]]
  set finish [get_full_name [end_pin $end]]
  return [list \
    [format "%-28s %s" "$label slack (ps)" $slack] \
    [format "%-28s %s" "$label startpoint" $start] \
    [format "%-28s %s" "$label endpoint" $finish]]
}

foreach corner $corners {
  foreach check $checks {
    set kind [expr { $check == "max" ? "setup" : "hold" }]
    set ends [find_timing_paths -path_delay $check -scenes $corner \
      -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
    set worst ""
    set worst_latch ""
    foreach end $ends {
      if { [$end is_latch_check] } {
        if { $worst_latch == "" } {
          set worst_latch $end
        }
      } elseif { $worst == "" } {
        set worst $end
      }
    }
    if { $worst == "" } {
      error "no constrained $kind path at corner $corner"
    }

    # Failing ends are counted up to the path limit of the search above
    set failing 0
    foreach end $ends {
      if { [$end slack] < 0.0 && ![$end is_latch_check] } {
        incr failing
      }
    }
    if { $failing >= 1000 } {
      set failing "1000 or more"
    }

    # Path ends are freed by the next timing report, so read them all first
    set lines [concat $lines [path_lines $worst "$corner $kind"]]
    lappend lines [format "%-28s %s" "$corner failing $kind ends" $failing]
    set endpoints [list [end_pin $worst]]
    if { $worst_latch != "" } {
      set lines [concat $lines [path_lines $worst_latch "$corner latch $kind"]]
      lappend endpoints [end_pin $worst_latch]
    }

    # Port budgets often hide the worst internal path, so give it too
    set internal [find_timing_paths -path_delay $check -scenes $corner \
      -from [all_registers -clock_pins] -to [all_registers -edge_triggered -data_pins] \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $internal] > 0 } {
      set internal_end [lindex $internal 0]
      set lines [concat $lines [path_lines $internal_end "$corner internal $kind"]]
      lappend endpoints [end_pin $internal_end]
    }

    # Worst input and output port paths, and the clock crossing where pclk
    # exists, since the port budgets and the crossing bound are contracts of
    # their own
    set groups [list \
      "input" [list -from [all_inputs -no_clocks]] \
      "output" [list -to [all_outputs]]]
    if { [llength [get_clocks -quiet pclk]] > 0 } {
      lappend groups \
        "pclk-clk" [list -from [get_clocks pclk] -to [get_clocks {clk clk_port}]] \
        "clk-pclk" [list -from [get_clocks {clk clk_port}] -to [get_clocks pclk]] \
        "pclk" [list -from [get_clocks pclk] -to [get_clocks pclk]]
    }
    foreach {label selection} $groups {
      set group_ends [find_timing_paths -path_delay $check -scenes $corner {*}$selection \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      if { [llength $group_ends] == 0 } {
        lappend lines [format "%-28s %s" "$corner $label $kind" "no path"]
        continue
      }
      set group_end [lindex $group_ends 0]
      set lines [concat $lines [path_lines $group_end "$corner $label $kind"]]
      lappend endpoints [end_pin $group_end]
    }

    set path_file $::env(REPORTS_DIR)/mrx_${stage}_${corner}_${kind}.rpt
    file delete -force $path_file
    foreach endpoint $endpoints {
      report_checks -to $endpoint -path_delay $check -scenes $corner \
        -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $path_file
    }
  }
}

# ----------------------------------------------------------------------------
# Unclocked and unconstrained points
# ----------------------------------------------------------------------------
set setup_file $::env(REPORTS_DIR)/mrx_${stage}_check_setup.rpt
sta::redirect_file_begin $setup_file
check_setup -verbose -no_clock -unconstrained_endpoints -loops
sta::redirect_file_end
set handle [open $setup_file r]
set findings 0
foreach line [split [read $handle] "\n"] {
  if { [string trim $line] != "" } {
    incr findings
  }
}
close $handle
lappend lines [format "%-28s %d" "check_setup report lines" $findings]

set handle [open $summary_file w]
puts $handle [join $lines "\n"]
close $handle
