// ============================================================================
// bya_voter_frame_seq_chk.sv : assertions of the frame sequencer
// ============================================================================

module bya_voter_frame_seq_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           frame_sync_i,
    input logic                           reg_seq_enable_q_i,
    input logic                           reg_seq_tick_external_q_i,
    input logic            [PERIOD_W-1:0] reg_seq_frame_period_q_i,
    input bya_voter_gcfg_t [  GROUPS-1:0] reg_seq_gcfg_q_i,
    input logic            [CHANNELS-1:0] reg_seq_chan_enable_q_i,
    input logic            [  GROUPS-1:0] reg_seq_group_enable_q_i,
    input logic            [CHANNELS-1:0] reg_seq_clear_q_i,
    input bya_voter_chan_t [CHANNELS-1:0] cap_seq_chan_d_i,
    input logic                           seq_reg_tick_d_o,
    input logic                           seq_reg_overrun_d_o,
    input logic                           seq_reg_busy_q_o,
    input logic            [CHANNELS-1:0] seq_vote_clear_q_o,
    input bya_voter_slot_t                seq_vote_slot_q_o
);

  localparam int unsigned FRAME_CYCLES = GROUPS + FRAME_EXTRA;
  localparam int unsigned STEP_W = $clog2(FRAME_CYCLES + 1);

  typedef logic [STEP_W-1:0] step_t;

  logic            tick;
  logic            overrun;
  logic            raised;
  bya_voter_slot_t slot;

  assign tick    = seq_reg_tick_d_o;
  assign overrun = seq_reg_overrun_d_o;
  assign raised  = tick | overrun;
  assign slot    = seq_vote_slot_q_o;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // Frame step (0 idle, 1 after the tick, FRAME_CYCLES at frame done), the
  // period timer and the values taken at the accepted tick
  logic                           past_valid_q;
  step_t                          step_q;
  logic            [PERIOD_W-1:0] timer_q;
  logic                           timer_expired;
  bya_voter_gcfg_t [  GROUPS-1:0] gcfg_q;
  logic            [CHANNELS-1:0] chan_enable_q;
  logic            [  GROUPS-1:0] group_enable_q;
  bya_voter_chan_t [CHANNELS-1:0] snap_q;

  assign timer_expired = timer_q >= reg_seq_frame_period_q_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      step_q       <= '0;
      timer_q      <= '0;
    end else begin
      past_valid_q <= 1'b1;
      if (tick) begin
        step_q <= STEP_W'(1);
      end else if (step_q == STEP_W'(FRAME_CYCLES)) begin
        step_q <= '0;
      end else if (step_q != '0) begin
        step_q <= step_q + 1'b1;
      end
      if (!reg_seq_enable_q_i || reg_seq_tick_external_q_i || timer_expired) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gcfg_q         <= '{default: GCFG_RESET};
      chan_enable_q  <= '1;
      group_enable_q <= '1;
      snap_q         <= '0;
    end else if (tick) begin
      gcfg_q         <= reg_seq_gcfg_q_i;
      chan_enable_q  <= reg_seq_chan_enable_q_i;
      group_enable_q <= reg_seq_group_enable_q_i;
      snap_q         <= cap_seq_chan_d_i;
    end
  end

  // ==========================================================================
  // Ticks and frame handshake
  // ==========================================================================
  a_tick_or_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tick && overrun));

  a_ticks_need_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) raised |-> reg_seq_enable_q_i);

  a_external_ticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_seq_enable_q_i && reg_seq_tick_external_q_i |-> raised == frame_sync_i);

  a_internal_ticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_seq_enable_q_i && !reg_seq_tick_external_q_i |-> raised == timer_expired);

  a_accept_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) raised |-> tick == (step_q == '0));

  a_busy_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_reg_busy_q_o == (step_q != '0));

  a_frame_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick |=> seq_reg_busy_q_o [* FRAME_CYCLES] ##1 !seq_reg_busy_q_o);

  // ==========================================================================
  // Clears
  // ==========================================================================
  a_clear_after_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick |=> seq_vote_clear_q_o == $past(
      reg_seq_clear_q_i
  ));

  a_clear_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$past(
      tick
  ) |-> seq_vote_clear_q_o == '0);

  // ==========================================================================
  // Slots
  // ==========================================================================
  a_slot_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot.valid == (step_q >= STEP_W'(SLOT_LEAD) && step_q < STEP_W'(SLOT_LEAD + GROUPS)));

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot.valid |-> 32'(slot.group) == 32'(step_q) - SLOT_LEAD);

  a_slot_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot.valid |-> slot.last == (32'(slot.group) == GROUPS - 1));

  a_slot_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot.valid |-> slot == '0);

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_group
    a_slot_shadows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot.valid && 32'(slot.group) == g |->
        slot.cfg == gcfg_q[g] && slot.enabled == group_enable_q[g]);

    for (genvar k = 0; k < int'(GROUP_CHANNELS); k++) begin : g_chan
      a_slot_snapshot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot.valid && 32'(slot.group) == g |->
          slot.chan[k].snap == snap_q[GROUP_CHANNELS*g+k] &&
          slot.chan[k].enabled == chan_enable_q[GROUP_CHANNELS*g+k]);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_overrun_at_frame_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    overrun && step_q == STEP_W'(FRAME_CYCLES));

  c_tick_after_frame_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick && past_valid_q && $past(
      step_q
  ) == STEP_W'(FRAME_CYCLES));

  c_source_change_in_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_reg_busy_q_o && $changed(
      reg_seq_tick_external_q_i
  ));

  c_clear_applied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick && reg_seq_clear_q_i != '0);

endmodule

bind bya_voter_frame_seq bya_voter_frame_seq_chk #(
    .GROUPS(GROUPS)
) u_frame_seq_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .frame_sync_i             (frame_sync_i),
    .reg_seq_enable_q_i       (reg_seq_enable_q_i),
    .reg_seq_tick_external_q_i(reg_seq_tick_external_q_i),
    .reg_seq_frame_period_q_i (reg_seq_frame_period_q_i),
    .reg_seq_gcfg_q_i         (reg_seq_gcfg_q_i),
    .reg_seq_chan_enable_q_i  (reg_seq_chan_enable_q_i),
    .reg_seq_group_enable_q_i (reg_seq_group_enable_q_i),
    .reg_seq_clear_q_i        (reg_seq_clear_q_i),
    .cap_seq_chan_d_i         (cap_seq_chan_d_i),
    .seq_reg_tick_d_o         (seq_reg_tick_d_o),
    .seq_reg_overrun_d_o      (seq_reg_overrun_d_o),
    .seq_reg_busy_q_o         (seq_reg_busy_q_o),
    .seq_vote_clear_q_o       (seq_vote_clear_q_o),
    .seq_vote_slot_q_o        (seq_vote_slot_q_o)
);
