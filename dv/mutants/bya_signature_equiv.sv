// ============================================================================
// bya_signature_equiv.sv : signature unit and its mutant side by side
// ============================================================================

module bya_signature_equiv
  import bya_pkg::*;
#(
    parameter string ROW = ""
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input bya_commit_beat_t                pri_sig_commit_i,
    input bya_fetch_req_t                  pri_sig_fetch_req_i,
    input bya_data_req_t                   pri_sig_data_req_i,
    input bya_core_in_t                    pri_sig_core_in_i,
    input bya_restore_t                    pri_sig_restore_i,
    input bya_commit_beat_t                chk_sig_commit_i,
    input bya_fetch_req_t                  chk_sig_fetch_req_i,
    input bya_data_req_t                   chk_sig_data_req_i,
    input bya_core_in_t                    chk_sig_core_in_i,
    input bya_restore_t                    chk_sig_restore_i,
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
  sig_out_t gold_seen;
  sig_out_t gate_seen;

  // ==========================================================================
  // Both copies
  // ==========================================================================
  // Each copy drives its own recovery sequencer, whose control comes back to
  // it as in the block. The sequencer's other inputs are free. The copies
  // differ only in the record that takes their outputs.
  `define BYA_SIGNATURE_PORTS(side) \
      .clk_i                 (clk_i), \
      .rst_ni                (rst_ni), \
      .pri_sig_commit_i      (pri_sig_commit_i), \
      .pri_sig_fetch_req_i   (pri_sig_fetch_req_i), \
      .pri_sig_data_req_i    (pri_sig_data_req_i), \
      .pri_sig_core_in_i     (pri_sig_core_in_i), \
      .pri_sig_restore_i     (pri_sig_restore_i), \
      .chk_sig_commit_i      (chk_sig_commit_i), \
      .chk_sig_fetch_req_i   (chk_sig_fetch_req_i), \
      .chk_sig_data_req_i    (chk_sig_data_req_i), \
      .chk_sig_core_in_i     (chk_sig_core_in_i), \
      .chk_sig_restore_i     (chk_sig_restore_i), \
      .sync_sig_close_d_i    (sync_sig_close_d_i), \
      .rcv_sig_ctl_q_i       (side.ctl), \
      .sync_sig_fault_q_i    (rcv_sync_fault_i.valid), \
      .mem_sig_fault_q_i     (rcv_mem_fault_i.valid), \
      .sig_all_pri_commit_q_o(side.pri_commit), \
      .sig_all_chk_commit_q_o(side.chk_commit), \
      .sig_all_close_q_o     (side.close), \
      .sig_all_confirm_q_o   (side.confirm), \
      .sig_sync_chk_close_q_o(side.chk_close), \
      .sig_rcv_fault_q_o     (side.fault)

  bya_signature u_gold (`BYA_SIGNATURE_PORTS(gold));

  bya_signature_mutant u_gate (`BYA_SIGNATURE_PORTS(gate));

  `undef BYA_SIGNATURE_PORTS

  `define BYA_SEQ_PORTS(side) \
      .clk_i                    (clk_i), \
      .rst_ni                   (rst_ni), \
      .cfg_budget_i             (rcv_budget_i), \
      .cfg_window_i             (rcv_window_i), \
      .pri_rcv_halt_q_i         (rcv_pri_halt_i), \
      .sig_rcv_fault_q_i        (side.fault), \
      .sync_rcv_fault_q_i       (rcv_sync_fault_i), \
      .mem_rcv_fault_q_i        (rcv_mem_fault_i), \
      .sig_rcv_confirm_q_i      (side.confirm.valid), \
      .ckpt_rcv_restore_done_q_i(rcv_restore_done_i), \
      .ckpt_rcv_ecc_fatal_q_i   (rcv_ecc_fatal_i), \
      .rcv_all_ctl_q_o          (side.ctl), \
      .seq_regs_fault_d_o       (side.seq_fault), \
      .seq_regs_rollback_d_o    (side.seq_rollback)

  bya_recovery_seq u_gold_seq (`BYA_SEQ_PORTS(gold));

  bya_recovery_seq u_gate_seq (`BYA_SEQ_PORTS(gate));

  `undef BYA_SEQ_PORTS

  // The block reads the signatures of the fault record only through the
  // sequencer, which takes them from a valid record alone, so they are
  // compared only with their valid. The sequencer's own record is compared
  // in full.
  always_comb begin
    gold_seen = gold;
    gate_seen = gate;
    if (!gold.fault.valid) begin
      gold_seen.fault.pri_sig = '0;
      gold_seen.fault.chk_sig = '0;
    end
    if (!gate.fault.valid) begin
      gate_seen.fault.pri_sig = '0;
      gate_seen.fault.chk_sig = '0;
    end
  end

  bya_miter #(
      .WIDTH($bits(sig_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold_seen),
      .gate_i(gate_seen)
  );

  // ==========================================================================
  // Port rules
  // ==========================================================================
  // Encoding of the sequencer's states
  localparam logic [2:0] SEQ_HALT = 3'd1;
  localparam logic [2:0] SEQ_FLUSH = 3'd2;
  localparam logic [2:0] SEQ_RESTORE = 3'd3;
  localparam logic [2:0] SEQ_WAIT = 3'd4;
  localparam logic [2:0] SEQ_SAFE = 3'd7;

  logic [2:0] seq_state;
  logic       seq_halted;
  logic       seq_flushed;

  assign seq_state   = u_gold_seq.state_q;
  assign seq_halted  = seq_state inside {SEQ_HALT, SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT, SEQ_SAFE};
  assign seq_flushed = seq_state inside {SEQ_FLUSH, SEQ_RESTORE, SEQ_WAIT};

  // No epoch closes from the flush until the release. The flush empties the
  // open epoch, the halted primary commits nothing (lockstep port rule 2),
  // and an epoch with no instruction is never closed. The sync controller's
  // miter proves its side of this (empty open epoch and halted primary in
  // the restore states).
  always_comb begin
    if (seq_flushed) assume (!sync_sig_close_d_i.valid);
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Both sequencers hold the same state, and their control is a function of
  // it
  always_comb begin
    assert (u_gate_seq.state_q == u_gold_seq.state_q);
    assert (u_gate_seq.timer_q == u_gold_seq.timer_q);
    assert (u_gate_seq.window_left_q == u_gold_seq.window_left_q);
    assert (u_gate_seq.window_count_q == u_gold_seq.window_count_q);
    assert (gold.ctl.hold_confirm == seq_halted);
    assert (gold.ctl.flush == (seq_state == SEQ_FLUSH));
  end

  // The copies share their CRC networks (the netlist changes of this
  // harness), which is sound only while each pair's inputs are equal
  always_comb begin
    assert (u_gate.u_pri.u_crc64.crc_i == u_gold.u_pri.u_crc64.crc_i);
    assert (u_gate.u_pri.u_crc64.data_i == u_gold.u_pri.u_crc64.data_i);
    assert (u_gate.u_chk.u_crc64.crc_i == u_gold.u_chk.u_crc64.crc_i);
    assert (u_gate.u_chk.u_crc64.data_i == u_gold.u_chk.u_crc64.data_i);
    assert (u_gate.u_pri.u_request_crc64.data_i == u_gold.u_pri.u_request_crc64.data_i);
    assert (u_gate.u_chk.u_request_crc64.data_i == u_gold.u_chk.u_request_crc64.data_i);
  end

  // M06 blocks events only when a mismatch was seen and hold_confirm is high.
  // A mismatch seen with hold_confirm low is the cycle of its own fault
  // report, after which the sequencer holds confirms. The copies' events
  // differ only under hold_confirm, which masks them, and no compare runs
  // from the flush to the release, so they agree again when it falls.
  if (ROW == "M06") begin : g_m06
    always_comb begin
      assert (u_gate.u_pri.beat_q == u_gold.u_pri.beat_q);
      assert (u_gate.u_chk.beat_q == u_gold.u_chk.beat_q);
      assert (u_gate.u_pri.accept_q == u_gold.u_pri.accept_q);
      assert (u_gate.u_chk.accept_q == u_gold.u_chk.accept_q);
      assert (u_gate.u_pri.restore_q == u_gold.u_pri.restore_q);
      assert (u_gate.u_chk.restore_q == u_gold.u_chk.restore_q);
      assert (u_gate.u_pri.pending_q == u_gold.u_pri.pending_q);
      assert (u_gate.u_chk.pending_q == u_gold.u_chk.pending_q);
      assert (u_gate.u_pri.request_crc_q == u_gold.u_pri.request_crc_q);
      assert (u_gate.u_chk.request_crc_q == u_gold.u_chk.request_crc_q);
      assert (u_gate.u_pri.sig_q == u_gold.u_pri.sig_q);
      assert (u_gate.u_chk.sig_q == u_gold.u_chk.sig_q);
      assert (u_gate.close_q == u_gold.close_q);
      assert (u_gate.flush_q == u_gold.flush_q);
      assert (u_gate.fifo_q == u_gold.fifo_q);
      assert (u_gate.fifo_write_sel_q == u_gold.fifo_write_sel_q);
      assert (u_gate.fifo_read_sel_q == u_gold.fifo_read_sel_q);
      assert (u_gate.fifo_count_q == u_gold.fifo_count_q);
      assert (u_gate.chk_count_q == u_gold.chk_count_q);
      assert (u_gate.chk_count_inc_q == u_gold.chk_count_inc_q);
      assert (u_gate.compare_valid_s2 == u_gold.compare_valid_s2);
      assert (u_gate.compare_epoch_s2 == u_gold.compare_epoch_s2);
      assert (u_gate.compare_pri_sig_s2 == u_gold.compare_pri_sig_s2);
      assert (u_gate.compare_chk_sig_s2 == u_gold.compare_chk_sig_s2);
      assert (u_gate.mismatch_seen_q == u_gold.mismatch_seen_q);
      assert (u_gate.confirm_s3.epoch == u_gold.confirm_s3.epoch);

      if (!gold.ctl.hold_confirm) begin
        assert (u_gate.confirm_s3.valid == u_gold.confirm_s3.valid);
        assert (u_gate.fault_valid_s3 == u_gold.fault_valid_s3);
      end
      if (u_gold.mismatch_seen_q && !gold.ctl.hold_confirm) begin
        assert (u_gold.fault_valid_s3);
      end
      if (u_gold.fault_valid_s3) begin
        assert (u_gate.fault_pri_sig_s3 == u_gold.fault_pri_sig_s3);
        assert (u_gate.fault_chk_sig_s3 == u_gold.fault_chk_sig_s3);
      end

      if (seq_state inside {SEQ_RESTORE, SEQ_WAIT}) begin
        assert (u_gold.fifo_count_q == '0);
        assert (!u_gold.close_q.valid);
        assert (!u_gold.compare_valid_s2);
        assert (!u_gold.mismatch_seen_q);
        assert (!u_gold.confirm_s3.valid && !u_gate.confirm_s3.valid);
        assert (!u_gold.fault_valid_s3 && !u_gate.fault_valid_s3);
      end
    end
  end

endmodule
