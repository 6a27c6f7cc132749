// ============================================================================
// bya_voter_cover.sv : test plan cover points of the sensor voter
// ============================================================================

`timescale 1ns / 1ps

// Bound into the voter. The result and APB points are taken at the ports,
// the others at unit boundaries and a few decode flags of the register unit.
// Each count is printed as a COVER line at the end of the run.
module bya_voter_cover
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    // Ports
    input bya_voter_result_t     [  GROUPS-1:0]                   result_i,
    input logic                                                   frame_done_i,
    input logic                                                   psel_i,
    input logic                                                   penable_i,
    input logic                                                   pwrite_i,
    input logic                  [APB_STRB_W-1:0]                 pstrb_i,
    input logic                                                   pslverr_i,
    // Unit boundaries
    input logic                                                   tick_i,
    input logic                                                   tick_external_i,
    input logic                                                   overrun_i,
    input bya_voter_slot_t                                        slot_i,
    input logic                  [CHANNELS-1:0]                   clear_i,
    input logic                                                   drift_valid_i,
    input logic                  [GROUP_CHANNELS-1:0]             drift_update_i,
    input logic                  [   SHIFT_W-1:0]                 drift_shift_i,
    input bya_voter_commit_t                                      commit_i,
    input bya_voter_chan_state_t [CHANNELS-1:0]                   chan_state_i,
    // Register unit
    input logic                                                   mapped_i,
    input logic                                                   writable_i,
    input logic                                                   legal_i,
    input logic                  [     IRQ_W-1:0]                 irq_set_i,
    input logic                  [     IRQ_W-1:0]                 irq_clear_i,
    input logic                  [CHANNELS-1:0]                   status_write_i,
    input logic                  [CSTAT_STICKY_W-1:0]             status_wdata_i,
    input logic                  [CHANNELS-1:0][CSTAT_STICKY_W-1:0] sticky_set_i
);

  localparam int unsigned CH = GROUP_CHANNELS;

  // ==========================================================================
  // Point table
  // ==========================================================================
  int unsigned hits[string];
  string       points[$];

  function automatic void hit(string name);
    hits[name] = hits.exists(name) ? hits[name] + 1 : 1;
  endfunction

  initial begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      for (int n = 0; n <= int'(CH); n++) points.push_back($sformatf("usable_g%0d_%0d", g, n));
    end
    points.push_back("fail_no_usable");
    points.push_back("fail_single");
    points.push_back("fail_disagree");
    points.push_back("single_degraded");
    points.push_back("latch_persist");
    points.push_back("latch_drift");
    points.push_back("latch_both");
    points.push_back("latch_two_channels");
    points.push_back("persist_1");
    points.push_back("persist_15");
    points.push_back("drift_shift_0");
    points.push_back("drift_shift_15");
    points.push_back("apb_error_unmapped");
    points.push_back("apb_error_read_only");
    points.push_back("apb_error_strobe");
    points.push_back("apb_error_value");
    points.push_back("overrun");
    points.push_back("tick_internal");
    points.push_back("tick_external");
    points.push_back("clear_applied");
    points.push_back("clear_latched");
    points.push_back("w1c_irq_meets_set");
    points.push_back("w1c_status_meets_set");
  end

  // Every point is printed, also at zero, and a hit outside the table too
  final begin
    foreach (points[p]) begin
      $display("COVER %s %0d", points[p], hits.exists(points[p]) ? hits[points[p]] : 0);
      hits.delete(points[p]);
    end
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  end

  // ==========================================================================
  // Results at frame done
  // ==========================================================================
  // A disabled group shows no usable channel, so only enabled groups count.
  logic [GROUPS-1:0] group_enabled_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) group_enabled_q <= '0;
    else if (commit_i.valid && commit_i.group < GROUPS) begin
      group_enabled_q[commit_i.group] <= commit_i.enabled;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && frame_done_i) begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (group_enabled_q[g]) begin
          hit($sformatf("usable_g%0d_%0d", g, $countones(result_i[g].usable)));
          if (result_i[g].fail) begin
            case ($countones(result_i[g].usable))
              0:       hit("fail_no_usable");
              1:       hit("fail_single");
              2:       hit("fail_disagree");
              default: hit("fail_three_usable");
            endcase
          end else if (result_i[g].degraded) begin
            hit("single_degraded");
          end
        end
      end
    end
  end

  // ==========================================================================
  // Latch-outs
  // ==========================================================================
  // PERSIST is shadowed per group at its slot, and the group's commit follows
  // before the next slot of the same group.
  logic [GROUPS-1:0][PERSIST_W-1:0] persist_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) persist_q <= '0;
    else if (slot_i.valid && slot_i.group < GROUPS) persist_q[slot_i.group] <= slot_i.cfg.persist;
  end

  always @(posedge clk_i) begin
    int unsigned latches;
    if (rst_ni && commit_i.valid && commit_i.enabled) begin
      latches = 0;
      for (int c = 0; c < int'(CH); c++) begin
        if (commit_i.chan[c].latch_persist || commit_i.chan[c].latch_drift) latches++;
        if (commit_i.chan[c].latch_persist) begin
          hit("latch_persist");
          if (persist_q[commit_i.group] == 1) hit("persist_1");
          if (persist_q[commit_i.group] == 15) hit("persist_15");
        end
        if (commit_i.chan[c].latch_drift) hit("latch_drift");
        if (commit_i.chan[c].latch_persist && commit_i.chan[c].latch_drift) hit("latch_both");
      end
      if (latches >= 2) hit("latch_two_channels");
    end
  end

  // ==========================================================================
  // Drift, ticks and clears
  // ==========================================================================
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (drift_valid_i && drift_update_i != '0) begin
        if (drift_shift_i == 0) hit("drift_shift_0");
        if (drift_shift_i == 15) hit("drift_shift_15");
      end
      if (tick_i) hit(tick_external_i ? "tick_external" : "tick_internal");
      if (overrun_i) hit("overrun");
      if (clear_i != '0) hit("clear_applied");
      for (int k = 0; k < int'(CHANNELS); k++) begin
        if (clear_i[k] && chan_state_i[k].latched) hit("clear_latched");
      end
    end
  end

  // ==========================================================================
  // APB errors and W1C
  // ==========================================================================
  // An error is counted by its cause only when it has no other cause.
  always @(posedge clk_i) begin
    if (rst_ni && psel_i && penable_i) begin
      if (pslverr_i) begin
        if (!mapped_i) hit("apb_error_unmapped");
        else if (pwrite_i && !writable_i) hit("apb_error_read_only");
        else if (pwrite_i && legal_i && pstrb_i != '1) hit("apb_error_strobe");
        else if (pwrite_i && !legal_i && pstrb_i == '1) hit("apb_error_value");
      end
      if ((irq_clear_i & irq_set_i) != '0) hit("w1c_irq_meets_set");
      for (int k = 0; k < int'(CHANNELS); k++) begin
        if (status_write_i[k] && (status_wdata_i & sticky_set_i[k]) != '0) hit("w1c_status_meets_set");
      end
    end
  end

endmodule

bind bya_voter bya_voter_cover #(
    .GROUPS(GROUPS)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .result_i       (result_o),
    .frame_done_i   (frame_done_o),
    .psel_i         (apb_psel_i),
    .penable_i      (apb_penable_i),
    .pwrite_i       (apb_pwrite_i),
    .pstrb_i        (apb_pstrb_i),
    .pslverr_i      (apb_pslverr_o),
    .tick_i         (seq_reg_tick_d),
    .tick_external_i(reg_seq_tick_external_q),
    .overrun_i      (seq_reg_overrun_d),
    .slot_i         (seq_vote_slot_q),
    .clear_i        (seq_vote_clear_q),
    .drift_valid_i  (vote_drift_valid_q),
    .drift_update_i (vote_drift_update_q),
    .drift_shift_i  (vote_drift_shift_q),
    .commit_i       (vote_reg_commit_q),
    .chan_state_i   (u_vote.state_q),
    .mapped_i       (u_regs.mapped),
    .writable_i     (u_regs.writable),
    .legal_i        (u_regs.legal),
    .irq_set_i      (u_regs.irq_set),
    .irq_clear_i    (u_regs.irq_clear),
    .status_write_i (u_regs.chan_status_write),
    .status_wdata_i (u_regs.wdata[CSTAT_STICKY_W-1:0]),
    .sticky_set_i   (u_regs.sticky_set)
);
