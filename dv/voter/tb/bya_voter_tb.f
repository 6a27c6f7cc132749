+incdir+dv/voter/tb
dv/tb/bya_apb_if.sv
dv/tb/bya_apb_driver.sv
dv/voter/tb/bya_voter_tb_pkg.sv
dv/voter/tb/bya_voter_ref_model.sv
dv/voter/tb/bya_voter_cover.sv
dv/voter/tb/bya_voter_tb.sv
