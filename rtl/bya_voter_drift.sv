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
    // verilator lint_off SYNCASYNCNET
    // The bound assertions also use the reset, as their disable condition
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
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

  localparam int unsigned CH = GROUP_CHANNELS;

  typedef logic [GROUP_IDX_W-1:0] group_t;
  typedef logic signed [DRIFT_DIFF_W-1:0] wide_t;
  typedef logic signed [DEV_W:0] threshold_t;

  bya_drift_t [CHANNELS-1:0] estimate_q;

  // ==========================================================================
  // Stage 4: difference to the scaled deviation
  // ==========================================================================
  bya_drift_t [      CH-1:0] old_estimate;
  wide_t      [      CH-1:0] diff_s4_d;

  logic                      valid_s4_q;
  group_t                    group_s4_q;
  logic       [      CH-1:0] update_s4_q;
  logic       [ SHIFT_W-1:0] shift_s4_q;
  bya_drift_t [      CH-1:0] estimate_s4_q;
  wide_t      [      CH-1:0] diff_s4_q;
  threshold_t                warn_s4_q;
  threshold_t                neg_warn_s4_q;
  threshold_t                limit_s4_q;
  threshold_t                neg_limit_s4_q;

  // Group's estimates, one bank per group
  always_comb begin
    old_estimate = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (vote_drift_group_q_i == group_t'(g)) begin
        old_estimate = estimate_q[CH*g+:CH];
      end
    end
  end

  for (genvar c = 0; c < CH; c++) begin : g_diff
    assign diff_s4_d[c] = wide_t'(bya_drift_t'({vote_drift_dev_q_i[c], DRIFT_FRAC_W'(0)}))
        - wide_t'(old_estimate[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4_q  <= 1'b0;
      update_s4_q <= '0;
    end else begin
      valid_s4_q  <= vote_drift_valid_q_i;
      update_s4_q <= vote_drift_valid_q_i ? vote_drift_update_q_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vote_drift_valid_q_i) begin
      group_s4_q     <= vote_drift_group_q_i;
      shift_s4_q     <= vote_drift_shift_q_i;
      estimate_s4_q  <= old_estimate;
      diff_s4_q      <= diff_s4_d;
      warn_s4_q      <= threshold_t'(vote_drift_warn_q_i);
      neg_warn_s4_q  <= -threshold_t'(vote_drift_warn_q_i);
      limit_s4_q     <= threshold_t'(vote_drift_limit_q_i);
      neg_limit_s4_q <= -threshold_t'(vote_drift_limit_q_i);
    end
  end

  // ==========================================================================
  // Stage 5: estimate update
  // ==========================================================================
  // The new estimate lies between the old one and the scaled deviation, so a
  // 41-bit add cannot wrap.
  bya_drift_t [CH-1:0] estimate_s5_d;

  logic                valid_s5_q;
  group_t              group_s5_q;
  logic       [CH-1:0] update_s5_q;
  bya_drift_t [CH-1:0] estimate_s5_q;
  threshold_t          warn_s5_q;
  threshold_t          neg_warn_s5_q;
  threshold_t          limit_s5_q;
  threshold_t          neg_limit_s5_q;

  for (genvar c = 0; c < CH; c++) begin : g_add
    bya_drift_t step;
    assign step             = bya_drift_t'(diff_s4_q[c] >>> shift_s4_q);
    assign estimate_s5_d[c] = estimate_s4_q[c] + step;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5_q  <= 1'b0;
      update_s5_q <= '0;
    end else begin
      valid_s5_q  <= valid_s4_q;
      update_s5_q <= valid_s4_q ? update_s4_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      group_s5_q     <= group_s4_q;
      estimate_s5_q  <= estimate_s5_d;
      warn_s5_q      <= warn_s4_q;
      neg_warn_s5_q  <= neg_warn_s4_q;
      limit_s5_q     <= limit_s4_q;
      neg_limit_s5_q <= neg_limit_s4_q;
    end
  end

  // ==========================================================================
  // Stage 6: threshold compares
  // ==========================================================================
  logic [CH-1:0] warn_s6;
  logic [CH-1:0] limit_s6;

  for (genvar c = 0; c < CH; c++) begin : g_compare
    wide_t estimate;
    assign estimate = wide_t'(estimate_s5_q[c]);
    assign warn_s6[c]  = (estimate > wide_t'({warn_s5_q, DRIFT_FRAC_W'(0)}))
        || (estimate < wide_t'({neg_warn_s5_q, DRIFT_FRAC_W'(0)}));
    assign limit_s6[c] = (estimate > wide_t'({limit_s5_q, DRIFT_FRAC_W'(0)}))
        || (estimate < wide_t'({neg_limit_s5_q, DRIFT_FRAC_W'(0)}));
  end

  assign drift_vote_warn_d_o  = update_s5_q & warn_s6;
  assign drift_vote_limit_d_o = update_s5_q & limit_s6;

  logic                valid_s6_q;
  group_t              group_s6_q;
  logic       [CH-1:0] update_s6_q;
  bya_drift_t [CH-1:0] estimate_s6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s6_q  <= 1'b0;
      update_s6_q <= '0;
    end else begin
      valid_s6_q  <= valid_s5_q;
      update_s6_q <= valid_s5_q ? update_s5_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5_q) begin
      group_s6_q    <= group_s5_q;
      estimate_s6_q <= estimate_s5_q;
    end
  end

  // ==========================================================================
  // Estimates
  // ==========================================================================
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic write_here;

    assign write_here = valid_s6_q && (group_s6_q == group_t'(g));

    for (genvar c = 0; c < CH; c++) begin : g_chan
      localparam int unsigned IDX = CH * g + c;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          estimate_q[IDX] <= '0;
        end else if (seq_vote_clear_q_i[IDX]) begin
          estimate_q[IDX] <= '0;
        end else if (write_here && update_s6_q[c]) begin
          estimate_q[IDX] <= estimate_s6_q[c];
        end
      end
    end
  end

  // A cleared estimate must read back as zero from the cycle after the tick,
  // while its flops clear one cycle later with the pulse register, so the
  // pulse also masks the output for that cycle.
  for (genvar k = 0; k < CHANNELS; k++) begin : g_estimate_out
    assign drift_reg_estimate_q_o[k] = seq_vote_clear_q_i[k] ? bya_drift_t'(0) : estimate_q[k];
  end

endmodule
