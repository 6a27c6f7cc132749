// ============================================================================
// bya_voter_drift_equiv.sv : drift unit and its mutant side by side
// ============================================================================

module bya_voter_drift_equiv
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = 1,
    parameter  string       ROW      = "",
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [      CHANNELS-1:0]            seq_vote_clear_q_i,
    input logic                                 vote_drift_valid_q_i,
    input logic [   GROUP_IDX_W-1:0]            vote_drift_group_q_i,
    input logic [GROUP_CHANNELS-1:0]            vote_drift_update_q_i,
    input logic [GROUP_CHANNELS-1:0][DEV_W-1:0] vote_drift_dev_q_i,
    input logic [       SHIFT_W-1:0]            vote_drift_shift_q_i,
    input logic [       LIMIT_W-1:0]            vote_drift_warn_q_i,
    input logic [       LIMIT_W-1:0]            vote_drift_limit_q_i
);

  // ==========================================================================
  // Outputs of both copies
  // ==========================================================================
  typedef struct packed {
    logic [GROUP_CHANNELS-1:0] warn;
    logic [GROUP_CHANNELS-1:0] limit;
    bya_drift_t [CHANNELS-1:0] estimate;
  } drift_out_t;

  drift_out_t gold;
  drift_out_t gate;

  // The copies differ only in the record that takes their outputs
  `define BYA_VOTER_DRIFT_PORTS(side) \
      .clk_i                 (clk_i), \
      .rst_ni                (rst_ni), \
      .seq_vote_clear_q_i    (seq_vote_clear_q_i), \
      .vote_drift_valid_q_i  (vote_drift_valid_q_i), \
      .vote_drift_group_q_i  (vote_drift_group_q_i), \
      .vote_drift_update_q_i (vote_drift_update_q_i), \
      .vote_drift_dev_q_i    (vote_drift_dev_q_i), \
      .vote_drift_shift_q_i  (vote_drift_shift_q_i), \
      .vote_drift_warn_q_i   (vote_drift_warn_q_i), \
      .vote_drift_limit_q_i  (vote_drift_limit_q_i), \
      .drift_vote_warn_d_o   (side.warn), \
      .drift_vote_limit_d_o  (side.limit), \
      .drift_reg_estimate_q_o(side.estimate)

  bya_voter_drift #(.GROUPS(GROUPS)) u_gold (`BYA_VOTER_DRIFT_PORTS(gold));

  bya_voter_drift_mutant #(.GROUPS(GROUPS)) u_gate (`BYA_VOTER_DRIFT_PORTS(gate));

  `undef BYA_VOTER_DRIFT_PORTS

  bya_miter #(
      .WIDTH($bits(drift_out_t))
  ) u_miter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .gold_i(gold),
      .gate_i(gate)
  );

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Stages 4 and 5 and the estimates, equal in both copies for every row
  always_comb begin
    assert (u_gate.estimate_q == u_gold.estimate_q);
    assert (u_gate.valid_s4_q == u_gold.valid_s4_q);
    assert (u_gate.update_s4_q == u_gold.update_s4_q);
    assert (u_gate.group_s4_q == u_gold.group_s4_q);
    assert (u_gate.shift_s4_q == u_gold.shift_s4_q);
    assert (u_gate.estimate_s4_q == u_gold.estimate_s4_q);
    assert (u_gate.diff_s4_q == u_gold.diff_s4_q);
    assert (u_gate.warn_s4_q == u_gold.warn_s4_q);
    assert (u_gate.neg_warn_s4_q == u_gold.neg_warn_s4_q);
    assert (u_gate.limit_s4_q == u_gold.limit_s4_q);
    assert (u_gate.neg_limit_s4_q == u_gold.neg_limit_s4_q);
    assert (u_gate.update_s5_q == u_gold.update_s5_q);
    assert (u_gate.group_s5_q == u_gold.group_s5_q);
    assert (u_gate.estimate_s5_q == u_gold.estimate_s5_q);
    assert (u_gate.warn_s5_q == u_gold.warn_s5_q);
    assert (u_gate.neg_warn_s5_q == u_gold.neg_warn_s5_q);
    assert (u_gate.limit_s5_q == u_gold.limit_s5_q);
    assert (u_gate.neg_limit_s5_q == u_gold.neg_limit_s5_q);
    assert (u_gate.update_s6_q == u_gold.update_s6_q);
  end

  // M50 resets the stage 6 valid flag high. The flag differs only while the
  // stage 6 update mask is zero, so no estimate is written.
  if (ROW == "M50") begin : g_m50
    always_comb begin
      assert (u_gate.valid_s5_q == u_gold.valid_s5_q);
      assert (u_gate.group_s6_q == u_gold.group_s6_q);
      assert (u_gate.estimate_s6_q == u_gold.estimate_s6_q);
      if (u_gate.valid_s6_q != u_gold.valid_s6_q) assert (u_gold.update_s6_q == '0);
    end
  end

  // M52 resets the stage 5 valid flag high. The flag differs only while the
  // stage 5 update mask is zero. Stage 6 then loads a group and estimates in
  // the mutant alone, with an update mask of zero, and these differ only until
  // both copies load stage 6 again.
  if (ROW == "M52") begin : g_m52
    always_comb begin
      if (u_gate.valid_s5_q != u_gold.valid_s5_q) assert (u_gold.update_s5_q == '0);
      if (u_gate.valid_s6_q != u_gold.valid_s6_q || u_gate.group_s6_q != u_gold.group_s6_q ||
          u_gate.estimate_s6_q != u_gold.estimate_s6_q) begin
        assert (u_gold.update_s6_q == '0);
      end
    end
  end

endmodule
