// ============================================================================
// bya_replay_log.sv : device-read and interrupt replay log
// ============================================================================

module bya_replay_log
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [IRQ_W-1:0]   irq_i,
    input  bya_commit_beat_t   pri_log_commit_i,
    input  bya_commit_beat_t   sig_log_commit_q_i,
    input  bya_close_t         sig_log_close_q_i,
    input  bya_epoch_event_t   sig_log_confirm_q_i,
    input  bya_instr_idx_t     sync_log_pri_idx_q_i,
    input  bya_devread_alloc_t mem_log_alloc_d_i,
    input  bya_devread_done_t  mem_log_done_d_i,
    input  bya_devread_alloc_t mem_log_replay_req_d_i,
    input  bya_rollback_t      rcv_log_ctl_q_i,
    output logic [IRQ_W-1:0]   log_stg_irq_d_o,
    output logic               log_sync_irq_halt_d_o,
    output logic               log_sync_high_water_q_o,
    output logic               log_mem_full_q_o,
    output logic               log_mem_replay_q_o,
    output bya_replay_rsp_t    log_mem_rsp_q_o,
    output logic               log_all_replay_active_q_o,
    output bya_fault_t         log_rcv_fault_q_o
);
endmodule
