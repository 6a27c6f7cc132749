# ============================================================================
# bya_voter_vote_value.sby : vote value against a sorted reference
# ============================================================================

[tasks]
vote small_files
vote_full full_files
deviation dev_files

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
small_files: read_slang -G SAMPLE_WIDTH=6 -G CHECK_DEV=0 --top bya_voter_vote_value_fv bya_voter_pkg.sv bya_voter_vote_value.sv bya_voter_vote_value_fv.sv
full_files: read_slang -G SAMPLE_WIDTH=24 -G CHECK_DEV=0 --top bya_voter_vote_value_fv bya_voter_pkg.sv bya_voter_vote_value.sv bya_voter_vote_value_fv.sv
dev_files: read_slang -G SAMPLE_WIDTH=6 -G CHECK_VALUE=0 --top bya_voter_vote_value_fv bya_voter_pkg.sv bya_voter_vote_value.sv bya_voter_vote_value_fv.sv
prep -top bya_voter_vote_value_fv

[files]
../../rtl/bya_voter_pkg.sv
../../rtl/bya_voter_vote_value.sv
voter/bya_voter_vote_value_fv.sv
