// ============================================================================
// bya_voter_fv.sv : proof harness for the voter's frame sequencing
// ============================================================================

module bya_voter_fv
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS       = 1,
    parameter  bit          CHECK_FRAME  = 1'b1,
    parameter  bit          CHECK_RESULT = 1'b1,
    parameter  bit          CHECK_LATCH  = 1'b1,
    parameter  bit          CHECK_CLEAR  = 1'b1,
    localparam int unsigned CHANNELS     = GROUP_CHANNELS * GROUPS
) (
    input logic clk_i,

    input bya_voter_sample_t [CHANNELS-1:0] sensor_sample_i,
    input logic                             frame_sync_i,

    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_STRB_W-1:0] apb_pstrb_i,
    input logic [           2:0] apb_pprot_i
);

  localparam int unsigned FRAME_CYCLES = GROUPS + FRAME_EXTRA;
  localparam int unsigned FLIGHT_W = $clog2(FRAME_CYCLES + 1);

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  bya_voter_result_t [    GROUPS-1:0] result_o;
  logic                               frame_done_o;
  logic                               fail_o;
  logic                               irq_o;
  logic              [APB_DATA_W-1:0] apb_prdata_o;
  logic                               apb_pready_o;
  logic                               apb_pslverr_o;

  always_comb assume (!apb_penable_i || apb_psel_i);

  bya_voter #(
      .GROUPS(GROUPS)
  ) u_voter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sensor_sample_i(sensor_sample_i),
      .frame_sync_i   (frame_sync_i),
      .result_o       (result_o),
      .frame_done_o   (frame_done_o),
      .fail_o         (fail_o),
      .irq_o          (irq_o),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o)
  );

  // ==========================================================================
  // Register writes that take effect
  // ==========================================================================
  logic access;
  logic full_write;
  logic read;
  logic ctrl_write;
  logic period_write;
  logic clear_write;
  logic irq_write;

  assign access = apb_psel_i && apb_penable_i;
  assign full_write = access && apb_pwrite_i && apb_pstrb_i == '1;
  assign read = access && !apb_pwrite_i;
  assign ctrl_write = full_write && apb_paddr_i == REG_CTRL && apb_pwdata_i[31:2] == '0;
  assign period_write = full_write && apb_paddr_i == REG_FRAME_PERIOD
                      && apb_pwdata_i[31:PERIOD_W] == '0
                      && apb_pwdata_i[PERIOD_W-1:0] >= PERIOD_W'(PERIOD_MIN - 1);
  assign clear_write = full_write && apb_paddr_i == REG_CHAN_CLEAR
                     && apb_pwdata_i[APB_DATA_W-1:CHANNELS] == '0;
  assign irq_write = full_write && apb_paddr_i == REG_IRQ_STATUS && apb_pwdata_i[31:IRQ_W] == '0;

  // ==========================================================================
  // Reference ticks: control, period timer and frames in flight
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
  // Reference overrun count and interrupt bit
  // ==========================================================================
  logic [COUNT_W-1:0] overrun_q;
  logic               overrun_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q     <= '0;
      overrun_irq_q <= 1'b0;
    end else begin
      if (dropped) overrun_q <= overrun_q + 1'b1;
      if (dropped) overrun_irq_q <= 1'b1;
      else if (irq_write && apb_pwdata_i[IRQ_OVERRUN]) overrun_irq_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Reference pending clears
  // ==========================================================================
  logic [CHANNELS-1:0] pending_q;
  logic [CHANNELS-1:0] written;
  logic [CHANNELS-1:0] applied_q;

  assign written = clear_write ? apb_pwdata_i[CHANNELS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      applied_q <= '0;
    end else begin
      applied_q <= accepted ? pending_q : '0;
      pending_q <= (accepted ? '0 : pending_q) | written;
    end
  end

  // ==========================================================================
  // Previous outputs
  // ==========================================================================
  bya_voter_result_t [  GROUPS-1:0] result_q;
  logic                             fail_q;
  logic              [CHANNELS-1:0] latched_q;
  logic              [CHANNELS-1:0] latched;
  logic                             past_q;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++)
    latched[c] = u_voter.u_vote.vote_reg_state_q_o[c].latched;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q <= 1'b0;
    end else begin
      past_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q  <= result_o;
    fail_q    <= fail_o;
    latched_q <= latched;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_ni && (CHECK_FRAME || CHECK_LATCH || CHECK_CLEAR)) begin
      // the unit's control, timer, frame step and pending clears follow the
      // reference, which makes the proofs inductive
      assert (u_voter.u_regs.ctrl_q.enable == enable_q);
      assert (u_voter.u_regs.ctrl_q.tick_external == external_q);
      assert (u_voter.u_regs.ctrl_q.frame_period == period_q);
      assert (u_voter.u_frame_seq.timer_q == timer_q);
      assert (u_voter.u_frame_seq.step_q == flight_q);
      assert (u_voter.u_frame_seq.in_flight_q == (flight_q != '0));
      assert (u_voter.u_regs.clear_q == pending_q);
      assert (u_voter.seq_vote_clear_q == applied_q);
    end

    if (rst_ni && CHECK_FRAME) begin
      assert (u_voter.u_regs.overrun_count_q == overrun_q);
      assert (u_voter.u_regs.irq_status_q[IRQ_OVERRUN] == overrun_irq_q);

      // one frame done, exactly FRAME_CYCLES after each accepted tick
      assert (frame_done_o == (flight_q == FLIGHT_W'(FRAME_CYCLES)));
      if (read && apb_paddr_i == REG_OVERRUN_COUNT) assert (apb_prdata_o == overrun_q);
      if (read && apb_paddr_i == REG_IRQ_STATUS)
        assert (apb_prdata_o[IRQ_OVERRUN] == overrun_irq_q);
    end

    if (rst_ni && past_q && CHECK_RESULT) begin
      // results move only in the frame-done cycle
      assert (result_o == result_q || frame_done_o);
      assert (fail_o == fail_q || frame_done_o);
    end

    if (rst_ni && past_q && CHECK_LATCH) begin
      // a latched channel is released only by its applied clear
      assert ((latched_q & ~latched & ~applied_q) == '0);
    end

    if (rst_ni && CHECK_CLEAR) begin
      // the pending set reads back, and is applied once at the next tick
      if (read && apb_paddr_i == REG_CHAN_CLEAR) assert (apb_prdata_o == APB_DATA_W'(pending_q));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_ni) begin
      cover (frame_done_o && overrun_q != '0);
      cover (frame_done_o && result_o[0].valid);
      cover (past_q && (latched_q & ~latched) != '0);
    end
  end

endmodule
