// ============================================================================
// bya_signature.sv : commit signatures, sync-point FIFO and compare
// ============================================================================

module bya_signature
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = SYNC_FIFO_DEPTH
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  bya_commit_beat_t pri_sig_commit_i,
    input  bya_commit_beat_t chk_sig_commit_i,
    input  bya_close_t       sync_sig_close_d_i,
    input  bya_rollback_t    rcv_sig_ctl_q_i,
    output bya_commit_beat_t sig_all_pri_commit_q_o,
    output bya_commit_beat_t sig_all_chk_commit_q_o,
    output bya_close_t       sig_all_close_q_o,
    output bya_epoch_event_t sig_all_confirm_q_o,
    output bya_epoch_event_t sig_sync_chk_close_q_o,
    output bya_fault_t       sig_rcv_fault_q_o
);
endmodule
