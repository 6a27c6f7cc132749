# ============================================================================
# bya_voter.sby : voter frame, result, latch and clear proofs
# ============================================================================

[tasks]
frame frame_files induction
frame2 frame2_files induction
result result_files pdr
latch latch_files induction
clear clear_files induction
reach reach_files

[options]
induction: mode prove
frame: depth 12
frame2: depth 14
latch: depth 12
clear: depth 12
pdr: mode prove
reach: mode cover
reach: depth 40

[engines]
induction: smtbmc bitwuzla
pdr: abc pdr
reach: smtbmc yices

[script]
frame_files: read_slang -G GROUPS=1 -G CHECK_RESULT=0 -G CHECK_LATCH=0 -G CHECK_CLEAR=0 --top bya_voter_fv bya_voter_pkg.sv bya_voter_capture.sv bya_voter_frame_seq.sv bya_voter_vote_value.sv bya_voter_vote.sv bya_voter_drift.sv bya_voter_regs.sv bya_voter.sv bya_voter_prop_chk.sv bya_voter_fv.sv
frame2_files: read_slang -G GROUPS=2 -G CHECK_RESULT=0 -G CHECK_LATCH=0 -G CHECK_CLEAR=0 --top bya_voter_fv bya_voter_pkg.sv bya_voter_capture.sv bya_voter_frame_seq.sv bya_voter_vote_value.sv bya_voter_vote.sv bya_voter_drift.sv bya_voter_regs.sv bya_voter.sv bya_voter_prop_chk.sv bya_voter_fv.sv
result_files: read_slang -G GROUPS=2 -G CHECK_FRAME=0 -G CHECK_LATCH=0 -G CHECK_CLEAR=0 --top bya_voter_fv bya_voter_pkg.sv bya_voter_capture.sv bya_voter_frame_seq.sv bya_voter_vote_value.sv bya_voter_vote.sv bya_voter_drift.sv bya_voter_regs.sv bya_voter.sv bya_voter_prop_chk.sv bya_voter_fv.sv
latch_files: read_slang -G GROUPS=1 -G CHECK_FRAME=0 -G CHECK_RESULT=0 -G CHECK_CLEAR=0 --top bya_voter_fv bya_voter_pkg.sv bya_voter_capture.sv bya_voter_frame_seq.sv bya_voter_vote_value.sv bya_voter_vote.sv bya_voter_drift.sv bya_voter_regs.sv bya_voter.sv bya_voter_prop_chk.sv bya_voter_fv.sv
clear_files: read_slang -G GROUPS=1 -G CHECK_FRAME=0 -G CHECK_RESULT=0 -G CHECK_LATCH=0 --top bya_voter_fv bya_voter_pkg.sv bya_voter_capture.sv bya_voter_frame_seq.sv bya_voter_vote_value.sv bya_voter_vote.sv bya_voter_drift.sv bya_voter_regs.sv bya_voter.sv bya_voter_prop_chk.sv bya_voter_fv.sv
reach_files: read_slang -G GROUPS=1 -G CHECK_FRAME=0 -G CHECK_RESULT=0 -G CHECK_LATCH=0 -G CHECK_CLEAR=0 --top bya_voter_fv bya_voter_pkg.sv bya_voter_capture.sv bya_voter_frame_seq.sv bya_voter_vote_value.sv bya_voter_vote.sv bya_voter_drift.sv bya_voter_regs.sv bya_voter.sv bya_voter_prop_chk.sv bya_voter_fv.sv
prep -top bya_voter_fv
setundef -undriven -anyseq

[files]
../../rtl/bya_voter_pkg.sv
../../rtl/bya_voter_capture.sv
../../rtl/bya_voter_frame_seq.sv
../../rtl/bya_voter_vote_value.sv
../../rtl/bya_voter_vote.sv
../../rtl/bya_voter_drift.sv
../../rtl/bya_voter_regs.sv
../../rtl/bya_voter.sv
../../rtl/chk/bya_voter_prop_chk.sv
voter/bya_voter_fv.sv
