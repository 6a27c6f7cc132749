// ============================================================================
// bya_foc_capture_equiv.sv : controller's capture and its mutant side by side
// ============================================================================

module bya_foc_capture_equiv
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = 1,
    parameter string       ROW  = ""
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input bya_foc_sample_t                         adc_sample_i,
    input logic            [AXES-1:0]              reg_cap_running_q_i,
    input bya_foc_cal_t    [AXES-1:0][ PHASES-1:0] reg_cap_cal_q_i,
    input logic            [AXES-1:0][LIMIT_W-1:0] reg_cap_oc_limit_q_i,
    input logic            [AXES-1:0]              seq_cap_window_q_i,
    input logic            [AXES-1:0]              seq_cap_accept_q_i,
    input logic            [AXES-1:0]              seq_cap_clear_d_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    bya_foc_record_t [AXES-1:0] record;
    logic [AXES-1:0]            overcurrent;
    logic                       stray;
    logic                       error;
  } capture_out_t;

  capture_out_t gold;
  capture_out_t gate;

  // The copies differ only in the record that takes their outputs
  `define BYA_FOC_CAPTURE_PORTS(side) \
      .clk_i                  (clk_i), \
      .rst_ni                 (rst_ni), \
      .adc_sample_i           (adc_sample_i), \
      .reg_cap_running_q_i    (reg_cap_running_q_i), \
      .reg_cap_cal_q_i        (reg_cap_cal_q_i), \
      .reg_cap_oc_limit_q_i   (reg_cap_oc_limit_q_i), \
      .seq_cap_window_q_i     (seq_cap_window_q_i), \
      .seq_cap_accept_q_i     (seq_cap_accept_q_i), \
      .seq_cap_clear_d_i      (seq_cap_clear_d_i), \
      .cap_seq_record_q_o     (side.record), \
      .cap_reg_overcurrent_q_o(side.overcurrent), \
      .cap_reg_stray_q_o      (side.stray), \
      .cap_reg_error_q_o      (side.error)

  bya_foc_capture #(.AXES(AXES)) u_gold (`BYA_FOC_CAPTURE_PORTS(gold));

  bya_foc_capture_mutant #(.AXES(AXES)) u_gate (`BYA_FOC_CAPTURE_PORTS(gate));

  `undef BYA_FOC_CAPTURE_PORTS

  bya_miter #(
      .WIDTH($bits(capture_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold),
      .gate_i(gate)
  );

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Every register but the stage 3 sign, equal in both copies for every row
  always_comb begin
    assert (u_gate.tag1_q == u_gold.tag1_q);
    assert (u_gate.value1_q == u_gold.value1_q);
    assert (u_gate.offset1_q == u_gold.offset1_q);
    assert (u_gate.gain1_q == u_gold.gain1_q);
    assert (u_gate.oc_limit1_q == u_gold.oc_limit1_q);
    assert (u_gate.tag2_q == u_gold.tag2_q);
    assert (u_gate.diff2_q == u_gold.diff2_q);
    assert (u_gate.gain2_q == u_gold.gain2_q);
    assert (u_gate.oc_limit2_q == u_gold.oc_limit2_q);
    assert (u_gate.tag3_q == u_gold.tag3_q);
    assert (u_gate.low_product3_q == u_gold.low_product3_q);
    assert (u_gate.gain3_q == u_gold.gain3_q);
    assert (u_gate.oc_limit3_q == u_gold.oc_limit3_q);
    assert (u_gate.tag4_q == u_gold.tag4_q);
    assert (u_gate.cal4_q == u_gold.cal4_q);
    assert (u_gate.oc_limit4_q == u_gold.oc_limit4_q);
    assert (u_gate.overcurrent_q == u_gold.overcurrent_q);
    assert (u_gate.record_q == u_gold.record_q);
  end

  // M65 resets the stage 3 sign high. The sign selects the gain as the
  // correction, and the gain still holds its reset value of zero until both
  // registers load together, so the correction is zero in both copies.
  if (ROW == "M65") begin : g_m65
    always_comb begin
      if (u_gate.negative3_q != u_gold.negative3_q) assert (u_gold.gain3_q == '0);
    end
  end

endmodule
