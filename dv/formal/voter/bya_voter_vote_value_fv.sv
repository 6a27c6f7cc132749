// ============================================================================
// bya_voter_vote_value_fv.sv : proof harness for the vote against a sorted reference
// ============================================================================

module bya_voter_vote_value_fv
  import bya_voter_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 6,
    parameter  int unsigned LIMIT_WIDTH  = SAMPLE_WIDTH,
    parameter  bit          CHECK_VALUE  = 1'b1,
    parameter  bit          CHECK_DEV    = 1'b1,
    localparam int unsigned DEV_WIDTH    = SAMPLE_WIDTH + 1
) (
    input logic                                        clk_i,
    input logic                                        valid_i,
    input logic [GROUP_CHANNELS-1:0][SAMPLE_WIDTH-1:0] sample_i,
    input logic [GROUP_CHANNELS-1:0]                   usable_i,
    input logic                                        single_ok_i,
    input logic [   LIMIT_WIDTH-1:0]                   dev_limit_i
);

  localparam int unsigned LATENCY = 3;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;
  typedef logic signed [DEV_WIDTH-1:0] dev_t;

  typedef struct packed {
    logic                                                valid;
    logic [GROUP_CHANNELS-1:0][SAMPLE_WIDTH-1:0] sample;
    logic [GROUP_CHANNELS-1:0]                           usable;
    logic                                                single_ok;
    logic [LIMIT_WIDTH-1:0]                              dev_limit;
  } request_t;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  logic                                     valid_q;
  logic [  SAMPLE_WIDTH-1:0]                value_q;
  logic                                     result_valid_q;
  logic                                     degraded_q;
  logic                                     fail_q;
  logic [GROUP_CHANNELS-1:0][DEV_WIDTH-1:0] dev_q;
  logic [GROUP_CHANNELS-1:0]                disagree_q;
  logic [GROUP_CHANNELS-1:0]                agree_q;
  logic [GROUP_CHANNELS-1:0]                drift_update_q;

  bya_voter_vote_value #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .LIMIT_WIDTH (LIMIT_WIDTH)
  ) u_value (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (valid_i),
      .sample_i        (sample_i),
      .usable_i        (usable_i),
      .single_ok_i     (single_ok_i),
      .dev_limit_i     (dev_limit_i),
      .valid_q_o       (valid_q),
      .value_q_o       (value_q),
      .result_valid_q_o(result_valid_q),
      .degraded_q_o    (degraded_q),
      .fail_q_o        (fail_q),
      .dev_q_o         (dev_q),
      .disagree_q_o    (disagree_q),
      .agree_q_o       (agree_q),
      .drift_update_q_o(drift_update_q)
  );

  // ==========================================================================
  // Requests in flight
  // ==========================================================================
  request_t history_q[LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < LATENCY; k++) history_q[k].valid <= 1'b0;
    end else begin
      history_q[0] <= '{
          valid: valid_i,
          sample : sample_i,
          usable: usable_i,
          single_ok: single_ok_i,
          dev_limit: dev_limit_i
      };
      for (int unsigned k = 1; k < LATENCY; k++) history_q[k] <= history_q[k-1];
    end
  end

  // ==========================================================================
  // Sorted reference over the usable channels
  // ==========================================================================
  request_t                      issued;
  logic     [               1:0] count;
  sample_t                       low;
  sample_t                       middle;
  logic     [       DEV_WIDTH:0] sum;
  logic                          agree;
  sample_t                       expected;
  dev_t     [GROUP_CHANNELS-1:0] deviation;
  logic     [GROUP_CHANNELS-1:0] in_limit;

  always_comb begin
    automatic sample_t picked[GROUP_CHANNELS];
    automatic sample_t swap;
    issued = history_q[LATENCY-1];

    // usable values in channel order, then sorted
    count  = '0;
    for (int unsigned c = 0; c < GROUP_CHANNELS; c++) picked[c] = '0;
    for (int unsigned c = 0; c < GROUP_CHANNELS; c++) begin
      if (issued.usable[c]) begin
        picked[count] = sample_t'(issued.sample[c]);
        count = count + 1'b1;
      end
    end
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned c = 0; c + 1 < GROUP_CHANNELS; c++) begin
        if (c + 1 < 32'(count) && picked[c] > picked[c+1]) begin
          swap = picked[c];
          picked[c] = picked[c+1];
          picked[c+1] = swap;
        end
      end
    end
    low = picked[0];
    middle = picked[1];

    sum = {{2{low[SAMPLE_WIDTH-1]}}, low} + {{2{middle[SAMPLE_WIDTH-1]}}, middle};
    agree = {middle[SAMPLE_WIDTH-1], middle} - {low[SAMPLE_WIDTH-1], low}
         <= DEV_WIDTH'(issued.dev_limit);

    unique case (count)
      2'd3:    expected = middle;
      2'd2:    expected = sample_t'(sum[DEV_WIDTH-1:1]);
      default: expected = low;
    endcase

    // exact deviation from the result, and the limit check
    for (int unsigned c = 0; c < GROUP_CHANNELS; c++) begin
      deviation[c] = dev_t'(sample_t'(issued.sample[c])) - dev_t'(expected);
      in_limit[c] = deviation[c] <= $signed({1'b0, issued.dev_limit}) &&
          deviation[c] >= -$signed({1'b0, issued.dev_limit});
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic voted;

  assign voted = valid_q && issued.valid;

  always_comb begin
    if (rst_ni && CHECK_VALUE) begin
      assert (valid_q == issued.valid);

      // three usable: the median, disagreement by the limit
      if (voted && count == 2'd3) begin
        assert (result_valid_q && !degraded_q && !fail_q);
        assert (sample_t'(value_q) == expected);
        assert (disagree_q == ~in_limit);
      end

      // two usable: the floor mean when they agree, else a failure
      if (voted && count == 2'd2) begin
        assert (result_valid_q == agree && fail_q == !agree && !degraded_q);
        assert (disagree_q == '0);
        if (agree) assert (sample_t'(value_q) == expected);
      end

      // one usable: the value itself when a single channel is allowed
      if (voted && count == 2'd1) begin
        assert (result_valid_q == issued.single_ok && degraded_q == issued.single_ok);
        assert (fail_q == !issued.single_ok && disagree_q == '0);
        if (issued.single_ok) assert (sample_t'(value_q) == expected);
      end

      if (voted && count == 2'd0) begin
        assert (!result_valid_q && !degraded_q && fail_q && disagree_q == '0);
      end
    end

    if (rst_ni && CHECK_DEV) begin
      // every usable channel's deviation is its value minus the result
      for (int unsigned c = 0; c < GROUP_CHANNELS; c++) begin
        if (voted && result_valid_q && issued.usable[c]) assert (dev_t'(dev_q[c]) == deviation[c]);
      end
    end
  end

endmodule
