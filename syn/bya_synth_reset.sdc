# ============================================================================
# bya_synth_reset.sdc : reset cut for synthesis before placement
# ============================================================================

# Synthesis reads this after the block's own SDC. The reset net is not
# buffered until placement, so its recovery and removal times would be those
# of one unbuffered net to every flop. The layout times the buffered net.
set_false_path -from [get_ports rst_ni]
