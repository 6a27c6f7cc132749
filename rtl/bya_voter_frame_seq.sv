// ============================================================================
// bya_voter_frame_seq.sv : frame ticks, snapshot, shadows and group slots
// ============================================================================

module bya_voter_frame_seq
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           frame_sync_i,
    input  logic                           reg_seq_enable_q_i,
    input  logic                           reg_seq_tick_external_q_i,
    input  logic            [PERIOD_W-1:0] reg_seq_frame_period_q_i,
    input  bya_voter_gcfg_t [  GROUPS-1:0] reg_seq_gcfg_q_i,
    input  logic            [CHANNELS-1:0] reg_seq_chan_enable_q_i,
    input  logic            [  GROUPS-1:0] reg_seq_group_enable_q_i,
    input  logic            [CHANNELS-1:0] reg_seq_clear_q_i,
    input  bya_voter_chan_t [CHANNELS-1:0] cap_seq_chan_d_i,
    output logic                           seq_reg_tick_d_o,
    output logic                           seq_reg_overrun_d_o,
    output logic                           seq_reg_busy_q_o,
    output logic            [CHANNELS-1:0] seq_vote_clear_q_o,
    output bya_voter_slot_t                seq_vote_slot_q_o
);

  // Cycles of a frame after its tick, up to and including frame done
  localparam int unsigned FRAME_CYCLES = GROUPS + FRAME_EXTRA;
  localparam int unsigned STEP_W = $clog2(FRAME_CYCLES + 1);

  typedef logic [STEP_W-1:0] step_t;

  // ==========================================================================
  // Period timer
  // ==========================================================================
  logic [PERIOD_W-1:0] timer_q;
  logic                timer_run;
  logic                timer_expired;

  assign timer_run     = reg_seq_enable_q_i & ~reg_seq_tick_external_q_i;
  assign timer_expired = timer_q >= reg_seq_frame_period_q_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (!timer_run || timer_expired) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Ticks and frame in flight
  // ==========================================================================
  logic  tick_raised;
  logic  tick_accept;
  logic  in_flight_q;
  step_t step_q;
  logic  frame_end;

  assign tick_raised = reg_seq_enable_q_i &
      (reg_seq_tick_external_q_i ? frame_sync_i : timer_expired);
  assign tick_accept = tick_raised & ~in_flight_q;
  assign frame_end = step_q == STEP_W'(FRAME_CYCLES);

  // The step is 1 in the cycle after the tick and FRAME_CYCLES at frame done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      step_q      <= '0;
    end else if (tick_accept) begin
      in_flight_q <= 1'b1;
      step_q      <= STEP_W'(1);
    end else if (frame_end) begin
      in_flight_q <= 1'b0;
      step_q      <= '0;
    end else if (in_flight_q) begin
      step_q <= step_q + 1'b1;
    end
  end

  // ==========================================================================
  // Snapshot and shadows
  // ==========================================================================
  bya_voter_chan_t [CHANNELS-1:0] snap_q;
  bya_voter_gcfg_t [  GROUPS-1:0] gcfg_q;
  logic            [CHANNELS-1:0] chan_enable_q;
  logic            [  GROUPS-1:0] group_enable_q;
  logic            [CHANNELS-1:0] clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (tick_accept) begin
      snap_q <= cap_seq_chan_d_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gcfg_q         <= '{default: GCFG_RESET};
      chan_enable_q  <= '1;
      group_enable_q <= '1;
    end else if (tick_accept) begin
      gcfg_q         <= reg_seq_gcfg_q_i;
      chan_enable_q  <= reg_seq_chan_enable_q_i;
      group_enable_q <= reg_seq_group_enable_q_i;
    end
  end

  // Clears are held for the one cycle after the tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else if (tick_accept) begin
      clear_q <= reg_seq_clear_q_i;
    end else if (clear_q != '0) begin
      clear_q <= '0;
    end
  end

  // ==========================================================================
  // Group slots
  // ==========================================================================
  // The issue pointer is one-hot on group g in the cycle after the tick plus g,
  // so the slot register holds group g one cycle later.
  logic            [GROUPS-1:0] issue_q;
  bya_voter_slot_t              slot_d;
  bya_voter_slot_t              slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else if (tick_accept) begin
      issue_q <= GROUPS'(1);
    end else if (issue_q != '0) begin
      issue_q <= GROUPS'({issue_q, 1'b0});
    end
  end

  // One-hot select as an AND-OR, the slot of every group gated by its pointer bit
  bya_voter_slot_t [GROUPS-1:0] group_slot;

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_group_slot
    always_comb begin
      group_slot[g]         = '0;
      group_slot[g].valid   = 1'b1;
      group_slot[g].last    = g == int'(GROUPS) - 1;
      group_slot[g].group   = GROUP_IDX_W'(g);
      group_slot[g].enabled = group_enable_q[g];
      group_slot[g].cfg     = gcfg_q[g];
      for (int unsigned k = 0; k < GROUP_CHANNELS; k++) begin
        group_slot[g].chan[k].enabled = chan_enable_q[GROUP_CHANNELS*g+k];
        group_slot[g].chan[k].snap    = snap_q[GROUP_CHANNELS*g+k];
      end
      if (!issue_q[g]) begin
        group_slot[g] = '0;
      end
    end
  end

  always_comb begin
    slot_d = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      slot_d = slot_d | group_slot[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (issue_q != '0 || slot_q.valid) begin
      slot_q <= slot_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign seq_reg_tick_d_o    = tick_accept;
  assign seq_reg_overrun_d_o = tick_raised & in_flight_q;
  assign seq_reg_busy_q_o    = in_flight_q;
  assign seq_vote_clear_q_o  = clear_q;
  assign seq_vote_slot_q_o   = slot_q;

endmodule
