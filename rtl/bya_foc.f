rtl/bya_foc_pkg.sv
rtl/bya_foc_sync.sv
rtl/bya_foc_cordic.sv
rtl/bya_foc_capture.sv
rtl/bya_foc_seq.sv
rtl/bya_foc_transform.sv
rtl/bya_foc_pi.sv
rtl/bya_foc_vlimit.sv
rtl/bya_foc_modulator.sv
rtl/bya_foc_pwm.sv
rtl/bya_foc_status.sv
rtl/bya_foc_regs.sv
rtl/bya_foc.sv
