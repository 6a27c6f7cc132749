dv/unit/sync_ctrl/bya_sync_ctrl_model.sv
dv/unit/sync_ctrl/bya_sync_ctrl_tb.sv
