// ============================================================================
// bya_foc_transform_chk.sv : assertions of the current transform
// ============================================================================

module bya_foc_transform_chk
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input bya_foc_issue_t                                      seq_xfm_issue_q_i,
    input logic             [       AXES-1:0][    ANGLE_W-1:0] seq_xfm_angle_q_i,
    input logic             [       AXES-1:0][SUM_LIMIT_W-1:0] reg_xfm_sum_limit_q_i,
    input bya_foc_current_t                                    xfm_pi_current_q_o,
    input logic                                                park_valid_i,
    input logic signed      [CORDIC_IN_W-1:0]                  park_x_i,
    input logic signed      [CORDIC_IN_W-1:0]                  park_y_i
);

  typedef logic signed [CORDIC_IN_W-1:0] operand_t;

  localparam operand_t VALUE_MAX = (operand_t'(1) <<< (VALUE_W - 1)) - 1;
  localparam operand_t VALUE_MIN = -(operand_t'(1) <<< (VALUE_W - 1));

  function automatic bya_foc_value_t saturate(operand_t value);
    if (value > VALUE_MAX) return bya_foc_value_t'(VALUE_MAX);
    if (value < VALUE_MIN) return bya_foc_value_t'(VALUE_MIN);
    return bya_foc_value_t'(value);
  endfunction

  typedef struct packed {
    logic              valid;
    bya_foc_axis_idx_t axis;
    logic              sum_bad;
  } line_t;

  bya_foc_issue_t                   issue;
  line_t                            issue_line;
  int                               phase_sum;
  int                               sum_limit;

  line_t          [XFM_LATENCY-1:0] line_q;
  logic                             park_valid_q;
  operand_t                         park_x_q;
  operand_t                         park_y_q;

  assign issue = seq_xfm_issue_q_i;

  always_comb begin
    phase_sum = int'(issue.ia) + int'(issue.ib) + int'(issue.ic);
    sum_limit = 0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (issue.axis == bya_foc_axis_idx_t'(a)) sum_limit = int'(reg_xfm_sum_limit_q_i[a]);
    end
    issue_line = '{
        valid: issue.valid,
        axis: issue.axis,
        sum_bad: issue.valid && ((phase_sum > sum_limit) || (phase_sum < -sum_limit))
    };
  end

  // History and the rotation result of the last cycle, registered here
  // rather than sampled, because derived nets are sampled differently by the
  // simulators
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q       <= '0;
      park_valid_q <= 1'b0;
      park_x_q     <= '0;
      park_y_q     <= '0;
    end else begin
      line_q[0] <= issue_line;
      for (int unsigned d = 1; d < XFM_LATENCY; d++) begin
        line_q[d] <= line_q[d-1];
      end
      park_valid_q <= park_valid_i;
      park_x_q     <= park_x_i;
      park_y_q     <= park_y_i;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  a_issue_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(seq_xfm_issue_q_i.valid));

  a_issue_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_xfm_issue_q_i.valid |-> !$isunknown(
      seq_xfm_issue_q_i
  ));

  a_issue_axis :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_xfm_issue_q_i.valid |-> (32'(seq_xfm_issue_q_i.axis) < AXES));

  // ==========================================================================
  // Result timing
  // ==========================================================================
  a_current_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(xfm_pi_current_q_o.valid));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xfm_pi_current_q_o.valid == line_q[XFM_LATENCY-1].valid);

  a_axis :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xfm_pi_current_q_o.valid |-> (xfm_pi_current_q_o.axis == line_q[XFM_LATENCY-1].axis));

  a_current_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xfm_pi_current_q_o.valid |-> !$isunknown(
      xfm_pi_current_q_o
  ));

  // ==========================================================================
  // Result values
  // ==========================================================================
  a_sum_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xfm_pi_current_q_o.valid |-> (xfm_pi_current_q_o.sum_bad == line_q[XFM_LATENCY-1].sum_bad));

  a_saturation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    park_valid_q |-> (xfm_pi_current_q_o.id == saturate(
      park_x_q
  )) && (xfm_pi_current_q_o.iq == saturate(
      park_y_q
  )));

  c_sum_bad :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    xfm_pi_current_q_o.valid && xfm_pi_current_q_o.sum_bad);

  c_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    park_valid_q && ((park_x_q > VALUE_MAX) || (park_x_q < VALUE_MIN)
      || (park_y_q > VALUE_MAX) || (park_y_q < VALUE_MIN)));

  wire unused_inputs;

  assign unused_inputs = ^seq_xfm_angle_q_i;

endmodule

bind bya_foc_transform bya_foc_transform_chk #(
    .AXES(AXES)
) u_transform_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .seq_xfm_issue_q_i    (seq_xfm_issue_q_i),
    .seq_xfm_angle_q_i    (seq_xfm_angle_q_i),
    .reg_xfm_sum_limit_q_i(reg_xfm_sum_limit_q_i),
    .xfm_pi_current_q_o   (xfm_pi_current_q_o),
    .park_valid_i         (park_valid),
    .park_x_i             (park_x),
    .park_y_i             (park_y)
);
