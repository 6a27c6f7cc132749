// ============================================================================
// bya_voter_vote.sv : vote pipeline, persistence and latch state
// ============================================================================

module bya_voter_vote
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                  [      CHANNELS-1:0]            seq_vote_clear_q_i,
    input  bya_voter_slot_t                                       seq_vote_slot_q_i,
    output logic                                                  vote_drift_valid_q_o,
    output logic                  [   GROUP_IDX_W-1:0]            vote_drift_group_q_o,
    output logic                  [GROUP_CHANNELS-1:0]            vote_drift_update_q_o,
    output logic                  [GROUP_CHANNELS-1:0][DEV_W-1:0] vote_drift_dev_q_o,
    output logic                  [       SHIFT_W-1:0]            vote_drift_shift_q_o,
    output logic                  [       LIMIT_W-1:0]            vote_drift_warn_q_o,
    output logic                  [       LIMIT_W-1:0]            vote_drift_limit_q_o,
    input  logic                  [GROUP_CHANNELS-1:0]            drift_vote_warn_d_i,
    input  logic                  [GROUP_CHANNELS-1:0]            drift_vote_limit_d_i,
    output bya_voter_commit_t                                     vote_reg_commit_q_o,
    output bya_voter_chan_state_t [      CHANNELS-1:0]            vote_reg_state_q_o
);

  assign vote_drift_valid_q_o  = 1'b0;
  assign vote_drift_group_q_o  = '0;
  assign vote_drift_update_q_o = '0;
  assign vote_drift_dev_q_o    = '0;
  assign vote_drift_shift_q_o  = '0;
  assign vote_drift_warn_q_o   = '0;
  assign vote_drift_limit_q_o  = '0;
  assign vote_reg_commit_q_o   = '0;
  assign vote_reg_state_q_o    = '0;

endmodule
