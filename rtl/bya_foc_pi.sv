// ============================================================================
// bya_foc_pi.sv : d and q current controllers with integrators
// ============================================================================

module bya_foc_pi
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  bya_foc_current_t                         xfm_pi_current_q_i,
    input  bya_foc_pi_cfg_t  [AXES-1:0]              reg_pi_d_cfg_q_i,
    input  bya_foc_pi_cfg_t  [AXES-1:0]              reg_pi_q_cfg_q_i,
    input  logic             [AXES-1:0][LIMIT_W-1:0] reg_pi_ilimit_q_i,
    input  logic             [AXES-1:0]              reg_pi_start_d_i,
    input  bya_foc_commit_t                          seq_pi_commit_d_i,
    output bya_foc_voltage_t                         pi_vlimit_voltage_q_o
);

  localparam int unsigned FRAMES = 2;
  localparam int unsigned FRAME_D = 0;
  localparam int unsigned FRAME_Q = 1;

  localparam int unsigned ERROR_W = VALUE_W + 1;
  localparam int unsigned PRODUCT_W = GAIN_W + ERROR_W;
  localparam int unsigned INTEG_SUM_W = INTEG_W + 2;
  localparam int unsigned OUT_SUM_W = PRODUCT_W + 2;

  typedef logic signed [ERROR_W-1:0] error_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic signed [INTEG_SUM_W-1:0] integ_sum_t;
  typedef logic signed [OUT_SUM_W-1:0] out_sum_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  localparam out_sum_t VALUE_MAX = (out_sum_t'(1) <<< (VALUE_W - 1)) - 1;
  localparam out_sum_t VALUE_MIN = -(out_sum_t'(1) <<< (VALUE_W - 1));

  bya_foc_current_t current;
  bya_foc_commit_t  commit;

  assign current = xfm_pi_current_q_i;
  assign commit  = seq_pi_commit_d_i;

  // ==========================================================================
  // Integrators
  // ==========================================================================
  // A step's new integrator values wait in the pending copy of its axis
  // until the step commits, and are dropped when it is limited or bad
  integ_t            [  AXES-1:0][FRAMES-1:0] integ_q;
  integ_t            [  AXES-1:0][FRAMES-1:0] pending_q;

  logic                                       valid_s5_q;
  bya_foc_axis_idx_t                          axis_s5_q;
  integ_t            [FRAMES-1:0]             integ_new_s5_q;

  for (genvar a = 0; a < AXES; a++) begin : g_integ
    logic commit_here;
    logic pending_here;

    assign commit_here  = commit.commit && !commit.limited && (commit.axis == bya_foc_axis_idx_t'(a));
    assign pending_here = valid_s5_q && (axis_s5_q == bya_foc_axis_idx_t'(a));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        integ_q[a] <= '0;
      end else if (reg_pi_start_d_i[a]) begin
        integ_q[a] <= '0;
      end else if (commit_here) begin
        integ_q[a] <= pending_q[a];
      end
    end

    always_ff @(posedge clk_i) begin
      if (pending_here) begin
        pending_q[a] <= integ_new_s5_q;
      end
    end
  end

  // ==========================================================================
  // Stage 1: axis selects and errors
  // ==========================================================================
  bya_foc_pi_cfg_t   [ FRAMES-1:0]             cfg_s1_d;
  integ_t            [ FRAMES-1:0]             integ_s1_d;
  logic              [LIMIT_W-1:0]             ilimit_s1_d;
  bya_foc_value_t    [ FRAMES-1:0]             feedback_s1_d;
  error_t            [ FRAMES-1:0]             error_s1_d;
  integ_t                                      limit_s1_d;

  logic                                        valid_s1_q;
  bya_foc_axis_idx_t                           axis_s1_q;
  logic                                        sum_bad_s1_q;
  error_t            [ FRAMES-1:0]             error_s1_q;
  logic              [ FRAMES-1:0][GAIN_W-1:0] kp_s1_q;
  logic              [ FRAMES-1:0][GAIN_W-1:0] ki_s1_q;
  shift_t            [ FRAMES-1:0]             kp_shift_s1_q;
  shift_t            [ FRAMES-1:0]             ki_shift_s1_q;
  bya_foc_value_t    [ FRAMES-1:0]             feed_forward_s1_q;
  integ_t            [ FRAMES-1:0]             integ_s1_q;
  integ_t                                      limit_high_s1_q;
  integ_t                                      limit_low_s1_q;

  always_comb begin
    cfg_s1_d    = '0;
    integ_s1_d  = '0;
    ilimit_s1_d = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (current.axis == bya_foc_axis_idx_t'(a)) begin
        cfg_s1_d[FRAME_D] = reg_pi_d_cfg_q_i[a];
        cfg_s1_d[FRAME_Q] = reg_pi_q_cfg_q_i[a];
        integ_s1_d        = integ_q[a];
        ilimit_s1_d       = reg_pi_ilimit_q_i[a];
      end
    end
  end

  assign feedback_s1_d[FRAME_D] = current.id;
  assign feedback_s1_d[FRAME_Q] = current.iq;
  assign limit_s1_d = integ_t'(ilimit_s1_d) <<< INTEG_FRAC_W;

  for (genvar k = 0; k < FRAMES; k++) begin : g_error
    assign error_s1_d[k] = error_t'(cfg_s1_d[k].ref_value) - error_t'(feedback_s1_d[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q   <= 1'b0;
      axis_s1_q    <= '0;
      sum_bad_s1_q <= 1'b0;
    end else begin
      valid_s1_q   <= current.valid;
      axis_s1_q    <= current.axis;
      sum_bad_s1_q <= current.sum_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (current.valid) begin
      for (int unsigned k = 0; k < FRAMES; k++) begin
        error_s1_q[k]        <= error_s1_d[k];
        kp_s1_q[k]           <= cfg_s1_d[k].kp;
        ki_s1_q[k]           <= cfg_s1_d[k].ki;
        kp_shift_s1_q[k]     <= cfg_s1_d[k].kp_shift;
        ki_shift_s1_q[k]     <= cfg_s1_d[k].ki_shift;
        feed_forward_s1_q[k] <= cfg_s1_d[k].feed_forward;
      end
      integ_s1_q      <= integ_s1_d;
      limit_high_s1_q <= limit_s1_d;
      limit_low_s1_q  <= -limit_s1_d;
    end
  end

  // ==========================================================================
  // Stage 2: products
  // ==========================================================================
  product_t          [FRAMES-1:0] p_product_s2_d;
  product_t          [FRAMES-1:0] i_product_s2_d;

  logic                           valid_s2_q;
  bya_foc_axis_idx_t              axis_s2_q;
  logic                           sum_bad_s2_q;
  product_t          [FRAMES-1:0] p_product_s2_q;
  product_t          [FRAMES-1:0] i_product_s2_q;
  shift_t            [FRAMES-1:0] kp_shift_s2_q;
  shift_t            [FRAMES-1:0] ki_shift_s2_q;
  bya_foc_value_t    [FRAMES-1:0] feed_forward_s2_q;
  integ_t            [FRAMES-1:0] integ_s2_q;
  integ_t                         limit_high_s2_q;
  integ_t                         limit_low_s2_q;

  for (genvar k = 0; k < FRAMES; k++) begin : g_product
    assign p_product_s2_d[k] = product_t'({1'b0, kp_s1_q[k]}) * product_t'(error_s1_q[k]);
    assign i_product_s2_d[k] = product_t'({1'b0, ki_s1_q[k]}) * product_t'(error_s1_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q   <= 1'b0;
      axis_s2_q    <= '0;
      sum_bad_s2_q <= 1'b0;
    end else begin
      valid_s2_q   <= valid_s1_q;
      axis_s2_q    <= axis_s1_q;
      sum_bad_s2_q <= sum_bad_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      p_product_s2_q    <= p_product_s2_d;
      i_product_s2_q    <= i_product_s2_d;
      kp_shift_s2_q     <= kp_shift_s1_q;
      ki_shift_s2_q     <= ki_shift_s1_q;
      feed_forward_s2_q <= feed_forward_s1_q;
      integ_s2_q        <= integ_s1_q;
      limit_high_s2_q   <= limit_high_s1_q;
      limit_low_s2_q    <= limit_low_s1_q;
    end
  end

  // ==========================================================================
  // Stage 3: gain shifts
  // ==========================================================================
  product_t          [FRAMES-1:0] p_term_s3_d;
  product_t          [FRAMES-1:0] increment_s3_d;

  logic                           valid_s3_q;
  bya_foc_axis_idx_t              axis_s3_q;
  logic                           sum_bad_s3_q;
  product_t          [FRAMES-1:0] p_term_s3_q;
  product_t          [FRAMES-1:0] increment_s3_q;
  bya_foc_value_t    [FRAMES-1:0] feed_forward_s3_q;
  integ_t            [FRAMES-1:0] integ_s3_q;
  integ_t                         limit_high_s3_q;
  integ_t                         limit_low_s3_q;

  for (genvar k = 0; k < FRAMES; k++) begin : g_shift
    assign p_term_s3_d[k]    = p_product_s2_q[k] >>> kp_shift_s2_q[k];
    assign increment_s3_d[k] = i_product_s2_q[k] >>> ki_shift_s2_q[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3_q   <= 1'b0;
      axis_s3_q    <= '0;
      sum_bad_s3_q <= 1'b0;
    end else begin
      valid_s3_q   <= valid_s2_q;
      axis_s3_q    <= axis_s2_q;
      sum_bad_s3_q <= sum_bad_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      p_term_s3_q       <= p_term_s3_d;
      increment_s3_q    <= increment_s3_d;
      feed_forward_s3_q <= feed_forward_s2_q;
      integ_s3_q        <= integ_s2_q;
      limit_high_s3_q   <= limit_high_s2_q;
      limit_low_s3_q    <= limit_low_s2_q;
    end
  end

  // ==========================================================================
  // Stage 4: integrator and feed-forward sums
  // ==========================================================================
  integ_sum_t        [FRAMES-1:0] integ_sum_s4_d;
  out_sum_t          [FRAMES-1:0] p_ff_s4_d;

  logic                           valid_s4_q;
  bya_foc_axis_idx_t              axis_s4_q;
  logic                           sum_bad_s4_q;
  integ_sum_t        [FRAMES-1:0] integ_sum_s4_q;
  out_sum_t          [FRAMES-1:0] p_ff_s4_q;
  integ_t                         limit_high_s4_q;
  integ_t                         limit_low_s4_q;

  for (genvar k = 0; k < FRAMES; k++) begin : g_sum
    assign integ_sum_s4_d[k] = integ_sum_t'(integ_s3_q[k]) + integ_sum_t'(increment_s3_q[k]);
    assign p_ff_s4_d[k] = out_sum_t'(p_term_s3_q[k]) + out_sum_t'(feed_forward_s3_q[k]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4_q   <= 1'b0;
      axis_s4_q    <= '0;
      sum_bad_s4_q <= 1'b0;
    end else begin
      valid_s4_q   <= valid_s3_q;
      axis_s4_q    <= axis_s3_q;
      sum_bad_s4_q <= sum_bad_s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      integ_sum_s4_q  <= integ_sum_s4_d;
      p_ff_s4_q       <= p_ff_s4_d;
      limit_high_s4_q <= limit_high_s3_q;
      limit_low_s4_q  <= limit_low_s3_q;
    end
  end

  // ==========================================================================
  // Stage 5: integrator clamp
  // ==========================================================================
  integ_t   [FRAMES-1:0] integ_new_s5_d;

  logic                  sum_bad_s5_q;
  out_sum_t [FRAMES-1:0] p_ff_s5_q;

  for (genvar k = 0; k < FRAMES; k++) begin : g_clamp
    always_comb begin
      if (integ_sum_s4_q[k] > integ_sum_t'(limit_high_s4_q)) begin
        integ_new_s5_d[k] = limit_high_s4_q;
      end else if (integ_sum_s4_q[k] < integ_sum_t'(limit_low_s4_q)) begin
        integ_new_s5_d[k] = limit_low_s4_q;
      end else begin
        integ_new_s5_d[k] = integ_t'(integ_sum_s4_q[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5_q   <= 1'b0;
      axis_s5_q    <= '0;
      sum_bad_s5_q <= 1'b0;
    end else begin
      valid_s5_q   <= valid_s4_q;
      axis_s5_q    <= axis_s4_q;
      sum_bad_s5_q <= sum_bad_s4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      integ_new_s5_q <= integ_new_s5_d;
      p_ff_s5_q      <= p_ff_s4_q;
    end
  end

  // ==========================================================================
  // Stage 6: output sum and saturation
  // ==========================================================================
  out_sum_t          [FRAMES-1:0] out_sum_s6;
  bya_foc_value_t    [FRAMES-1:0] voltage_s6_d;
  wire                            unused_integ_low;

  logic                           valid_s6_q;
  bya_foc_axis_idx_t              axis_s6_q;
  logic                           sum_bad_s6_q;
  bya_foc_value_t    [FRAMES-1:0] voltage_s6_q;

  for (genvar k = 0; k < FRAMES; k++) begin : g_output
    assign out_sum_s6[k] = p_ff_s5_q[k] +
        out_sum_t'(signed'(integ_new_s5_q[k][INTEG_W-1:INTEG_FRAC_W]));

    always_comb begin
      if (out_sum_s6[k] > VALUE_MAX) begin
        voltage_s6_d[k] = bya_foc_value_t'(VALUE_MAX);
      end else if (out_sum_s6[k] < VALUE_MIN) begin
        voltage_s6_d[k] = bya_foc_value_t'(VALUE_MIN);
      end else begin
        voltage_s6_d[k] = bya_foc_value_t'(out_sum_s6[k]);
      end
    end
  end

  // The fraction bits of the integrators reach the voltage only through
  // later steps
  assign unused_integ_low = ^{
          integ_new_s5_q[FRAME_D][INTEG_FRAC_W-1:0], integ_new_s5_q[FRAME_Q][INTEG_FRAC_W-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s6_q   <= 1'b0;
      axis_s6_q    <= '0;
      sum_bad_s6_q <= 1'b0;
    end else begin
      valid_s6_q   <= valid_s5_q;
      axis_s6_q    <= axis_s5_q;
      sum_bad_s6_q <= sum_bad_s5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5_q) begin
      voltage_s6_q <= voltage_s6_d;
    end
  end

  assign pi_vlimit_voltage_q_o = '{
          valid: valid_s6_q,
          axis: axis_s6_q,
          sum_bad: sum_bad_s6_q,
          ud: voltage_s6_q[FRAME_D],
          uq: voltage_s6_q[FRAME_Q]
      };

  wire unused_commit;

  assign unused_commit = ^{commit.bad, commit.out_angle, commit.compare};

endmodule
