// ============================================================================
// bya_sig_monitor.sv : independent CRC-64 of both signature streams
// ============================================================================

`timescale 1ns / 1ps

module bya_sig_monitor
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input bya_commit_beat_t pri_commit_i,
    input bya_fetch_req_t   pri_fetch_req_i,
    input bya_data_req_t    pri_data_req_i,
    input bya_core_in_t     pri_core_in_i,
    input bya_restore_t     pri_restore_i,
    input bya_commit_beat_t chk_commit_i,
    input bya_fetch_req_t   chk_fetch_req_i,
    input bya_data_req_t    chk_data_req_i,
    input bya_core_in_t     chk_core_in_i,
    input bya_restore_t     chk_restore_i,
    // Epoch boundaries and the compared signatures, taken from the design
    input logic             close_i,
    input logic             flush_i,
    input logic             compare_i,
    input signature_t       compare_pri_sig_i,
    input signature_t       compare_chk_sig_i
);


  typedef struct {
    signature_t  signature;
    int unsigned count;
  } epoch_t;

  typedef struct {
    signature_t pri_sig;
    signature_t chk_sig;
  } pair_t;

  // Requests of one core since its last beat, and its open epoch
  typedef struct {
    logic [DATA_REQ_W-1:0] data_fold;
    logic [ADDR_W-1:0]     fetch_fold;
    int unsigned           data_requests;
    bya_sig_word_t         word_q;
    signature_t            crc;
    int unsigned           count;
  } core_t;

  int unsigned error_count;
  int unsigned primary_closes;
  int unsigned compares;
  int unsigned words_with_data;
  int unsigned words_with_fetch;

  // ==========================================================================
  // Bit-serial CRC-64
  // ==========================================================================

  // The published check value of this CRC from a zero start is
  // 0x6C40DF5F0B497347 over the ASCII string "123456789".
  function automatic signature_t check_value();
    string      text;
    signature_t crc;
    logic       feedback;
    text = "123456789";
    crc  = '0;
    for (int c = 0; c < text.len(); c++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = crc[63] ^ text[c][i];
        crc      = {crc[62:0], 1'b0} ^ (feedback ? SIG_POLY : 64'd0);
      end
    end
    return crc;
  endfunction

  function automatic void report(string text);
    $display("ERROR: sig_monitor: %s (time %0t)", text, $time);
    error_count++;
  endfunction

  initial begin
    if (check_value() !== 64'h6C40_DF5F_0B49_7347) begin
      report($sformatf("CRC-64 check value 0x%016x", check_value()));
    end
    if ($bits(bya_commit_beat_t) != COMMIT_BEAT_W || $bits(bya_data_req_t) != DATA_REQ_W ||
        $bits(bya_sig_word_t) != SIG_WORD_W) begin
      report($sformatf("signature word of %0d bits, beat %0d, data request %0d",
                       $bits(bya_sig_word_t), $bits(bya_commit_beat_t), $bits(bya_data_req_t)));
    end
  end

  // ==========================================================================
  // Signature word of one core
  // ==========================================================================
  function automatic void core_reset(ref core_t core);
    core_span_restart(core);
    core.word_q = '0;
    core.crc    = '1;
    core.count  = 0;
  endfunction

  function automatic void core_span_restart(ref core_t core);
    core.data_fold     = '0;
    core.fetch_fold    = '0;
    core.data_requests = 0;
  endfunction


  // A beat closes its span, so a request accepted in the beat's own cycle
  // goes into the next word. Up to the last cycle of a restore nothing is
  // folded.
  function automatic void core_sample(
      ref core_t core, input string name, input bya_commit_beat_t beat, input bya_fetch_req_t fetch,
      input bya_data_req_t data, input bya_core_in_t core_in, input bya_restore_t restore);
    if (beat.valid) begin
      core.word_q.beat       = beat;
      core.word_q.data_fold  = core.data_fold;
      core.word_q.fetch_fold = core.fetch_fold;
      if (core.data_requests != 0) words_with_data++;
      if (core.fetch_fold != '0) words_with_fetch++;
      if (restore.active) report($sformatf("%s: commit beat during a restore", name));
      core_span_restart(core);
    end else begin
      core.word_q = '0;
    end

    if (data.valid && core_in.data_ready) begin
      if (core.data_requests != 0) report($sformatf("%s: second data request in one span", name));
      core.data_fold = sig_data_fold_next(core.data_fold, data);
      core.data_requests++;
    end
    if (fetch.valid && core_in.fetch_ready) begin
      core.fetch_fold = sig_fetch_fold_next(core.fetch_fold, fetch.addr);
    end
    if (restore.active) core_span_restart(core);
  endfunction

  // Fold of the word sampled in the previous cycle, and its instruction count
  function automatic signature_t core_crc_after(core_t core);
    return core.word_q.beat.valid ? sig_word_fold(core.crc, core.word_q) : core.crc;
  endfunction

  function automatic int unsigned core_count_after(core_t core);
    return core.count + int'(core.word_q.beat.valid && core.word_q.beat.last);
  endfunction

  // ==========================================================================
  // Epoch tracking
  // ==========================================================================
  // Words are folded one cycle after the port, where the design folds them,
  // so a close applies to the beat of its own cycle.
  core_t  primary_core;
  core_t  checker_core;
  logic   flush_q;
  epoch_t closed       [$];
  pair_t  expected     [$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_reset(primary_core);
      core_reset(checker_core);
      flush_q = 1'b0;
      closed.delete();
      expected.delete();
    end else begin
      signature_t  pri_after;
      signature_t  chk_after;
      int unsigned pri_count_after;
      int unsigned chk_count_after;

      // Design compare of the previous checker close
      if (compare_i) begin
        if (expected.size() == 0) begin
          report("signature compare without a checker close");
        end else begin
          pair_t want;
          want = expected.pop_front();
          compares++;
          if (compare_pri_sig_i !== want.pri_sig) begin
            report($sformatf(
                   "primary signature 0x%016x, independent CRC 0x%016x",
                   compare_pri_sig_i,
                   want.pri_sig
                   ));
          end
          if (compare_chk_sig_i !== want.chk_sig) begin
            report($sformatf(
                   "checker signature 0x%016x, independent CRC 0x%016x",
                   compare_chk_sig_i,
                   want.chk_sig
                   ));
          end
        end
      end

      pri_after       = core_crc_after(primary_core);
      chk_after       = core_crc_after(checker_core);
      pri_count_after = core_count_after(primary_core);
      chk_count_after = core_count_after(checker_core);

      if (flush_i) begin
        primary_core.crc   = '1;
        checker_core.crc   = '1;
        primary_core.count = 0;
        checker_core.count = 0;
        closed.delete();
        expected.delete();
      end else begin
        // Primary close; one decided next to a flush belongs to the discarded epochs
        if (close_i) begin
          if (!flush_q) begin
            closed.push_back('{signature: pri_after, count: pri_count_after});
            primary_closes++;
          end
          primary_core.crc   = '1;
          primary_core.count = 0;
        end else begin
          primary_core.crc   = pri_after;
          primary_core.count = pri_count_after;
        end

        // Checker close at the instruction count of the oldest primary epoch
        if (closed.size() != 0 && chk_count_after == closed[0].count) begin
          epoch_t epoch;
          epoch = closed.pop_front();
          expected.push_back('{pri_sig: epoch.signature, chk_sig: chk_after});
          checker_core.crc   = '1;
          checker_core.count = 0;
        end else begin
          checker_core.crc   = chk_after;
          checker_core.count = chk_count_after;
        end
      end

      flush_q = flush_i;
      core_sample(primary_core, "primary", pri_commit_i, pri_fetch_req_i, pri_data_req_i,
                  pri_core_in_i, pri_restore_i);
      core_sample(checker_core, "checker", chk_commit_i, chk_fetch_req_i, chk_data_req_i,
                  chk_core_in_i, chk_restore_i);
    end
  end

  final begin
    $display("sig_monitor: %0d primary closes, %0d compares checked, %0d errors", primary_closes,
             compares, error_count);
    $display("sig_monitor: %0d words with a data request, %0d with fetch addresses",
             words_with_data, words_with_fetch);
  end

endmodule
