# ============================================================================
# post_cts.tcl : port clock from the built tree, then CTS repair
# ============================================================================

# The flow's own repair in the CTS step is skipped (SKIP_CTS_REPAIR_TIMING),
# because it would run before this hook and buffer hold paths against the
# fixed 450 ps of the port clock. The same repair and legalization run here
# once the port delays follow the unit's own tree.
source [file join [file dirname [info script]] port_clock.tcl]

mrx_derive_port_clock

repair_timing_helper

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $message"
}
check_placement -verbose

# Rewrite the step report, which the flow wrote before this repair
report_metrics 4 "cts final"
