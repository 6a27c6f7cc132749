// ============================================================================
// bya_sig_monitor.sv : independent CRC-64 of both commit streams
// ============================================================================

`timescale 1ns / 1ps

module bya_sig_monitor
  import bya_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input bya_commit_beat_t pri_commit_i,
    input bya_commit_beat_t chk_commit_i,
    // Epoch boundaries and the compared signatures, taken from the design
    input bya_close_t       close_i,
    input logic             flush_i,
    input logic             compare_i,
    input bya_sig_t         compare_pri_sig_i,
    input bya_sig_t         compare_chk_sig_i
);

  localparam logic [63:0] POLY = 64'h42F0_E1EB_A9EA_3693;

  typedef struct {
    bya_sig_t    signature;
    int unsigned count;
  } epoch_t;

  typedef struct {
    bya_sig_t pri_sig;
    bya_sig_t chk_sig;
  } pair_t;

  int unsigned error_count;
  int unsigned primary_closes;
  int unsigned compares;

  // ==========================================================================
  // Bit-serial CRC-64
  // ==========================================================================
  function automatic bya_sig_t fold(bya_sig_t crc, bya_commit_beat_t beat);
    logic [COMMIT_BEAT_W-1:0] bits;
    logic                     feedback;
    bits = beat;
    for (int i = COMMIT_BEAT_W - 1; i >= 0; i--) begin
      feedback = crc[63] ^ bits[i];
      crc      = {crc[62:0], 1'b0} ^ (feedback ? POLY : 64'd0);
    end
    return crc;
  endfunction

  // The published check value of this CRC from a zero start is
  // 0x6C40DF5F0B497347 over the ASCII string "123456789".
  function automatic bya_sig_t check_value();
    string    text;
    bya_sig_t crc;
    logic     feedback;
    text = "123456789";
    crc  = '0;
    for (int c = 0; c < text.len(); c++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = crc[63] ^ text[c][i];
        crc      = {crc[62:0], 1'b0} ^ (feedback ? POLY : 64'd0);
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
  end

  // ==========================================================================
  // Epoch tracking
  // ==========================================================================
  // Beats are folded one cycle after the port, where the design folds them,
  // so a close applies to the beat of its own cycle.
  bya_commit_beat_t pri_beat_q;
  bya_commit_beat_t chk_beat_q;
  logic             flush_q;
  bya_sig_t         pri_crc;
  bya_sig_t         chk_crc;
  int unsigned      pri_count;
  int unsigned      chk_count;
  epoch_t           closed     [$];
  pair_t            expected   [$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_beat_q = '0;
      chk_beat_q = '0;
      flush_q    = 1'b0;
      pri_crc    = '1;
      chk_crc    = '1;
      pri_count  = 0;
      chk_count  = 0;
      closed.delete();
      expected.delete();
    end else begin
      bya_sig_t    pri_after;
      bya_sig_t    chk_after;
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

      pri_after       = pri_beat_q.valid ? fold(pri_crc, pri_beat_q) : pri_crc;
      chk_after       = chk_beat_q.valid ? fold(chk_crc, chk_beat_q) : chk_crc;
      pri_count_after = pri_count + int'(pri_beat_q.valid && pri_beat_q.last);
      chk_count_after = chk_count + int'(chk_beat_q.valid && chk_beat_q.last);

      if (flush_i) begin
        pri_crc   = '1;
        chk_crc   = '1;
        pri_count = 0;
        chk_count = 0;
        closed.delete();
        expected.delete();
      end else begin
        // Primary close; one decided next to a flush belongs to the discarded epochs
        if (close_i.valid) begin
          if (!flush_q) begin
            closed.push_back('{signature: pri_after, count: pri_count_after});
            primary_closes++;
          end
          pri_crc   = '1;
          pri_count = 0;
        end else begin
          pri_crc   = pri_after;
          pri_count = pri_count_after;
        end

        // Checker close at the instruction count of the oldest primary epoch
        if (closed.size() != 0 && chk_count_after == closed[0].count) begin
          epoch_t epoch;
          epoch = closed.pop_front();
          expected.push_back('{pri_sig: epoch.signature, chk_sig: chk_after});
          chk_crc   = '1;
          chk_count = 0;
        end else begin
          chk_crc   = chk_after;
          chk_count = chk_count_after;
        end
      end

      flush_q    = flush_i;
      pri_beat_q = pri_commit_i;
      chk_beat_q = chk_commit_i;
    end
  end

  final begin
    $display("sig_monitor: %0d primary closes, %0d compares checked, %0d errors", primary_closes,
             compares, error_count);
  end

endmodule
