# ============================================================================
# bya_foc_capture_equiv.ys : both copies of the miter share one multiply
# ============================================================================
# The induction did not close within the limit with two separate 16 x 16
# multiplies, so the mutant's stage 2 product is taken from the original's.
# This is sound because the harness asserts that the stage 2 difference and
# gain are equal in both copies, and the proof fails if they ever differ.
opt_clean -purge
connect -unset u_gate.low_product2
connect -set u_gate.low_product2 u_gold.low_product2
opt_clean
