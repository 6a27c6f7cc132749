# ============================================================================
# bya_foc_transform_equiv.ys : both copies of the miter share their multiplies
# ============================================================================
# The induction did not close within the limit with two copies of every
# constant multiply. Each multiply of the mutant is pointed at the operand of
# its twin in the original (a stage 1 sum or the last rotation stage), and
# the identical pairs are then merged. This is sound because the harness
# asserts that those operands are equal in both copies, and the proof fails
# if they ever differ. A multiply that the mutant changed does not merge, and
# the count check then stops the proof, so the sharing never hides a fault.
opt_clean -purge

# Fold the constant reads of the rotation stages, so the last one has a name
opt_expr -keepdc
opt_clean

# Merge the pairs
rename -wire -suffix _mul t:$mul
connect -port u_gate.alpha_product_s2_d[33:0]_mul A u_gold.s_alpha_s1_q
connect -port u_gate.beta_product_s2_d_mul A u_gold.s_beta_s1_q
connect -port u_gate.u_park.x_upper_d_mul A u_gold.u_park.x_q[16][19:2]
connect -port u_gate.u_park.y_upper_d_mul A u_gold.u_park.y_q[16][19:2]
connect -port u_gate.u_park.x_lower_d[17:0]_mul A u_gold.u_park.x_q[16][1:0]
connect -port u_gate.u_park.y_lower_d[17:0]_mul A u_gold.u_park.y_q[16][1:0]
opt_merge t:$mul
opt_clean
select -assert-count 6 t:$mul
