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
  // Property checker
  // ==========================================================================
  // The vote properties are left off, because they run in simulation only and
  // the vote value is proven on its own unit. The clear properties are kept in
  // the frame and latch proofs, which need them as invariants.
  bya_voter_prop_chk #(
      .GROUPS      (GROUPS),
      .CHECK_FRAME (CHECK_FRAME),
      .CHECK_RESULT(CHECK_RESULT),
      .CHECK_LATCH (CHECK_LATCH),
      .CHECK_CLEAR (CHECK_FRAME || CHECK_LATCH || CHECK_CLEAR),
      .CHECK_VOTE  (1'b0)
  ) u_prop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frame_sync_i     (frame_sync_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_prdata_o     (apb_prdata_o),
      .result_o         (result_o),
      .frame_done_o     (frame_done_o),
      .fail_o           (fail_o),
      .seq_vote_clear_q (u_voter.seq_vote_clear_q),
      .seq_vote_slot_q  (u_voter.seq_vote_slot_q),
      .vote_reg_commit_q(u_voter.vote_reg_commit_q),
      .vote_reg_state_q (u_voter.vote_reg_state_q),
      .pending_clear_q  (u_voter.u_regs.clear_q),
      .overrun_count_q  (u_voter.u_regs.overrun_count_q),
      .irq_status_q     (u_voter.u_regs.irq_status_q)
  );

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The unit's control, timer and frame step follow the reference ticks of
  // the property checker, which makes the proofs inductive
  always_comb begin
    if (rst_ni && (CHECK_FRAME || CHECK_LATCH || CHECK_CLEAR)) begin
      assert (u_voter.u_regs.ctrl_q.enable == u_prop.enable_q);
      assert (u_voter.u_regs.ctrl_q.tick_external == u_prop.external_q);
      assert (u_voter.u_regs.ctrl_q.frame_period == u_prop.period_q);
      assert (u_voter.u_frame_seq.timer_q == u_prop.timer_q);
      assert (u_voter.u_frame_seq.step_q == u_prop.flight_q);
      assert (u_voter.u_frame_seq.in_flight_q == (u_prop.flight_q != '0));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (rst_ni) begin
      cover (frame_done_o && u_prop.overrun_q != '0);
      cover (frame_done_o && result_o[0].valid);
      cover (!u_prop.fresh_q && (u_prop.latched_q & ~u_prop.latched) != '0);
    end
  end

endmodule
