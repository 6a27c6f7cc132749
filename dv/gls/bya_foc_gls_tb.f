+define+BYA_NETLIST
+incdir+dv/foc/tb
dv/tb/bya_apb_if.sv
dv/tb/bya_apb_driver.sv
dv/foc/tb/bya_foc_ref_pkg.sv
dv/foc/tb/bya_foc_ideal.sv
dv/foc/tb/bya_foc_plant_pkg.sv
dv/foc/tb/bya_foc_tb_pkg.sv
dv/foc/tb/bya_foc_port_checker.sv
dv/foc/tb/bya_foc_tb.sv
