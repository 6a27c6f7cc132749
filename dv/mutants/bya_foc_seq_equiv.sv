// ============================================================================
// bya_foc_seq_equiv.sv : controller's sequencer and its mutant side by side
// ============================================================================

module bya_foc_seq_equiv
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = 1,
    parameter string       ROW  = ""
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     pwm_seq_trigger_q_i,
    input bya_foc_angle_t  [AXES-1:0]               angle_i,
    input logic            [AXES-1:0]               reg_seq_running_q_i,
    input logic            [AXES-1:0]               reg_seq_start_d_i,
    input logic            [AXES-1:0][ ANGLE_W-1:0] reg_seq_angle_offset_q_i,
    input logic            [AXES-1:0][WINDOW_W-1:0] reg_seq_sample_window_q_i,
    input bya_foc_record_t [AXES-1:0]               cap_seq_record_q_i,
    input bya_foc_result_t                          mod_seq_result_q_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    logic [AXES-1:0]                 window;
    logic [AXES-1:0]                 accept;
    logic [AXES-1:0]                 clear;
    bya_foc_issue_t                  issue;
    bya_foc_angle_value_t [AXES-1:0] step_angle;
    bya_foc_value_t [AXES-1:0]       step_delta;
    bya_foc_commit_t                 commit;
    bya_foc_bad_t [AXES-1:0]         bad;
    logic [AXES-1:0]                 in_flight;
  } seq_out_t;

  seq_out_t gold;
  seq_out_t gate;

  // The copies differ only in the record that takes their outputs
  `define BYA_FOC_SEQ_PORTS(side) \
      .clk_i                    (clk_i), \
      .rst_ni                   (rst_ni), \
      .pwm_seq_trigger_q_i      (pwm_seq_trigger_q_i), \
      .angle_i                  (angle_i), \
      .reg_seq_running_q_i      (reg_seq_running_q_i), \
      .reg_seq_start_d_i        (reg_seq_start_d_i), \
      .reg_seq_angle_offset_q_i (reg_seq_angle_offset_q_i), \
      .reg_seq_sample_window_q_i(reg_seq_sample_window_q_i), \
      .cap_seq_record_q_i       (cap_seq_record_q_i), \
      .mod_seq_result_q_i       (mod_seq_result_q_i), \
      .seq_cap_window_q_o       (side.window), \
      .seq_cap_accept_q_o       (side.accept), \
      .seq_cap_clear_d_o        (side.clear), \
      .seq_xfm_issue_q_o        (side.issue), \
      .seq_step_angle_q_o       (side.step_angle), \
      .seq_step_delta_q_o       (side.step_delta), \
      .seq_commit_d_o           (side.commit), \
      .seq_reg_bad_d_o          (side.bad), \
      .seq_reg_in_flight_q_o    (side.in_flight)

  bya_foc_seq #(.AXES(AXES)) u_gold (`BYA_FOC_SEQ_PORTS(gold));

  bya_foc_seq_mutant #(.AXES(AXES)) u_gate (`BYA_FOC_SEQ_PORTS(gate));

  `undef BYA_FOC_SEQ_PORTS

  bya_miter #(
      .WIDTH($bits(seq_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold),
      .gate_i(gate)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic            trigger_q;
  logic [AXES-1:0] running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q <= 1'b0;
      running_q <= '0;
    end else begin
      trigger_q <= pwm_seq_trigger_q_i;
      running_q <= reg_seq_running_q_i;
    end
  end

  // RUNNING rises only in the cycle after a start trigger. A step ends before
  // the next trigger, so no trigger meets a step in flight, and a result
  // comes only for a step in flight.
  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      assume (!reg_seq_running_q_i[a] || running_q[a] || trigger_q);
      assume (!pwm_seq_trigger_q_i || !gold.in_flight[a]);
      assume (!(mod_seq_result_q_i.valid && int'(mod_seq_result_q_i.axis) == a) ||
              gold.in_flight[a]);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Every register but the one of the mutated line, equal in both copies
  always_comb begin
    assert (u_gate.capture_q == u_gold.capture_q);
    assert (u_gate.raw_q == u_gold.raw_q);
    assert (u_gate.previous_q == u_gold.previous_q);
    assert (u_gate.previous_valid_q == u_gold.previous_valid_q);
    assert (u_gate.step_angle_q == u_gold.step_angle_q);
    assert (u_gate.step_delta_q == u_gold.step_delta_q);
    assert (u_gate.window_q == u_gold.window_q);
    assert (u_gate.count_q == u_gold.count_q);
    assert (u_gate.tail_q == u_gold.tail_q);
    assert (u_gate.accept_q == u_gold.accept_q);
    assert (u_gate.waiting_q == u_gold.waiting_q);
    assert (u_gate.in_flight_q == u_gold.in_flight_q);
    assert (u_gate.issue_q == u_gold.issue_q);
  end

  if (ROW != "M71") begin : g_raw_error
    always_comb assert (u_gate.raw_error_q == u_gold.raw_error_q);
  end

  if (ROW != "M69") begin : g_stale
    always_comb assert (u_gate.stale_q == u_gold.stale_q);
  end

  // M71 resets the captured angle error high. The flag is read only with the
  // capture flag, which is set only in the cycle after an arm that loads the
  // flag in both copies.
  if (ROW == "M71") begin : g_m71
    always_comb begin
      for (int unsigned a = 0; a < AXES; a++) begin
        if (u_gate.raw_error_q[a] != u_gold.raw_error_q[a]) assert (!u_gold.capture_q[a]);
      end
    end
  end

  // M69 never sets the stale flag. The original's flag is set only while its
  // axis is stopped with a step in flight, and the axis cannot start again
  // before the result, because a start needs a trigger.
  if (ROW == "M69") begin : g_m69
    always_comb begin
      assert (u_gate.stale_q == '0);
      for (int unsigned a = 0; a < AXES; a++) begin
        if (u_gold.stale_q[a] && u_gold.in_flight_q[a]) assert (!reg_seq_running_q_i[a]);
      end
    end
  end

endmodule
