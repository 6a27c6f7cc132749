+incdir+dv/foc/tb
dv/foc/tb/bya_foc_ref_pkg.sv
dv/foc/tb/bya_foc_ideal.sv
dv/foc/tb/bya_foc_ref_selftest.sv
