rtl/bya_foc_pkg.sv
rtl/bya_foc_pwm.sv
rtl/chk/bya_foc_pwm_chk.sv
dv/foc/unit/pwm/bya_foc_pwm_tb.sv
