rtl/bya_pkg.sv
dv/tb/bya_tb_pkg.sv
dv/tb/bya_core_model_pkg.sv
dv/tb/bya_core_model.sv
dv/tb/bya_core_model_smoke.sv
