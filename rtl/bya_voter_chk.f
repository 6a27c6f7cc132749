rtl/chk/bya_voter_capture_chk.sv
rtl/chk/bya_voter_frame_seq_chk.sv
rtl/chk/bya_voter_regs_chk.sv
rtl/chk/bya_voter_vote_chk.sv
rtl/chk/bya_voter_drift_chk.sv
rtl/chk/bya_voter_prop_chk.sv
rtl/chk/bya_voter_prop_bind.sv
