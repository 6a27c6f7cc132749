// ============================================================================
// bya_signature_core.sv : commit signature of one core
// ============================================================================

module bya_signature_core
  import bya_pkg::*;
(
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The bound assertions also use the reset, as their disable condition
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  bya_commit_beat_t commit_i,
    input  bya_fetch_req_t   fetch_req_i,
    input  bya_data_req_t    data_req_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the two readies and restore.active act on this unit
    input  bya_core_in_t     core_in_i,
    input  bya_restore_t     restore_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             restart_i,
    output bya_commit_beat_t beat_q_o,
    output bya_sig_t         sig_after_o
);

  localparam bya_sig_t SIG_INIT = '1;

  typedef logic [DATA_REQ_W-1:0] data_fold_t;
  typedef logic [ADDR_W-1:0] fetch_fold_t;

  // Requests the core accepted in one cycle
  typedef struct packed {
    logic              fetch_valid;
    logic [ADDR_W-1:0] fetch_addr;
    bya_data_req_t     data_req;
  } accept_t;

  // Requests of the open span, folded into the signature with its next beat
  typedef struct packed {
    data_fold_t  data_fold;
    fetch_fold_t fetch_fold;
  } span_fold_t;

  localparam int unsigned SPAN_FOLD_W = $bits(span_fold_t);

  function automatic accept_t accepted(bya_fetch_req_t fetch_req, logic fetch_ready,
                                       bya_data_req_t data_req, logic data_ready);
    accept_t requests;
    requests = '0;
    if (fetch_req.valid && fetch_ready) begin
      requests.fetch_valid = 1'b1;
      requests.fetch_addr  = fetch_req.addr;
    end
    if (data_req.valid && data_ready) begin
      requests.data_req = data_req;
    end
    return requests;
  endfunction

  // Each request rotates its fold left by one bit before it is XORed in, so
  // a repeated or reordered request cannot cancel. A beat starts a new span
  // with the requests of its own cycle.
  function automatic span_fold_t span_next(span_fold_t pending, accept_t requests, logic beat_valid,
                                           logic restart);
    span_fold_t base;
    span_fold_t next;
    base = beat_valid ? '0 : pending;
    next = base;
    if (requests.data_req.valid) begin
      next.data_fold = {base.data_fold[DATA_REQ_W-2:0], base.data_fold[DATA_REQ_W-1]} ^
          data_fold_t'(requests.data_req);
    end
    if (requests.fetch_valid) begin
      next.fetch_fold = {base.fetch_fold[ADDR_W-2:0], base.fetch_fold[ADDR_W-1]} ^
          requests.fetch_addr;
    end
    if (restart) begin
      next = '0;
    end
    return next;
  endfunction

  // ==========================================================================
  // Entry registers
  // ==========================================================================
  bya_commit_beat_t beat_q;
  accept_t          accept_d;
  accept_t          accept_q;
  logic             restore_q;

  assign accept_d = accepted(fetch_req_i, core_in_i.fetch_ready, data_req_i, core_in_i.data_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      accept_q  <= '0;
      restore_q <= 1'b0;
    end else begin
      beat_q    <= commit_i;
      accept_q  <= accept_d;
      restore_q <= restore_i.active;
    end
  end

  assign beat_q_o = beat_q;

  // ==========================================================================
  // Pending requests
  // ==========================================================================
  // A registered beat folds the pending fields, while the requests of the
  // beat's own cycle arrive from the entry register and open the next span.
  // Requests up to the last cycle of a restore are dropped.
  span_fold_t pending_q;
  span_fold_t pending_d;
  logic       pending_en;

  assign pending_d  = span_next(pending_q, accept_q, beat_q.valid, restore_q);
  assign pending_en = restore_q | beat_q.valid | accept_q.fetch_valid | accept_q.data_req.valid;

  // The CRC is linear, so the request fields of the word enter the fold as
  // their own term. It is computed from the next pending value and registered
  // with it, which keeps the fold as deep as for a bare beat.
  bya_sig_t request_crc_d;
  bya_sig_t request_crc_q;

  bya_crc64 #(
      .WIDTH(SPAN_FOLD_W)
  ) u_request_crc64 (
      .crc_i ('0),
      .data_i(pending_d),
      .crc_o (request_crc_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      request_crc_q <= '0;
    end else if (pending_en) begin
      pending_q     <= pending_d;
      request_crc_q <= request_crc_d;
    end
  end

  // ==========================================================================
  // Signature
  // ==========================================================================
  bya_sig_word_t beat_word;
  bya_sig_t      beat_crc;
  bya_sig_t      sig_q;
  bya_sig_t      sig_fold;
  bya_sig_t      sig_after;
  bya_sig_t      sig_d;
  logic          sig_en;

  assign beat_word = '{beat: beat_q, data_fold: '0, fetch_fold: '0};

  bya_crc64 #(
      .WIDTH(SIG_WORD_W)
  ) u_crc64 (
      .crc_i (sig_q),
      .data_i(beat_word),
      .crc_o (beat_crc)
  );

  assign sig_fold  = beat_crc ^ request_crc_q;
  assign sig_after = beat_q.valid ? sig_fold : sig_q;
  assign sig_d     = restart_i ? SIG_INIT : sig_after;
  assign sig_en    = restart_i | beat_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_q <= SIG_INIT;
    end else if (sig_en) begin
      sig_q <= sig_d;
    end
  end

  assign sig_after_o = sig_after;

endmodule
