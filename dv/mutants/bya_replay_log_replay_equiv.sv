// ============================================================================
// bya_replay_log_replay_equiv.sv : replay stage and its mutant side by side
// ============================================================================

module bya_replay_log_replay_equiv
  import bya_pkg::*;
  import bya_replay_log_pkg::*;
#(
    parameter int unsigned PTR_W = 8,
    parameter string       ROW   = ""
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [IRQ_W-1:0] irq_i,
    input bya_cfg_t cfg_i,
    input bya_commit_beat_t beat_i,
    input bya_instr_idx_t beat_idx_i,
    input logic flush_i,
    input logic armed_q_i,
    input logic irq_mask_q_i,
    input logic [PTR_W:0] start_i,
    input logic [PTR_W:0] end_q_i,
    input logic wr_i,
    input logic pend_valid_q_i,
    input logic pend_done_q_i,
    input logic [PTR_W:0] pend_ptr_q_i,
    input bya_log_entry_t pend_entry_q_i,
    input logic pend_fill_i,
    input bya_devread_done_t done_i,
    input logic [LOG_RAM_W-1:0] ram_rdata_i,
    input bya_devread_alloc_t req_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    logic rd_o;
    logic [PTR_W-1:0] rd_addr_o;
    logic consume_o;
    logic drop_o;
    logic beat_diff_o;
    logic diff_o;
    bya_replay_rsp_t rsp_q_o;
    logic [IRQ_W-1:0] irq_o;
    logic halt_o;
  } replay_out_t;

  replay_out_t gold;
  replay_out_t gate;

  // The copies differ only in the record that takes their outputs
  `define BYA_REPLAY_PORTS(side) \
      .clk_i         (clk_i), \
      .rst_ni        (rst_ni), \
      .irq_i         (irq_i), \
      .cfg_i         (cfg_i), \
      .beat_i        (beat_i), \
      .beat_idx_i    (beat_idx_i), \
      .flush_i       (flush_i), \
      .armed_q_i     (armed_q_i), \
      .irq_mask_q_i  (irq_mask_q_i), \
      .start_i       (start_i), \
      .end_q_i       (end_q_i), \
      .wr_i          (wr_i), \
      .pend_valid_q_i(pend_valid_q_i), \
      .pend_done_q_i (pend_done_q_i), \
      .pend_ptr_q_i  (pend_ptr_q_i), \
      .pend_entry_q_i(pend_entry_q_i), \
      .pend_fill_i   (pend_fill_i), \
      .done_i        (done_i), \
      .ram_rdata_i   (ram_rdata_i), \
      .req_i         (req_i), \
      .rd_o          (side.rd_o), \
      .rd_addr_o     (side.rd_addr_o), \
      .consume_o     (side.consume_o), \
      .drop_o        (side.drop_o), \
      .beat_diff_o   (side.beat_diff_o), \
      .diff_o        (side.diff_o), \
      .rsp_q_o       (side.rsp_q_o), \
      .irq_o         (side.irq_o), \
      .halt_o        (side.halt_o)

  bya_replay_log_replay #(.PTR_W(PTR_W)) u_gold (`BYA_REPLAY_PORTS(gold));

  bya_replay_log_replay_mutant #(.PTR_W(PTR_W)) u_gate (`BYA_REPLAY_PORTS(gate));

  `undef BYA_REPLAY_PORTS

  bya_miter #(
      .WIDTH($bits(replay_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold),
      .gate_i(gate)
  );

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // M23 resets the wake flag high. The copies differ in that flag alone, and
  // only while the kept wake lines are zero, so the lines presented are the
  // same.
  if (ROW == "M23") begin : g_m23
    always_comb begin
      for (int slot = 0; slot < 2; slot++) begin
        assert (u_gate.slot_q[slot] == u_gold.slot_q[slot]);
      end
      assert (u_gate.fill_q == u_gold.fill_q);
      assert (u_gate.inflight_q == u_gold.inflight_q);
      assert (u_gate.inflight_ptr_q == u_gold.inflight_ptr_q);
      assert (u_gate.fresh_q == u_gold.fresh_q);
      assert (u_gate.req_q == u_gold.req_q);
      assert (u_gate.wake_lines_q == u_gold.wake_lines_q);
      if (u_gate.wake_valid_q != u_gold.wake_valid_q) begin
        assert (u_gold.wake_lines_q == '0);
      end
    end
  end

endmodule
