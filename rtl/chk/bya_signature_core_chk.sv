// ============================================================================
// bya_signature_core_chk.sv : assertions of one core's signature
// ============================================================================

module bya_signature_core_chk
  import bya_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input bya_commit_beat_t                  commit_i,
    input bya_fetch_req_t                    fetch_req_i,
    input bya_data_req_t                     data_req_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the readies and restore.active are checked
    input bya_core_in_t                      core_in_i,
    input bya_restore_t                      restore_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                              restart_i,
    input bya_commit_beat_t                  beat_q_o,
    input bya_sig_t                          sig_q,
    input bya_sig_t                          sig_fold,
    input logic                              accept_fetch_valid,
    input logic             [    ADDR_W-1:0] accept_fetch_addr,
    input bya_data_req_t                     accept_data_req,
    input logic             [DATA_REQ_W-1:0] pending_data_fold,
    input logic             [    ADDR_W-1:0] pending_fetch_fold
);

  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // Requests accepted at the ports
  logic                       fetch_accept;
  logic                       data_accept;
  bya_data_req_t              data_taken;
  logic          [ADDR_W-1:0] fetch_taken;

  assign fetch_accept = fetch_req_i.valid && core_in_i.fetch_ready;
  assign data_accept  = data_req_i.valid && core_in_i.data_ready;
  assign data_taken   = data_accept ? data_req_i : '0;
  assign fetch_taken  = fetch_accept ? fetch_req_i.addr : '0;

  // ==========================================================================
  // Entry registers
  // ==========================================================================
  a_beat_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> beat_q_o == $past(
      commit_i
  ));

  a_accept_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |->
      (accept_data_req == $past(
      data_taken
  )) && (accept_fetch_valid == $past(
      fetch_accept
  )) && (accept_fetch_addr == $past(
      fetch_taken
  )));

  // ==========================================================================
  // Pending requests
  // ==========================================================================
  // A span restarts in the cycle after each restore cycle
  logic span_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_restart_q <= 1'b0;
    end else begin
      span_restart_q <= restore_i.active;
    end
  end

  // Rule 4 of the lockstep port allows one data request per span
  a_one_data_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept_data_req.valid && !beat_q_o.valid && !span_restart_q |-> (pending_data_fold == '0));

  // With one request per span, the data fold is that request or zero
  a_pending_data_request_form :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_data_fold[DATA_REQ_W-1] || (pending_data_fold == '0));

  a_restore_requests_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restore_i.active |-> !fetch_accept && !data_accept);

  a_pending_clear_after_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_restart_q |=> (pending_data_fold == '0) && (pending_fetch_fold == '0));

  // A beat hands the requests of its own cycle to the next span
  a_pending_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_q_o.valid && !span_restart_q |=>
      (bya_data_req_t'(pending_data_fold) == $past(
      accept_data_req
  )) && (pending_fetch_fold == $past(
      accept_fetch_addr
  )));

  // Inside a span every fetch rotates the fold by one bit
  a_fetch_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept_fetch_valid && !beat_q_o.valid && !span_restart_q |=>
      (pending_fetch_fold == $past(
      {pending_fetch_fold[ADDR_W-2:0], pending_fetch_fold[ADDR_W-1]} ^ accept_fetch_addr
  )));

  a_pending_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !beat_q_o.valid && !span_restart_q && !accept_fetch_valid && !accept_data_req.valid |=>
      $stable(
      pending_fetch_fold
  ) && $stable(
      pending_data_fold
  ));

  // ==========================================================================
  // Signature word
  // ==========================================================================
  // The unit folds the request fields as a term of their own. Here the
  // whole word is folded in one step.
  bya_sig_word_t word;
  bya_sig_t      word_fold;

  assign word = '{beat: beat_q_o, data_fold: pending_data_fold, fetch_fold: pending_fetch_fold};

  bya_crc64 #(
      .WIDTH(SIG_WORD_W)
  ) u_word_crc64 (
      .crc_i (sig_q),
      .data_i(word),
      .crc_o (word_fold)
  );

  a_word_fold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !beat_q_o.valid || (sig_fold == word_fold));

  a_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |=> (sig_q == '1));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_fetches_gathered :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    accept_fetch_valid && !beat_q_o.valid && (pending_fetch_fold != '0));

  c_data_request_folded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_q_o.valid && (pending_data_fold != '0));

  c_restore_drops_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    span_restart_q && ((pending_data_fold != '0) || (pending_fetch_fold != '0)));

endmodule

bind bya_signature_core bya_signature_core_chk u_signature_core_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .commit_i          (commit_i),
    .fetch_req_i       (fetch_req_i),
    .data_req_i        (data_req_i),
    .core_in_i         (core_in_i),
    .restore_i         (restore_i),
    .restart_i         (restart_i),
    .beat_q_o          (beat_q_o),
    .sig_q             (sig_q),
    .sig_fold          (sig_fold),
    .accept_fetch_valid(accept_q.fetch_valid),
    .accept_fetch_addr (accept_q.fetch_addr),
    .accept_data_req   (accept_q.data_req),
    .pending_data_fold (pending_q.data_fold),
    .pending_fetch_fold(pending_q.fetch_fold)
);
