// ============================================================================
// bya_voter_vote_value.sv : median, mean and deviations of one group
// ============================================================================

module bya_voter_vote_value
  import bya_voter_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = SAMPLE_W,
    parameter  int unsigned LIMIT_WIDTH  = LIMIT_W,
    localparam int unsigned DEV_WIDTH    = SAMPLE_WIDTH + 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        valid_i,
    input  logic [GROUP_CHANNELS-1:0][SAMPLE_WIDTH-1:0] sample_i,
    input  logic [GROUP_CHANNELS-1:0]                   usable_i,
    input  logic                                        single_ok_i,
    input  logic [   LIMIT_WIDTH-1:0]                   dev_limit_i,
    output logic                                        valid_q_o,
    output logic [  SAMPLE_WIDTH-1:0]                   value_q_o,
    output logic                                        result_valid_q_o,
    output logic                                        degraded_q_o,
    output logic                                        fail_q_o,
    output logic [GROUP_CHANNELS-1:0][   DEV_WIDTH-1:0] dev_q_o,
    output logic [GROUP_CHANNELS-1:0]                   disagree_q_o,
    output logic [GROUP_CHANNELS-1:0]                   agree_q_o,
    output logic [GROUP_CHANNELS-1:0]                   drift_update_q_o
);

  // Limit compares need one bit above the wider of a deviation and the limit
  localparam int unsigned CMP_W = ((DEV_WIDTH > LIMIT_WIDTH) ? DEV_WIDTH : LIMIT_WIDTH) + 1;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;
  typedef logic signed [DEV_WIDTH-1:0] dev_t;
  typedef logic signed [CMP_W-1:0] cmp_t;

  // Channel pairs, each with its lower and higher index
  localparam int unsigned PAIRS = 3;
  localparam int unsigned PAIR_01 = 0;
  localparam int unsigned PAIR_12 = 1;
  localparam int unsigned PAIR_02 = 2;

  // Vote cases by usable count
  typedef enum logic [1:0] {
    CASE_NONE   = 2'd0,
    CASE_SINGLE = 2'd1,
    CASE_PAIR   = 2'd2,
    CASE_MEDIAN = 2'd3
  } vote_case_e;

  // The rounding bit is built at full width because one proof front end
  // sign-extends a one-bit cast to a signed type.
  function automatic dev_t ceil_half(dev_t diff);
    dev_t round;
    round = signed'({{(DEV_WIDTH - 1) {1'b0}}, diff[0]});
    return (diff >>> 1) + round;
  endfunction

  // ==========================================================================
  // Stage 1: pairwise differences and pair deviations
  // ==========================================================================
  sample_t [GROUP_CHANNELS-1:0] sample;
  dev_t    [         PAIRS-1:0] diff_s1_d;
  dev_t    [         PAIRS-1:0] neg_diff_s1_d;
  dev_t    [         PAIRS-1:0] pair_first_dev_s1_d;
  dev_t    [         PAIRS-1:0] pair_second_dev_s1_d;
  cmp_t                         neg_limit_s1_d;

  logic                         valid_s1_q;
  sample_t [GROUP_CHANNELS-1:0] sample_s1_q;
  logic    [GROUP_CHANNELS-1:0] usable_s1_q;
  logic                         single_ok_s1_q;
  cmp_t                         limit_s1_q;
  cmp_t                         neg_limit_s1_q;
  dev_t    [         PAIRS-1:0] diff_s1_q;
  dev_t    [         PAIRS-1:0] neg_diff_s1_q;
  dev_t    [         PAIRS-1:0] pair_first_dev_s1_q;
  dev_t    [         PAIRS-1:0] pair_second_dev_s1_q;

  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_sample
    assign sample[c] = signed'(sample_i[c]);
  end

  // Each difference in both directions, so stage 2 only selects
  assign diff_s1_d[PAIR_01]            = DEV_WIDTH'(sample[0]) - DEV_WIDTH'(sample[1]);
  assign diff_s1_d[PAIR_12]            = DEV_WIDTH'(sample[1]) - DEV_WIDTH'(sample[2]);
  assign diff_s1_d[PAIR_02]            = DEV_WIDTH'(sample[0]) - DEV_WIDTH'(sample[2]);
  assign neg_diff_s1_d[PAIR_01]        = DEV_WIDTH'(sample[1]) - DEV_WIDTH'(sample[0]);
  assign neg_diff_s1_d[PAIR_12]        = DEV_WIDTH'(sample[2]) - DEV_WIDTH'(sample[1]);
  assign neg_diff_s1_d[PAIR_02]        = DEV_WIDTH'(sample[2]) - DEV_WIDTH'(sample[0]);
  assign neg_limit_s1_d                = -cmp_t'(dev_limit_i);

  // With diff = first - second, the floor mean leaves the first channel with
  // diff - (diff >>> 1) and the second with -(diff >>> 1), whichever is larger.
  // Both are the difference in their own direction halved and rounded up.
  assign pair_first_dev_s1_d[PAIR_01]  = ceil_half(diff_s1_d[PAIR_01]);
  assign pair_first_dev_s1_d[PAIR_12]  = ceil_half(diff_s1_d[PAIR_12]);
  assign pair_first_dev_s1_d[PAIR_02]  = ceil_half(diff_s1_d[PAIR_02]);
  assign pair_second_dev_s1_d[PAIR_01] = ceil_half(neg_diff_s1_d[PAIR_01]);
  assign pair_second_dev_s1_d[PAIR_12] = ceil_half(neg_diff_s1_d[PAIR_12]);
  assign pair_second_dev_s1_d[PAIR_02] = ceil_half(neg_diff_s1_d[PAIR_02]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      sample_s1_q          <= sample;
      usable_s1_q          <= usable_i;
      single_ok_s1_q       <= single_ok_i;
      limit_s1_q           <= cmp_t'(dev_limit_i);
      neg_limit_s1_q       <= neg_limit_s1_d;
      diff_s1_q            <= diff_s1_d;
      neg_diff_s1_q        <= neg_diff_s1_d;
      pair_first_dev_s1_q  <= pair_first_dev_s1_d;
      pair_second_dev_s1_q <= pair_second_dev_s1_d;
    end
  end

  // ==========================================================================
  // Stage 2: median, pair and deviation selection
  // ==========================================================================
  vote_case_e                      vote_case_s2_d;
  logic                            less_01;
  logic                            less_12;
  logic                            less_02;
  logic       [GROUP_CHANNELS-1:0] median_s2;
  dev_t       [GROUP_CHANNELS-1:0] median_dev_s2;
  logic       [         PAIRS-1:0] pair_s2;
  dev_t                            pair_diff_s2;
  dev_t                            pair_first_dev_s2;
  dev_t                            pair_second_dev_s2;
  sample_t                         pair_first_s2;
  sample_t                         pair_second_s2;
  sample_t                         pick_s2_d;
  dev_t       [GROUP_CHANNELS-1:0] dev_s2_d;

  logic                            valid_s2_q;
  vote_case_e                      vote_case_s2_q;
  logic       [GROUP_CHANNELS-1:0] usable_s2_q;
  logic                            single_ok_s2_q;
  cmp_t                            limit_s2_q;
  cmp_t                            neg_limit_s2_q;
  sample_t                         pick_s2_q;
  sample_t                         pair_first_s2_q;
  sample_t                         pair_second_s2_q;
  dev_t                            pair_diff_s2_q;
  dev_t       [GROUP_CHANNELS-1:0] dev_s2_q;

  always_comb begin
    case ($countones(
        usable_s1_q
    ))
      3: vote_case_s2_d = CASE_MEDIAN;
      2: vote_case_s2_d = CASE_PAIR;
      1: vote_case_s2_d = CASE_SINGLE;
      default: vote_case_s2_d = CASE_NONE;
    endcase
  end

  // Median from the difference signs; with ties any equal sample will do
  assign less_01 = (diff_s1_q[PAIR_01] < 0);
  assign less_12 = (diff_s1_q[PAIR_12] < 0);
  assign less_02 = (diff_s1_q[PAIR_02] < 0);

  always_comb begin
    median_s2 = '0;
    if (less_01 == less_12) begin
      median_s2[1] = 1'b1;
    end else if (less_01 == less_02) begin
      median_s2[2] = 1'b1;
    end else begin
      median_s2[0] = 1'b1;
    end
  end

  always_comb begin
    median_dev_s2 = '0;
    case (1'b1)
      median_s2[0]: begin
        median_dev_s2[1] = neg_diff_s1_q[PAIR_01];
        median_dev_s2[2] = neg_diff_s1_q[PAIR_02];
      end
      median_s2[1]: begin
        median_dev_s2[0] = diff_s1_q[PAIR_01];
        median_dev_s2[2] = neg_diff_s1_q[PAIR_12];
      end
      default: begin
        median_dev_s2[0] = diff_s1_q[PAIR_02];
        median_dev_s2[1] = diff_s1_q[PAIR_12];
      end
    endcase
  end

  // Usable pair, first channel being the minuend of its difference
  assign pair_s2[PAIR_01] = usable_s1_q[0] & usable_s1_q[1];
  assign pair_s2[PAIR_12] = usable_s1_q[1] & usable_s1_q[2];
  assign pair_s2[PAIR_02] = usable_s1_q[0] & usable_s1_q[2];

  always_comb begin
    case (1'b1)
      pair_s2[PAIR_01]: begin
        pair_diff_s2   = diff_s1_q[PAIR_01];
        pair_first_s2  = sample_s1_q[0];
        pair_second_s2 = sample_s1_q[1];
      end
      pair_s2[PAIR_12]: begin
        pair_diff_s2   = diff_s1_q[PAIR_12];
        pair_first_s2  = sample_s1_q[1];
        pair_second_s2 = sample_s1_q[2];
      end
      default: begin
        pair_diff_s2   = diff_s1_q[PAIR_02];
        pair_first_s2  = sample_s1_q[0];
        pair_second_s2 = sample_s1_q[2];
      end
    endcase
  end

  always_comb begin
    case (1'b1)
      pair_s2[PAIR_01]: begin
        pair_first_dev_s2  = pair_first_dev_s1_q[PAIR_01];
        pair_second_dev_s2 = pair_second_dev_s1_q[PAIR_01];
      end
      pair_s2[PAIR_12]: begin
        pair_first_dev_s2  = pair_first_dev_s1_q[PAIR_12];
        pair_second_dev_s2 = pair_second_dev_s1_q[PAIR_12];
      end
      default: begin
        pair_first_dev_s2  = pair_first_dev_s1_q[PAIR_02];
        pair_second_dev_s2 = pair_second_dev_s1_q[PAIR_02];
      end
    endcase
  end

  always_comb begin
    pick_s2_d = '0;
    for (int unsigned c = 0; c < GROUP_CHANNELS; c++) begin
      if (vote_case_s2_d == CASE_MEDIAN) begin
        if (median_s2[c]) pick_s2_d = sample_s1_q[c];
      end else if (usable_s1_q[c]) begin
        pick_s2_d = sample_s1_q[c];
      end
    end
  end

  always_comb begin
    dev_s2_d = '0;
    unique case (vote_case_s2_d)
      CASE_MEDIAN: dev_s2_d = median_dev_s2;
      CASE_PAIR: begin
        case (1'b1)
          pair_s2[PAIR_01]: begin
            dev_s2_d[0] = pair_first_dev_s2;
            dev_s2_d[1] = pair_second_dev_s2;
          end
          pair_s2[PAIR_12]: begin
            dev_s2_d[1] = pair_first_dev_s2;
            dev_s2_d[2] = pair_second_dev_s2;
          end
          default: begin
            dev_s2_d[0] = pair_first_dev_s2;
            dev_s2_d[2] = pair_second_dev_s2;
          end
        endcase
      end
      CASE_SINGLE: dev_s2_d = '0;
      CASE_NONE:   dev_s2_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      vote_case_s2_q   <= vote_case_s2_d;
      usable_s2_q      <= usable_s1_q;
      single_ok_s2_q   <= single_ok_s1_q;
      limit_s2_q       <= limit_s1_q;
      neg_limit_s2_q   <= neg_limit_s1_q;
      pick_s2_q        <= pick_s2_d;
      pair_first_s2_q  <= pair_first_s2;
      pair_second_s2_q <= pair_second_s2;
      pair_diff_s2_q   <= pair_diff_s2;
      dev_s2_q         <= dev_s2_d;
    end
  end

  // ==========================================================================
  // Stage 3: limit compares and mean add
  // ==========================================================================
  logic    [GROUP_CHANNELS-1:0] within_s3;
  logic                         pair_agree_s3;
  logic                         two_agree_s3;
  sample_t                      mean_s3;
  cmp_t                         pair_diff_wide_s3;

  sample_t                      value_s3_d;
  logic                         result_valid_s3_d;
  logic                         degraded_s3_d;
  logic                         fail_s3_d;
  logic    [GROUP_CHANNELS-1:0] disagree_s3_d;
  logic    [GROUP_CHANNELS-1:0] agree_s3_d;
  logic    [GROUP_CHANNELS-1:0] drift_update_s3_d;

  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_within
    cmp_t dev_wide;
    assign dev_wide     = cmp_t'(dev_s2_q[c]);
    assign within_s3[c] = (dev_wide <= limit_s2_q) && (dev_wide >= neg_limit_s2_q);
  end

  assign pair_diff_wide_s3 = cmp_t'(pair_diff_s2_q);
  assign pair_agree_s3 = (pair_diff_wide_s3 <= limit_s2_q) && (pair_diff_wide_s3 >= neg_limit_s2_q);
  assign two_agree_s3 = ($countones(within_s3) >= 2);
  assign mean_s3 = sample_t'((DEV_WIDTH'(pair_first_s2_q) + DEV_WIDTH'(pair_second_s2_q)) >>> 1);

  always_comb begin
    value_s3_d        = '0;
    result_valid_s3_d = 1'b0;
    degraded_s3_d     = 1'b0;
    fail_s3_d         = 1'b1;
    disagree_s3_d     = '0;
    agree_s3_d        = '0;
    drift_update_s3_d = '0;
    // The case is evaluated only while the stage holds a group, so it never
    // checks the vote case register before its first load.
    if (valid_s2_q) begin
      unique case (vote_case_s2_q)
        CASE_MEDIAN: begin
          value_s3_d        = pick_s2_q;
          result_valid_s3_d = 1'b1;
          fail_s3_d         = 1'b0;
          disagree_s3_d     = ~within_s3;
          agree_s3_d        = within_s3;
          drift_update_s3_d = {GROUP_CHANNELS{two_agree_s3}};
        end
        CASE_PAIR: begin
          if (pair_agree_s3) begin
            value_s3_d        = mean_s3;
            result_valid_s3_d = 1'b1;
            fail_s3_d         = 1'b0;
            agree_s3_d        = usable_s2_q;
            drift_update_s3_d = usable_s2_q;
          end
        end
        CASE_SINGLE: begin
          agree_s3_d = usable_s2_q;
          if (single_ok_s2_q) begin
            value_s3_d        = pick_s2_q;
            result_valid_s3_d = 1'b1;
            degraded_s3_d     = 1'b1;
            fail_s3_d         = 1'b0;
          end
        end
        CASE_NONE: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q_o <= 1'b0;
    end else begin
      valid_q_o <= valid_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      value_q_o        <= unsigned'(value_s3_d);
      result_valid_q_o <= result_valid_s3_d;
      degraded_q_o     <= degraded_s3_d;
      fail_q_o         <= fail_s3_d;
      for (int unsigned c = 0; c < GROUP_CHANNELS; c++) begin
        dev_q_o[c] <= unsigned'(dev_s2_q[c]);
      end
      disagree_q_o     <= disagree_s3_d;
      agree_q_o        <= agree_s3_d;
      drift_update_q_o <= drift_update_s3_d;
    end
  end

endmodule
