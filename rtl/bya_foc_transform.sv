// ============================================================================
// bya_foc_transform.sv : Clarke and Park transforms with phase-sum check
// ============================================================================

module bya_foc_transform
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  bya_foc_issue_t                               seq_xfm_issue_q_i,
    input  logic             [AXES-1:0][    ANGLE_W-1:0] seq_xfm_angle_q_i,
    input  logic             [AXES-1:0][SUM_LIMIT_W-1:0] reg_xfm_sum_limit_q_i,
    output bya_foc_current_t                             xfm_pi_current_q_o
);

  localparam int unsigned ALPHA_W = VALUE_W + 2;
  localparam int unsigned BETA_W = VALUE_W + 1;
  localparam int unsigned SUM_W = VALUE_W + 2;
  localparam int unsigned LIMIT_CMP_W = SUM_LIMIT_W + 2;
  localparam int unsigned ALPHA_PRODUCT_W = ALPHA_W + GAIN_W + 1;
  localparam int unsigned BETA_PRODUCT_W = BETA_W + GAIN_W + 1;
  localparam int unsigned TAG_W = AXIS_IDX_W + 1;

  typedef logic signed [ALPHA_W-1:0] alpha_t;
  typedef logic signed [BETA_W-1:0] beta_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LIMIT_CMP_W-1:0] limit_cmp_t;
  typedef logic signed [ALPHA_PRODUCT_W-1:0] alpha_product_t;
  typedef logic signed [BETA_PRODUCT_W-1:0] beta_product_t;
  typedef logic signed [CORDIC_IN_W-1:0] operand_t;

  typedef struct packed {
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
  } tag_t;

  localparam operand_t VALUE_MAX = (operand_t'(1) <<< (VALUE_W - 1)) - 1;
  localparam operand_t VALUE_MIN = -(operand_t'(1) <<< (VALUE_W - 1));

  function automatic bya_foc_value_t saturate(operand_t value);
    if (value > VALUE_MAX) return bya_foc_value_t'(VALUE_MAX);
    if (value < VALUE_MIN) return bya_foc_value_t'(VALUE_MIN);
    return bya_foc_value_t'(value);
  endfunction

  bya_foc_issue_t issue;

  assign issue = seq_xfm_issue_q_i;

  // ==========================================================================
  // Stage 1: Clarke sums and axis selects
  // ==========================================================================
  alpha_t                                 s_alpha_s1_d;
  beta_t                                  s_beta_s1_d;
  sum_t                                   phase_sum_s1_d;
  bya_foc_angle_value_t                   angle_s1_d;
  logic                 [SUM_LIMIT_W-1:0] sum_limit_s1_d;

  logic                                   valid_s1_q;
  bya_foc_axis_idx_t                      axis_s1_q;
  alpha_t                                 s_alpha_s1_q;
  beta_t                                  s_beta_s1_q;
  sum_t                                   phase_sum_s1_q;
  bya_foc_angle_value_t                   angle_s1_q;
  logic                 [SUM_LIMIT_W-1:0] sum_limit_s1_q;

  assign s_alpha_s1_d = (alpha_t'(issue.ia) <<< 1) - alpha_t'(issue.ib) - alpha_t'(issue.ic);
  assign s_beta_s1_d = beta_t'(issue.ib) - beta_t'(issue.ic);
  assign phase_sum_s1_d = sum_t'(issue.ia) + sum_t'(issue.ib) + sum_t'(issue.ic);

  // The Park transform turns by minus the step angle
  always_comb begin
    angle_s1_d     = '0;
    sum_limit_s1_d = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (issue.axis == bya_foc_axis_idx_t'(a)) begin
        angle_s1_d     = -seq_xfm_angle_q_i[a];
        sum_limit_s1_d = reg_xfm_sum_limit_q_i[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      axis_s1_q  <= '0;
    end else begin
      valid_s1_q <= issue.valid;
      axis_s1_q  <= issue.axis;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue.valid) begin
      s_alpha_s1_q   <= s_alpha_s1_d;
      s_beta_s1_q    <= s_beta_s1_d;
      phase_sum_s1_q <= phase_sum_s1_d;
      angle_s1_q     <= angle_s1_d;
      sum_limit_s1_q <= sum_limit_s1_d;
    end
  end

  // ==========================================================================
  // Stage 2: Clarke products and sum check
  // ==========================================================================
  alpha_product_t       alpha_product_s2_d;
  beta_product_t        beta_product_s2_d;
  logic                 sum_bad_s2_d;
  limit_cmp_t           sum_wide;
  limit_cmp_t           limit_wide;

  logic                 valid_s2_q;
  bya_foc_axis_idx_t    axis_s2_q;
  logic                 sum_bad_s2_q;
  alpha_product_t       alpha_product_s2_q;
  beta_product_t        beta_product_s2_q;
  bya_foc_angle_value_t angle_s2_q;

  assign alpha_product_s2_d = alpha_product_t'(s_alpha_s1_q) *
      alpha_product_t'({1'b0, CLARKE_THIRD});
  assign beta_product_s2_d = beta_product_t'(s_beta_s1_q) *
      beta_product_t'({1'b0, CLARKE_INV_SQRT3});

  assign sum_wide = limit_cmp_t'(phase_sum_s1_q);
  assign limit_wide = limit_cmp_t'({1'b0, sum_limit_s1_q});
  assign sum_bad_s2_d = (sum_wide > limit_wide) || (sum_wide < -limit_wide);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q   <= 1'b0;
      axis_s2_q    <= '0;
      sum_bad_s2_q <= 1'b0;
    end else begin
      valid_s2_q   <= valid_s1_q;
      axis_s2_q    <= axis_s1_q;
      sum_bad_s2_q <= valid_s1_q && sum_bad_s2_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      alpha_product_s2_q <= alpha_product_s2_d;
      beta_product_s2_q  <= beta_product_s2_d;
      angle_s2_q         <= angle_s1_q;
    end
  end

  // ==========================================================================
  // Park rotation
  // ==========================================================================
  operand_t             i_alpha;
  operand_t             i_beta;
  tag_t                 park_tag_in;
  logic                 park_valid;
  tag_t                 park_tag;
  operand_t             park_x;
  operand_t             park_y;
  bya_foc_angle_value_t park_angle;
  wire                  unused_park;

  assign i_alpha = signed'(alpha_product_s2_q[CONST_SHIFT+:CORDIC_IN_W]);
  assign i_beta = operand_t'(signed'(beta_product_s2_q[CONST_SHIFT+:BETA_W]));
  assign park_tag_in = '{axis: axis_s2_q, sum_bad: sum_bad_s2_q};

  bya_foc_cordic #(
      .VECTORING(1'b0),
      .TAG_W    (TAG_W)
  ) u_park (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_s2_q),
      .in_tag_i   (park_tag_in),
      .in_x_i     (i_alpha),
      .in_y_i     (i_beta),
      .in_angle_i (angle_s2_q),
      .out_valid_o(park_valid),
      .out_tag_o  (park_tag),
      .out_x_o    (park_x),
      .out_y_o    (park_y),
      .out_angle_o(park_angle)
  );

  // The products keep one sign bit more than the operands need, the bits
  // below the shift are dropped, and a rotation returns no angle
  assign unused_park = ^{
          alpha_product_s2_q[ALPHA_PRODUCT_W-1-:ALPHA_PRODUCT_W-CONST_SHIFT-CORDIC_IN_W],
          alpha_product_s2_q[CONST_SHIFT-1:0],
          beta_product_s2_q[BETA_PRODUCT_W-1-:BETA_PRODUCT_W-CONST_SHIFT-BETA_W],
          beta_product_s2_q[CONST_SHIFT-1:0],
          park_angle
      };

  // ==========================================================================
  // Saturation
  // ==========================================================================
  logic              valid_out_q;
  bya_foc_axis_idx_t axis_out_q;
  logic              sum_bad_out_q;
  bya_foc_value_t    id_out_q;
  bya_foc_value_t    iq_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q   <= 1'b0;
      axis_out_q    <= '0;
      sum_bad_out_q <= 1'b0;
    end else begin
      valid_out_q   <= park_valid;
      axis_out_q    <= park_tag.axis;
      sum_bad_out_q <= park_tag.sum_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_valid) begin
      id_out_q <= saturate(park_x);
      iq_out_q <= saturate(park_y);
    end
  end

  assign xfm_pi_current_q_o = '{
          valid: valid_out_q,
          axis: axis_out_q,
          sum_bad: sum_bad_out_q,
          id: id_out_q,
          iq: iq_out_q
      };

endmodule
