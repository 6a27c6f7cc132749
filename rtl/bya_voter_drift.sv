// ============================================================================
// bya_voter_drift.sv : per-channel drift estimates
// ============================================================================

module bya_voter_drift
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic       [      CHANNELS-1:0]            seq_vote_clear_q_i,
    input  logic                                       vote_drift_valid_q_i,
    input  logic       [   GROUP_IDX_W-1:0]            vote_drift_group_q_i,
    input  logic       [GROUP_CHANNELS-1:0]            vote_drift_update_q_i,
    input  logic       [GROUP_CHANNELS-1:0][DEV_W-1:0] vote_drift_dev_q_i,
    input  logic       [       SHIFT_W-1:0]            vote_drift_shift_q_i,
    input  logic       [       LIMIT_W-1:0]            vote_drift_warn_q_i,
    input  logic       [       LIMIT_W-1:0]            vote_drift_limit_q_i,
    output logic       [GROUP_CHANNELS-1:0]            drift_vote_warn_d_o,
    output logic       [GROUP_CHANNELS-1:0]            drift_vote_limit_d_o,
    output bya_drift_t [      CHANNELS-1:0]            drift_reg_estimate_q_o
);

  assign drift_vote_warn_d_o    = '0;
  assign drift_vote_limit_d_o   = '0;
  assign drift_reg_estimate_q_o = '0;

endmodule
