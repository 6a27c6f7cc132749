dv/foc/unit/pwm/bya_foc_pwm_tb.sv
