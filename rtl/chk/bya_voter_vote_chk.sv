// ============================================================================
// bya_voter_vote_chk.sv : assertions of the vote pipeline
// ============================================================================

// The checker reads only some fields of the slot, the events and the requests
// verilator lint_off UNUSEDSIGNAL
module bya_voter_vote_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                  [      CHANNELS-1:0]            seq_vote_clear_q_i,
    input bya_voter_slot_t                                       seq_vote_slot_q_i,
    input logic                                                  vote_drift_valid_q_o,
    input logic                  [   GROUP_IDX_W-1:0]            vote_drift_group_q_o,
    input logic                  [GROUP_CHANNELS-1:0]            vote_drift_update_q_o,
    input logic                  [GROUP_CHANNELS-1:0][DEV_W-1:0] vote_drift_dev_q_o,
    input logic                  [       SHIFT_W-1:0]            vote_drift_shift_q_o,
    input logic                  [       LIMIT_W-1:0]            vote_drift_warn_q_o,
    input logic                  [       LIMIT_W-1:0]            vote_drift_limit_q_o,
    input logic                  [GROUP_CHANNELS-1:0]            drift_vote_warn_d_i,
    input logic                  [GROUP_CHANNELS-1:0]            drift_vote_limit_d_i,
    input bya_voter_commit_t                                     vote_reg_commit_q_o,
    input bya_voter_chan_state_t [      CHANNELS-1:0]            vote_reg_state_q_o
);

  localparam int unsigned CH = GROUP_CHANNELS;
  localparam int unsigned DEPTH = COMMIT_LEAD - SLOT_LEAD;
  localparam int unsigned DRIFT_DEPTH = 3;

  typedef logic [GROUP_IDX_W-1:0] group_t;

  bya_voter_slot_t   slot;
  bya_voter_commit_t commit;

  assign slot   = seq_vote_slot_q_i;
  assign commit = vote_reg_commit_q_o;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // Slot fields of the last DEPTH cycles, drift requests of the last cycles
  // up to the commit, and the groups whose slot has been issued but whose
  // state is not written back yet
  typedef struct packed {
    logic               valid;
    logic               last;
    group_t             group;
    logic               enabled;
    logic [SHIFT_W-1:0] drift_shift;
    logic [LIMIT_W-1:0] drift_warn;
    logic [LIMIT_W-1:0] drift_limit;
  } line_t;

  typedef struct packed {
    logic [CH-1:0]            update;
    logic [CH-1:0][DEV_W-1:0] dev;
  } request_t;

  line_t                              slot_line;
  logic                               past_valid_q;
  line_t    [              DEPTH-1:0] line_q;
  request_t [DEPTH - DRIFT_DEPTH-1:0] request_q;
  logic     [         GROUPS_MAX-1:0] pending_q;
  logic     [           CHANNELS-1:0] clear_q;

  assign slot_line = '{
          valid: slot.valid,
          last: slot.last,
          group: slot.group,
          enabled: slot.enabled,
          drift_shift: slot.cfg.drift_shift,
          drift_warn: slot.cfg.drift_warn,
          drift_limit: slot.cfg.drift_limit
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      line_q       <= '0;
      request_q    <= '0;
      pending_q    <= '0;
      clear_q      <= '0;
    end else begin
      past_valid_q <= 1'b1;
      clear_q      <= seq_vote_clear_q_i;
      line_q[0]    <= slot_line;
      for (int unsigned d = 1; d < DEPTH; d++) begin
        line_q[d] <= line_q[d-1];
      end
      request_q[0] <= '{update: vote_drift_update_q_o, dev: vote_drift_dev_q_o};
      for (int unsigned d = 1; d < DEPTH - DRIFT_DEPTH; d++) begin
        request_q[d] <= request_q[d-1];
      end
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (commit.valid && (commit.group == group_t'(g))) begin
          pending_q[g] <= 1'b0;
        end
        if (slot.valid && (slot.group == group_t'(g))) begin
          pending_q[g] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Slot order
  // ==========================================================================
  // Every index is in range when GROUPS fills the index width
  if (GROUPS < GROUPS_MAX) begin : g_group_range
    a_slot_group_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot.valid |-> (slot.group < group_t'(GROUPS)));
  end

  a_slot_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot.valid |-> (slot.last == (slot.group == group_t'(GROUPS - 1))));

  a_slot_next_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_q[0].valid && !line_q[0].last |-> slot.valid && (slot.group == line_q[0].group + 1'b1));

  a_slot_first_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && slot.valid && !line_q[0].valid |-> (slot.group == '0));

  // A group's state is read by its slot only after its last write
  a_state_written_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot.valid |-> !pending_q[slot.group]);

  // ==========================================================================
  // Commit timing
  // ==========================================================================
  a_commit_after_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit.valid == line_q[DEPTH-1].valid);

  a_commit_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid |-> (commit.group == line_q[DEPTH-1].group)
      && (commit.last == line_q[DEPTH-1].last)
      && (commit.enabled == line_q[DEPTH-1].enabled));

  a_drift_request_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (vote_drift_valid_q_o == line_q[DRIFT_DEPTH-1].valid)
      && (!vote_drift_valid_q_o || (vote_drift_group_q_o == line_q[DRIFT_DEPTH-1].group)));

  a_drift_update_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (vote_drift_update_q_o != '0) |-> vote_drift_valid_q_o && line_q[DRIFT_DEPTH-1].enabled);

  a_drift_request_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vote_drift_valid_q_o |-> (vote_drift_shift_q_o == line_q[DRIFT_DEPTH-1].drift_shift)
      && (vote_drift_warn_q_o == line_q[DRIFT_DEPTH-1].drift_warn)
      && (vote_drift_limit_q_o == line_q[DRIFT_DEPTH-1].drift_limit));

  // Drift events arrive two cycles after the update request
  a_drift_events_updated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((drift_vote_warn_d_i | drift_vote_limit_d_i) & ~request_q[1].update) == '0);

  for (genvar c = 0; c < CH; c++) begin : g_dev
    a_dev_zero_unusable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit.valid && commit.enabled && !commit.result.usable[c]
        |-> (request_q[DEPTH-DRIFT_DEPTH-1].dev[c] == '0));
  end

  // ==========================================================================
  // Commit contents
  // ==========================================================================
  a_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && !commit.enabled |-> (commit.result == '0) && (commit.chan == '0));

  a_result_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && commit.enabled |-> (commit.result.valid != commit.result.fail)
      && (!commit.result.degraded || commit.result.valid)
      && (commit.result.valid || (commit.result.value == '0)));

  a_disagree_needs_three :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && (commit.result.disagree != '0) |-> (commit.result.usable == '1));

  a_degraded_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && commit.result.degraded |-> $onehot(
      commit.result.usable
  ));

  // ==========================================================================
  // Channel state
  // ==========================================================================
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic commit_here;

    assign commit_here = commit.valid && commit.enabled && (commit.group == group_t'(g));

    for (genvar c = 0; c < CH; c++) begin : g_chan
      localparam int unsigned IDX = CH * g + c;

      bya_voter_chan_state_t state;
      bya_voter_chan_event_t event_here;
      logic                  latch_here;
      logic                  write_here;
      bya_voter_chan_state_t state_q;
      logic                  latch_q;
      logic                  write_q;

      assign state      = vote_reg_state_q_o[IDX];
      assign event_here = commit.chan[c];
      assign latch_here = commit_here && (event_here.latch_persist || event_here.latch_drift);
      assign write_here = commit_here || seq_vote_clear_q_i[IDX];

      // Last cycle's state and write, registered here because a sampled past
      // of a net derived in the checker is not portable between simulators
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q <= '0;
          latch_q <= 1'b0;
          write_q <= 1'b0;
        end else begin
          state_q <= state;
          latch_q <= latch_here;
          write_q <= write_here;
        end
      end

      a_latch_set_at_commit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        state.latched && !state_q.latched |-> latch_q);

      a_latch_cleared_by_clear :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !state.latched && state_q.latched |-> seq_vote_clear_q_i[IDX]);

      a_causes_with_latch :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        state.latched == (state.cause_persist || state.cause_drift));

      a_clear_zeroes_state :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (seq_vote_clear_q_i[IDX] || clear_q[IDX]) |-> (state == '0));

      a_count_saturates :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (state_q.persist_count == '1) |-> (state.persist_count == '1) || (state.persist_count == '0));

      a_count_steps :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (state.persist_count != state_q.persist_count) |-> (state.persist_count == '0)
          || (state.persist_count == state_q.persist_count + 1'b1));

      a_state_changes_at_commit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (state != state_q) |-> write_q || seq_vote_clear_q_i[IDX]);

      a_no_latch_when_out :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_here && event_here.latched_out |-> !event_here.latch_persist
          && !event_here.latch_drift && !event_here.drift_warn);

      c_latch_both_causes :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
        commit_here && event_here.latch_persist && event_here.latch_drift);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_three_disagree :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && (commit.result.disagree != '0));

  c_degraded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit.valid && commit.result.degraded);

  c_pair_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && commit.result.fail && ($countones(
      commit.result.usable
  ) == 2));

endmodule

bind bya_voter_vote bya_voter_vote_chk #(
    .GROUPS(GROUPS)
) u_vote_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .seq_vote_clear_q_i   (seq_vote_clear_q_i),
    .seq_vote_slot_q_i    (seq_vote_slot_q_i),
    .vote_drift_valid_q_o (vote_drift_valid_q_o),
    .vote_drift_group_q_o (vote_drift_group_q_o),
    .vote_drift_update_q_o(vote_drift_update_q_o),
    .vote_drift_dev_q_o   (vote_drift_dev_q_o),
    .vote_drift_shift_q_o (vote_drift_shift_q_o),
    .vote_drift_warn_q_o  (vote_drift_warn_q_o),
    .vote_drift_limit_q_o (vote_drift_limit_q_o),
    .drift_vote_warn_d_i  (drift_vote_warn_d_i),
    .drift_vote_limit_d_i (drift_vote_limit_d_i),
    .vote_reg_commit_q_o  (vote_reg_commit_q_o),
    .vote_reg_state_q_o   (vote_reg_state_q_o)
);
