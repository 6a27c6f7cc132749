rtl/bya_pkg.sv
rtl/bya_secded_pkg.sv
rtl/bya_ram_sp.sv
-f rtl/macro/bya_macro.f
rtl/bya_crc64.sv
rtl/bya_stagger.sv
rtl/bya_signature_core.sv
rtl/bya_signature.sv
rtl/bya_sync_ctrl.sv
rtl/bya_store_fifo_entries.sv
rtl/bya_store_fifo_fwd.sv
rtl/bya_store_fifo_read.sv
rtl/bya_store_fifo_drain.sv
rtl/bya_store_fifo.sv
rtl/bya_state_ckpt_restore.sv
rtl/bya_state_ckpt.sv
rtl/bya_replay_log_pkg.sv
rtl/bya_replay_log_record.sv
rtl/bya_replay_log_replay.sv
rtl/bya_replay_log.sv
rtl/bya_recovery_regs.sv
rtl/bya_recovery_seq.sv
rtl/bya_recovery.sv
rtl/bya_dcls.sv
