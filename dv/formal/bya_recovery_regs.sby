# ============================================================================
# bya_recovery_regs.sby : register file proof against the APB4 protocol
# ============================================================================

[tasks]
regs prove
reach cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bya_recovery_regs_fv bya_pkg.sv bya_recovery_regs.sv bya_recovery_regs_fv.sv
prep -top bya_recovery_regs_fv
setundef -undriven -anyseq

[files]
../../rtl/bya_pkg.sv
../../rtl/bya_recovery_regs.sv
bya_recovery_regs_fv.sv
