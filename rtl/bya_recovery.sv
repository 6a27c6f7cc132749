// ============================================================================
// bya_recovery.sv : recovery manager, fault record and APB registers
// ============================================================================

module bya_recovery
  import bya_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              apb_psel_i,
    input  logic                              apb_penable_i,
    input  logic                              apb_pwrite_i,
    input  logic             [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic             [    DATA_W-1:0] apb_pwdata_i,
    input  logic             [    STRB_W-1:0] apb_pstrb_i,
    input  logic             [           2:0] apb_pprot_i,
    output logic             [    DATA_W-1:0] apb_prdata_o,
    output logic                              apb_pready_o,
    output logic                              apb_pslverr_o,
    input  logic                              pri_rcv_halt_q_i,
    input  bya_fault_t                        sig_rcv_fault_q_i,
    input  bya_fault_t                        sync_rcv_fault_q_i,
    input  bya_fault_t                        mem_rcv_fault_q_i,
    input  logic                              log_rcv_diff_q_i,
    input  bya_epoch_event_t                  sig_rcv_confirm_q_i,
    input  bya_epoch_info_t                   sync_rcv_oldest_q_i,
    input  logic                              sync_rcv_apply_load_d_i,
    input  logic                              sync_rcv_idle_q_i,
    input  logic             [           1:0] sync_rcv_unconfirmed_q_i,
    input  logic                              sync_rcv_stall_q_i,
    input  logic                              mem_rcv_werr_q_i,
    input  logic             [    ADDR_W-1:0] mem_rcv_werr_addr_q_i,
    input  logic                              log_rcv_replay_q_i,
    input  logic                              ckpt_rcv_restore_done_q_i,
    input  logic                              ckpt_rcv_ecc_corrected_q_i,
    input  logic                              ckpt_rcv_ecc_fatal_q_i,
    input  logic                              ckpt_rcv_inject_done_q_i,
    output bya_cfg_t                          rcv_all_cfg_q_o,
    output bya_rollback_t                     rcv_all_ctl_q_o,
    output logic                              rcv_sync_apply_req_q_o,
    output bya_ecc_inject_t                   rcv_ckpt_inject_q_o,
    output logic                              rcv_safe_state_q_o
);

  bya_fault_t seq_regs_fault_d;
  logic       seq_regs_rollback_d;

  // ==========================================================================
  // Rollback sequencer
  // ==========================================================================
  bya_recovery_seq u_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_budget_i             (rcv_all_cfg_q_o.retry_budget),
      .cfg_window_i             (rcv_all_cfg_q_o.retry_window),
      .pri_rcv_halt_q_i         (pri_rcv_halt_q_i),
      .sig_rcv_fault_q_i        (sig_rcv_fault_q_i),
      .sync_rcv_fault_q_i       (sync_rcv_fault_q_i),
      .mem_rcv_fault_q_i        (mem_rcv_fault_q_i),
      .sig_rcv_confirm_q_i      (sig_rcv_confirm_q_i.valid),
      .ckpt_rcv_restore_done_q_i(ckpt_rcv_restore_done_q_i),
      .ckpt_rcv_ecc_fatal_q_i   (ckpt_rcv_ecc_fatal_q_i),
      .rcv_all_ctl_q_o          (rcv_all_ctl_q_o),
      .seq_regs_fault_d_o       (seq_regs_fault_d),
      .seq_regs_rollback_d_o    (seq_regs_rollback_d)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  bya_recovery_regs u_regs (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .apb_psel_i                (apb_psel_i),
      .apb_penable_i             (apb_penable_i),
      .apb_pwrite_i              (apb_pwrite_i),
      .apb_paddr_i               (apb_paddr_i),
      .apb_pwdata_i              (apb_pwdata_i),
      .apb_pstrb_i               (apb_pstrb_i),
      .apb_prdata_o              (apb_prdata_o),
      .apb_pready_o              (apb_pready_o),
      .apb_pslverr_o             (apb_pslverr_o),
      .seq_regs_safe_state_q_i   (rcv_all_ctl_q_o.safe_state),
      .seq_regs_recovery_q_i     (rcv_all_ctl_q_o.recovery),
      .seq_regs_fault_d_i        (seq_regs_fault_d),
      .seq_regs_rollback_d_i     (seq_regs_rollback_d),
      .sig_rcv_confirm_q_i       (sig_rcv_confirm_q_i.valid),
      .sync_rcv_oldest_q_i       (sync_rcv_oldest_q_i),
      .sync_rcv_apply_load_d_i   (sync_rcv_apply_load_d_i),
      .sync_rcv_idle_q_i         (sync_rcv_idle_q_i),
      .sync_rcv_unconfirmed_q_i  (sync_rcv_unconfirmed_q_i),
      .sync_rcv_stall_q_i        (sync_rcv_stall_q_i),
      .mem_rcv_werr_q_i          (mem_rcv_werr_q_i),
      .mem_rcv_werr_addr_q_i     (mem_rcv_werr_addr_q_i),
      .log_rcv_replay_q_i        (log_rcv_replay_q_i),
      .log_rcv_diff_q_i          (log_rcv_diff_q_i),
      .ckpt_rcv_ecc_corrected_q_i(ckpt_rcv_ecc_corrected_q_i),
      .ckpt_rcv_inject_done_q_i  (ckpt_rcv_inject_done_q_i),
      .rcv_all_cfg_q_o           (rcv_all_cfg_q_o),
      .rcv_sync_apply_req_q_o    (rcv_sync_apply_req_q_o),
      .rcv_ckpt_inject_q_o       (rcv_ckpt_inject_q_o)
  );

  assign rcv_safe_state_q_o = rcv_all_ctl_q_o.safe_state;

  // verilator lint_off UNUSEDSIGNAL
  // Every access is served alike, whatever its protection attributes. A replay difference
  // is recovered by the replay log itself, so its fault report is no fault event.
  wire unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, sig_rcv_confirm_q_i.epoch};
  // verilator lint_on UNUSEDSIGNAL

endmodule
