// ============================================================================
// bya_signature_chk.sv : assertions of the signature unit
// ============================================================================

module bya_signature_chk
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = SYNC_FIFO_DEPTH
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only valids, last and readies are read; the per-core checker holds the rest
    input bya_commit_beat_t                       pri_sig_commit_i,
    input bya_fetch_req_t                         pri_sig_fetch_req_i,
    input bya_data_req_t                          pri_sig_data_req_i,
    input bya_core_in_t                           pri_sig_core_in_i,
    input bya_commit_beat_t                       chk_sig_commit_i,
    input bya_fetch_req_t                         chk_sig_fetch_req_i,
    input bya_data_req_t                          chk_sig_data_req_i,
    input bya_core_in_t                           chk_sig_core_in_i,
    // verilator lint_on UNUSEDSIGNAL
    input bya_close_t                             sync_sig_close_d_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only flush, hold_confirm and the checker beat's valid are read
    input bya_rollback_t                          rcv_sig_ctl_q_i,
    input bya_commit_beat_t                       sig_all_chk_commit_q_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                   sync_sig_fault_q_i,
    input logic                                   mem_sig_fault_q_i,
    input bya_close_t                             sig_all_close_q_o,
    input bya_epoch_event_t                       sig_all_confirm_q_o,
    input bya_epoch_event_t                       sig_sync_chk_close_q_o,
    input bya_fault_t                             sig_rcv_fault_q_o,
    // Internal state
    input logic             [$clog2(DEPTH+1)-1:0] fifo_count_q,
    input logic             [          DEPTH-1:0] fifo_write_sel_q,
    input logic             [          DEPTH-1:0] fifo_read_sel_q,
    input logic                                   fifo_push,
    input logic                                   fifo_pop,
    input logic                                   fifo_head_valid,
    input bya_sync_entry_t                        fifo_head,
    input bya_sig_t                               pri_sig_after,
    input bya_icount_t                            chk_count_q,
    input logic                                   mismatch_seen_q
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic flush;
  logic hold_confirm;
  logic past_valid_q;

  assign flush        = rcv_sig_ctl_q_i.flush;
  assign hold_confirm = rcv_sig_ctl_q_i.hold_confirm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // Requests accepted at the ports
  logic pri_fetch_accept;
  logic pri_data_accept;
  logic chk_fetch_accept;
  logic chk_data_accept;

  assign pri_fetch_accept = pri_sig_fetch_req_i.valid && pri_sig_core_in_i.fetch_ready;
  assign pri_data_accept  = pri_sig_data_req_i.valid && pri_sig_core_in_i.data_ready;
  assign chk_fetch_accept = chk_sig_fetch_req_i.valid && chk_sig_core_in_i.fetch_ready;
  assign chk_data_accept  = chk_sig_data_req_i.valid && chk_sig_core_in_i.data_ready;

  // ==========================================================================
  // Interface rules
  // ==========================================================================
  a_close_after_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_sig_close_d_i.valid && pri_sig_commit_i.valid |-> pri_sig_commit_i.last);

  a_close_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_sig_close_d_i.valid |-> (sync_sig_close_d_i.count != '0));

  a_no_close_at_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> !sync_sig_close_d_i.valid);

  // A beat in the flush cycle would be folded into the restarted signature
  a_flush_cores_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush |-> !pri_sig_commit_i.valid && !chk_sig_commit_i.valid);

  // Both cores are halted in the flush cycle, so no request is accepted
  a_flush_requests_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush |-> !pri_fetch_accept && !pri_data_accept && !chk_fetch_accept && !chk_data_accept);

  // ==========================================================================
  // Entry registers
  // ==========================================================================
  a_close_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> sig_all_close_q_o == $past(
      sync_sig_close_d_i
  ));

  // ==========================================================================
  // Sync-point FIFO
  // ==========================================================================
  // verilator lint_off CMPCONST
  // Always true when DEPTH + 1 is a power of two
  a_fifo_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= COUNT_W'(DEPTH));
  // verilator lint_on CMPCONST

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_push && (fifo_count_q == COUNT_W'(DEPTH)) |-> fifo_pop);

  logic fifo_select_onehot;

  assign fifo_select_onehot = $onehot(fifo_write_sel_q) && $onehot(fifo_read_sel_q);

  a_fifo_select_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_select_onehot);

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop |-> fifo_head_valid);

  a_fifo_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_head_valid == (fifo_count_q != '0));

  a_fifo_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$past(
      flush
  ) |-> fifo_count_q == $past(
      fifo_count_q
  ) + COUNT_W'($past(
      fifo_push
  )) - COUNT_W'($past(
      fifo_pop
  )));

  a_fifo_push_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $past(
      fifo_push
  ) && ($past(
      fifo_count_q
  ) == '0) && !$past(
      flush
  ) |-> (fifo_head.signature == $past(
      pri_sig_after
  )) && (fifo_head.count == $past(
      sig_all_close_q_o.count
  )) && (fifo_head.epoch == $past(
      sig_all_close_q_o.epoch
  )));

  a_push_on_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> fifo_push == (sig_all_close_q_o.valid && !flush && !$past(
      flush
  )));

  // ==========================================================================
  // Signatures and checker count
  // ==========================================================================
  a_checker_count_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop || flush |=> (chk_count_q == '0));

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush |=> (fifo_count_q == '0) && !sig_sync_chk_close_q_o.valid &&
      !sig_all_confirm_q_o.valid && !sig_rcv_fault_q_o.valid && !mismatch_seen_q);

  // Holds while the checker repeats the primary: the head is always visible
  // before the checker's first beat past it. A checker that runs ahead breaks
  // it, which the sync controller reports as a fault.
  // A faulty checker can run past the head; the sync controller reports it
  c_chk_past_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_head_valid && sig_all_chk_commit_q_o.valid && (chk_count_q >= fifo_head.count));

  // ==========================================================================
  // Events
  // ==========================================================================
  a_close_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> sig_sync_chk_close_q_o.valid == $past(
      fifo_pop
  ));

  a_confirm_after_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_all_confirm_q_o.valid |-> $past(
      sig_sync_chk_close_q_o.valid
  ) && (sig_all_confirm_q_o.epoch == $past(
      sig_sync_chk_close_q_o.epoch
  )));

  a_fault_after_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_rcv_fault_q_o.valid |-> $past(
      sig_sync_chk_close_q_o.valid
  ));

  // A fault report of another unit blocks the confirm of its cycle
  a_close_gives_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_sync_chk_close_q_o.valid && !flush && !hold_confirm && !mismatch_seen_q |=>
      sig_all_confirm_q_o.valid || sig_rcv_fault_q_o.valid || hold_confirm ||
      sync_sig_fault_q_i || mem_sig_fault_q_i);

  a_events_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sig_all_confirm_q_o.valid && sig_rcv_fault_q_o.valid));

  a_fault_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_rcv_fault_q_o.valid |->
      (sig_rcv_fault_q_o.cause == CAUSE_MISMATCH) &&
      (sig_rcv_fault_q_o.pri_sig != sig_rcv_fault_q_o.chk_sig));

  a_fault_cause_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sig_rcv_fault_q_o.valid |-> (sig_rcv_fault_q_o.cause == CAUSE_NONE));

  a_confirm_blocked_after_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mismatch_seen_q |-> !sig_all_confirm_q_o.valid);

  a_single_mismatch_until_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && mismatch_seen_q && $past(
      mismatch_seen_q
  ) |-> !sig_rcv_fault_q_o.valid);

  a_mismatch_seen_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_rcv_fault_q_o.valid |-> mismatch_seen_q);

  a_hold_confirm_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_confirm |-> !sig_all_confirm_q_o.valid && !sig_rcv_fault_q_o.valid);

  a_fault_report_blocks_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_sig_fault_q_i || mem_sig_fault_q_i |-> !sig_all_confirm_q_o.valid);

  a_confirm_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sig_all_confirm_q_o.valid && $past(
      sig_all_confirm_q_o.valid
  ) |-> (sig_all_confirm_q_o.epoch != $past(
      sig_all_confirm_q_o.epoch
  )));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q == COUNT_W'(DEPTH));

  c_close_without_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop && !sig_all_chk_commit_q_o.valid);

  c_close_with_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop && sig_all_chk_commit_q_o.valid);

  c_back_to_back_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sig_all_confirm_q_o.valid ##1 sig_all_confirm_q_o.valid);

  c_result_held_after_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mismatch_seen_q && $past(
      mismatch_seen_q
  ) && sig_sync_chk_close_q_o.valid);

  c_flush_drops_compare :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && sig_sync_chk_close_q_o.valid);

  c_fetch_in_beat_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pri_fetch_accept && pri_sig_commit_i.valid);

