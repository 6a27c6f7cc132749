# ============================================================================
# report_signoff.tcl : per-corner slack and routing of the final layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(SIGNOFF_REPORT) w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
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
