// ============================================================================
// bya_foc_modulator.sv : space-vector modulation to compare counts
// ============================================================================

module bya_foc_modulator
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  bya_foc_vector_t                           vlimit_mod_vector_q_i,
    input  logic            [   AXES-1:0][DUTY_W-1:0] reg_mod_duty_min_q_i,
    input  logic            [   AXES-1:0][DUTY_W-1:0] reg_mod_duty_max_q_i,
    input  logic            [COUNT_W-1:0]             reg_mod_period_q_i,
    output bya_foc_result_t                           mod_seq_result_q_o
);

  localparam int unsigned SIN_PRODUCT_W = VALUE_W + GAIN_W + 1;
  localparam int unsigned PHASE_W = VALUE_W + 2;
  localparam int unsigned DUTY_SUM_W = VALUE_W + 3;
  localparam int unsigned COMPARE_PRODUCT_W = DUTY_W + COUNT_W;
  localparam int unsigned PHASE_A = 0;
  localparam int unsigned PHASE_B = 1;
  localparam int unsigned PHASE_C = 2;

  typedef logic signed [SIN_PRODUCT_W-1:0] sin_product_t;
  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic signed [DUTY_SUM_W-1:0] duty_sum_t;
  typedef logic [DUTY_W-1:0] duty_t;
  typedef logic [COMPARE_PRODUCT_W-1:0] compare_product_t;

  // Step fields that pass the modulator unchanged
  typedef struct packed {
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
    logic              limited;
  } tag_t;

  bya_foc_vector_t vector;
  tag_t            vector_tag;

  assign vector     = vlimit_mod_vector_q_i;
  assign vector_tag = '{axis: vector.axis, sum_bad: vector.sum_bad, limited: vector.limited};

  // ==========================================================================
  // Stage 1: beta product and duty limits
  // ==========================================================================
  sin_product_t                      w_product_s1_d;
  logic                 [DUTY_W-1:0] duty_min_s1_d;
  logic                 [DUTY_W-1:0] duty_max_s1_d;

  logic                              valid_s1_q;
  tag_t                              tag_s1_q;
  bya_foc_angle_value_t              out_angle_s1_q;
  sin_product_t                      w_product_s1_q;
  bya_foc_value_t                    v_alpha_s1_q;
  logic                 [DUTY_W-1:0] duty_min_s1_q;
  logic                 [DUTY_W-1:0] duty_max_s1_q;

  assign w_product_s1_d = sin_product_t'(vector.v_beta) * sin_product_t'({1'b0, MOD_SQRT3_HALF});

  always_comb begin
    duty_min_s1_d = '0;
    duty_max_s1_d = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (vector.axis == bya_foc_axis_idx_t'(a)) begin
        duty_min_s1_d = reg_mod_duty_min_q_i[a];
        duty_max_s1_d = reg_mod_duty_max_q_i[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      tag_s1_q   <= '0;
    end else begin
      valid_s1_q <= vector.valid;
      tag_s1_q   <= vector_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vector.valid) begin
      out_angle_s1_q <= vector.out_angle;
      w_product_s1_q <= w_product_s1_d;
      v_alpha_s1_q   <= vector.v_alpha;
      duty_min_s1_q  <= duty_min_s1_d;
      duty_max_s1_q  <= duty_max_s1_d;
    end
  end

  // ==========================================================================
  // Stage 2: inverse Clarke
  // ==========================================================================
  phase_t                            w;
  phase_t                            h;
  phase_t               [PHASES-1:0] phase_s2_d;
  wire                               unused_w_bits;

  logic                              valid_s2_q;
  tag_t                              tag_s2_q;
  bya_foc_angle_value_t              out_angle_s2_q;
  phase_t               [PHASES-1:0] phase_s2_q;
  logic                 [DUTY_W-1:0] duty_min_s2_q;
  logic                 [DUTY_W-1:0] duty_max_s2_q;

  assign w = phase_t'(signed'(w_product_s1_q[SIN_PRODUCT_W-1:CONST_SHIFT]));
  assign h = phase_t'(v_alpha_s1_q) >>> 1;
  assign unused_w_bits = ^w_product_s1_q[CONST_SHIFT-1:0];

  assign phase_s2_d[PHASE_A] = phase_t'(v_alpha_s1_q);
  assign phase_s2_d[PHASE_B] = w - h;
  assign phase_s2_d[PHASE_C] = -w - h;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
      tag_s2_q   <= '0;
    end else begin
      valid_s2_q <= valid_s1_q;
      tag_s2_q   <= tag_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      out_angle_s2_q <= out_angle_s1_q;
      phase_s2_q     <= phase_s2_d;
      duty_min_s2_q  <= duty_min_s1_q;
      duty_max_s2_q  <= duty_max_s1_q;
    end
  end

  // ==========================================================================
  // Stage 3: largest and smallest phase
  // ==========================================================================
  logic                              a_above_b;
  logic                              b_above_c;
  logic                              a_above_c;
  phase_t                            largest_s3_d;
  phase_t                            smallest_s3_d;

  logic                              valid_s3_q;
  tag_t                              tag_s3_q;
  bya_foc_angle_value_t              out_angle_s3_q;
  phase_t               [PHASES-1:0] phase_s3_q;
  phase_t                            largest_s3_q;
  phase_t                            smallest_s3_q;
  logic                 [DUTY_W-1:0] duty_min_s3_q;
  logic                 [DUTY_W-1:0] duty_max_s3_q;

  assign a_above_b = phase_s2_q[PHASE_A] > phase_s2_q[PHASE_B];
  assign b_above_c = phase_s2_q[PHASE_B] > phase_s2_q[PHASE_C];
  assign a_above_c = phase_s2_q[PHASE_A] > phase_s2_q[PHASE_C];

  always_comb begin
    if (a_above_b && a_above_c) largest_s3_d = phase_s2_q[PHASE_A];
    else if (b_above_c) largest_s3_d = phase_s2_q[PHASE_B];
    else largest_s3_d = phase_s2_q[PHASE_C];

    if (!a_above_b && !a_above_c) smallest_s3_d = phase_s2_q[PHASE_A];
    else if (!b_above_c) smallest_s3_d = phase_s2_q[PHASE_B];
    else smallest_s3_d = phase_s2_q[PHASE_C];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
      tag_s3_q   <= '0;
    end else begin
      valid_s3_q <= valid_s2_q;
      tag_s3_q   <= tag_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      out_angle_s3_q <= out_angle_s2_q;
      phase_s3_q     <= phase_s2_q;
      largest_s3_q   <= largest_s3_d;
      smallest_s3_q  <= smallest_s3_d;
      duty_min_s3_q  <= duty_min_s2_q;
      duty_max_s3_q  <= duty_max_s2_q;
    end
  end

  // ==========================================================================
  // Stage 4: zero sequence
  // ==========================================================================
  duty_sum_t                         extremes_sum;
  phase_t                            zero_seq_s4_d;

  logic                              valid_s4_q;
  tag_t                              tag_s4_q;
  bya_foc_angle_value_t              out_angle_s4_q;
  phase_t               [PHASES-1:0] phase_s4_q;
  phase_t                            zero_seq_s4_q;
  logic                 [DUTY_W-1:0] duty_min_s4_q;
  logic                 [DUTY_W-1:0] duty_max_s4_q;

  assign extremes_sum  = duty_sum_t'(largest_s3_q) + duty_sum_t'(smallest_s3_q);
  assign zero_seq_s4_d = phase_t'(extremes_sum >>> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4_q <= 1'b0;
      tag_s4_q   <= '0;
    end else begin
      valid_s4_q <= valid_s3_q;
      tag_s4_q   <= tag_s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      out_angle_s4_q <= out_angle_s3_q;
      phase_s4_q     <= phase_s3_q;
      zero_seq_s4_q  <= zero_seq_s4_d;
      duty_min_s4_q  <= duty_min_s3_q;
      duty_max_s4_q  <= duty_max_s3_q;
    end
  end

  // ==========================================================================
  // Stage 5: duties
  // ==========================================================================
  duty_sum_t            [PHASES-1:0] duty_s5_d;

  logic                              valid_s5_q;
  tag_t                              tag_s5_q;
  bya_foc_angle_value_t              out_angle_s5_q;
  duty_sum_t            [PHASES-1:0] duty_s5_q;
  logic                 [DUTY_W-1:0] duty_min_s5_q;
  logic                 [DUTY_W-1:0] duty_max_s5_q;

  for (genvar p = 0; p < PHASES; p++) begin : g_duty
    assign duty_s5_d[p] = duty_sum_t'({1'b0, DUTY_HALF}) + duty_sum_t'(phase_s4_q[p]) -
        duty_sum_t'(zero_seq_s4_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5_q <= 1'b0;
      tag_s5_q   <= '0;
    end else begin
      valid_s5_q <= valid_s4_q;
      tag_s5_q   <= tag_s4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      out_angle_s5_q <= out_angle_s4_q;
      duty_s5_q      <= duty_s5_d;
      duty_min_s5_q  <= duty_min_s4_q;
      duty_max_s5_q  <= duty_max_s4_q;
    end
  end

  // ==========================================================================
  // Stage 6: duty clamp
  // ==========================================================================
  // The period is taken into a local register here so that the multiply of
  // the next stage starts from flops next to it
  duty_sum_t                          duty_min_wide;
  duty_sum_t                          duty_max_wide;
  duty_t                [ PHASES-1:0] duty_s6_d;

  logic                               valid_s6_q;
  tag_t                               tag_s6_q;
  bya_foc_angle_value_t               out_angle_s6_q;
  duty_t                [ PHASES-1:0] duty_s6_q;
  logic                 [COUNT_W-1:0] period_s6_q;

  assign duty_min_wide = duty_sum_t'({1'b0, duty_min_s5_q});
  assign duty_max_wide = duty_sum_t'({1'b0, duty_max_s5_q});

  for (genvar p = 0; p < PHASES; p++) begin : g_clamp
    always_comb begin
      if (duty_s5_q[p] < duty_min_wide) begin
        duty_s6_d[p] = duty_t'(duty_min_s5_q);
      end else if (duty_s5_q[p] > duty_max_wide) begin
        duty_s6_d[p] = duty_t'(duty_max_s5_q);
      end else begin
        duty_s6_d[p] = duty_t'(duty_s5_q[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s6_q <= 1'b0;
      tag_s6_q   <= '0;
    end else begin
      valid_s6_q <= valid_s5_q;
      tag_s6_q   <= tag_s5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5_q) begin
      out_angle_s6_q <= out_angle_s5_q;
      duty_s6_q      <= duty_s6_d;
      period_s6_q    <= reg_mod_period_q_i;
    end
  end

  // ==========================================================================
  // Stage 7: scaling by the period
  // ==========================================================================
  compare_product_t     [PHASES-1:0]              compare_product_s7_d;

  logic                                           valid_s7_q;
  tag_t                                           tag_s7_q;
  bya_foc_angle_value_t                           out_angle_s7_q;
  logic                 [PHASES-1:0][COUNT_W-1:0] compare_s7_q;
  wire                                            unused_compare_bits;

  for (genvar p = 0; p < PHASES; p++) begin : g_scale
    assign compare_product_s7_d[p] = compare_product_t'(duty_s6_q[p]) *
        compare_product_t'(period_s6_q);
  end

  assign unused_compare_bits = ^{
          compare_product_s7_d[PHASE_A][COMPARE_PRODUCT_W-1:DUTY_SCALE_SHIFT+COUNT_W],
          compare_product_s7_d[PHASE_A][DUTY_SCALE_SHIFT-1:0],
          compare_product_s7_d[PHASE_B][COMPARE_PRODUCT_W-1:DUTY_SCALE_SHIFT+COUNT_W],
          compare_product_s7_d[PHASE_B][DUTY_SCALE_SHIFT-1:0],
          compare_product_s7_d[PHASE_C][COMPARE_PRODUCT_W-1:DUTY_SCALE_SHIFT+COUNT_W],
          compare_product_s7_d[PHASE_C][DUTY_SCALE_SHIFT-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s7_q <= 1'b0;
      tag_s7_q   <= '0;
    end else begin
      valid_s7_q <= valid_s6_q;
      tag_s7_q   <= tag_s6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s6_q) begin
      out_angle_s7_q <= out_angle_s6_q;
      for (int unsigned p = 0; p < PHASES; p++) begin
        compare_s7_q[p] <= compare_product_s7_d[p][DUTY_SCALE_SHIFT+:COUNT_W];
      end
    end
  end

  // ==========================================================================
  // Stages 8 and 9: alignment to the commit cycle
  // ==========================================================================
  logic                                           valid_s8_q;
  tag_t                                           tag_s8_q;
  bya_foc_angle_value_t                           out_angle_s8_q;
  logic                 [PHASES-1:0][COUNT_W-1:0] compare_s8_q;

  logic                                           valid_s9_q;
  tag_t                                           tag_s9_q;
  bya_foc_angle_value_t                           out_angle_s9_q;
  logic                 [PHASES-1:0][COUNT_W-1:0] compare_s9_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s8_q <= 1'b0;
      tag_s8_q   <= '0;
      valid_s9_q <= 1'b0;
      tag_s9_q   <= '0;
    end else begin
      valid_s8_q <= valid_s7_q;
      tag_s8_q   <= tag_s7_q;
      valid_s9_q <= valid_s8_q;
      tag_s9_q   <= tag_s8_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s7_q) begin
      out_angle_s8_q <= out_angle_s7_q;
      compare_s8_q   <= compare_s7_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s8_q) begin
      out_angle_s9_q <= out_angle_s8_q;
      compare_s9_q   <= compare_s8_q;
    end
  end

  assign mod_seq_result_q_o = '{
          valid: valid_s9_q,
          axis: tag_s9_q.axis,
          sum_bad: tag_s9_q.sum_bad,
          limited: tag_s9_q.limited,
          out_angle: out_angle_s9_q,
          compare: compare_s9_q
      };

endmodule
