rtl/chk/bya_foc_capture_chk.sv
rtl/chk/bya_foc_seq_chk.sv
rtl/chk/bya_foc_pwm_chk.sv
rtl/chk/bya_foc_cordic_chk.sv
rtl/chk/bya_foc_transform_chk.sv
rtl/chk/bya_foc_pi_chk.sv
rtl/chk/bya_foc_vlimit_chk.sv
rtl/chk/bya_foc_modulator_chk.sv
rtl/chk/bya_foc_regs_chk.sv
