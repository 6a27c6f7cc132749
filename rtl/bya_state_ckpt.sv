// ============================================================================
// bya_state_ckpt.sv : commit deltas, SECDED golden image and restore
// ============================================================================

module bya_state_ckpt
  import bya_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  bya_commit_beat_t sig_ckpt_commit_q_i,
    input  bya_close_t       sig_ckpt_close_q_i,
    input  bya_epoch_event_t sig_ckpt_confirm_q_i,
    input  bya_rollback_t    rcv_ckpt_ctl_q_i,
    input  bya_ecc_inject_t  rcv_ckpt_inject_q_i,
    output logic             ckpt_sync_merge_busy_q_o,
    output bya_restore_t     ckpt_pri_restore_q_o,
    output bya_restore_t     ckpt_chk_restore_q_o,
    output logic             ckpt_rcv_restore_done_q_o,
    output logic             ckpt_rcv_ecc_corrected_q_o,
    output logic             ckpt_rcv_ecc_fatal_q_o,
    output logic             ckpt_rcv_inject_done_q_o
);
endmodule
