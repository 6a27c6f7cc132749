// ============================================================================
// bya_signature.sv : commit signatures, sync-point FIFO and compare
// ============================================================================

module bya_signature
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = SYNC_FIFO_DEPTH
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The bound assertions also use the reset, as their disable condition
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  bya_commit_beat_t pri_sig_commit_i,
    input  bya_fetch_req_t   pri_sig_fetch_req_i,
    input  bya_data_req_t    pri_sig_data_req_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the two readies and restore.active act on this unit
    input  bya_core_in_t     pri_sig_core_in_i,
    input  bya_restore_t     pri_sig_restore_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bya_commit_beat_t chk_sig_commit_i,
    input  bya_fetch_req_t   chk_sig_fetch_req_i,
    input  bya_data_req_t    chk_sig_data_req_i,
    // verilator lint_off UNUSEDSIGNAL
    input  bya_core_in_t     chk_sig_core_in_i,
    input  bya_restore_t     chk_sig_restore_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bya_close_t       sync_sig_close_d_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only flush and hold_confirm act on this unit
    input  bya_rollback_t    rcv_sig_ctl_q_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             sync_sig_fault_q_i,
    input  logic             mem_sig_fault_q_i,
    output bya_commit_beat_t sig_all_pri_commit_q_o,
    output bya_commit_beat_t sig_all_chk_commit_q_o,
    output bya_close_t       sig_all_close_q_o,
    output bya_epoch_event_t sig_all_confirm_q_o,
    output bya_epoch_event_t sig_sync_chk_close_q_o,
    output bya_fault_t       sig_rcv_fault_q_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [DEPTH-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam slot_t SLOT_FIRST = slot_t'(1'b1);

  logic flush;
  logic hold_confirm;

  assign flush        = rcv_sig_ctl_q_i.flush;
  assign hold_confirm = rcv_sig_ctl_q_i.hold_confirm;

  // ==========================================================================
  // Entry registers
  // ==========================================================================
  bya_close_t close_q;
  logic       flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= '0;
      flush_q <= 1'b0;
    end else begin
      close_q <= sync_sig_close_d_i;
      flush_q <= flush;
    end
  end

  assign sig_all_close_q_o = close_q;

  // ==========================================================================
  // Core signatures
  // ==========================================================================
  // The primary restarts at each close, the checker when it reaches the
  // head of the FIFO.
  bya_commit_beat_t pri_beat_q;
  bya_commit_beat_t chk_beat_q;
  bya_sig_t         pri_sig_after;
  bya_sig_t         chk_sig_after;
  logic             pri_restart;
  logic             chk_restart;

  assign pri_restart = flush | close_q.valid;

  bya_signature_core u_pri (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .commit_i   (pri_sig_commit_i),
      .fetch_req_i(pri_sig_fetch_req_i),
      .data_req_i (pri_sig_data_req_i),
      .core_in_i  (pri_sig_core_in_i),
      .restore_i  (pri_sig_restore_i),
      .restart_i  (pri_restart),
      .beat_q_o   (pri_beat_q),
      .sig_after_o(pri_sig_after)
  );

  bya_signature_core u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .commit_i   (chk_sig_commit_i),
      .fetch_req_i(chk_sig_fetch_req_i),
      .data_req_i (chk_sig_data_req_i),
      .core_in_i  (chk_sig_core_in_i),
      .restore_i  (chk_sig_restore_i),
      .restart_i  (chk_restart),
      .beat_q_o   (chk_beat_q),
      .sig_after_o(chk_sig_after)
  );

  assign sig_all_pri_commit_q_o = pri_beat_q;
  assign sig_all_chk_commit_q_o = chk_beat_q;

  // ==========================================================================
  // Sync-point FIFO
  // ==========================================================================
  // Slots are selected one-hot, so that no read index can pass the end of the array
  bya_sync_entry_t [DEPTH-1:0] fifo_q;
  bya_sync_entry_t             fifo_push_entry;
  bya_sync_entry_t             fifo_head;
  slot_t                       fifo_write_sel_q;
  slot_t                       fifo_read_sel_q;
  count_t                      fifo_count_q;
  count_t                      fifo_count_d;
  logic                        fifo_push;
  logic                        fifo_pop;
  logic                        fifo_head_valid;

  function automatic slot_t next_slot(slot_t sel);
    return (sel << 1) | (sel >> (DEPTH - 1));
  endfunction

  // A close decided in the flush cycle belongs to the discarded epochs
  assign fifo_push       = close_q.valid & ~flush & ~flush_q;
  assign fifo_head_valid = (fifo_count_q != '0);

  assign fifo_push_entry = '{signature: pri_sig_after, count: close_q.count, epoch: close_q.epoch};

  always_comb begin
    fifo_head = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (fifo_read_sel_q[i]) begin
        fifo_head = fifo_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (fifo_push && fifo_write_sel_q[i]) begin
        fifo_q[i] <= fifo_push_entry;
      end
    end
  end

  always_comb begin
    fifo_count_d = fifo_count_q;
    if (fifo_push && !fifo_pop) begin
      fifo_count_d = fifo_count_q + 1'b1;
    end else if (fifo_pop && !fifo_push) begin
      fifo_count_d = fifo_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_write_sel_q <= SLOT_FIRST;
      fifo_read_sel_q  <= SLOT_FIRST;
      fifo_count_q     <= '0;
    end else if (flush) begin
      fifo_write_sel_q <= SLOT_FIRST;
      fifo_read_sel_q  <= SLOT_FIRST;
      fifo_count_q     <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_sel_q <= next_slot(fifo_write_sel_q);
      end
      if (fifo_pop) begin
        fifo_read_sel_q <= next_slot(fifo_read_sel_q);
      end
      fifo_count_q <= fifo_count_d;
    end
  end

  // ==========================================================================
  // Checker close
  // ==========================================================================
  // The incremented count is kept in its own register, so the close decision
  // is a mux and one compare with no carry chain in front of it.
  bya_icount_t chk_count_q;
  bya_icount_t chk_count_inc_q;
  bya_icount_t chk_count_after;
  logic        chk_last;
  logic        chk_close;

  assign chk_last        = chk_beat_q.valid & chk_beat_q.last;
  assign chk_count_after = chk_last ? chk_count_inc_q : chk_count_q;
  assign chk_close       = fifo_head_valid & (chk_count_after == fifo_head.count) & ~flush;
  assign chk_restart     = flush | chk_close;
  assign fifo_pop        = chk_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_count_q     <= '0;
      chk_count_inc_q <= ICOUNT_W'(1);
    end else if (chk_restart) begin
      chk_count_q     <= '0;
      chk_count_inc_q <= ICOUNT_W'(1);
    end else if (chk_last) begin
      chk_count_q     <= chk_count_inc_q;
      chk_count_inc_q <= chk_count_inc_q + 1'b1;
    end
  end

  // ==========================================================================
  // Compare stage
  // ==========================================================================
  logic          compare_valid_s2;
  bya_epoch_id_t compare_epoch_s2;
  bya_sig_t      compare_pri_sig_s2;
  bya_sig_t      compare_chk_sig_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_s2 <= 1'b0;
      compare_epoch_s2 <= '0;
    end else begin
      compare_valid_s2 <= chk_close;
      if (chk_close) begin
        compare_epoch_s2 <= fifo_head.epoch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_close) begin
      compare_pri_sig_s2 <= fifo_head.signature;
      compare_chk_sig_s2 <= chk_sig_after;
    end
  end

  assign sig_sync_chk_close_q_o = '{valid: compare_valid_s2, epoch: compare_epoch_s2};

  // ==========================================================================
  // Event stage
  // ==========================================================================
  // After a mismatch every later result is held back until the flush,
  // because the epochs behind it are rolled back with it. Results are also
  // held back while a rollback owns the cores, to avoid a second fault.
  logic             sig_equal;
  logic             mismatch;
  logic             mismatch_seen_q;
  logic             event_block;
  bya_epoch_event_t confirm_s3;
  logic             fault_valid_s3;
  bya_sig_t         fault_pri_sig_s3;
  bya_sig_t         fault_chk_sig_s3;

  assign sig_equal   = (compare_pri_sig_s2 == compare_chk_sig_s2);
  assign mismatch    = compare_valid_s2 & ~sig_equal & ~flush;
  assign event_block = mismatch_seen_q | hold_confirm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_seen_q <= 1'b0;
      confirm_s3      <= '0;
      fault_valid_s3  <= 1'b0;
    end else begin
      mismatch_seen_q  <= ~flush & (mismatch_seen_q | mismatch);
      confirm_s3.valid <= compare_valid_s2 & sig_equal & ~flush & ~event_block;
      fault_valid_s3   <= mismatch & ~event_block;
      if (compare_valid_s2) begin
        confirm_s3.epoch <= compare_epoch_s2;
      end
    end
  end

  // The fault record is reset so that it never carries X to the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pri_sig_s3 <= '0;
      fault_chk_sig_s3 <= '0;
    end else if (mismatch && !event_block) begin
      fault_pri_sig_s3 <= compare_pri_sig_s2;
      fault_chk_sig_s3 <= compare_chk_sig_s2;
    end
  end

  // Hold-confirm also masks a registered event in the cycle it rises. A fault report of the
  // sync controller or the memory path blocks the confirm of its own cycle, because
  // hold_confirm rises only in the next. The blocking terms all come from flops to keep
  // the confirm stage at one gate.
  logic confirm_block;

  assign confirm_block = hold_confirm | sync_sig_fault_q_i | mem_sig_fault_q_i;

  always_comb begin
    sig_all_confirm_q_o       = confirm_s3;
    sig_all_confirm_q_o.valid = confirm_s3.valid & ~confirm_block;
    sig_rcv_fault_q_o.valid   = fault_valid_s3 & ~hold_confirm;
    sig_rcv_fault_q_o.cause   = sig_rcv_fault_q_o.valid ? CAUSE_MISMATCH : CAUSE_NONE;
    sig_rcv_fault_q_o.pri_sig = fault_pri_sig_s3;
    sig_rcv_fault_q_o.chk_sig = fault_chk_sig_s3;
  end

endmodule
