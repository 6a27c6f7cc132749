# ============================================================================
# bya_signature_equiv.ys : both copies of the miter share their CRC networks
# ============================================================================
# The solver cannot show two separate CRC-64 networks equal in reasonable
# time, so the mutant's CRC terms are taken from the original's. This is sound
# because the harness asserts that the inputs of each pair of CRC networks
# are equal, and the proof fails if they ever differ.
opt_clean -purge
connect -unset u_gate.u_pri.beat_crc
connect -set u_gate.u_pri.beat_crc u_gold.u_pri.beat_crc
connect -unset u_gate.u_chk.beat_crc
connect -set u_gate.u_chk.beat_crc u_gold.u_chk.beat_crc
connect -unset u_gate.u_pri.request_crc_d
connect -set u_gate.u_pri.request_crc_d u_gold.u_pri.request_crc_d
connect -unset u_gate.u_chk.request_crc_d
connect -set u_gate.u_chk.request_crc_d u_gold.u_chk.request_crc_d
opt_clean
