# ============================================================================
# hold_repair.tcl : buffer allowance of the timing repairs
# ============================================================================

# Run before clock-tree synthesis and before global routing. The inputs'
# 20 ps minimum delay adds hold buffers at every port, and the state
# checkpoint then reached the repair's default buffer allowance in both
# repairs with hold still failing at BC. Each repair may insert buffers up to
# half the instance count instead.
if {[info commands repair_timing_stock] eq ""} {
  rename repair_timing_helper repair_timing_stock
  proc repair_timing_helper {args} {
    repair_timing_stock -max_buffer_percent 50 {*}$args
  }
}
