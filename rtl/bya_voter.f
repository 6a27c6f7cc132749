rtl/bya_voter_pkg.sv
rtl/bya_voter_capture.sv
rtl/bya_voter_frame_seq.sv
rtl/bya_voter_vote_value.sv
rtl/bya_voter_vote.sv
rtl/bya_voter_drift.sv
rtl/bya_voter_regs.sv
rtl/bya_voter.sv
