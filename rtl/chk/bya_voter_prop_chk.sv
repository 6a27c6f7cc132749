// ============================================================================
// bya_voter_prop_chk.sv : proven voter properties as SVA
// ============================================================================

module bya_voter_prop_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    // The checker reads only some fields of the port structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   frame_sync_i,
    input logic                                   apb_psel_i,
    input logic                                   apb_penable_i,
    input logic                                   apb_pwrite_i,
    input logic                  [APB_ADDR_W-1:0] apb_paddr_i,
    input logic                  [APB_DATA_W-1:0] apb_pwdata_i,
    input logic                  [APB_STRB_W-1:0] apb_pstrb_i,
    input bya_voter_result_t     [    GROUPS-1:0] result_o,
    input logic                                   frame_done_o,
    input logic                                   fail_o,
    input logic                  [  CHANNELS-1:0] seq_vote_clear_q,
    input bya_voter_slot_t                        seq_vote_slot_q,
    input bya_voter_commit_t                      vote_reg_commit_q,
    input bya_voter_chan_state_t [  CHANNELS-1:0] vote_reg_state_q,
    input logic                  [  CHANNELS-1:0] pending_clear_q,
    input logic                  [   COUNT_W-1:0] overrun_count_q,
    input logic                  [     IRQ_W-1:0] irq_status_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FRAME_CYCLES = GROUPS + FRAME_EXTRA;
  localparam int unsigned FLIGHT_W = $clog2(FRAME_CYCLES + 1);
  localparam int unsigned LATENCY = COMMIT_LEAD - SLOT_LEAD;

  // ==========================================================================
  // Register writes that take effect
  // ==========================================================================
  logic full_write;
  logic ctrl_write;
  logic period_write;
  logic clear_write;

  assign full_write = apb_psel_i && apb_penable_i && apb_pwrite_i && apb_pstrb_i == '1;
  assign ctrl_write = full_write && apb_paddr_i == REG_CTRL && apb_pwdata_i[31:2] == '0;
  assign period_write = full_write && apb_paddr_i == REG_FRAME_PERIOD
                      && apb_pwdata_i[31:PERIOD_W] == '0
                      && apb_pwdata_i[PERIOD_W-1:0] >= PERIOD_W'(PERIOD_MIN - 1);
  assign clear_write = full_write && apb_paddr_i == REG_CHAN_CLEAR
                     && apb_pwdata_i[APB_DATA_W-1:CHANNELS] == '0;

  // ==========================================================================
  // Reference ticks, frames in flight and pending clears
  // ==========================================================================
  logic                enable_q;
  logic                external_q;
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] timer_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [CHANNELS-1:0] pending_q;
  logic                raised;
  logic                accepted;
  logic                dropped;

  assign raised   = enable_q && (external_q ? frame_sync_i : timer_q >= period_q);
  assign accepted = raised && flight_q == '0;
  assign dropped  = raised && flight_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      external_q <= 1'b0;
      period_q   <= FRAME_PERIOD_RESET;
      timer_q    <= '0;
      flight_q   <= '0;
      pending_q  <= '0;
    end else begin
      if (ctrl_write) begin
        enable_q   <= apb_pwdata_i[CTRL_ENABLE];
        external_q <= apb_pwdata_i[CTRL_TICK_SRC];
      end
      if (period_write) period_q <= apb_pwdata_i[PERIOD_W-1:0];

      if (!enable_q || external_q || timer_q >= period_q) timer_q <= '0;
      else timer_q <= timer_q + 1'b1;

      if (accepted) flight_q <= FLIGHT_W'(1);
      else if (flight_q == FLIGHT_W'(FRAME_CYCLES)) flight_q <= '0;
      else if (flight_q != '0) flight_q <= flight_q + 1'b1;

      pending_q <= (accepted ? '0 : pending_q) | (clear_write ? apb_pwdata_i[CHANNELS-1:0] : '0);
    end
  end

  // ==========================================================================
  // Sorted reference of the vote
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  bya_voter_slot_t             issued;
  bya_voter_result_t           result;
  logic              [DEV_W:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [    1:0] count;
  bya_sample_t                 low;
  bya_sample_t                 middle;
  logic                        agree;

  bya_voter_slot_t             history_q[LATENCY];

  always_ff @(posedge clk_i) begin
    history_q[0] <= seq_vote_slot_q;
    for (int unsigned k = 1; k < LATENCY; k++) history_q[k] <= history_q[k-1];
  end

  assign issued = history_q[LATENCY-1];
  assign result = vote_reg_commit_q.result;

  always_comb begin
    automatic bya_sample_t picked[GROUP_CHANNELS];
    automatic bya_sample_t swap;
    count = '0;
    for (int unsigned c = 0; c < GROUP_CHANNELS; c++) picked[c] = '0;
    for (int unsigned c = 0; c < GROUP_CHANNELS; c++) begin
      if (result.usable[c]) begin
        picked[count] = issued.chan[c].snap.value;
        count = count + 1'b1;
      end
    end
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned c = 0; c + 1 < GROUP_CHANNELS; c++) begin
        if (c + 1 < 32'(count) && picked[c] > picked[c+1]) begin
          swap = picked[c];
          picked[c] = picked[c+1];
          picked[c+1] = swap;
        end
      end
    end
    low    = picked[0];
    middle = picked[1];
    sum    = {{2{low[SAMPLE_W-1]}}, low} + {{2{middle[SAMPLE_W-1]}}, middle};
    agree  = {middle[SAMPLE_W-1], middle} - {low[SAMPLE_W-1], low} <= DEV_W'(issued.cfg.dev_limit);
  end

  logic voted;

  assign voted = vote_reg_commit_q.valid && vote_reg_commit_q.enabled;

  // A reset pulse between two clock edges clears the results without a frame
  // done, so the first cycle after any reset is left out of the result check.
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= 1'b1;
    else fresh_q <= 1'b0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One frame done, exactly FRAME_CYCLES after each accepted tick
  a_frame_done_after_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accepted |=> !frame_done_o [* FRAME_CYCLES - 1] ##1 frame_done_o);

  a_frame_done_only_after_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_done_o |-> flight_q == FLIGHT_W'(FRAME_CYCLES));

  // Every dropped tick is one overrun
  a_overrun_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped |=> overrun_count_q == $past(
      overrun_count_q
  ) + 1'b1 && irq_status_q[IRQ_OVERRUN]);

  a_overrun_only_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dropped |=> overrun_count_q == $past(
      overrun_count_q
  ));

  // Results move only in the frame-done cycle
  a_results_at_frame_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_done_o && !fresh_q |-> $stable(
      result_o
  ) && $stable(
      fail_o
  ));

  // Vote against the sorted reference
  a_vote_median :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   voted && count == 2'd3 |-> result.valid && result.value == middle);

  a_vote_mean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   voted && count == 2'd2 |-> result.valid == agree
                                              && (!agree || result.value == bya_sample_t'(sum[DEV_W-1:1])));

  a_vote_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   voted && count == 2'd1 |-> result.valid == issued.cfg.single_ok
                                              && (!result.valid || result.value == low));

  a_vote_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   voted && count == 2'd0 |-> !result.valid && result.fail);

  // A latched channel is released only by its applied clear
  for (genvar c = 0; c < int'(CHANNELS); c++) begin : g_latch
    a_latch_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     vote_reg_state_q[c].latched
                     |=> vote_reg_state_q[c].latched || seq_vote_clear_q[c]);
  end

  // A pending clear is applied at the next accepted tick and no other
  a_clear_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_clear_q == pending_q);

  a_clear_at_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted |=> seq_vote_clear_q == $past(
      pending_q
  ));

  a_clear_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accepted |=> seq_vote_clear_q == '0);

endmodule

bind bya_voter bya_voter_prop_chk #(
    .GROUPS(GROUPS)
) u_voter_prop_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .frame_sync_i     (frame_sync_i),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .result_o         (result_o),
    .frame_done_o     (frame_done_o),
    .fail_o           (fail_o),
    .seq_vote_clear_q (seq_vote_clear_q),
    .seq_vote_slot_q  (seq_vote_slot_q),
    .vote_reg_commit_q(vote_reg_commit_q),
    .vote_reg_state_q (vote_reg_state_q),
    .pending_clear_q  (u_regs.clear_q),
    .overrun_count_q  (u_regs.overrun_count_q),
    .irq_status_q     (u_regs.irq_status_q)
);
