# ============================================================================
# port_clock.tcl : port delays referenced to the unit's own clock tree
# ============================================================================

# ----------------------------------------------------------------------------
# Flop clock arrivals
# ----------------------------------------------------------------------------
# Clock pins of the edge-triggered standard cells on clk. The clock-gate
# latches and the macros are left out, since no port path starts or ends at
# them, and so are the pclk flops of the APB bridge.
proc mrx_flop_clock_pins { } {
  set pins {}
  foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
    set master [[sta::sta_to_db_inst [$pin instance]] getMaster]
    if { ![$master isBlock] } {
      lappend pins $pin
    }
  }
  if { [llength $pins] == 0 } {
    error "port clock: no flop clock pins found"
  }
  return $pins
}

# Late arrival of the rising edge of clk at one pin and scene. It is read
# from report_arrival, because the pin arrival properties of this STA give
# the worst over all scenes, not the arrival at one corner.
proc mrx_clock_arrival { pin scene } {
  sta::redirect_string_begin
  report_arrival -scene $scene $pin
  set text [sta::redirect_string_end]
  if { ![regexp {\(clk \^\) r [-0-9.]+:([-0-9.]+)} $text -> late] } {
    error "port clock: no rising clk arrival at [get_full_name $pin] ($scene)"
  }
  return $late
}

proc mrx_median { values } {
  set sorted [lsort -real $values]
  set count [llength $sorted]
  set middle [expr { $count / 2 }]
  if { $count % 2 } {
    return [lindex $sorted $middle]
  }
  return [expr { ([lindex $sorted [expr { $middle - 1 }]] + [lindex $sorted $middle]) / 2.0 }]
}

# ----------------------------------------------------------------------------
# Reference flop
# ----------------------------------------------------------------------------
# The clock branches (ungated and behind each clock gate) split the flops
# into a few tight groups of arrivals, and the median lies in the largest
# group, where most port paths start and end. A mean would fall between the groups, where no flop sits. The
# reference is the flop nearest the median at every corner, taken relative
# to each median, with ties broken by name so a rerun picks the same flop.
proc mrx_port_reference { scenes report_file } {
  set pins [lsort -command mrx_compare_names [mrx_flop_clock_pins]]

  array set arrivals {}
  array set medians {}
  foreach scene $scenes {
    set values {}
    foreach pin $pins {
      set arrival [mrx_clock_arrival $pin $scene]
      set arrivals($scene,[get_full_name $pin]) $arrival
      lappend values $arrival
    }
    set medians($scene) [mrx_median $values]
    if { $medians($scene) <= 0.0 } {
      error "port clock: median clock arrival $medians($scene) at $scene"
    }
  }

  set best ""
  set best_distance 0.0
  foreach pin $pins {
    set name [get_full_name $pin]
    set distance 0.0
    foreach scene $scenes {
      set offset [expr { abs($arrivals($scene,$name) - $medians($scene)) / $medians($scene) }]
      set distance [expr { max($distance, $offset) }]
    }
    if { $best == "" || $distance < $best_distance } {
      set best $pin
      set best_distance $distance
    }
  }

  set name [get_full_name $best]
  set lines [list [format "%-28s %d" "flop clock pins" [llength $pins]]]
  lappend lines [format "%-28s %s" "reference pin" $name]
  foreach scene $scenes {
    set values [lsort -real [lmap pin $pins { set arrivals($scene,[get_full_name $pin]) }]]
    lappend lines [format "%-28s %.1f to %.1f" "$scene flop clock (ps)" \
      [lindex $values 0] [lindex $values end]]
    lappend lines [format "%-28s %.1f" "$scene median (ps)" $medians($scene)]
    lappend lines [format "%-28s %.1f" "$scene reference (ps)" $arrivals($scene,$name)]
  }
  set handle [open $report_file w]
  puts $handle [join $lines "\n"]
  close $handle
  puts [join $lines "\n"]
  return $best
}

proc mrx_compare_names { first second } {
  return [string compare [get_full_name $first] [get_full_name $second]]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every delay on the virtual clk_port moves to clk with the reference pin, so
# at each corner and in every later stage the port clock arrives when the
# reference flop's clock does. The budgets are read back from the constraints
# in force, so they are given once, in constraint.sdc.
proc mrx_reference_port_delays { reference } {
  set sdc_file [file join $::env(OBJECTS_DIR) mrx_port_clock_before.sdc]
  write_sdc -no_timestamp $sdc_file
  set handle [open $sdc_file r]
  set commands {}
  foreach line [split [read $handle] "\n"] {
    if { [regexp {^set_(input|output)_delay .*-clock \[get_clocks \{clk_port\}\]} $line] } {
      lappend commands $line
    }
  }
  close $handle
  if { [llength $commands] == 0 } {
    error "port clock: no port delay on clk_port in $sdc_file"
  }

  set name [get_full_name $reference]
  unset_input_delay -clock clk_port [all_inputs]
  unset_output_delay -clock clk_port [all_outputs]
  foreach command $commands {
    set command [string map [list \
      "-clock \[get_clocks {clk_port}\]" \
      "-clock \[get_clocks {clk}\] -reference_pin \[get_pins {$name}\]"] $command]
    eval $command
  }
  puts "port clock: [llength $commands] port delays referenced to $name"
}

proc mrx_derive_port_clock { } {
  set report_file [file join $::env(REPORTS_DIR) mrx_port_clock.txt]
  set reference [mrx_port_reference $::env(CORNERS) $report_file]
  mrx_reference_port_delays $reference
}
