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
    input bya_commit_beat_t                       pri_sig_commit_i,
    input bya_fetch_req_t                         pri_sig_fetch_req_i,
    input bya_data_req_t                          pri_sig_data_req_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the readies and restore.active are checked
    input bya_core_in_t                           pri_sig_core_in_i,
    input bya_restore_t                           pri_sig_restore_i,
    // verilator lint_on UNUSEDSIGNAL
    input bya_commit_beat_t                       chk_sig_commit_i,
    input bya_fetch_req_t                         chk_sig_fetch_req_i,
    input bya_data_req_t                          chk_sig_data_req_i,
    // verilator lint_off UNUSEDSIGNAL
    input bya_core_in_t                           chk_sig_core_in_i,
    input bya_restore_t                           chk_sig_restore_i,
    // verilator lint_on UNUSEDSIGNAL
    input bya_close_t                             sync_sig_close_d_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only flush and hold_confirm act on the unit
    input bya_rollback_t                          rcv_sig_ctl_q_i,
    // verilator lint_on UNUSEDSIGNAL
    input bya_commit_beat_t                       sig_all_pri_commit_q_o,
    input bya_commit_beat_t                       sig_all_chk_commit_q_o,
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
    input bya_sig_t                               pri_sig_q,
    input bya_sig_t                               pri_sig_after,
    input bya_sig_t                               chk_sig_q,
    input bya_icount_t                            chk_count_q,
    input logic                                   mismatch_seen_q,
    input logic                                   pri_accept_fetch_valid,
    input logic             [         ADDR_W-1:0] pri_accept_fetch_addr,
    input bya_data_req_t                          pri_accept_data_req,
    input logic             [     DATA_REQ_W-1:0] pri_pending_data_fold,
    input logic             [         ADDR_W-1:0] pri_pending_fetch_fold,
    input logic                                   chk_accept_fetch_valid,
    input logic             [         ADDR_W-1:0] chk_accept_fetch_addr,
    input bya_data_req_t                          chk_accept_data_req,
    input logic             [     DATA_REQ_W-1:0] chk_pending_data_fold,
    input logic             [         ADDR_W-1:0] chk_pending_fetch_fold,
    input bya_sig_t                               pri_sig_fold,
    input bya_sig_t                               chk_sig_fold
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

  bya_data_req_t              pri_data_taken;
  bya_data_req_t              chk_data_taken;
  logic          [ADDR_W-1:0] pri_fetch_taken;
  logic          [ADDR_W-1:0] chk_fetch_taken;

  assign pri_data_taken  = pri_data_accept ? pri_sig_data_req_i : '0;
  assign chk_data_taken  = chk_data_accept ? chk_sig_data_req_i : '0;
  assign pri_fetch_taken = pri_fetch_accept ? pri_sig_fetch_req_i.addr : '0;
  assign chk_fetch_taken = chk_fetch_accept ? chk_sig_fetch_req_i.addr : '0;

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
  a_entry_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |->
      (sig_all_pri_commit_q_o == $past(
      pri_sig_commit_i
  )) && (sig_all_chk_commit_q_o == $past(
      chk_sig_commit_i
  )) && (sig_all_close_q_o == $past(
      sync_sig_close_d_i
  )));

  a_primary_accept_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |->
      (pri_accept_data_req == $past(
      pri_data_taken
  )) && (pri_accept_fetch_valid == $past(
      pri_fetch_accept
  )) && (pri_accept_fetch_addr == $past(
      pri_fetch_taken
  )));

  a_checker_accept_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |->
      (chk_accept_data_req == $past(
      chk_data_taken
  )) && (chk_accept_fetch_valid == $past(
      chk_fetch_accept
  )) && (chk_accept_fetch_addr == $past(
      chk_fetch_taken
  )));

  // ==========================================================================
  // Pending requests
  // ==========================================================================
  // A span restarts in the cycle after each restore cycle
  logic pri_restart;
  logic chk_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_restart <= 1'b0;
      chk_restart <= 1'b0;
    end else begin
      pri_restart <= pri_sig_restore_i.active;
      chk_restart <= chk_sig_restore_i.active;
    end
  end

  // Rule 4 of the lockstep port allows one data request per span
  a_primary_one_data_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_accept_data_req.valid && !sig_all_pri_commit_q_o.valid && !pri_restart |->
      (pri_pending_data_fold == '0));

  a_checker_one_data_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_accept_data_req.valid && !sig_all_chk_commit_q_o.valid && !chk_restart |->
      (chk_pending_data_fold == '0));

  // With one request per span, the data fold is that request or zero
  a_pending_data_request_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pri_pending_data_fold[DATA_REQ_W-1] || (pri_pending_data_fold == '0)) &&
      (chk_pending_data_fold[DATA_REQ_W-1] || (chk_pending_data_fold == '0)));

  a_restore_requests_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!pri_sig_restore_i.active || (!pri_fetch_accept && !pri_data_accept)) &&
      (!chk_sig_restore_i.active || (!chk_fetch_accept && !chk_data_accept)));

  a_primary_pending_clear_after_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_restart |=> (pri_pending_data_fold == '0) && (pri_pending_fetch_fold == '0));

  a_checker_pending_clear_after_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_restart |=> (chk_pending_data_fold == '0) && (chk_pending_fetch_fold == '0));

  // A beat hands the requests of its own cycle to the next span
  a_primary_pending_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_all_pri_commit_q_o.valid && !pri_restart |=>
      (bya_data_req_t'(pri_pending_data_fold) == $past(
      pri_accept_data_req
  )) && (pri_pending_fetch_fold == $past(
      pri_accept_fetch_addr
  )));

  a_checker_pending_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_all_chk_commit_q_o.valid && !chk_restart |=>
      (bya_data_req_t'(chk_pending_data_fold) == $past(
      chk_accept_data_req
  )) && (chk_pending_fetch_fold == $past(
      chk_accept_fetch_addr
  )));

  // Inside a span every fetch rotates the fold by one bit
  a_primary_fetch_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pri_accept_fetch_valid && !sig_all_pri_commit_q_o.valid && !pri_restart |=>
      (pri_pending_fetch_fold == $past(
      {pri_pending_fetch_fold[ADDR_W-2:0], pri_pending_fetch_fold[ADDR_W-1]} ^ pri_accept_fetch_addr
  )));

  a_checker_fetch_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_accept_fetch_valid && !sig_all_chk_commit_q_o.valid && !chk_restart |=>
      (chk_pending_fetch_fold == $past(
      {chk_pending_fetch_fold[ADDR_W-2:0], chk_pending_fetch_fold[ADDR_W-1]} ^ chk_accept_fetch_addr
  )));

  a_pending_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sig_all_pri_commit_q_o.valid && !pri_restart && !pri_accept_fetch_valid &&
      !pri_accept_data_req.valid |=> $stable(
      pri_pending_fetch_fold
  ) && $stable(
      pri_pending_data_fold
  ));

  // ==========================================================================
  // Signature words
  // ==========================================================================
  // The unit folds the request fields as a term of their own. Here the
  // whole word is folded in one step.
  bya_sig_word_t pri_word;
  bya_sig_word_t chk_word;
  bya_sig_t      pri_word_fold;
  bya_sig_t      chk_word_fold;

  assign pri_word = '{
          beat: sig_all_pri_commit_q_o,
          data_fold: pri_pending_data_fold,
          fetch_fold: pri_pending_fetch_fold
      };
  assign chk_word = '{
          beat: sig_all_chk_commit_q_o,
          data_fold: chk_pending_data_fold,
          fetch_fold: chk_pending_fetch_fold
      };

  bya_crc64 #(
      .WIDTH(SIG_WORD_W)
  ) u_pri_word_crc64 (
      .crc_i (pri_sig_q),
      .data_i(pri_word),
      .crc_o (pri_word_fold)
  );

  bya_crc64 #(
      .WIDTH(SIG_WORD_W)
  ) u_chk_word_crc64 (
      .crc_i (chk_sig_q),
      .data_i(chk_word),
      .crc_o (chk_word_fold)
  );

  a_word_fold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!sig_all_pri_commit_q_o.valid || (pri_sig_fold == pri_word_fold)) &&
      (!sig_all_chk_commit_q_o.valid || (chk_sig_fold == chk_word_fold)));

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
  a_primary_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_all_close_q_o.valid || flush |=> (pri_sig_q == '1));

  a_checker_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_pop || flush |=> (chk_sig_q == '1) && (chk_count_q == '0));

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

  a_close_gives_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_sync_chk_close_q_o.valid && !flush && !hold_confirm && !mismatch_seen_q |=>
      sig_all_confirm_q_o.valid || sig_rcv_fault_q_o.valid || hold_confirm);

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

  c_fetches_gathered :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pri_accept_fetch_valid && !sig_all_pri_commit_q_o.valid && (pri_pending_fetch_fold != '0));

  c_data_request_folded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sig_all_chk_commit_q_o.valid && (chk_pending_data_fold != '0));

  c_restore_drops_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pri_restart && ((pri_pending_data_fold != '0) || (pri_pending_fetch_fold != '0)));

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
    .pri_sig_restore_i     (pri_sig_restore_i),
    .chk_sig_commit_i      (chk_sig_commit_i),
    .chk_sig_fetch_req_i   (chk_sig_fetch_req_i),
    .chk_sig_data_req_i    (chk_sig_data_req_i),
    .chk_sig_core_in_i     (chk_sig_core_in_i),
    .chk_sig_restore_i     (chk_sig_restore_i),
    .sync_sig_close_d_i    (sync_sig_close_d_i),
    .rcv_sig_ctl_q_i       (rcv_sig_ctl_q_i),
    .sig_all_pri_commit_q_o(sig_all_pri_commit_q_o),
    .sig_all_chk_commit_q_o(sig_all_chk_commit_q_o),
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
    .pri_sig_q             (pri_sig_q),
    .pri_sig_after         (pri_sig_after),
    .chk_sig_q             (chk_sig_q),
    .chk_count_q           (chk_count_q),
    .mismatch_seen_q       (mismatch_seen_q),
    .pri_accept_fetch_valid(pri_accept_q.fetch_valid),
    .pri_accept_fetch_addr (pri_accept_q.fetch_addr),
    .pri_accept_data_req   (pri_accept_q.data_req),
    .pri_pending_data_fold (pri_pending_q.data_fold),
    .pri_pending_fetch_fold(pri_pending_q.fetch_fold),
    .chk_accept_fetch_valid(chk_accept_q.fetch_valid),
    .chk_accept_fetch_addr (chk_accept_q.fetch_addr),
    .chk_accept_data_req   (chk_accept_q.data_req),
    .chk_pending_data_fold (chk_pending_q.data_fold),
    .chk_pending_fetch_fold(chk_pending_q.fetch_fold),
    .pri_sig_fold          (pri_sig_fold),
    .chk_sig_fold          (chk_sig_fold)
);
