rtl/bya_foc_pkg.sv
rtl/bya_foc_cordic.sv
rtl/chk/bya_foc_cordic_chk.sv
dv/foc/unit/cordic/bya_foc_cordic_tb.sv
