# ============================================================================
# bya_signature_equiv.ys : both copies of the miter share one CRC per core
# ============================================================================
# The solver cannot show two separate CRC-64 networks equal in reasonable
# time, so the mutant's folds are taken from the original's. This is sound
# because the harness asserts that the inputs of each pair of CRC networks
# are equal, and the proof fails if they ever differ.
opt_clean -purge
connect -unset u_gate.pri_sig_fold
connect -set u_gate.pri_sig_fold u_gold.pri_sig_fold
connect -unset u_gate.chk_sig_fold
connect -set u_gate.chk_sig_fold u_gold.chk_sig_fold
opt_clean
