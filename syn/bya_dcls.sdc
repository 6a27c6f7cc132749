# ============================================================================
# bya_dcls.sdc : clock and port constraints, ASAP7 at 575 MHz
# ============================================================================

# Clock, in picoseconds
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# The lockstep ports are driven from core flops placed next to the block, so
# they get a fifth of the cycle; the bus ports get the same.
# The earliest input change is taken from the launch side at each corner: a
# flop on the same clock tree, clocked when the block's own registers are
# (the first register stands for it), changes 20 ps after its clock.
set input_max  [expr {0.20 * $clock_period}]
set input_min  20
set output_max [expr {0.20 * $clock_period}]
set output_min 20

set launch_pin  [lindex [all_registers -clock_pins] 0]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $launch_pin $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset release
# The integrator releases rst_ni from a flop on clk, so its release is timed
# like a data input against the recovery and removal arcs of every flop.
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_min -clock clk -reference_pin $launch_pin [get_ports rst_ni]

set_load 2.0 [all_outputs]
