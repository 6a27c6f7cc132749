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
    // verilator lint_off SYNCASYNCNET
    // The bound assertions also use the reset, as their disable condition
    input  logic                                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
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

  localparam int unsigned CH = GROUP_CHANNELS;

  typedef logic [GROUP_IDX_W-1:0] group_t;

  // Events of the usable check, one per condition
  typedef struct packed {
    logic error;
    logic stale;
    logic range;
    logic disabled;
    logic latched_out;
  } reason_t;

  // Group fields carried beside the value pipeline
  typedef struct packed {
    logic                 last;
    group_t               group;
    logic                 enabled;
    logic [CH-1:0]        usable;
    reason_t [CH-1:0]     reason;
    logic [CH-1:0]        counting;
    logic [PERSIST_W-1:0] persist;
    logic [SHIFT_W-1:0]   drift_shift;
    logic [LIMIT_W-1:0]   drift_warn;
    logic [LIMIT_W-1:0]   drift_limit;
  } side_t;

  bya_voter_chan_state_t [CHANNELS-1:0] state_q;

  // ==========================================================================
  // Stage 1: usable flags
  // ==========================================================================
  bya_voter_slot_t                      slot;
  logic                                 slot_enabled;
  bya_voter_chan_state_t [      CH-1:0] slot_state;
  logic                  [      CH-1:0] usable_s1_d;
  side_t                                side_s1_d;
  logic                                 valid_s1_q;
  side_t                                side_s1_q;

  assign slot         = seq_vote_slot_q_i;
  assign slot_enabled = slot.valid & slot.enabled;

  // Group's channel state, one bank per group
  always_comb begin
    slot_state = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (slot.group == group_t'(g)) begin
        slot_state = state_q[CH*g+:CH];
      end
    end
  end

  always_comb begin
    side_s1_d             = '0;
    side_s1_d.last        = slot.last;
    side_s1_d.group       = slot.group;
    side_s1_d.enabled     = slot.enabled;
    side_s1_d.persist     = slot.cfg.persist;
    side_s1_d.drift_shift = slot.cfg.drift_shift;
    side_s1_d.drift_warn  = slot.cfg.drift_warn;
    side_s1_d.drift_limit = slot.cfg.drift_limit;
    for (int unsigned c = 0; c < CH; c++) begin
      side_s1_d.reason[c].error = slot.chan[c].snap.error;
      side_s1_d.reason[c].stale = (slot.chan[c].snap.age >= slot.cfg.timeout);
      side_s1_d.reason[c].range       = (slot.chan[c].snap.value < slot.cfg.range_min)
          || (slot.chan[c].snap.value > slot.cfg.range_max);
      side_s1_d.reason[c].disabled = !slot.chan[c].enabled;
      side_s1_d.reason[c].latched_out = slot_state[c].latched;
      side_s1_d.counting[c] = slot.chan[c].enabled & !slot_state[c].latched;
    end
    if (!slot.enabled) begin
      side_s1_d.reason   = '0;
      side_s1_d.counting = '0;
    end
    for (int unsigned c = 0; c < CH; c++) begin
      usable_s1_d[c] = slot.enabled && (side_s1_d.reason[c] == '0);
    end
    side_s1_d.usable = usable_s1_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= slot.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot.valid) begin
      side_s1_q <= side_s1_d;
    end
  end

  // ==========================================================================
  // Stages 1 to 3: value, deviations and agreement
  // ==========================================================================
  logic [SAMPLE_W-1:0]               value_s3_q;
  logic                              result_valid_s3_q;
  logic                              degraded_s3_q;
  logic                              fail_s3_q;
  logic [      CH-1:0]               disagree_s3_q;
  logic [      CH-1:0]               agree_s3_q;
  logic [      CH-1:0]               drift_update_s3_q;
  logic [      CH-1:0][   DEV_W-1:0] dev_s3_q;
  logic                              value_valid_s3_q;
  logic [      CH-1:0][SAMPLE_W-1:0] slot_sample;

  for (genvar c = 0; c < CH; c++) begin : g_slot_sample
    assign slot_sample[c] = unsigned'(slot.chan[c].snap.value);
  end

  bya_voter_vote_value u_value (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (slot_enabled),
      .sample_i        (slot_sample),
      .usable_i        (usable_s1_d),
      .single_ok_i     (slot.cfg.single_ok),
      .dev_limit_i     (slot.cfg.dev_limit),
      .valid_q_o       (value_valid_s3_q),
      .value_q_o       (value_s3_q),
      .result_valid_q_o(result_valid_s3_q),
      .degraded_q_o    (degraded_s3_q),
      .fail_q_o        (fail_s3_q),
      .dev_q_o         (dev_s3_q),
      .disagree_q_o    (disagree_s3_q),
      .agree_q_o       (agree_s3_q),
      .drift_update_q_o(drift_update_s3_q)
  );

  logic  valid_s2_q;
  logic  valid_s3_q;
  side_t side_s2_q;
  side_t side_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      side_s2_q <= side_s1_q;
    end
    if (valid_s2_q) begin
      side_s3_q <= side_s2_q;
    end
  end

  // ==========================================================================
  // Drift request
  // ==========================================================================
  // The value unit only sees enabled groups, so a bubble carries no update
  assign vote_drift_valid_q_o  = valid_s3_q;
  assign vote_drift_group_q_o  = side_s3_q.group;
  assign vote_drift_update_q_o = value_valid_s3_q ? drift_update_s3_q : '0;
  assign vote_drift_dev_q_o    = dev_s3_q;
  assign vote_drift_shift_q_o  = side_s3_q.drift_shift;
  assign vote_drift_warn_q_o   = side_s3_q.drift_warn;
  assign vote_drift_limit_q_o  = side_s3_q.drift_limit;

  // ==========================================================================
  // Stage 4: persistence
  // ==========================================================================
  typedef struct packed {
    logic                         last;
    group_t                       group;
    logic                         enabled;
    bya_voter_result_t            result;
    reason_t [CH-1:0]             reason;
    logic [CH-1:0]                disagree;
    logic [CH-1:0]                count_write;
    logic [CH-1:0][PERSIST_W-1:0] count;
    logic [CH-1:0]                latch_persist;
  } late_t;

  bya_voter_chan_state_t [CH-1:0] s3_state;
  logic                  [CH-1:0] bump_s4;
  late_t                          late_s4_d;
  logic                           valid_s4_q;
  late_t                          late_s4_q;

  always_comb begin
    s3_state = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (side_s3_q.group == group_t'(g)) begin
        s3_state = state_q[CH*g+:CH];
      end
    end
  end

  always_comb begin
    late_s4_d         = '0;
    late_s4_d.last    = side_s3_q.last;
    late_s4_d.group   = side_s3_q.group;
    late_s4_d.enabled = side_s3_q.enabled;
    late_s4_d.reason  = side_s3_q.reason;
    if (value_valid_s3_q) begin
      late_s4_d.result.value    = signed'(value_s3_q);
      late_s4_d.result.valid    = result_valid_s3_q;
      late_s4_d.result.degraded = degraded_s3_q;
      late_s4_d.result.fail     = fail_s3_q;
      late_s4_d.result.usable   = side_s3_q.usable;
      late_s4_d.result.disagree = disagree_s3_q & side_s3_q.usable;
      late_s4_d.disagree        = disagree_s3_q & side_s3_q.usable;
    end
    for (int unsigned c = 0; c < CH; c++) begin
      bump_s4[c] = side_s3_q.counting[c] && (!side_s3_q.usable[c] || late_s4_d.disagree[c]);
      late_s4_d.count[c] = s3_state[c].persist_count;
      if (bump_s4[c]) begin
        if (s3_state[c].persist_count != '1) begin
          late_s4_d.count[c] = s3_state[c].persist_count + 1'b1;
        end
      end else if (agree_s3_q[c] && value_valid_s3_q) begin
        late_s4_d.count[c] = '0;
      end
      late_s4_d.count_write[c]   = bump_s4[c] || (agree_s3_q[c] && value_valid_s3_q);
      late_s4_d.latch_persist[c] = bump_s4[c] && (late_s4_d.count[c] >= side_s3_q.persist);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4_q <= 1'b0;
    end else begin
      valid_s4_q <= valid_s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      late_s4_q <= late_s4_d;
    end
  end

  // ==========================================================================
  // Stage 5: wait for the drift add
  // ==========================================================================
  logic  valid_s5_q;
  late_t late_s5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5_q <= 1'b0;
    end else begin
      valid_s5_q <= valid_s4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4_q) begin
      late_s5_q <= late_s4_q;
    end
  end

  // ==========================================================================
  // Stage 6: latch decision and commit
  // ==========================================================================
  bya_voter_commit_t                         commit_s6_d;
  bya_voter_commit_t                         commit_q;
  logic              [CH-1:0]                count_write_q;
  logic              [CH-1:0][PERSIST_W-1:0] count_q;

  always_comb begin
    commit_s6_d         = '0;
    commit_s6_d.valid   = valid_s5_q;
    commit_s6_d.last    = late_s5_q.last;
    commit_s6_d.group   = late_s5_q.group;
    commit_s6_d.enabled = late_s5_q.enabled;
    commit_s6_d.result  = late_s5_q.result;
    for (int unsigned c = 0; c < CH; c++) begin
      commit_s6_d.chan[c].error         = late_s5_q.reason[c].error;
      commit_s6_d.chan[c].stale         = late_s5_q.reason[c].stale;
      commit_s6_d.chan[c].range         = late_s5_q.reason[c].range;
      commit_s6_d.chan[c].disabled      = late_s5_q.reason[c].disabled;
      commit_s6_d.chan[c].latched_out   = late_s5_q.reason[c].latched_out;
      commit_s6_d.chan[c].disagree      = late_s5_q.disagree[c];
      commit_s6_d.chan[c].drift_warn    = drift_vote_warn_d_i[c];
      commit_s6_d.chan[c].latch_persist = late_s5_q.latch_persist[c];
      commit_s6_d.chan[c].latch_drift   = drift_vote_limit_d_i[c];
    end
    if (!valid_s5_q) begin
      commit_s6_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q      <= '0;
      count_write_q <= '0;
      count_q       <= '0;
    end else begin
      commit_q <= commit_s6_d;
      if (valid_s5_q) begin
        count_write_q <= late_s5_q.count_write;
        count_q       <= late_s5_q.count;
      end else begin
        count_write_q <= '0;
      end
    end
  end

  assign vote_reg_commit_q_o = commit_q;

  // ==========================================================================
  // Channel state
  // ==========================================================================
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic commit_here;

    assign commit_here = commit_q.valid && commit_q.enabled && (commit_q.group == group_t'(g));

    for (genvar c = 0; c < CH; c++) begin : g_chan
      localparam int unsigned IDX = CH * g + c;
      logic latch;

      assign latch = commit_q.chan[c].latch_persist | commit_q.chan[c].latch_drift;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[IDX] <= '0;
        end else if (seq_vote_clear_q_i[IDX]) begin
          state_q[IDX] <= '0;
        end else if (commit_here) begin
          if (latch) begin
            state_q[IDX].latched <= 1'b1;
          end
          if (commit_q.chan[c].latch_persist) begin
            state_q[IDX].cause_persist <= 1'b1;
          end
          if (commit_q.chan[c].latch_drift) begin
            state_q[IDX].cause_drift <= 1'b1;
          end
          if (count_write_q[c]) begin
            state_q[IDX].persist_count <= count_q[c];
          end
        end
      end
    end
  end

  // A cleared channel must read back as zero from the cycle after the tick,
  // while its flops clear one cycle later with the pulse register, so the
  // pulse also masks the output for that cycle.
  for (genvar k = 0; k < CHANNELS; k++) begin : g_state_out
    assign vote_reg_state_q_o[k] = seq_vote_clear_q_i[k] ? '0 : state_q[k];
  end

endmodule
