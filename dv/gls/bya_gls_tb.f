+define+BYA_NETLIST
+incdir+dv/tb
dv/tb/bya_tb_pkg.sv
dv/tb/bya_apb_if.sv
dv/tb/bya_apb_driver.sv
dv/tb/bya_core_model_pkg.sv
dv/tb/bya_core_model.sv
dv/tb/bya_seq_core.sv
dv/tb/bya_axi_mem_model.sv
dv/tb/bya_ref_model.sv
dv/tb/bya_tb_assert.sv
dv/tb/bya_tb.sv
