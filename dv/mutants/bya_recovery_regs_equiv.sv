// ============================================================================
// bya_recovery_regs_equiv.sv : register file and its mutant side by side
// ============================================================================

module bya_recovery_regs_equiv
  import bya_pkg::*;
#(
    parameter string ROW = ""
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             apb_psel_i,
    input logic                             apb_penable_i,
    input logic                             apb_pwrite_i,
    input logic            [APB_ADDR_W-1:0] apb_paddr_i,
    input logic            [    DATA_W-1:0] apb_pwdata_i,
    input logic            [    STRB_W-1:0] apb_pstrb_i,
    input logic                             seq_regs_safe_state_q_i,
    input logic                             seq_regs_recovery_q_i,
    input bya_fault_t                       seq_regs_fault_d_i,
    input logic                             seq_regs_rollback_d_i,
    input logic                             sig_rcv_confirm_q_i,
    input bya_epoch_info_t                  sync_rcv_oldest_q_i,
    input logic                             sync_rcv_apply_load_d_i,
    input logic                             sync_rcv_idle_q_i,
    input logic            [           1:0] sync_rcv_unconfirmed_q_i,
    input logic                             sync_rcv_stall_q_i,
    input logic                             mem_rcv_werr_q_i,
    input logic            [    ADDR_W-1:0] mem_rcv_werr_addr_q_i,
    input logic                             log_rcv_replay_q_i,
    input logic                             log_rcv_diff_q_i,
    input logic                             ckpt_rcv_ecc_corrected_q_i,
    input logic                             ckpt_rcv_inject_done_q_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    logic [DATA_W-1:0] prdata;
    logic              pready;
    logic              pslverr;
    bya_cfg_t          cfg;
    logic              apply_req;
    bya_ecc_inject_t   inject;
  } regs_out_t;

  regs_out_t gold;
  regs_out_t gate;

  // ==========================================================================
  // Both copies
  // ==========================================================================
  // The copies differ only in the record that takes their outputs
  `define BYA_REGS_PORTS(side) \
      .clk_i                     (clk_i), \
      .rst_ni                    (rst_ni), \
      .apb_psel_i                (apb_psel_i), \
      .apb_penable_i             (apb_penable_i), \
      .apb_pwrite_i              (apb_pwrite_i), \
      .apb_paddr_i               (apb_paddr_i), \
      .apb_pwdata_i              (apb_pwdata_i), \
      .apb_pstrb_i               (apb_pstrb_i), \
      .apb_prdata_o              (side.prdata), \
      .apb_pready_o              (side.pready), \
      .apb_pslverr_o             (side.pslverr), \
      .seq_regs_safe_state_q_i   (seq_regs_safe_state_q_i), \
      .seq_regs_recovery_q_i     (seq_regs_recovery_q_i), \
      .seq_regs_fault_d_i        (seq_regs_fault_d_i), \
      .seq_regs_rollback_d_i     (seq_regs_rollback_d_i), \
      .sig_rcv_confirm_q_i       (sig_rcv_confirm_q_i), \
      .sync_rcv_oldest_q_i       (sync_rcv_oldest_q_i), \
      .sync_rcv_apply_load_d_i   (sync_rcv_apply_load_d_i), \
      .sync_rcv_idle_q_i         (sync_rcv_idle_q_i), \
      .sync_rcv_unconfirmed_q_i  (sync_rcv_unconfirmed_q_i), \
      .sync_rcv_stall_q_i        (sync_rcv_stall_q_i), \
      .mem_rcv_werr_q_i          (mem_rcv_werr_q_i), \
      .mem_rcv_werr_addr_q_i     (mem_rcv_werr_addr_q_i), \
      .log_rcv_replay_q_i        (log_rcv_replay_q_i), \
      .log_rcv_diff_q_i          (log_rcv_diff_q_i), \
      .ckpt_rcv_ecc_corrected_q_i(ckpt_rcv_ecc_corrected_q_i), \
      .ckpt_rcv_inject_done_q_i  (ckpt_rcv_inject_done_q_i), \
      .rcv_all_cfg_q_o           (side.cfg), \
      .rcv_sync_apply_req_q_o    (side.apply_req), \
      .rcv_ckpt_inject_q_o       (side.inject)

  bya_recovery_regs u_gold (`BYA_REGS_PORTS(gold));

  bya_recovery_regs_mutant u_gate (`BYA_REGS_PORTS(gate));

  `undef BYA_REGS_PORTS

  bya_miter #(
      .WIDTH($bits(regs_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold),
      .gate_i(gate)
  );

  // ==========================================================================
  // Port rules
  // ==========================================================================
  // The APB4 requester follows every setup phase with the access phase, which
  // it holds until ready, and starts no access phase otherwise. It holds
  // direction, address, write data and strobes from setup through access
  // (Biya-DCLS Interface Specification, section 6). The other inputs are free.
  logic                  setup_q;
  logic                  wait_q;
  logic                  write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [    DATA_W-1:0] wdata_q;
  logic [    STRB_W-1:0] strb_q;

  // The requester's flops take no reset, so a transfer may also run on
  // through a reset of the register file. This is the weaker assumption.
  always_ff @(posedge clk_i) begin
    setup_q <= apb_psel_i && !apb_penable_i;
    wait_q  <= apb_psel_i && apb_penable_i && !gold.pready;
    write_q <= apb_pwrite_i;
    addr_q  <= apb_paddr_i;
    wdata_q <= apb_pwdata_i;
    strb_q  <= apb_pstrb_i;
  end

  always_comb begin
    if (setup_q || wait_q) begin
      assume (apb_psel_i && apb_penable_i);
      assume (apb_pwrite_i == write_q && apb_paddr_i == addr_q);
      assume (apb_pwdata_i == wdata_q && apb_pstrb_i == strb_q);
    end else begin
      assume (!(apb_psel_i && apb_penable_i));
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // M96 loads the select and error flops in every cycle, not only in setup
  // phases and wait states. The copies' flops differ only after an access or
  // an idle cycle, and the next access phase always follows a setup phase or
  // a wait, both of which load them in both copies from the same held signals.
  if (ROW == "M96") begin : g_m96
    always_comb begin
      assert (u_gate.pready_q == u_gold.pready_q);
      assert (u_gate.shadow_q == u_gold.shadow_q);
      assert (u_gate.active_q == u_gold.active_q);
      assert (u_gate.apply_req_q == u_gold.apply_req_q);
      assert (u_gate.inject_q == u_gold.inject_q);
      assert (u_gate.fault_valid_q == u_gold.fault_valid_q);
      assert (u_gate.fault_cause_q == u_gold.fault_cause_q);
      assert (u_gate.fault_epoch_q == u_gold.fault_epoch_q);
      assert (u_gate.fault_idx_q == u_gold.fault_idx_q);
      assert (u_gate.fault_pc_q == u_gold.fault_pc_q);
      assert (u_gate.fault_pri_sig_q == u_gold.fault_pri_sig_q);
      assert (u_gate.fault_chk_sig_q == u_gold.fault_chk_sig_q);
      assert (u_gate.fault_cycle_q == u_gold.fault_cycle_q);
      assert (u_gate.werr_valid_q == u_gold.werr_valid_q);
      assert (u_gate.werr_addr_q == u_gold.werr_addr_q);
      assert (u_gate.cycles_q == u_gold.cycles_q);
      assert (u_gate.cycles_hi_q == u_gold.cycles_hi_q);
      assert (u_gate.stall_cycles_q == u_gold.stall_cycles_q);
      assert (u_gate.confirmed_q == u_gold.confirmed_q);
      assert (u_gate.rollbacks_q == u_gold.rollbacks_q);
      assert (u_gate.ecc_corrected_q == u_gold.ecc_corrected_q);
      assert (u_gate.replay_diffs_q == u_gold.replay_diffs_q);
      assert (u_gate.replay_diff_seen_q == u_gold.replay_diff_seen_q);
      if (setup_q || wait_q) begin
        assert (u_gate.sel_q == u_gold.sel_q);
        assert (u_gate.err_q == u_gold.err_q);
      end
    end
  end

endmodule
