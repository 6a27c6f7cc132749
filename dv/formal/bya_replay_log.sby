# ============================================================================
# bya_replay_log.sby : replay log proofs at four entries
# ============================================================================

[tasks]
replay prove
reach cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bya_replay_log_fv bya_pkg.sv bya_ram_sp.sv bya_replay_log_pkg.sv bya_replay_log_record.sv bya_replay_log_replay.sv bya_replay_log.sv bya_replay_log_fv.sv
prep -top bya_replay_log_fv
setundef -undriven -anyseq

[files]
../../rtl/bya_pkg.sv
../../rtl/bya_ram_sp.sv
../../rtl/bya_replay_log_pkg.sv
../../rtl/bya_replay_log_record.sv
../../rtl/bya_replay_log_replay.sv
../../rtl/bya_replay_log.sv
bya_replay_log_fv.sv
