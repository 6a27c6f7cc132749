// ============================================================================
// bya_signature_equiv.sv : signature unit and its mutant side by side
// ============================================================================

module bya_signature_equiv
  import bya_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input bya_commit_beat_t                pri_sig_commit_i,
    input bya_commit_beat_t                chk_sig_commit_i,
    input bya_close_t                      sync_sig_close_d_i,
    input logic             [ RETRY_W-1:0] rcv_budget_i,
    input logic             [WINDOW_W-1:0] rcv_window_i,
    input logic                            rcv_pri_halt_i,
    input bya_fault_t                      rcv_sync_fault_i,
    input bya_fault_t                      rcv_mem_fault_i,
    input logic                            rcv_restore_done_i,
    input logic                            rcv_ecc_fatal_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    bya_commit_beat_t pri_commit;
    bya_commit_beat_t chk_commit;
    bya_close_t       close;
    bya_epoch_event_t confirm;
    bya_epoch_event_t chk_close;
    bya_fault_t       fault;
    bya_rollback_t    ctl;
    bya_fault_t       seq_fault;
    logic             seq_rollback;
  } sig_out_t;

  sig_out_t gold;
  sig_out_t gate;

  // Each copy drives its own recovery sequencer, whose control comes back to
  // it as in the block. The sequencer's other inputs are free.
  bya_signature u_gold (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pri_sig_commit_i      (pri_sig_commit_i),
      .chk_sig_commit_i      (chk_sig_commit_i),
      .sync_sig_close_d_i    (sync_sig_close_d_i),
      .rcv_sig_ctl_q_i       (gold.ctl),
      .sig_all_pri_commit_q_o(gold.pri_commit),
      .sig_all_chk_commit_q_o(gold.chk_commit),
      .sig_all_close_q_o     (gold.close),
      .sig_all_confirm_q_o   (gold.confirm),
      .sig_sync_chk_close_q_o(gold.chk_close),
      .sig_rcv_fault_q_o     (gold.fault)
  );

  bya_recovery_seq u_gold_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_budget_i             (rcv_budget_i),
      .cfg_window_i             (rcv_window_i),
      .pri_rcv_halt_q_i         (rcv_pri_halt_i),
      .sig_rcv_fault_q_i        (gold.fault),
      .sync_rcv_fault_q_i       (rcv_sync_fault_i),
      .mem_rcv_fault_q_i        (rcv_mem_fault_i),
      .sig_rcv_confirm_q_i      (gold.confirm.valid),
      .ckpt_rcv_restore_done_q_i(rcv_restore_done_i),
      .ckpt_rcv_ecc_fatal_q_i   (rcv_ecc_fatal_i),
      .rcv_all_ctl_q_o          (gold.ctl),
      .seq_regs_fault_d_o       (gold.seq_fault),
      .seq_regs_rollback_d_o    (gold.seq_rollback)
  );

  bya_signature_mutant u_gate (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pri_sig_commit_i      (pri_sig_commit_i),
      .chk_sig_commit_i      (chk_sig_commit_i),
      .sync_sig_close_d_i    (sync_sig_close_d_i),
      .rcv_sig_ctl_q_i       (gate.ctl),
      .sig_all_pri_commit_q_o(gate.pri_commit),
      .sig_all_chk_commit_q_o(gate.chk_commit),
      .sig_all_close_q_o     (gate.close),
      .sig_all_confirm_q_o   (gate.confirm),
      .sig_sync_chk_close_q_o(gate.chk_close),
      .sig_rcv_fault_q_o     (gate.fault)
  );

  bya_recovery_seq u_gate_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_budget_i             (rcv_budget_i),
      .cfg_window_i             (rcv_window_i),
      .pri_rcv_halt_q_i         (rcv_pri_halt_i),
      .sig_rcv_fault_q_i        (gate.fault),
      .sync_rcv_fault_q_i       (rcv_sync_fault_i),
      .mem_rcv_fault_q_i        (rcv_mem_fault_i),
      .sig_rcv_confirm_q_i      (gate.confirm.valid),
      .ckpt_rcv_restore_done_q_i(rcv_restore_done_i),
      .ckpt_rcv_ecc_fatal_q_i   (rcv_ecc_fatal_i),
      .rcv_all_ctl_q_o          (gate.ctl),
      .seq_regs_fault_d_o       (gate.seq_fault),
      .seq_regs_rollback_d_o    (gate.seq_rollback)
  );

  // ==========================================================================
  // Miter
  // ==========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (!init_q) assert (gold == gate);
  end

endmodule
