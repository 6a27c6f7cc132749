// ============================================================================
// bya_sync_ctrl.sv : epoch bookkeeping, close triggers and primary halt
// ============================================================================

module bya_sync_ctrl
  import bya_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  bya_cfg_t         cfg_i,
    input  bya_commit_beat_t pri_sync_commit_i,
    input  bya_core_in_t     pri_sync_core_in_i,
    input  bya_commit_beat_t sig_sync_pri_commit_q_i,
    input  bya_commit_beat_t sig_sync_chk_commit_q_i,
    input  bya_epoch_event_t sig_sync_confirm_q_i,
    input  bya_epoch_event_t sig_sync_chk_close_q_i,
    input  bya_mem_status_t  mem_sync_status_q_i,
    input  logic             log_sync_high_water_q_i,
    input  logic             log_sync_irq_halt_d_i,
    input  logic             log_sync_replay_q_i,
    input  logic             ckpt_sync_merge_busy_q_i,
    input  bya_rollback_t    rcv_sync_ctl_q_i,
    input  logic             rcv_sync_apply_req_q_i,
    output logic             sync_stg_halt_d_o,
    output logic             sync_stg_preload_d_o,
    output bya_close_t       sync_sig_close_d_o,
    output bya_epoch_id_t    sync_mem_epoch_q_o,
    output bya_instr_idx_t   sync_all_pri_idx_q_o,
    output bya_instr_idx_t   sync_mem_chk_idx_q_o,
    output bya_fault_t       sync_rcv_fault_q_o,
    output bya_epoch_info_t  sync_rcv_oldest_q_o,
    output logic             sync_rcv_apply_load_d_o,
    output logic             sync_rcv_idle_q_o,
    output logic             sync_rcv_stall_q_o
);
endmodule
