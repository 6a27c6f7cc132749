// ============================================================================
// bya_foc_transform_equiv.sv : controller's transform and its mutant side by side
// ============================================================================

module bya_foc_transform_equiv
  import bya_foc_pkg::*;
#(
    parameter  int unsigned AXES   = 1,
    parameter  string       ROW    = "",
    localparam int unsigned STAGES = CORDIC_ITERATIONS + 1
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input bya_foc_issue_t                             seq_xfm_issue_q_i,
    input logic           [AXES-1:0][    ANGLE_W-1:0] seq_xfm_angle_q_i,
    input logic           [AXES-1:0][SUM_LIMIT_W-1:0] reg_xfm_sum_limit_q_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  bya_foc_current_t gold;
  bya_foc_current_t gate;
  bya_foc_current_t gold_seen;
  bya_foc_current_t gate_seen;

  // The copies differ only in the record that takes their outputs
  `define BYA_FOC_TRANSFORM_PORTS(side) \
      .clk_i                (clk_i), \
      .rst_ni               (rst_ni), \
      .seq_xfm_issue_q_i    (seq_xfm_issue_q_i), \
      .seq_xfm_angle_q_i    (seq_xfm_angle_q_i), \
      .reg_xfm_sum_limit_q_i(reg_xfm_sum_limit_q_i), \
      .xfm_pi_current_q_o   (side)

  bya_foc_transform #(.AXES(AXES)) u_gold (`BYA_FOC_TRANSFORM_PORTS(gold));

  bya_foc_transform_mutant #(.AXES(AXES)) u_gate (`BYA_FOC_TRANSFORM_PORTS(gate));

  `undef BYA_FOC_TRANSFORM_PORTS

  // The PI, voltage limit and modulator pass the phase-sum flag on beside the
  // valid bit, and only the sequencer reads it, together with that bit. The
  // flag is therefore compared only in a valid step.
  always_comb begin
    gold_seen         = gold;
    gold_seen.sum_bad = gold.valid && gold.sum_bad;
    gate_seen         = gate;
    gate_seen.sum_bad = gate.valid && gate.sum_bad;
  end

  bya_miter #(
      .WIDTH($bits(bya_foc_current_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold_seen),
      .gate_i(gate_seen)
  );

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Stages 1 and 2, equal in both copies for every row
  always_comb begin
    assert (u_gate.valid_s1_q == u_gold.valid_s1_q);
    assert (u_gate.axis_s1_q == u_gold.axis_s1_q);
    assert (u_gate.s_alpha_s1_q == u_gold.s_alpha_s1_q);
    assert (u_gate.s_beta_s1_q == u_gold.s_beta_s1_q);
    assert (u_gate.phase_sum_s1_q == u_gold.phase_sum_s1_q);
    assert (u_gate.angle_s1_q == u_gold.angle_s1_q);
    assert (u_gate.sum_limit_s1_q == u_gold.sum_limit_s1_q);
    assert (u_gate.valid_s2_q == u_gold.valid_s2_q);
    assert (u_gate.axis_s2_q == u_gold.axis_s2_q);
    assert (u_gate.sum_bad_s2_q == u_gold.sum_bad_s2_q);
    assert (u_gate.alpha_product_s2_q == u_gold.alpha_product_s2_q);
    assert (u_gate.beta_product_s2_q == u_gold.beta_product_s2_q);
    assert (u_gate.angle_s2_q == u_gold.angle_s2_q);
  end

  // Park rotation
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    always_comb begin
      assert (u_gate.u_park.valid_q[s] == u_gold.u_park.valid_q[s]);
      assert (u_gate.u_park.tag_q[s] == u_gold.u_park.tag_q[s]);
      assert (u_gate.u_park.x_q[s] == u_gold.u_park.x_q[s]);
      assert (u_gate.u_park.y_q[s] == u_gold.u_park.y_q[s]);
      assert (u_gate.u_park.z_q[s] == u_gold.u_park.z_q[s]);
    end
  end

  always_comb begin
    assert (u_gate.u_park.valid_gain_q == u_gold.u_park.valid_gain_q);
    assert (u_gate.u_park.tag_gain_q == u_gold.u_park.tag_gain_q);
    assert (u_gate.u_park.x_upper_gain_q == u_gold.u_park.x_upper_gain_q);
    assert (u_gate.u_park.y_upper_gain_q == u_gold.u_park.y_upper_gain_q);
    assert (u_gate.u_park.x_lower_gain_q == u_gold.u_park.x_lower_gain_q);
    assert (u_gate.u_park.y_lower_gain_q == u_gold.u_park.y_lower_gain_q);
    assert (u_gate.u_park.valid_out_q == u_gold.u_park.valid_out_q);
    assert (u_gate.u_park.tag_out_q == u_gold.u_park.tag_out_q);
    assert (u_gate.u_park.x_out_q == u_gold.u_park.x_out_q);
    assert (u_gate.u_park.y_out_q == u_gold.u_park.y_out_q);
  end

  // Saturation, all but the phase-sum flag
  always_comb begin
    assert (u_gate.valid_out_q == u_gold.valid_out_q);
    assert (u_gate.axis_out_q == u_gold.axis_out_q);
    assert (u_gate.id_out_q == u_gold.id_out_q);
    assert (u_gate.iq_out_q == u_gold.iq_out_q);
  end

  // M85 resets the output phase-sum flag high. The flag loads from the
  // rotation's tag in every cycle after reset, and the valid bit beside it
  // resets low in both copies, so the flags differ only in an empty step.
  if (ROW == "M85") begin : g_m85
    always_comb begin
      if (u_gate.sum_bad_out_q != u_gold.sum_bad_out_q) assert (!u_gold.valid_out_q);
    end
  end else begin : g_sum_bad
    always_comb assert (u_gate.sum_bad_out_q == u_gold.sum_bad_out_q);
  end

endmodule
