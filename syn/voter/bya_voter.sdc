# ============================================================================
# bya_voter.sdc : clock and port constraints, ASAP7 at 575 MHz
# ============================================================================

# Clock, in picoseconds
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# The sensor front ends, the frame sync and APB are driven from flops placed
# next to the block, so every input and output gets a fifth of the cycle. The
# earliest input comes from a flop on the same clock tree, after its
# insertion delay and clock-to-output delay, which a tenth of the cycle
# covers. A block laid out alone would otherwise buffer every input for hold.
set input_max  [expr {0.20 * $clock_period}]
set input_min  [expr {0.10 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset is unbuffered before placement, so it is not timed
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]
