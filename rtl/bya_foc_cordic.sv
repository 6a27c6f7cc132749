// ============================================================================
// bya_foc_cordic.sv : pipelined CORDIC in rotation or vectoring mode
// ============================================================================

module bya_foc_cordic
  import bya_foc_pkg::*;
#(
    parameter bit          VECTORING = 1'b0,
    parameter int unsigned TAG_W     = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          in_valid_i,
    input  logic        [      TAG_W-1:0] in_tag_i,
    input  logic signed [CORDIC_IN_W-1:0] in_x_i,
    input  logic signed [CORDIC_IN_W-1:0] in_y_i,
    input  logic        [    ANGLE_W-1:0] in_angle_i,
    output logic                          out_valid_o,
    output logic        [      TAG_W-1:0] out_tag_o,
    output logic signed [CORDIC_IN_W-1:0] out_x_o,
    output logic signed [CORDIC_IN_W-1:0] out_y_o,
    output logic        [    ANGLE_W-1:0] out_angle_o
);

  localparam int unsigned STAGES = CORDIC_ITERATIONS + 1;
  localparam int unsigned QUADRANT_W = 2;
  localparam int unsigned RESIDUE_W = ANGLE_W - QUADRANT_W;
  localparam int unsigned PRODUCT_W = CORDIC_IN_W + GAIN_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + CORDIC_GUARD_W;

  typedef logic signed [CORDIC_W-1:0] data_t;
  typedef logic signed [CORDIC_Z_W-1:0] phase_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Half a turn in z units, the start of a vector turned from the left half
  localparam phase_t HALF_TURN = phase_t'(1) <<< (CORDIC_Z_W - 1);
  localparam product_t INV_GAIN = product_t'(CORDIC_INV_GAIN);

  // Stage s holds the operands of iteration s, after the pre-rotation in stage 0
  logic   valid_q [STAGES];
  tag_t   tag_q   [STAGES];
  data_t  x_q     [STAGES];
  data_t  y_q     [STAGES];
  phase_t z_q     [STAGES];

  // ==========================================================================
  // Pre-rotation
  // ==========================================================================
  data_t  x_in;
  data_t  y_in;
  data_t  x_pre_d;
  data_t  y_pre_d;
  phase_t z_pre_d;

  assign x_in = data_t'(in_x_i) <<< CORDIC_GUARD_W;
  assign y_in = data_t'(in_y_i) <<< CORDIC_GUARD_W;

  if (VECTORING) begin : g_pre_vectoring
    wire unused_angle;

    assign unused_angle = ^in_angle_i;

    always_comb begin
      if (x_in < 0) begin
        x_pre_d = -x_in;
        y_pre_d = -y_in;
        z_pre_d = HALF_TURN;
      end else begin
        x_pre_d = x_in;
        y_pre_d = y_in;
        z_pre_d = '0;
      end
    end
  end else begin : g_pre_rotation
    // Rounding to the nearest quadrant leaves a residue of at most an eighth
    // of a turn, which the iterations reach
    logic [QUADRANT_W-1:0] quadrant;
    logic signed [RESIDUE_W-1:0] residue;

    assign quadrant = in_angle_i[ANGLE_W-1-:QUADRANT_W] + QUADRANT_W'(in_angle_i[RESIDUE_W-1]);
    assign residue  = signed'(in_angle_i[RESIDUE_W-1:0]);
    assign z_pre_d  = phase_t'(residue) <<< CORDIC_Z_FRAC_W;

    always_comb begin
      case (quadrant)
        2'd1: begin
          x_pre_d = -y_in;
          y_pre_d = x_in;
        end
        2'd2: begin
          x_pre_d = -x_in;
          y_pre_d = -y_in;
        end
        2'd3: begin
          x_pre_d = y_in;
          y_pre_d = -x_in;
        end
        default: begin
          x_pre_d = x_in;
          y_pre_d = y_in;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
      tag_q[0]   <= '0;
    end else begin
      valid_q[0] <= in_valid_i;
      tag_q[0]   <= in_tag_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      x_q[0] <= x_pre_d;
      y_q[0] <= y_pre_d;
      z_q[0] <= z_pre_d;
    end
  end

  // ==========================================================================
  // Iterations
  // ==========================================================================
  for (genvar i = 0; i < CORDIC_ITERATIONS; i++) begin : g_iteration
    logic   turn_up;
    data_t  x_step;
    data_t  y_step;
    phase_t atan;
    data_t  x_d;
    data_t  y_d;
    phase_t z_d;

    if (VECTORING) begin : g_toward_axis
      assign turn_up = y_q[i] < 0;
    end else begin : g_toward_angle
      assign turn_up = z_q[i] >= 0;
    end

    assign x_step = x_q[i] >>> i;
    assign y_step = y_q[i] >>> i;
    assign atan   = phase_t'(CORDIC_ATAN[i]);

    // z wraps in vectoring mode, as a vector from the left half starts at
    // half a turn
    always_comb begin
      if (turn_up) begin
        x_d = x_q[i] - y_step;
        y_d = y_q[i] + x_step;
        z_d = z_q[i] - atan;
      end else begin
        x_d = x_q[i] + y_step;
        y_d = y_q[i] - x_step;
        z_d = z_q[i] + atan;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
        tag_q[i+1]   <= '0;
      end else begin
        valid_q[i+1] <= valid_q[i];
        tag_q[i+1]   <= tag_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[i]) begin
        x_q[i+1] <= x_d;
        y_q[i+1] <= y_d;
        z_q[i+1] <= z_d;
      end
    end
  end

  // ==========================================================================
  // Gain correction
  // ==========================================================================
  // The 20 x 16 product is split in two: the upper 18 bits of each operand
  // meet the constant in one multiply, and the two guard bits pick a multiple
  // of it that is added in the next stage.
  localparam int unsigned LAST = STAGES - 1;

  product_t                      x_upper_d;
  product_t                      y_upper_d;
  product_t                      x_lower_d;
  product_t                      y_lower_d;
  sum_t                          x_sum;
  sum_t                          y_sum;
  wire                           unused_sum_bits;

  logic                          valid_gain_q;
  tag_t                          tag_gain_q;
  product_t                      x_upper_gain_q;
  product_t                      y_upper_gain_q;
  product_t                      x_lower_gain_q;
  product_t                      y_lower_gain_q;

  logic                          valid_out_q;
  tag_t                          tag_out_q;
  logic signed [CORDIC_IN_W-1:0] x_out_q;
  logic signed [CORDIC_IN_W-1:0] y_out_q;

  assign x_upper_d = product_t'(signed'(x_q[LAST][CORDIC_W-1:CORDIC_GUARD_W])) * INV_GAIN;
  assign y_upper_d = product_t'(signed'(y_q[LAST][CORDIC_W-1:CORDIC_GUARD_W])) * INV_GAIN;
  assign x_lower_d = product_t'({1'b0, x_q[LAST][CORDIC_GUARD_W-1:0]}) * INV_GAIN;
  assign y_lower_d = product_t'({1'b0, y_q[LAST][CORDIC_GUARD_W-1:0]}) * INV_GAIN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_gain_q <= 1'b0;
      tag_gain_q   <= '0;
      valid_out_q  <= 1'b0;
      tag_out_q    <= '0;
    end else begin
      valid_gain_q <= valid_q[LAST];
      tag_gain_q   <= tag_q[LAST];
      valid_out_q  <= valid_gain_q;
      tag_out_q    <= tag_gain_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[LAST]) begin
      x_upper_gain_q <= x_upper_d;
      y_upper_gain_q <= y_upper_d;
      x_lower_gain_q <= x_lower_d;
      y_lower_gain_q <= y_lower_d;
    end
  end

  // Only the bits at the output LSB and up are kept
  assign unused_sum_bits = ^{x_sum[SUM_W-1], x_sum[CORDIC_GAIN_SHIFT-1:0],
                             y_sum[SUM_W-1], y_sum[CORDIC_GAIN_SHIFT-1:0]};

  assign x_sum = (sum_t'(x_upper_gain_q) <<< CORDIC_GUARD_W) + sum_t'(x_lower_gain_q);
  assign y_sum = (sum_t'(y_upper_gain_q) <<< CORDIC_GUARD_W) + sum_t'(y_lower_gain_q);

  always_ff @(posedge clk_i) begin
    if (valid_gain_q) begin
      x_out_q <= x_sum[CORDIC_GAIN_SHIFT+:CORDIC_IN_W];
      y_out_q <= y_sum[CORDIC_GAIN_SHIFT+:CORDIC_IN_W];
    end
  end

  assign out_valid_o = valid_out_q;
  assign out_tag_o   = tag_out_q;
  assign out_x_o     = x_out_q;
  assign out_y_o     = y_out_q;

  // ==========================================================================
  // Vector angle
  // ==========================================================================
  if (VECTORING) begin : g_angle_out
    logic [ANGLE_W-1:0] angle_gain_q;
    logic [ANGLE_W-1:0] angle_out_q;
    wire                unused_z_low;

    assign unused_z_low = ^z_q[LAST][CORDIC_Z_FRAC_W-1:0];

    always_ff @(posedge clk_i) begin
      if (valid_q[LAST]) begin
        angle_gain_q <= unsigned'(z_q[LAST][CORDIC_Z_W-1-:ANGLE_W]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_gain_q) begin
        angle_out_q <= angle_gain_q;
      end
    end

    assign out_angle_o = angle_out_q;
  end else begin : g_angle_zero
    wire unused_z;

    assign unused_z    = ^z_q[LAST];
    assign out_angle_o = '0;
  end

endmodule