endmodule

bind bya_signature bya_signature_chk #(
    .DEPTH(DEPTH)
) u_signature_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .pri_sig_commit_i      (pri_sig_commit_i),
    .pri_sig_fetch_req_i   (pri_sig_fetch_req_i),
    .pri_sig_data_req_i    (pri_sig_data_req_i),
    .pri_sig_core_in_i     (pri_sig_core_in_i),
    .chk_sig_commit_i      (chk_sig_commit_i),
    .chk_sig_fetch_req_i   (chk_sig_fetch_req_i),
    .chk_sig_data_req_i    (chk_sig_data_req_i),
    .chk_sig_core_in_i     (chk_sig_core_in_i),
    .sync_sig_close_d_i    (sync_sig_close_d_i),
    .rcv_sig_ctl_q_i       (rcv_sig_ctl_q_i),
    .sig_all_chk_commit_q_o(sig_all_chk_commit_q_o),
    .sync_sig_fault_q_i    (sync_sig_fault_q_i),
    .mem_sig_fault_q_i     (mem_sig_fault_q_i),
    .sig_all_close_q_o     (sig_all_close_q_o),
    .sig_all_confirm_q_o   (sig_all_confirm_q_o),
    .sig_sync_chk_close_q_o(sig_sync_chk_close_q_o),
    .sig_rcv_fault_q_o     (sig_rcv_fault_q_o),
    .fifo_count_q          (fifo_count_q),
    .fifo_write_sel_q      (fifo_write_sel_q),
    .fifo_read_sel_q       (fifo_read_sel_q),
    .fifo_push             (fifo_push),
    .fifo_pop              (fifo_pop),
    .fifo_head_valid       (fifo_head_valid),
    .fifo_head             (fifo_head),
    .pri_sig_after         (pri_sig_after),
    .chk_count_q           (chk_count_q),
    .mismatch_seen_q       (mismatch_seen_q)
);
