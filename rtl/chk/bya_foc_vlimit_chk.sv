// ============================================================================
// bya_foc_vlimit_chk.sv : assertions of the voltage limit
// ============================================================================

module bya_foc_vlimit_chk
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input bya_foc_voltage_t                                  pi_vlimit_voltage_q_i,
    input logic             [       AXES-1:0][  ANGLE_W-1:0] seq_vlimit_angle_q_i,
    input bya_foc_value_t   [       AXES-1:0]                seq_vlimit_delta_q_i,
    input logic             [       AXES-1:0][  LIMIT_W-1:0] reg_vlimit_vmax_q_i,
    input logic             [       AXES-1:0][ADVANCE_W-1:0] reg_vlimit_advance_q_i,
    input bya_foc_vector_t                                   vlimit_mod_vector_q_o,
    input logic                                              polar_valid_i,
    input logic             [ AXIS_IDX_W-1:0]                polar_axis_i,
    input logic signed      [CORDIC_IN_W-1:0]                polar_magnitude_i,
    input logic                                              limit_valid_q_i,
    input logic                                              limit_limited_q_i,
    input logic signed      [CORDIC_IN_W-1:0]                limit_magnitude_q_i
);

  // Cycles from the clamp register to the output
  localparam int unsigned LIMIT_DEPTH = CORDIC_LATENCY + 1;

  typedef logic signed [CORDIC_IN_W-1:0] operand_t;

  typedef struct packed {
    logic                 valid;
    bya_foc_axis_idx_t    axis;
    logic                 sum_bad;
    bya_foc_angle_value_t out_angle;
  } line_t;

  typedef struct packed {
    logic valid;
    logic limited;
  } limit_line_t;

  bya_foc_voltage_t                      voltage;
  line_t                                 voltage_line;
  longint                                advance;
  wire                                   unused_bits;
  operand_t                              polar_vmax;

  line_t            [VLIMIT_LATENCY-1:0] line_q;
  limit_line_t      [   LIMIT_DEPTH-1:0] limit_line_q;
  logic                                  polar_valid_q;
  operand_t                              polar_magnitude_q;
  operand_t                              polar_vmax_q;

  assign voltage = pi_vlimit_voltage_q_i;
  assign unused_bits = ^{voltage.ud, voltage.uq, advance[63:ANGLE_W]};

  // Expected output angle, formed from the selects of the step's axis
  always_comb begin
    advance = 0;
    voltage_line = '{
        valid: voltage.valid,
        axis: voltage.axis,
        sum_bad: voltage.sum_bad,
        out_angle: '0
    };
    for (int unsigned a = 0; a < AXES; a++) begin
      if (voltage.axis == bya_foc_axis_idx_t'(a)) begin
        advance = (longint'(seq_vlimit_delta_q_i[a]) * longint'(reg_vlimit_advance_q_i[a]))
            >>> ADVANCE_SHIFT;
        voltage_line.out_angle = seq_vlimit_angle_q_i[a] + unsigned'(advance[ANGLE_W-1:0]);
      end
    end
  end

  always_comb begin
    polar_vmax = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (polar_axis_i == bya_foc_axis_idx_t'(a)) polar_vmax = operand_t'(reg_vlimit_vmax_q_i[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q            <= '0;
      limit_line_q      <= '0;
      polar_valid_q     <= 1'b0;
      polar_magnitude_q <= '0;
      polar_vmax_q      <= '0;
    end else begin
      line_q[0] <= voltage_line;
      for (int unsigned d = 1; d < VLIMIT_LATENCY; d++) begin
        line_q[d] <= line_q[d-1];
      end
      limit_line_q[0] <= '{valid: limit_valid_q_i, limited: limit_limited_q_i};
      for (int unsigned d = 1; d < LIMIT_DEPTH; d++) begin
        limit_line_q[d] <= limit_line_q[d-1];
      end
      polar_valid_q     <= polar_valid_i;
      polar_magnitude_q <= polar_magnitude_i;
      polar_vmax_q      <= polar_vmax;
    end
  end

  // ==========================================================================
  // Timing
  // ==========================================================================
  a_voltage_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pi_vlimit_voltage_q_i.valid));

  a_vector_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(vlimit_mod_vector_q_o.valid));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid == line_q[VLIMIT_LATENCY-1].valid);

  a_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid |-> (vlimit_mod_vector_q_o.axis == line_q[VLIMIT_LATENCY-1].axis)
      && (vlimit_mod_vector_q_o.sum_bad == line_q[VLIMIT_LATENCY-1].sum_bad));

  a_vector_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid |-> !$isunknown(
      vlimit_mod_vector_q_o
  ));

  // ==========================================================================
  // Values
  // ==========================================================================
  a_out_angle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid
      |-> (vlimit_mod_vector_q_o.out_angle == line_q[VLIMIT_LATENCY-1].out_angle));

  a_magnitude_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    polar_valid_i |-> (polar_magnitude_i >= 0));

  a_clamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    polar_valid_q |-> (limit_limited_q_i == (polar_magnitude_q > polar_vmax_q))
      && (limit_magnitude_q_i == (limit_limited_q_i ? polar_vmax_q : polar_magnitude_q)));

  a_limited_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid |-> limit_line_q[LIMIT_DEPTH-1].valid
      && (vlimit_mod_vector_q_o.limited == limit_line_q[LIMIT_DEPTH-1].limited));

  c_limited :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid && vlimit_mod_vector_q_o.limited);

  c_not_limited :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vlimit_mod_vector_q_o.valid && !vlimit_mod_vector_q_o.limited);

endmodule

bind bya_foc_vlimit bya_foc_vlimit_chk #(
    .AXES(AXES)
) u_vlimit_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .pi_vlimit_voltage_q_i (pi_vlimit_voltage_q_i),
    .seq_vlimit_angle_q_i  (seq_vlimit_angle_q_i),
    .seq_vlimit_delta_q_i  (seq_vlimit_delta_q_i),
    .reg_vlimit_vmax_q_i   (reg_vlimit_vmax_q_i),
    .reg_vlimit_advance_q_i(reg_vlimit_advance_q_i),
    .vlimit_mod_vector_q_o (vlimit_mod_vector_q_o),
    .polar_valid_i         (polar_valid),
    .polar_axis_i          (polar_tag.axis),
    .polar_magnitude_i     (polar_magnitude),
    .limit_valid_q_i       (valid_limit_q),
    .limit_limited_q_i     (tag_limit_q.limited),
    .limit_magnitude_q_i   (magnitude_limit_q)
);
