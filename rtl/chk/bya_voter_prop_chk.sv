// ============================================================================
// bya_voter_prop_chk.sv : voter properties for the proofs and simulation
// ============================================================================

module bya_voter_prop_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS       = GROUPS_DEFAULT,
    parameter  bit          CHECK_FRAME  = 1'b1,
    parameter  bit          CHECK_RESULT = 1'b1,
    parameter  bit          CHECK_LATCH  = 1'b1,
    parameter  bit          CHECK_CLEAR  = 1'b1,
    parameter  bit          CHECK_VOTE   = 1'b1,
    localparam int unsigned CHANNELS     = GROUP_CHANNELS * GROUPS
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
    input logic                  [APB_DATA_W-1:0] apb_prdata_o,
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
  // Register accesses that take effect
  // ==========================================================================
  logic access;
  logic read;
  logic full_write;
  logic ctrl_write;
  logic period_write;
  logic clear_write;
  logic irq_write;

  assign access = apb_psel_i && apb_penable_i;
  assign read = access && !apb_pwrite_i;
  assign full_write = access && apb_pwrite_i && apb_pstrb_i == '1;
  assign ctrl_write = full_write && apb_paddr_i == REG_CTRL && apb_pwdata_i[31:2] == '0;
  assign period_write = full_write && apb_paddr_i == REG_FRAME_PERIOD
                      && apb_pwdata_i[31:PERIOD_W] == '0
                      && apb_pwdata_i[PERIOD_W-1:0] >= PERIOD_W'(PERIOD_MIN - 1);
  assign clear_write = full_write && apb_paddr_i == REG_CHAN_CLEAR
                     && apb_pwdata_i[APB_DATA_W-1:CHANNELS] == '0;
  assign irq_write = full_write && apb_paddr_i == REG_IRQ_STATUS && apb_pwdata_i[31:IRQ_W] == '0;

  // ==========================================================================
  // Reference ticks and frames in flight
  // ==========================================================================
  logic                enable_q;
  logic                external_q;
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] timer_q;
  logic [FLIGHT_W-1:0] flight_q;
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
    end
  end

  // ==========================================================================
  // Reference overrun count, interrupt bit and clears
  // ==========================================================================
  logic [ COUNT_W-1:0] overrun_q;
  logic                overrun_irq_q;
  logic [CHANNELS-1:0] pending_q;
  logic [CHANNELS-1:0] applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q     <= '0;
      overrun_irq_q <= 1'b0;
      pending_q     <= '0;
      applied_q     <= '0;
    end else begin
      if (dropped) overrun_q <= overrun_q + 1'b1;
      if (dropped) overrun_irq_q <= 1'b1;
      else if (irq_write && apb_pwdata_i[IRQ_OVERRUN]) overrun_irq_q <= 1'b0;

      applied_q <= accepted ? pending_q : '0;
      pending_q <= (accepted ? '0 : pending_q) | (clear_write ? apb_pwdata_i[CHANNELS-1:0] : '0);
    end
  end

  // ==========================================================================
  // Previous outputs
  // ==========================================================================
  bya_voter_result_t [  GROUPS-1:0] result_q;
  logic                             fail_q;
  logic              [CHANNELS-1:0] latched_q;
  logic              [CHANNELS-1:0] latched;
  logic                             fresh_q;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) latched[c] = vote_reg_state_q[c].latched;
  end

  always_ff @(posedge clk_i) begin
    result_q  <= result_o;
    fail_q    <= fail_o;
    latched_q <= latched;
  end

  // A reset pulse between two clock edges clears the results without a frame
  // done, so the first cycle after any reset is left out of the output checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= 1'b1;
    else fresh_q <= 1'b0;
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
  logic                        voted;

  bya_voter_slot_t             history_q[LATENCY];

  always_ff @(posedge clk_i) begin
    history_q[0] <= seq_vote_slot_q;
    for (int unsigned k = 1; k < LATENCY; k++) history_q[k] <= history_q[k-1];
  end

  assign issued = history_q[LATENCY-1];
  assign result = vote_reg_commit_q.result;
  assign voted  = vote_reg_commit_q.valid && vote_reg_commit_q.enabled;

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

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Each is one expression, so that the proof harness can prove them too
  if (CHECK_FRAME) begin : g_frame
    // one frame done, exactly FRAME_CYCLES after each accepted tick
    a_frame_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     frame_done_o == (flight_q == FLIGHT_W'(FRAME_CYCLES)));

    // every dropped tick is one overrun
    a_overrun_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     overrun_count_q == overrun_q && irq_status_q[IRQ_OVERRUN] == overrun_irq_q);

    a_overrun_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (!read || apb_paddr_i != REG_OVERRUN_COUNT || apb_prdata_o == overrun_q)
                     && (!read || apb_paddr_i != REG_IRQ_STATUS
                         || apb_prdata_o[IRQ_OVERRUN] == overrun_irq_q));
  end

  if (CHECK_RESULT) begin : g_result
    // results move only in the frame-done cycle
    a_results_at_frame_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fresh_q || frame_done_o || (result_o == result_q && fail_o == fail_q));
  end

  if (CHECK_LATCH) begin : g_latch
    // a latched channel is released only by its applied clear
    a_latch_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fresh_q || (latched_q & ~latched & ~seq_vote_clear_q) == '0);
  end

  if (CHECK_CLEAR) begin : g_clear
    // a pending clear reads back and is applied once, at the next accepted tick
    a_clear_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_clear_q == pending_q);

    a_clear_applied :
    assert property (@(posedge clk_i) disable iff (!rst_ni) seq_vote_clear_q == applied_q);

    a_clear_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !read || apb_paddr_i != REG_CHAN_CLEAR
                     || apb_prdata_o == APB_DATA_W'(pending_q));
  end

  if (CHECK_VOTE) begin : g_vote
    // vote against the sorted reference
    a_vote_median :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !voted || count != 2'd3 || (result.valid && result.value == middle));

    a_vote_mean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !voted || count != 2'd2
                     || (result.valid == agree
                         && (!agree || result.value == bya_sample_t'(sum[DEV_W-1:1]))));

    a_vote_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !voted || count != 2'd1
                     || (result.valid == issued.cfg.single_ok && (!result.valid || result.value == low)));

    a_vote_none :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !voted || count != 2'd0 || (!result.valid && result.fail));
  end

endmodule
