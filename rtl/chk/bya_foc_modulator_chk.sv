// ============================================================================
// bya_foc_modulator_chk.sv : assertions of the modulator
// ============================================================================

module bya_foc_modulator_chk
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input bya_foc_vector_t                           vlimit_mod_vector_q_i,
    input logic            [   AXES-1:0][DUTY_W-1:0] reg_mod_duty_min_q_i,
    input logic            [   AXES-1:0][DUTY_W-1:0] reg_mod_duty_max_q_i,
    input logic            [COUNT_W-1:0]             reg_mod_period_q_i,
    input bya_foc_result_t                           mod_seq_result_q_o
);

  typedef struct packed {
    logic                 valid;
    bya_foc_axis_idx_t    axis;
    logic                 sum_bad;
    logic                 limited;
    bya_foc_angle_value_t out_angle;
    logic [DUTY_W-1:0]    duty_min;
    logic [DUTY_W-1:0]    duty_max;
  } line_t;

  bya_foc_vector_t                   vector;
  line_t                             vector_line;
  wire                               unused_bits;

  line_t           [MOD_LATENCY-1:0] line_q;

  assign vector = vlimit_mod_vector_q_i;
  assign unused_bits = ^{vector.v_alpha, vector.v_beta};

  always_comb begin
    vector_line = '{
        valid: vector.valid,
        axis: vector.axis,
        sum_bad: vector.sum_bad,
        limited: vector.limited,
        out_angle: vector.out_angle,
        duty_min: '0,
        duty_max: '0
    };
    for (int unsigned a = 0; a < AXES; a++) begin
      if (vector.axis == bya_foc_axis_idx_t'(a)) begin
        vector_line.duty_min = reg_mod_duty_min_q_i[a];
        vector_line.duty_max = reg_mod_duty_max_q_i[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q[0] <= vector_line;
      for (int unsigned d = 1; d < MOD_LATENCY; d++) begin
        line_q[d] <= line_q[d-1];
      end
    end
  end

  // ==========================================================================
  // Timing
  // ==========================================================================
  a_vector_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(vlimit_mod_vector_q_i.valid));

  a_result_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(mod_seq_result_q_o.valid));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_seq_result_q_o.valid == line_q[MOD_LATENCY-1].valid);

  a_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_seq_result_q_o.valid |-> (mod_seq_result_q_o.axis == line_q[MOD_LATENCY-1].axis)
      && (mod_seq_result_q_o.sum_bad == line_q[MOD_LATENCY-1].sum_bad)
      && (mod_seq_result_q_o.limited == line_q[MOD_LATENCY-1].limited)
      && (mod_seq_result_q_o.out_angle == line_q[MOD_LATENCY-1].out_angle));

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mod_seq_result_q_o.valid |-> !$isunknown(
      mod_seq_result_q_o
  ));

  // ==========================================================================
  // Compares
  // ==========================================================================
  a_duty_limits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_q[0].valid |-> (line_q[0].duty_min <= line_q[0].duty_max)
      && (line_q[0].duty_max <= DUTY_ONE));

  // Scaling is monotonic, so a clamped duty gives a compare between the
  // scaled limits
  for (genvar p = 0; p < PHASES; p++) begin : g_phase
    a_compare_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mod_seq_result_q_o.valid |-> (mod_seq_result_q_o.compare[p] <= reg_mod_period_q_i));

    a_compare_clamp :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mod_seq_result_q_o.valid |->
        (longint'(mod_seq_result_q_o.compare[p])
          >= ((longint'(line_q[MOD_LATENCY-1].duty_min) * longint'(reg_mod_period_q_i))
            >>> DUTY_SCALE_SHIFT))
        && (longint'(mod_seq_result_q_o.compare[p])
          <= ((longint'(line_q[MOD_LATENCY-1].duty_max) * longint'(reg_mod_period_q_i))
            >>> DUTY_SCALE_SHIFT)));
  end

  c_compare_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mod_seq_result_q_o.valid && (mod_seq_result_q_o.compare[0] == '0));

  c_compare_period :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    mod_seq_result_q_o.valid && (mod_seq_result_q_o.compare[0] == reg_mod_period_q_i));

endmodule

bind bya_foc_modulator bya_foc_modulator_chk #(
    .AXES(AXES)
) u_modulator_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .vlimit_mod_vector_q_i(vlimit_mod_vector_q_i),
    .reg_mod_duty_min_q_i (reg_mod_duty_min_q_i),
    .reg_mod_duty_max_q_i (reg_mod_duty_max_q_i),
    .reg_mod_period_q_i   (reg_mod_period_q_i),
    .mod_seq_result_q_o   (mod_seq_result_q_o)
);
