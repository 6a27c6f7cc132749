// ============================================================================
// bya_state_ckpt_chk.sv : assertions of the state checkpoint
// ============================================================================

// A checker watches only some fields of its inputs
// verilator lint_off UNUSEDSIGNAL
module bya_state_ckpt_chk
  import bya_pkg::*;
  import bya_secded_pkg::bya_code_t;
#(
    parameter int unsigned SLOTS   = MAX_UNCONFIRMED,
    parameter int unsigned SLOT_W  = $clog2(SLOTS),
    parameter int unsigned COUNT_W = $clog2(SLOTS + 1)
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input bya_commit_beat_t                                    sig_ckpt_commit_q_i,
    input bya_close_t                                          sig_ckpt_close_q_i,
    input bya_epoch_event_t                                    sig_ckpt_confirm_q_i,
    input bya_rollback_t                                       rcv_ckpt_ctl_q_i,
    input bya_ecc_inject_t                                     rcv_ckpt_inject_q_i,
    input logic                                                ckpt_sync_merge_busy_q_o,
    input bya_restore_t                                        ckpt_pri_restore_q_o,
    input bya_restore_t                                        ckpt_chk_restore_q_o,
    input logic                                                ckpt_rcv_restore_done_q_o,
    input logic                                                ckpt_rcv_ecc_corrected_q_o,
    input logic                                                ckpt_rcv_ecc_fatal_q_o,
    input logic                                                ckpt_rcv_inject_done_q_o,
    input logic             [     SLOT_W-1:0]                  slot_open_q,
    input logic             [     SLOT_W-1:0]                  slot_oldest_q,
    input logic             [    COUNT_W-1:0]                  slot_closed_q,
    input logic             [      SLOTS-1:0][ EPOCH_ID_W-1:0] slot_epoch_q,
    input logic             [      SLOTS-1:0][IMAGE_WORDS-1:0] delta_dirty_q,
    input bya_code_t        [      SLOTS-1:0][IMAGE_WORDS-1:0] delta_code_q,
    input logic                                                merge_valid_q,
    input logic             [     SLOT_W-1:0]                  merge_slot_q,
    input logic                                                confirm_accept,
    input bya_code_t        [IMAGE_WORDS-1:0]                  image_code_q,
    input logic                                                writeback_valid_d,
    input logic             [IMAGE_IDX_W-1:0]                  writeback_index_d,
    input logic                                                restore_read,
    input logic                                                restore_busy
);

  // Restore bound from the merge, stream and pipeline budgets
  localparam int unsigned MERGE_CYCLES_MAX = 4;
  localparam int unsigned PIPE_CYCLES_MAX = 3;
  localparam int unsigned RESTORE_CYCLES_MAX = MERGE_CYCLES_MAX + IMAGE_WORDS + PIPE_CYCLES_MAX;

  localparam logic [COUNT_W-1:0] SLOTS_FULL = COUNT_W'(SLOTS);

  default clocking @(posedge clk_i);
  endclocking

  // Assertions sample the reset as a plain signal, which is intended here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  logic             flush;
  bya_commit_beat_t beat;
  bya_restore_t     port;

  assign flush = rcv_ckpt_ctl_q_i.flush;
  assign beat  = sig_ckpt_commit_q_i;
  assign port  = ckpt_pri_restore_q_o;

  // ==========================================================================
  // Input protocol
  // ==========================================================================
  // rd_index 0 is the PC slot and is dropped by the unit
  a_rd_index_legal :
  assert property (beat.valid && beat.rd_valid |->
                   beat.rd_index != IMG_PC && beat.rd_index < IMAGE_IDX_W'(IMAGE_WORDS));

  a_beat_has_open_slot :
  assert property (beat.valid && !flush |-> slot_closed_q != SLOTS_FULL);

  a_close_has_open_slot :
  assert property (sig_ckpt_close_q_i.valid && !flush |-> slot_closed_q != SLOTS_FULL);

  a_confirm_has_slot :
  assert property (sig_ckpt_confirm_q_i.valid |-> slot_closed_q != '0);

  a_confirm_is_oldest :
  assert property (confirm_accept |-> sig_ckpt_confirm_q_i.epoch == slot_epoch_q[slot_oldest_q]);

  a_start_when_idle :
  assert property (rcv_ckpt_ctl_q_i.restore_start |-> !restore_busy);

  a_no_confirm_in_restore :
  assert property (confirm_accept |-> !restore_busy);

  // ==========================================================================
  // Slot pointers
  // ==========================================================================
  function automatic logic [SLOT_W-1:0] slot_add(logic [SLOT_W-1:0] slot, int unsigned count);
    int unsigned sum;
    sum = count + 32'(slot);
    return (sum >= SLOTS) ? SLOT_W'(sum - SLOTS) : SLOT_W'(sum);
  endfunction

  function automatic int unsigned slot_distance(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] oldest);
    int unsigned from;
    int unsigned to;
    from = 32'(oldest);
    to   = 32'(slot);
    return (to >= from) ? to - from : to + SLOTS - from;
  endfunction

  a_pointers_in_range :
  assert property (32'(slot_open_q) < SLOTS && 32'(slot_oldest_q) < SLOTS);

  a_open_follows_closed :
  assert property (slot_open_q == slot_add(slot_oldest_q, 32'(slot_closed_q)));

  a_flush_drops_slots :
  assert property ($past(flush) |-> slot_closed_q == '0);

  // ==========================================================================
  // Delta FIFO and merge
  // ==========================================================================
  a_merge_at_confirm :
  assert property (merge_valid_q |-> $past(sig_ckpt_confirm_q_i.valid));

  a_busy_is_merge :
  assert property (ckpt_sync_merge_busy_q_o == merge_valid_q);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic slot_in_use;

    assign slot_in_use = (slot_distance(
        SLOT_W'(unsigned'(s)), slot_oldest_q
    ) < 32'(slot_closed_q)) || (slot_open_q == SLOT_W'(unsigned'(s))) ||
        (merge_valid_q && merge_slot_q == SLOT_W'(unsigned'(s)));

    a_dirty_only_when_open :
    assert property ((delta_dirty_q[s] & ~$past(
        delta_dirty_q[s]
    )) != '0 |-> $past(
        slot_open_q == SLOT_W'(unsigned'(s)) && slot_closed_q != SLOTS_FULL && beat.valid && !flush
    ));

    a_free_slot_clean :
    assert property (!slot_in_use |-> delta_dirty_q[s] == '0);

    for (genvar i = 0; i < IMAGE_WORDS; i++) begin : g_word
      a_code_only_when_open :
      assert property (delta_dirty_q[s][i] && $past(
          delta_dirty_q[s][i]
      ) && delta_code_q[s][i] != $past(
          delta_code_q[s][i]
      ) |-> $past(
          slot_open_q == SLOT_W'(unsigned'(s))
      ));
    end
  end

  logic [IMAGE_WORDS-1:0] merge_mask;
  logic [IMAGE_WORDS-1:0] writeback_mask;

  always_comb begin
    merge_mask     = merge_valid_q ? delta_dirty_q[merge_slot_q] : '0;
    writeback_mask = '0;
    if (writeback_valid_d) writeback_mask[writeback_index_d] = 1'b1;
  end

  for (genvar i = 0; i < IMAGE_WORDS; i++) begin : g_image
    a_image_written_by_merge_or_writeback :
    assert property (image_code_q[i] != $past(
        image_code_q[i]
    ) |-> $past(
        merge_mask[i] || writeback_mask[i]
    ));
  end

  // ==========================================================================
  // Restore stream
  // ==========================================================================
  logic [IMAGE_IDX_W:0] write_count_q;
  logic [          7:0] restore_cycles_q;
  logic                 restore_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q     <= '0;
      restore_cycles_q  <= '0;
      restore_pending_q <= 1'b0;
    end else begin
      if (port.write) begin
        write_count_q <= write_count_q + 1'b1;
      end else if (!port.active) begin
        write_count_q <= '0;
      end

      if (rcv_ckpt_ctl_q_i.restore_start && !restore_busy) begin
        restore_pending_q <= 1'b1;
        restore_cycles_q  <= 8'd1;
      end else if (ckpt_rcv_restore_done_q_o) begin
        restore_pending_q <= 1'b0;
      end else if (restore_pending_q && restore_cycles_q != '1) begin
        restore_cycles_q <= restore_cycles_q + 1'b1;
      end
    end
  end

  a_ports_identical :
  assert property (ckpt_pri_restore_q_o == ckpt_chk_restore_q_o);

  a_pri_write_needs_active :
  assert property (!ckpt_pri_restore_q_o.active |-> !ckpt_pri_restore_q_o.write);

  a_chk_write_needs_active :
  assert property (!ckpt_chk_restore_q_o.active |-> !ckpt_chk_restore_q_o.write);

  a_active_writes :
  assert property (port.active |-> port.write);

  a_stream_starts_at_zero :
  assert property ($rose(port.active) |-> port.index == '0);

  a_stream_in_order :
  assert property (port.write && $past(port.write) |-> port.index == $past(port.index) + 1'b1);

  a_whole_image_written :
  assert property (!port.active && $past(
      port.active
  ) |-> write_count_q == (IMAGE_IDX_W + 1)'(IMAGE_WORDS));

  a_done_after_stream :
  assert property (ckpt_rcv_restore_done_q_o |-> !port.active && $past(port.active));

  a_stream_end_done :
  assert property (!port.active && $past(port.active) |-> ckpt_rcv_restore_done_q_o);

  a_restore_in_budget :
  assert property (ckpt_rcv_restore_done_q_o |->
                   restore_pending_q && 32'(restore_cycles_q) <= RESTORE_CYCLES_MAX);

  a_read_after_merge :
  assert property (restore_read |-> !merge_valid_q && !confirm_accept);

  // ==========================================================================
  // ECC flags
  // ==========================================================================
  a_corrected_with_write :
  assert property (ckpt_rcv_ecc_corrected_q_o |-> port.write);

  a_fatal_with_write :
  assert property (ckpt_rcv_ecc_fatal_q_o |-> port.write);

  a_flags_exclusive :
  assert property (!(ckpt_rcv_ecc_corrected_q_o && ckpt_rcv_ecc_fatal_q_o));

  a_inject_when_armed :
  assert property (ckpt_rcv_inject_done_q_o |-> $past(
      rcv_ckpt_inject_q_i.armed
  ) && $past(
      restore_read
  ));

endmodule
// verilator lint_on UNUSEDSIGNAL

bind bya_state_ckpt bya_state_ckpt_chk u_state_ckpt_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .sig_ckpt_commit_q_i       (sig_ckpt_commit_q_i),
    .sig_ckpt_close_q_i        (sig_ckpt_close_q_i),
    .sig_ckpt_confirm_q_i      (sig_ckpt_confirm_q_i),
    .rcv_ckpt_ctl_q_i          (rcv_ckpt_ctl_q_i),
    .rcv_ckpt_inject_q_i       (rcv_ckpt_inject_q_i),
    .ckpt_sync_merge_busy_q_o  (ckpt_sync_merge_busy_q_o),
    .ckpt_pri_restore_q_o      (ckpt_pri_restore_q_o),
    .ckpt_chk_restore_q_o      (ckpt_chk_restore_q_o),
    .ckpt_rcv_restore_done_q_o (ckpt_rcv_restore_done_q_o),
    .ckpt_rcv_ecc_corrected_q_o(ckpt_rcv_ecc_corrected_q_o),
    .ckpt_rcv_ecc_fatal_q_o    (ckpt_rcv_ecc_fatal_q_o),
    .ckpt_rcv_inject_done_q_o  (ckpt_rcv_inject_done_q_o),
    .slot_open_q               (slot_open_q),
    .slot_oldest_q             (slot_oldest_q),
    .slot_closed_q             (slot_closed_q),
    .slot_epoch_q              (slot_epoch_q),
    .delta_dirty_q             (delta_dirty_q),
    .delta_code_q              (delta_code_q),
    .merge_valid_q             (merge_valid_q),
    .merge_slot_q              (merge_slot_q),
    .confirm_accept            (confirm_accept),
    .image_code_q              (image_code_q),
    .writeback_valid_d         (writeback_valid_d),
    .writeback_index_d         (writeback_index_d),
    .restore_read              (restore_read),
    .restore_busy              (restore_busy)
);
