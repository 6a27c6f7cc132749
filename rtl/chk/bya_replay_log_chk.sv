// ============================================================================
// bya_replay_log_chk.sv : assertions of the replay log
// ============================================================================

// Lint without assertions sees the inputs as unread, and the checker reads only some fields
// verilator lint_off UNUSEDSIGNAL
// Assertions sample the reset as a plain signal in disable iff
// verilator lint_off SYNCASYNCNET
module bya_replay_log_chk
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH    = REPLAY_DEPTH,
    parameter int unsigned PTR_W    = $clog2(DEPTH),
    parameter int unsigned ORPHAN_W = $clog2(READ_OUTSTANDING + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input bya_commit_beat_t                  pri_log_commit_i,
    input bya_devread_alloc_t                mem_log_alloc_d_i,
    input bya_devread_done_t                 mem_log_done_d_i,
    input bya_devread_alloc_t                mem_log_replay_req_d_i,
    input bya_rollback_t                     rcv_log_ctl_q_i,
    input logic               [   IRQ_W-1:0] log_stg_irq_d_o,
    input logic                              log_sync_irq_halt_d_o,
    input logic                              log_sync_high_water_q_o,
    input logic                              log_mem_full_q_o,
    input logic                              log_mem_replay_q_o,
    input bya_replay_rsp_t                   log_mem_rsp_q_o,
    input logic                              log_all_replay_active_q_o,
    input logic                              log_rcv_diff_q_o,
    input logic               [     PTR_W:0] tail_q,
    input logic               [     PTR_W:0] commit_q,
    input logic               [     PTR_W:0] free_q,
    input logic               [     PTR_W:0] free_d,
    input logic               [     PTR_W:0] end_q,
    input logic                              armed_q,
    input logic                              irq_mask_q,
    input logic                              pend_valid_q,
    input logic                              pend_done_q,
    input logic                              wr_pend,
    input logic               [ORPHAN_W-1:0] orphan_q,
    input logic                              rec_irq,
    input logic                              rec_blocked,
    input logic                              consume_replay,
    input logic                              drop_old,
    input logic                              diff,
    input logic                              req_valid_q,
    input logic                              answer,
    input logic                              req_match,
    input logic                              slot0_valid_q,
    input logic                              slot1_valid_q,
    input logic               [     PTR_W:0] slot0_ptr_q,
    input logic               [   IRQ_W-1:0] replay_lines
);

  localparam int unsigned HIGH_WATER = REPLAY_HIGH_WATER * DEPTH / REPLAY_DEPTH;
  localparam int unsigned IRQ_MASK_LEVEL = DEPTH - 2;

  typedef logic [PTR_W:0] ptr_t;

  ptr_t used;
  ptr_t consumed;
  ptr_t replay_span;
  logic past_valid_q;

  assign used        = tail_q - free_q;
  assign consumed    = commit_q - free_q;
  assign replay_span = end_q - free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Pointer order and overflow
  // ==========================================================================
  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= ptr_t'(DEPTH));

  a_commit_in_log :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consumed <= used);

  a_replay_end_in_log :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> replay_span <= used);

  a_commit_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> (commit_q - free_q) < replay_span);

  a_free_only_consumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_d - free_q) <= consumed + ptr_t'(drop_old));

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> log_mem_full_q_o == (used == ptr_t'(DEPTH)));

  a_high_water_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> log_sync_high_water_q_o == (used >= ptr_t'(HIGH_WATER)));

  a_irq_mask_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> irq_mask_q == (used >= ptr_t'(IRQ_MASK_LEVEL)));

  a_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_blocked);

  // ==========================================================================
  // Allocation and completion
  // ==========================================================================
  a_alloc_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_log_alloc_d_i.valid |-> !log_mem_full_q_o);

  a_alloc_one_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_log_alloc_d_i.valid |-> !pend_valid_q || wr_pend);

  a_alloc_not_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_log_alloc_d_i.valid |-> !armed_q);

  a_alloc_not_with_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_log_alloc_d_i.valid |-> !rec_irq);

  a_done_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_log_done_d_i.valid |-> orphan_q != '0 || (pend_valid_q && !pend_done_q));

  a_orphan_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) orphan_q <= ORPHAN_W'(READ_OUTSTANDING));

  a_irq_entry_consumed_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_irq && !diff |-> commit_q == tail_q);

  // ==========================================================================
  // Consumption, once per replay
  // ==========================================================================
  logic [DEPTH-1:0] taken_q;
  logic             take;

  assign take = consume_replay | drop_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (rcv_log_ctl_q_i.flush) begin
      taken_q <= '0;
    end else if (take) begin
      taken_q[commit_q[PTR_W-1:0]] <= 1'b1;
    end
  end

  a_consumed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !taken_q[commit_q[PTR_W-1:0]]);

  a_consume_in_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> armed_q && commit_q != end_q);

  a_consume_or_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(consume_replay && drop_old));

  a_drop_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_old |-> free_q == commit_q);

  a_drop_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_old |-> !pri_log_commit_i.valid && !mem_log_replay_req_d_i.valid);

  // ==========================================================================
  // Replay handshake
  // ==========================================================================
  a_active_needs_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_all_replay_active_q_o |-> armed_q);

  a_request_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_log_replay_req_d_i.valid |-> log_mem_replay_q_o);

  a_request_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_log_replay_req_d_i.valid |-> !req_valid_q);

  a_response_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_mem_rsp_q_o.valid |=> !log_mem_rsp_q_o.valid);

  a_response_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_mem_rsp_q_o.valid |-> $past(
      req_valid_q
  ));

  a_answer_only_on_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> req_match && !diff);

  a_miss_ends_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_mem_rsp_q_o.valid && log_mem_rsp_q_o.miss |-> !log_mem_replay_q_o);

  a_miss_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_mem_rsp_q_o.valid && log_mem_rsp_q_o.miss |-> !log_mem_rsp_q_o.err &&
      log_mem_rsp_q_o.data == '0);

  // ==========================================================================
  // Differences
  // ==========================================================================
  a_diff_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) diff |-> log_all_replay_active_q_o);

  a_diff_pulse_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_rcv_diff_q_o |-> $past(
      log_all_replay_active_q_o
  ) && !log_all_replay_active_q_o);

  a_diff_pulse_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_rcv_diff_q_o |=> !log_rcv_diff_q_o);

  a_diff_discards :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    diff && !rec_irq |=> tail_q == commit_q && !armed_q);

  // ==========================================================================
  // Interrupt lines
  // ==========================================================================
  a_no_live_irq_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> (log_stg_irq_d_o & ~replay_lines) == '0);

  // ==========================================================================
  // Lookahead
  // ==========================================================================
  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot1_valid_q |-> slot0_valid_q);

  a_slot_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot0_valid_q |-> slot0_ptr_q == commit_q);

  a_slot_only_in_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot0_valid_q |-> armed_q);

  a_beat_sees_lookahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_all_replay_active_q_o && pri_log_commit_i.valid |-> slot0_valid_q);

  a_halt_honoured :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_sync_irq_halt_d_o && !rcv_log_ctl_q_i.flush |=> !pri_log_commit_i.valid);

