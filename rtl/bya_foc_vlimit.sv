// ============================================================================
// bya_foc_vlimit.sv : voltage limit, angle advance and inverse Park
// ============================================================================

module bya_foc_vlimit
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  bya_foc_voltage_t                           pi_vlimit_voltage_q_i,
    input  logic             [AXES-1:0][  ANGLE_W-1:0] seq_vlimit_angle_q_i,
    input  bya_foc_value_t   [AXES-1:0]                seq_vlimit_delta_q_i,
    input  logic             [AXES-1:0][  LIMIT_W-1:0] reg_vlimit_vmax_q_i,
    input  logic             [AXES-1:0][ADVANCE_W-1:0] reg_vlimit_advance_q_i,
    output bya_foc_vector_t                            vlimit_mod_vector_q_o
);

  localparam int unsigned ADVANCE_PRODUCT_W = VALUE_W + ADVANCE_W + 1;

  typedef logic signed [CORDIC_IN_W-1:0] operand_t;
  typedef logic signed [ADVANCE_PRODUCT_W-1:0] advance_product_t;

  typedef struct packed {
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
  } polar_tag_t;

  typedef struct packed {
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
    logic              limited;
  } park_tag_t;

  localparam operand_t VALUE_MAX = (operand_t'(1) <<< (VALUE_W - 1)) - 1;
  localparam operand_t VALUE_MIN = -(operand_t'(1) <<< (VALUE_W - 1));

  function automatic bya_foc_value_t saturate(operand_t value);
    if (value > VALUE_MAX) return bya_foc_value_t'(VALUE_MAX);
    if (value < VALUE_MIN) return bya_foc_value_t'(VALUE_MIN);
    return bya_foc_value_t'(value);
  endfunction

  bya_foc_voltage_t voltage;

  assign voltage = pi_vlimit_voltage_q_i;

  // ==========================================================================
  // Vectoring
  // ==========================================================================
  polar_tag_t           polar_tag_in;
  logic                 polar_valid;
  polar_tag_t           polar_tag;
  operand_t             polar_magnitude;
  operand_t             polar_residue;
  bya_foc_angle_value_t polar_angle;

  assign polar_tag_in = '{axis: voltage.axis, sum_bad: voltage.sum_bad};

  bya_foc_cordic #(
      .VECTORING(1'b1),
      .TAG_W    ($bits(polar_tag_t))
  ) u_polar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (voltage.valid),
      .in_tag_i   (polar_tag_in),
      .in_x_i     (operand_t'(voltage.ud)),
      .in_y_i     (operand_t'(voltage.uq)),
      .in_angle_i ('0),
      .out_valid_o(polar_valid),
      .out_tag_o  (polar_tag),
      .out_x_o    (polar_magnitude),
      .out_y_o    (polar_residue),
      .out_angle_o(polar_angle)
  );

  // ==========================================================================
  // Angle advance
  // ==========================================================================
  // Runs beside the vectoring and leaves the output angle in a register of
  // the axis, which holds it while the step flies
  bya_foc_angle_value_t                 angle_s1_d;
  bya_foc_value_t                       delta_s1_d;
  logic                 [ADVANCE_W-1:0] advance_s1_d;

  logic                                 valid_s1_q;
  bya_foc_axis_idx_t                    axis_s1_q;
  bya_foc_angle_value_t                 angle_s1_q;
  bya_foc_value_t                       delta_s1_q;
  logic                 [ADVANCE_W-1:0] advance_s1_q;

  advance_product_t                     advance_s2_d;

  logic                                 valid_s2_q;
  bya_foc_axis_idx_t                    axis_s2_q;
  bya_foc_angle_value_t                 angle_s2_q;
  advance_product_t                     advance_s2_q;
  wire                                  unused_advance_bits;

  bya_foc_angle_value_t                 out_angle_s3_d;
  bya_foc_angle_value_t [     AXES-1:0] out_angle_q;

  always_comb begin
    angle_s1_d   = '0;
    delta_s1_d   = '0;
    advance_s1_d = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (voltage.axis == bya_foc_axis_idx_t'(a)) begin
        angle_s1_d   = seq_vlimit_angle_q_i[a];
        delta_s1_d   = seq_vlimit_delta_q_i[a];
        advance_s1_d = reg_vlimit_advance_q_i[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      axis_s1_q  <= '0;
      valid_s2_q <= 1'b0;
      axis_s2_q  <= '0;
    end else begin
      valid_s1_q <= voltage.valid;
      axis_s1_q  <= voltage.axis;
      valid_s2_q <= valid_s1_q;
      axis_s2_q  <= axis_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (voltage.valid) begin
      angle_s1_q   <= angle_s1_d;
      delta_s1_q   <= delta_s1_d;
      advance_s1_q <= advance_s1_d;
    end
  end

  assign advance_s2_d = advance_product_t'(delta_s1_q) * advance_product_t'({1'b0, advance_s1_q});

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      angle_s2_q   <= angle_s1_q;
      advance_s2_q <= advance_s2_d;
    end
  end

  // Angles wrap, so only the low bits of the shifted product count
  assign out_angle_s3_d = angle_s2_q + unsigned'(advance_s2_q[ADVANCE_SHIFT+:ANGLE_W]);
  assign unused_advance_bits = ^{
          advance_s2_q[ADVANCE_PRODUCT_W-1:ADVANCE_SHIFT+ANGLE_W],
          advance_s2_q[ADVANCE_SHIFT-1:0]
      };

  for (genvar a = 0; a < AXES; a++) begin : g_out_angle
    always_ff @(posedge clk_i) begin
      if (valid_s2_q && (axis_s2_q == bya_foc_axis_idx_t'(a))) begin
        out_angle_q[a] <= out_angle_s3_d;
      end
    end
  end

  // ==========================================================================
  // Magnitude limit and rotation angle
  // ==========================================================================
  bya_foc_angle_value_t polar_out_angle;
  operand_t             vmax;
  logic                 limited_d;
  wire                  unused_polar;

  logic                 valid_limit_q;
  park_tag_t            tag_limit_q;
  operand_t             magnitude_limit_q;
  bya_foc_angle_value_t angle_limit_q;

  always_comb begin
    polar_out_angle = '0;
    vmax            = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (polar_tag.axis == bya_foc_axis_idx_t'(a)) begin
        polar_out_angle = out_angle_q[a];
        vmax            = operand_t'(reg_vlimit_vmax_q_i[a]);
      end
    end
  end

  assign limited_d    = polar_magnitude > vmax;
  assign unused_polar = ^polar_residue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_limit_q <= 1'b0;
      tag_limit_q   <= '0;
    end else begin
      valid_limit_q <= polar_valid;
      tag_limit_q <= '{
          axis: polar_tag.axis,
          sum_bad: polar_tag.sum_bad,
          limited: polar_valid && limited_d
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (polar_valid) begin
      magnitude_limit_q <= limited_d ? vmax : polar_magnitude;
      angle_limit_q     <= polar_out_angle + polar_angle;
    end
  end

  // ==========================================================================
  // Inverse Park
  // ==========================================================================
  logic                 park_valid;
  park_tag_t            park_tag;
  operand_t             park_x;
  operand_t             park_y;
  bya_foc_angle_value_t park_angle;
  wire                  unused_park;

  bya_foc_cordic #(
      .VECTORING(1'b0),
      .TAG_W    ($bits(park_tag_t))
  ) u_park (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_limit_q),
      .in_tag_i   (tag_limit_q),
      .in_x_i     (magnitude_limit_q),
      .in_y_i     ('0),
      .in_angle_i (angle_limit_q),
      .out_valid_o(park_valid),
      .out_tag_o  (park_tag),
      .out_x_o    (park_x),
      .out_y_o    (park_y),
      .out_angle_o(park_angle)
  );

  assign unused_park = ^park_angle;

  // ==========================================================================
  // Saturation
  // ==========================================================================
  bya_foc_angle_value_t park_out_angle;

  logic                 valid_out_q;
  park_tag_t            tag_out_q;
  bya_foc_angle_value_t out_angle_out_q;
  bya_foc_value_t       v_alpha_out_q;
  bya_foc_value_t       v_beta_out_q;

  always_comb begin
    park_out_angle = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (park_tag.axis == bya_foc_axis_idx_t'(a)) park_out_angle = out_angle_q[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_out_q <= 1'b0;
      tag_out_q   <= '0;
    end else begin
      valid_out_q <= park_valid;
      tag_out_q   <= park_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_valid) begin
      out_angle_out_q <= park_out_angle;
      v_alpha_out_q   <= saturate(park_x);
      v_beta_out_q    <= saturate(park_y);
    end
  end

  assign vlimit_mod_vector_q_o = '{
          valid: valid_out_q,
          axis: tag_out_q.axis,
          sum_bad: tag_out_q.sum_bad,
          limited: tag_out_q.limited,
          out_angle: out_angle_out_q,
          v_alpha: v_alpha_out_q,
          v_beta: v_beta_out_q
      };

endmodule
