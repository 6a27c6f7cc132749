// ============================================================================
// bya_state_ckpt_restore_equiv.sv : restore sequencer and its mutant side by side
// ============================================================================

module bya_state_ckpt_restore_equiv
  import bya_pkg::*;
  import bya_secded_pkg::*;
#(
    parameter string ROW = ""
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic            [IMAGE_WORDS-1:0][CODE_W-1:0] image_code_i,
    input logic                                          merge_pending_i,
    input bya_ecc_inject_t                               inject_i,
    input logic            [    RETRY_W-1:0]             rcv_budget_i,
    input logic            [   WINDOW_W-1:0]             rcv_window_i,
    input logic                                          rcv_pri_halt_i,
    input bya_fault_t                                    rcv_sig_fault_i,
    input bya_fault_t                                    rcv_sync_fault_i,
    input bya_fault_t                                    rcv_mem_fault_i,
    input logic                                          rcv_confirm_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    bya_restore_t           restore;
    logic                   restore_done;
    logic                   ecc_corrected;
    logic                   ecc_fatal;
    logic                   inject_done;
    logic                   writeback_valid;
    logic [IMAGE_IDX_W-1:0] writeback_index;
    bya_code_t              writeback_code;
    logic                   read;
    logic                   busy;
    bya_rollback_t          ctl;
    bya_fault_t             seq_fault;
    logic                   seq_rollback;
  } restore_out_t;

  restore_out_t gold;
  restore_out_t gate;
  restore_out_t gold_seen;
  restore_out_t gate_seen;

  // ==========================================================================
  // Both copies
  // ==========================================================================
  // Each copy takes its restore start from its own recovery sequencer, which
  // sees that copy's restore done and ECC fatal as in the block. The image,
  // the merge flag, the injection and the sequencer's other inputs are free.
  `define BYA_RESTORE_PORTS(side) \
      .clk_i              (clk_i), \
      .rst_ni             (rst_ni), \
      .image_code_i       (image_code_i), \
      .restore_start_i    (side.ctl.restore_start), \
      .merge_pending_i    (merge_pending_i), \
      .inject_i           (inject_i), \
      .restore_q_o        (side.restore), \
      .restore_done_q_o   (side.restore_done), \
      .ecc_corrected_q_o  (side.ecc_corrected), \
      .ecc_fatal_q_o      (side.ecc_fatal), \
      .inject_done_q_o    (side.inject_done), \
      .writeback_valid_d_o(side.writeback_valid), \
      .writeback_index_d_o(side.writeback_index), \
      .writeback_code_d_o (side.writeback_code), \
      .read_o             (side.read), \
      .busy_o             (side.busy)

  bya_state_ckpt_restore u_gold (`BYA_RESTORE_PORTS(gold));

  bya_state_ckpt_restore_mutant u_gate (`BYA_RESTORE_PORTS(gate));

  `undef BYA_RESTORE_PORTS

  `define BYA_SEQ_PORTS(side) \
      .clk_i                    (clk_i), \
      .rst_ni                   (rst_ni), \
      .cfg_budget_i             (rcv_budget_i), \
      .cfg_window_i             (rcv_window_i), \
      .pri_rcv_halt_q_i         (rcv_pri_halt_i), \
      .sig_rcv_fault_q_i        (rcv_sig_fault_i), \
      .sync_rcv_fault_q_i       (rcv_sync_fault_i), \
      .mem_rcv_fault_q_i        (rcv_mem_fault_i), \
      .sig_rcv_confirm_q_i      (rcv_confirm_i), \
      .ckpt_rcv_restore_done_q_i(side.restore_done), \
      .ckpt_rcv_ecc_fatal_q_i   (side.ecc_fatal), \
      .rcv_all_ctl_q_o          (side.ctl), \
      .seq_regs_fault_d_o       (side.seq_fault), \
      .seq_regs_rollback_d_o    (side.seq_rollback)

  bya_recovery_seq u_gold_seq (`BYA_SEQ_PORTS(gold));

  bya_recovery_seq u_gate_seq (`BYA_SEQ_PORTS(gate));

  `undef BYA_SEQ_PORTS

  // Only the checkpoint unit's bound checker reads busy, so busy is not
  // compared. Its one effect in the design is the start gate inside each
  // copy, which the compare of the read strobe and restore port covers.
  always_comb begin
    gold_seen      = gold;
    gate_seen      = gate;
    gold_seen.busy = 1'b0;
    gate_seen.busy = 1'b0;
  end

  bya_miter #(
      .WIDTH($bits(restore_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold_seen),
      .gate_i(gate_seen)
  );

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Encoding of the sequencer's and the unit's states
  localparam logic [2:0] SEQ_RESTORE = 3'd3;
  localparam logic [2:0] SEQ_WAIT = 3'd4;
  localparam logic [2:0] SEQ_SAFE = 3'd7;
  localparam logic [1:0] RESTORE_IDLE = 2'd0;
  localparam logic [1:0] RESTORE_WAIT = 2'd1;

  logic [2:0] seq_state;

  assign seq_state = u_gold_seq.state_q;

  // M19 keeps busy low in the wait and read states while no read is in
  // flight. A restore runs only while the sequencer waits for its done or
  // sits in the safe state, and the sequencer raises the start only in its
  // restore state, so neither copy sees a start while busy and both accept
  // the same starts.
  if (ROW == "M19") begin : g_m19
    always_comb begin
      assert (u_gate_seq.state_q == u_gold_seq.state_q);
      assert (u_gate_seq.timer_q == u_gold_seq.timer_q);
      assert (u_gate_seq.window_left_q == u_gold_seq.window_left_q);
      assert (u_gate_seq.window_count_q == u_gold_seq.window_count_q);
      assert (gold.ctl.restore_start == (seq_state == SEQ_RESTORE));

      assert (u_gate.state_q == u_gold.state_q);
      assert (u_gate.read_index_q == u_gold.read_index_q);
      assert (u_gate.read_valid_s1_q == u_gold.read_valid_s1_q);
      assert (u_gate.read_index_s1_q == u_gold.read_index_s1_q);
      assert (u_gate.read_code_s1_q == u_gold.read_code_s1_q);

      if (gold.busy) assert (seq_state inside {SEQ_WAIT, SEQ_SAFE});
      if (gold.restore_done) assert (!gold.busy);
      if (gold.restore.active && !u_gold.read_valid_s1_q) assert (u_gold.state_q == RESTORE_IDLE);
      if (u_gold.read_valid_s1_q) assert (u_gold.state_q != RESTORE_WAIT);
    end
  end

endmodule