endmodule

bind bya_replay_log bya_replay_log_chk #(
    .DEPTH(DEPTH)
) u_replay_log_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .pri_log_commit_i         (pri_log_commit_i),
    .mem_log_alloc_d_i        (mem_log_alloc_d_i),
    .mem_log_done_d_i         (mem_log_done_d_i),
    .mem_log_replay_req_d_i   (mem_log_replay_req_d_i),
    .rcv_log_ctl_q_i          (rcv_log_ctl_q_i),
    .log_stg_irq_d_o          (log_stg_irq_d_o),
    .log_sync_irq_halt_d_o    (log_sync_irq_halt_d_o),
    .log_sync_high_water_q_o  (log_sync_high_water_q_o),
    .log_mem_full_q_o         (log_mem_full_q_o),
    .log_mem_replay_q_o       (log_mem_replay_q_o),
    .log_mem_rsp_q_o          (log_mem_rsp_q_o),
    .log_all_replay_active_q_o(log_all_replay_active_q_o),
    .log_rcv_diff_q_o         (log_rcv_diff_q_o),
    .tail_q                   (tail_q),
    .commit_q                 (commit_q),
    .free_q                   (free_q),
    .free_d                   (free_d),
    .end_q                    (end_q),
    .armed_q                  (armed_q),
    .irq_mask_q               (irq_mask_q),
    .pend_valid_q             (pend_valid_q),
    .pend_done_q              (pend_done_q),
    .wr_pend                  (u_record.wr_pend),
    .orphan_q                 (u_record.orphan_q),
    .rec_irq                  (rec_irq),
    .rec_blocked              (u_record.rec_req && !room),
    .consume_replay           (consume_replay),
    .drop_old                 (drop_old),
    .diff                     (diff),
    .req_valid_q              (u_replay.req_q.valid),
    .answer                   (u_replay.answer),
    .req_match                (u_replay.req_match),
    .slot0_valid_q            (u_replay.slot_q[0].valid),
    .slot1_valid_q            (u_replay.slot_q[1].valid),
    .slot0_ptr_q              (u_replay.slot_q[0].ptr),
    .replay_lines             (u_replay.replay_lines)
);
