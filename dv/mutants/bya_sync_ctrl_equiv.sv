// ============================================================================
// bya_sync_ctrl_equiv.sv : sync controller and its mutant side by side
// ============================================================================

module bya_sync_ctrl_equiv
  import bya_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input bya_cfg_t                        cfg_i,
    input bya_commit_beat_t                pri_sync_commit_i,
    input bya_core_in_t                    pri_core_in_i,
    input bya_commit_beat_t                sig_sync_pri_commit_q_i,
    input bya_commit_beat_t                sig_sync_chk_commit_q_i,
    input bya_epoch_event_t                sig_sync_confirm_q_i,
    input bya_epoch_event_t                sig_sync_chk_close_q_i,
    input bya_mem_status_t                 mem_sync_status_q_i,
    input logic                            log_sync_high_water_q_i,
    input logic                            log_sync_irq_halt_d_i,
    input logic                            log_sync_replay_q_i,
    input logic                            ckpt_sync_merge_busy_q_i,
    input logic                            rcv_sync_apply_req_q_i,
    input logic             [ RETRY_W-1:0] rcv_budget_i,
    input logic             [WINDOW_W-1:0] rcv_window_i,
    input logic                            rcv_pri_halt_i,
    input bya_fault_t                      rcv_sig_fault_i,
    input bya_fault_t                      rcv_sync_fault_i,
    input bya_fault_t                      rcv_mem_fault_i,
    input logic                            rcv_confirm_i,
    input logic                            rcv_restore_done_i,
    input logic                            rcv_ecc_fatal_i
);

  // ==========================================================================
  // Rollback control
  // ==========================================================================
  // The recovery sequencer with free inputs gives every control sequence that
  // the block can present, and more.
  bya_rollback_t rcv_sync_ctl_q_i;
  bya_fault_t    unused_fault;
  logic          unused_rollback;

  bya_recovery_seq u_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_budget_i             (rcv_budget_i),
      .cfg_window_i             (rcv_window_i),
      .pri_rcv_halt_q_i         (rcv_pri_halt_i),
      .sig_rcv_fault_q_i        (rcv_sig_fault_i),
      .sync_rcv_fault_q_i       (rcv_sync_fault_i),
      .mem_rcv_fault_q_i        (rcv_mem_fault_i),
      .sig_rcv_confirm_q_i      (rcv_confirm_i),
      .ckpt_rcv_restore_done_q_i(rcv_restore_done_i),
      .ckpt_rcv_ecc_fatal_q_i   (rcv_ecc_fatal_i),
      .rcv_all_ctl_q_o          (rcv_sync_ctl_q_i),
      .seq_regs_fault_d_o       (unused_fault),
      .seq_regs_rollback_d_o    (unused_rollback)
  );

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    logic            stg_halt;
    logic            stg_preload;
    bya_close_t      sig_close;
    bya_epoch_id_t   mem_epoch;
    bya_instr_idx_t  all_pri_idx;
    bya_instr_idx_t  mem_chk_idx;
    bya_fault_t      rcv_fault;
    bya_epoch_info_t rcv_oldest;
    logic            rcv_apply_load;
    logic            rcv_idle;
    logic [1:0]      rcv_unconfirmed;
    logic            rcv_stall;
    logic            mem_confirmed;
    logic            mem_apply_hold;
  } sync_out_t;

  sync_out_t    gold;
  sync_out_t    gate;

  // The primary's halt is the registered halt of the controller, as in the
  // stagger line, which resets its primary register to zero
  bya_core_in_t pri_sync_core_in_i;
  logic         pri_halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_halt_q <= 1'b0;
    end else begin
      pri_halt_q <= gold.stg_halt;
    end
  end

  always_comb begin
    pri_sync_core_in_i      = pri_core_in_i;
    pri_sync_core_in_i.halt = pri_halt_q;
  end

  bya_sync_ctrl u_gold (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_i                   (cfg_i),
      .pri_sync_commit_i       (pri_sync_commit_i),
      .pri_sync_core_in_i      (pri_sync_core_in_i),
      .sig_sync_pri_commit_q_i (sig_sync_pri_commit_q_i),
      .sig_sync_chk_commit_q_i (sig_sync_chk_commit_q_i),
      .sig_sync_confirm_q_i    (sig_sync_confirm_q_i),
      .sig_sync_chk_close_q_i  (sig_sync_chk_close_q_i),
      .mem_sync_status_q_i     (mem_sync_status_q_i),
      .log_sync_high_water_q_i (log_sync_high_water_q_i),
      .log_sync_irq_halt_d_i   (log_sync_irq_halt_d_i),
      .log_sync_replay_q_i     (log_sync_replay_q_i),
      .ckpt_sync_merge_busy_q_i(ckpt_sync_merge_busy_q_i),
      .rcv_sync_ctl_q_i        (rcv_sync_ctl_q_i),
      .rcv_sync_apply_req_q_i  (rcv_sync_apply_req_q_i),
      .sync_stg_halt_d_o       (gold.stg_halt),
      .sync_stg_preload_d_o    (gold.stg_preload),
      .sync_sig_close_d_o      (gold.sig_close),
      .sync_mem_epoch_q_o      (gold.mem_epoch),
      .sync_all_pri_idx_q_o    (gold.all_pri_idx),
      .sync_mem_chk_idx_q_o    (gold.mem_chk_idx),
      .sync_rcv_fault_q_o      (gold.rcv_fault),
      .sync_rcv_oldest_q_o     (gold.rcv_oldest),
      .sync_rcv_apply_load_d_o (gold.rcv_apply_load),
      .sync_rcv_idle_q_o       (gold.rcv_idle),
      .sync_rcv_unconfirmed_q_o(gold.rcv_unconfirmed),
      .sync_rcv_stall_q_o      (gold.rcv_stall),
      .sync_mem_confirmed_q_o  (gold.mem_confirmed),
      .sync_mem_apply_hold_q_o (gold.mem_apply_hold)
  );

  bya_sync_ctrl_mutant u_gate (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_i                   (cfg_i),
      .pri_sync_commit_i       (pri_sync_commit_i),
      .pri_sync_core_in_i      (pri_sync_core_in_i),
      .sig_sync_pri_commit_q_i (sig_sync_pri_commit_q_i),
      .sig_sync_chk_commit_q_i (sig_sync_chk_commit_q_i),
      .sig_sync_confirm_q_i    (sig_sync_confirm_q_i),
      .sig_sync_chk_close_q_i  (sig_sync_chk_close_q_i),
      .mem_sync_status_q_i     (mem_sync_status_q_i),
      .log_sync_high_water_q_i (log_sync_high_water_q_i),
      .log_sync_irq_halt_d_i   (log_sync_irq_halt_d_i),
      .log_sync_replay_q_i     (log_sync_replay_q_i),
      .ckpt_sync_merge_busy_q_i(ckpt_sync_merge_busy_q_i),
      .rcv_sync_ctl_q_i        (rcv_sync_ctl_q_i),
      .rcv_sync_apply_req_q_i  (rcv_sync_apply_req_q_i),
      .sync_stg_halt_d_o       (gate.stg_halt),
      .sync_stg_preload_d_o    (gate.stg_preload),
      .sync_sig_close_d_o      (gate.sig_close),
      .sync_mem_epoch_q_o      (gate.mem_epoch),
      .sync_all_pri_idx_q_o    (gate.all_pri_idx),
      .sync_mem_chk_idx_q_o    (gate.mem_chk_idx),
      .sync_rcv_fault_q_o      (gate.rcv_fault),
      .sync_rcv_oldest_q_o     (gate.rcv_oldest),
      .sync_rcv_apply_load_d_o (gate.rcv_apply_load),
      .sync_rcv_idle_q_o       (gate.rcv_idle),
      .sync_rcv_unconfirmed_q_o(gate.rcv_unconfirmed),
      .sync_rcv_stall_q_o      (gate.rcv_stall),
      .sync_mem_confirmed_q_o  (gate.mem_confirmed),
      .sync_mem_apply_hold_q_o (gate.mem_apply_hold)
  );

  // ==========================================================================
  // Legal inputs and the miter
  // ==========================================================================
  // The INTERVAL register refuses values outside 16 to 65,536, so the copy
  // that reaches the controller stays in that range. A halted core presents
  // no commit beat.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (pri_halt_q) assume (!pri_sync_commit_i.valid);
    assume (cfg_i.interval >= ICOUNT_W'(16) && cfg_i.interval <= ICOUNT_W'(65536));
    if (!init_q) assert (gold == gate);
  end

endmodule
