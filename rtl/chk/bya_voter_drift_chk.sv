// ============================================================================
// bya_voter_drift_chk.sv : assertions of the drift estimates
// ============================================================================

// Assertions sample the reset as a plain signal in disable iff
// verilator lint_off SYNCASYNCNET
module bya_voter_drift_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic       [      CHANNELS-1:0]            seq_vote_clear_q_i,
    input logic                                       vote_drift_valid_q_i,
    input logic       [   GROUP_IDX_W-1:0]            vote_drift_group_q_i,
    input logic       [GROUP_CHANNELS-1:0]            vote_drift_update_q_i,
    input logic       [GROUP_CHANNELS-1:0][DEV_W-1:0] vote_drift_dev_q_i,
    input logic       [       SHIFT_W-1:0]            vote_drift_shift_q_i,
    input logic       [       LIMIT_W-1:0]            vote_drift_warn_q_i,
    input logic       [       LIMIT_W-1:0]            vote_drift_limit_q_i,
    input logic       [GROUP_CHANNELS-1:0]            drift_vote_warn_d_o,
    input logic       [GROUP_CHANNELS-1:0]            drift_vote_limit_d_o,
    input bya_drift_t [      CHANNELS-1:0]            drift_reg_estimate_q_o
);

  localparam int unsigned CH = GROUP_CHANNELS;
  localparam int unsigned WRITE_LAG = 4;
  localparam int unsigned EVENT_LAG = 2;

  typedef logic [GROUP_IDX_W-1:0] group_t;
  typedef logic signed [DRIFT_DIFF_W-1:0] wide_t;

  // Requests and events held until their write lands
  typedef struct packed {
    logic                     valid;
    group_t                   group;
    logic [CH-1:0]            update;
    logic [CH-1:0][DEV_W-1:0] dev;
    logic [LIMIT_W-1:0]       warn;
    logic [LIMIT_W-1:0]       limit;
  } request_t;

  logic                               past_valid_q;
  request_t   [WRITE_LAG-1:0]         request_q;
  logic       [EVENT_LAG-1:0][CH-1:0] warn_event_q;
  logic       [EVENT_LAG-1:0][CH-1:0] limit_event_q;
  bya_drift_t [ CHANNELS-1:0]         previous_q;
  logic       [ CHANNELS-1:0]         clear_q;
  request_t                           request;
  request_t                           landing;

  assign request = '{
          valid: vote_drift_valid_q_i,
          group: vote_drift_group_q_i,
          update: vote_drift_update_q_i,
          dev: vote_drift_dev_q_i,
          warn: vote_drift_warn_q_i,
          limit: vote_drift_limit_q_i
      };
  assign landing = request_q[WRITE_LAG-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q  <= 1'b0;
      request_q     <= '0;
      warn_event_q  <= '0;
      limit_event_q <= '0;
      previous_q    <= '0;
      clear_q       <= '0;
    end else begin
      past_valid_q     <= 1'b1;
      request_q[0]     <= request;
      warn_event_q[0]  <= drift_vote_warn_d_o;
      limit_event_q[0] <= drift_vote_limit_d_o;
      for (int unsigned d = 1; d < WRITE_LAG; d++) begin
        request_q[d] <= request_q[d-1];
      end
      for (int unsigned d = 1; d < EVENT_LAG; d++) begin
        warn_event_q[d]  <= warn_event_q[d-1];
        limit_event_q[d] <= limit_event_q[d-1];
      end
      previous_q <= drift_reg_estimate_q_o;
      clear_q    <= seq_vote_clear_q_i;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vote_drift_valid_q_i |-> (int'(vote_drift_shift_q_i) <= 15));

  a_events_with_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((drift_vote_warn_d_o | drift_vote_limit_d_o) != '0) |->
      request_q[EVENT_LAG-1].valid
      && (((drift_vote_warn_d_o | drift_vote_limit_d_o) & ~request_q[EVENT_LAG-1].update) == '0));

  // ==========================================================================
  // Estimates
  // ==========================================================================
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar c = 0; c < CH; c++) begin : g_chan
      localparam int unsigned IDX = CH * g + c;

      wide_t estimate;
      wide_t previous;
      wide_t target;
      wide_t warn;
      wide_t limit;
      logic  written;

      assign estimate = wide_t'(drift_reg_estimate_q_o[IDX]);
      assign previous = wide_t'(previous_q[IDX]);
      assign target = wide_t'(bya_drift_t'({landing.dev[c], DRIFT_FRAC_W'(0)}));
      assign warn = wide_t'({landing.warn, DRIFT_FRAC_W'(0)});
      assign limit = wide_t'({landing.limit, DRIFT_FRAC_W'(0)});
      assign written  = landing.valid && (landing.group == group_t'(g)) && landing.update[c]
          && !clear_q[IDX];

      a_clear_zeroes :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (seq_vote_clear_q_i[IDX] || clear_q[IDX]) |-> (drift_reg_estimate_q_o[IDX] == '0));

      a_hold_without_write :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        past_valid_q && !written && !clear_q[IDX] && !seq_vote_clear_q_i[IDX]
          |-> (drift_reg_estimate_q_o[IDX] == previous_q[IDX]));

      // The new estimate lies between the old one and the scaled deviation
      a_estimate_bounds :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        written |-> ((estimate >= previous) && (estimate <= target))
          || ((estimate <= previous) && (estimate >= target)));

      a_warn_event :
      assert property (@(posedge clk_i) disable iff (!rst_ni) written |-> $past(
          drift_vote_warn_d_o[c], EVENT_LAG
      ) == ((estimate > warn) || (estimate < -warn)));

      a_limit_event :
      assert property (@(posedge clk_i) disable iff (!rst_ni) written |-> $past(
          drift_vote_limit_d_o[c], EVENT_LAG
      ) == ((estimate > limit) || (estimate < -limit)));

      c_limit :
      cover property (@(posedge clk_i) disable iff (!rst_ni) written && (estimate < -limit));
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_full_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vote_drift_valid_q_i && (vote_drift_update_q_i == '1) && (vote_drift_shift_q_i == '0));

  c_slowest_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    vote_drift_valid_q_i && (vote_drift_update_q_i != '0) && (vote_drift_shift_q_i == '1));

endmodule

bind bya_voter_drift bya_voter_drift_chk #(
    .GROUPS(GROUPS)
) u_drift_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .seq_vote_clear_q_i    (seq_vote_clear_q_i),
    .vote_drift_valid_q_i  (vote_drift_valid_q_i),
    .vote_drift_group_q_i  (vote_drift_group_q_i),
    .vote_drift_update_q_i (vote_drift_update_q_i),
    .vote_drift_dev_q_i    (vote_drift_dev_q_i),
    .vote_drift_shift_q_i  (vote_drift_shift_q_i),
    .vote_drift_warn_q_i   (vote_drift_warn_q_i),
    .vote_drift_limit_q_i  (vote_drift_limit_q_i),
    .drift_vote_warn_d_o   (drift_vote_warn_d_o),
    .drift_vote_limit_d_o  (drift_vote_limit_d_o),
    .drift_reg_estimate_q_o(drift_reg_estimate_q_o)
);
