// ============================================================================
// bya_voter.sv : triple-redundant sensor voter
// ============================================================================

module bya_voter
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  bya_voter_sample_t [  CHANNELS-1:0] sensor_sample_i,
    input  logic                               frame_sync_i,
    output bya_voter_result_t [    GROUPS-1:0] result_o,
    output logic                               frame_done_o,
    output logic                               fail_o,
    output logic                               irq_o,
    input  logic                               apb_psel_i,
    input  logic                               apb_penable_i,
    input  logic                               apb_pwrite_i,
    input  logic              [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic              [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic              [APB_STRB_W-1:0] apb_pstrb_i,
    input  logic              [           2:0] apb_pprot_i,
    output logic              [APB_DATA_W-1:0] apb_prdata_o,
    output logic                               apb_pready_o,
    output logic                               apb_pslverr_o
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  logic                  [    PRESCALE_W-1:0]            reg_cap_prescale_q;
  logic                                                  reg_seq_enable_q;
  logic                                                  reg_seq_tick_external_q;
  logic                  [      PERIOD_W-1:0]            reg_seq_frame_period_q;
  bya_voter_gcfg_t       [        GROUPS-1:0]            reg_seq_gcfg_q;
  logic                  [      CHANNELS-1:0]            reg_seq_chan_enable_q;
  logic                  [        GROUPS-1:0]            reg_seq_group_enable_q;
  logic                  [      CHANNELS-1:0]            reg_seq_clear_q;

  bya_voter_chan_t       [      CHANNELS-1:0]            cap_seq_chan_d;
  bya_sample_t           [      CHANNELS-1:0]            cap_reg_sample_q;

  logic                                                  seq_reg_tick_d;
  logic                                                  seq_reg_overrun_d;
  logic                                                  seq_reg_busy_q;
  logic                  [      CHANNELS-1:0]            seq_vote_clear_q;
  bya_voter_slot_t                                       seq_vote_slot_q;

  logic                                                  vote_drift_valid_q;
  logic                  [   GROUP_IDX_W-1:0]            vote_drift_group_q;
  logic                  [GROUP_CHANNELS-1:0]            vote_drift_update_q;
  logic                  [GROUP_CHANNELS-1:0][DEV_W-1:0] vote_drift_dev_q;
  logic                  [       SHIFT_W-1:0]            vote_drift_shift_q;
  logic                  [       LIMIT_W-1:0]            vote_drift_warn_q;
  logic                  [       LIMIT_W-1:0]            vote_drift_limit_q;
  logic                  [GROUP_CHANNELS-1:0]            drift_vote_warn_d;
  logic                  [GROUP_CHANNELS-1:0]            drift_vote_limit_d;
  bya_voter_commit_t                                     vote_reg_commit_q;
  bya_voter_chan_state_t [      CHANNELS-1:0]            vote_reg_state_q;
  bya_drift_t            [      CHANNELS-1:0]            drift_reg_estimate_q;

  // APB protection is ignored
  wire                                                   unused_pprot;
  assign unused_pprot = ^apb_pprot_i;

  // ==========================================================================
  // Capture
  // ==========================================================================
  bya_voter_capture #(
      .GROUPS(GROUPS)
  ) u_capture (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sensor_sample_i     (sensor_sample_i),
      .reg_cap_prescale_q_i(reg_cap_prescale_q),
      .cap_seq_chan_d_o    (cap_seq_chan_d),
      .cap_reg_sample_q_o  (cap_reg_sample_q)
  );

  // ==========================================================================
  // Frame sequencer
  // ==========================================================================
  bya_voter_frame_seq #(
      .GROUPS(GROUPS)
  ) u_frame_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .frame_sync_i             (frame_sync_i),
      .reg_seq_enable_q_i       (reg_seq_enable_q),
      .reg_seq_tick_external_q_i(reg_seq_tick_external_q),
      .reg_seq_frame_period_q_i (reg_seq_frame_period_q),
      .reg_seq_gcfg_q_i         (reg_seq_gcfg_q),
      .reg_seq_chan_enable_q_i  (reg_seq_chan_enable_q),
      .reg_seq_group_enable_q_i (reg_seq_group_enable_q),
      .reg_seq_clear_q_i        (reg_seq_clear_q),
      .cap_seq_chan_d_i         (cap_seq_chan_d),
      .seq_reg_tick_d_o         (seq_reg_tick_d),
      .seq_reg_overrun_d_o      (seq_reg_overrun_d),
      .seq_reg_busy_q_o         (seq_reg_busy_q),
      .seq_vote_clear_q_o       (seq_vote_clear_q),
      .seq_vote_slot_q_o        (seq_vote_slot_q)
  );

  // ==========================================================================
  // Vote pipeline
  // ==========================================================================
  bya_voter_vote #(
      .GROUPS(GROUPS)
  ) u_vote (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_vote_clear_q_i   (seq_vote_clear_q),
      .seq_vote_slot_q_i    (seq_vote_slot_q),
      .vote_drift_valid_q_o (vote_drift_valid_q),
      .vote_drift_group_q_o (vote_drift_group_q),
      .vote_drift_update_q_o(vote_drift_update_q),
      .vote_drift_dev_q_o   (vote_drift_dev_q),
      .vote_drift_shift_q_o (vote_drift_shift_q),
      .vote_drift_warn_q_o  (vote_drift_warn_q),
      .vote_drift_limit_q_o (vote_drift_limit_q),
      .drift_vote_warn_d_i  (drift_vote_warn_d),
      .drift_vote_limit_d_i (drift_vote_limit_d),
      .vote_reg_commit_q_o  (vote_reg_commit_q),
      .vote_reg_state_q_o   (vote_reg_state_q)
  );

  // ==========================================================================
  // Drift estimates
  // ==========================================================================
  bya_voter_drift #(
      .GROUPS(GROUPS)
  ) u_drift (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .seq_vote_clear_q_i    (seq_vote_clear_q),
      .vote_drift_valid_q_i  (vote_drift_valid_q),
      .vote_drift_group_q_i  (vote_drift_group_q),
      .vote_drift_update_q_i (vote_drift_update_q),
      .vote_drift_dev_q_i    (vote_drift_dev_q),
      .vote_drift_shift_q_i  (vote_drift_shift_q),
      .vote_drift_warn_q_i   (vote_drift_warn_q),
      .vote_drift_limit_q_i  (vote_drift_limit_q),
      .drift_vote_warn_d_o   (drift_vote_warn_d),
      .drift_vote_limit_d_o  (drift_vote_limit_d),
      .drift_reg_estimate_q_o(drift_reg_estimate_q)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  bya_voter_regs #(
      .GROUPS(GROUPS)
  ) u_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .apb_psel_i               (apb_psel_i),
      .apb_penable_i            (apb_penable_i),
      .apb_pwrite_i             (apb_pwrite_i),
      .apb_paddr_i              (apb_paddr_i),
      .apb_pwdata_i             (apb_pwdata_i),
      .apb_pstrb_i              (apb_pstrb_i),
      .apb_prdata_o             (apb_prdata_o),
      .apb_pready_o             (apb_pready_o),
      .apb_pslverr_o            (apb_pslverr_o),
      .seq_reg_tick_d_i         (seq_reg_tick_d),
      .seq_reg_overrun_d_i      (seq_reg_overrun_d),
      .seq_reg_busy_q_i         (seq_reg_busy_q),
      .cap_reg_sample_q_i       (cap_reg_sample_q),
      .vote_reg_commit_q_i      (vote_reg_commit_q),
      .vote_reg_state_q_i       (vote_reg_state_q),
      .drift_reg_estimate_q_i   (drift_reg_estimate_q),
      .reg_cap_prescale_q_o     (reg_cap_prescale_q),
      .reg_seq_enable_q_o       (reg_seq_enable_q),
      .reg_seq_tick_external_q_o(reg_seq_tick_external_q),
      .reg_seq_frame_period_q_o (reg_seq_frame_period_q),
      .reg_seq_gcfg_q_o         (reg_seq_gcfg_q),
      .reg_seq_chan_enable_q_o  (reg_seq_chan_enable_q),
      .reg_seq_group_enable_q_o (reg_seq_group_enable_q),
      .reg_seq_clear_q_o        (reg_seq_clear_q),
      .result_o                 (result_o),
      .frame_done_o             (frame_done_o),
      .fail_o                   (fail_o),
      .irq_o                    (irq_o)
  );

endmodule
