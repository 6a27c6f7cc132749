# ============================================================================
# report_signoff.tcl : per-corner slack and routing of the final layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(SIGNOFF_REPORT) w]

# Worst slack of one path group in ps, or nothing where the group has no path
proc group_slack {group delay corner} {
  set paths [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
               -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} { return "" }
  return [format "%.2f" [sta::time_sta_ui [[lindex $paths 0] slack]]]
}

# Slack per corner
# Recovery and removal checks of the asynchronous clears form their own
# group, so setup and hold are those of the clock's group.
foreach corner $::env(CORNERS) {
  foreach {key group delay} {setup_slack clk max hold_slack clk min
                             recovery_slack asynchronous max removal_slack asynchronous min} {
    set slack [group_slack $group $delay $corner]
    if {$slack eq ""} { set slack none }
    puts $out "$key $corner $slack"
  }
}

# Signal nets with more than one pin and no wire
set unrouted 0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts $out "unrouted_nets $unrouted"
puts $out "end"
close $out
