rtl/chk/bya_stagger_chk.sv
rtl/chk/bya_signature_core_chk.sv
rtl/chk/bya_signature_chk.sv
rtl/chk/bya_sync_ctrl_chk.sv
rtl/chk/bya_store_fifo_chk.sv
rtl/chk/bya_state_ckpt_chk.sv
rtl/chk/bya_replay_log_chk.sv
rtl/chk/bya_recovery_chk.sv
rtl/chk/bya_stagger_prop_chk.sv
rtl/chk/bya_store_fifo_prop_chk.sv
rtl/chk/bya_store_fifo_prop_bind.sv
rtl/chk/bya_replay_log_prop_chk.sv
