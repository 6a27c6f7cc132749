// ============================================================================
// bya_voter_regs_chk.sv : assertions of the voter register block
// ============================================================================

module bya_voter_regs_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      apb_psel_i,
    input logic                                                      apb_penable_i,
    input logic                                                      apb_pwrite_i,
    input logic              [   APB_ADDR_W-1:0]                     apb_paddr_i,
    input logic              [   APB_STRB_W-1:0]                     apb_pstrb_i,
    input logic              [   APB_DATA_W-1:0]                     apb_prdata_o,
    input logic                                                      apb_pready_o,
    input logic                                                      apb_pslverr_o,
    input logic                                                      seq_reg_tick_d_i,
    input logic                                                      seq_reg_overrun_d_i,
    input logic                                                      seq_reg_busy_q_i,
    input bya_voter_commit_t                                         vote_reg_commit_q_i,
    input logic              [   PRESCALE_W-1:0]                     reg_cap_prescale_q_o,
    input logic                                                      reg_seq_enable_q_o,
    input logic                                                      reg_seq_tick_external_q_o,
    input logic              [     PERIOD_W-1:0]                     reg_seq_frame_period_q_o,
    input bya_voter_gcfg_t   [       GROUPS-1:0]                     reg_seq_gcfg_q_o,
    input logic              [     CHANNELS-1:0]                     reg_seq_chan_enable_q_o,
    input logic              [       GROUPS-1:0]                     reg_seq_group_enable_q_o,
    input logic              [     CHANNELS-1:0]                     reg_seq_clear_q_o,
    input bya_voter_result_t [       GROUPS-1:0]                     result_o,
    input logic                                                      frame_done_o,
    input logic                                                      fail_o,
    input logic                                                      irq_o,
    input logic                                                      clear_write,
    input logic                                                      fault_clear,
    input logic                                                      latch_any,
    input logic                                                      fault_valid_q,
    input logic              [CHANNEL_IDX_W-1:0]                     fault_channel_q,
    input logic              [      COUNT_W-1:0]                     fault_frame_q,
    input logic              [      COUNT_W-1:0]                     frame_count_q,
    input logic              [      COUNT_W-1:0]                     overrun_count_q,
    input logic              [        IRQ_W-1:0]                     irq_status_q,
    input logic              [        IRQ_W-1:0]                     irq_enable_q,
    input logic              [        IRQ_W-1:0]                     irq_set,
    input logic              [     CHANNELS-1:0][CSTAT_STICKY_W-1:0] sticky_q,
    input logic              [     CHANNELS-1:0][CSTAT_STICKY_W-1:0] sticky_set
);

  logic              access;
  logic              read;
  bya_voter_commit_t commit;

  assign access = apb_psel_i & apb_penable_i;
  assign read   = access & ~apb_pwrite_i;
  assign commit = vote_reg_commit_q_i;

  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // The sampled reset keeps the edge that releases reset out, where the
  // disable condition already sees the new reset level
  a_ready_out_of_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |-> apb_pready_o);

  // Left without a reset disable, so that it checks the cycles in reset
  a_not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_pready_o);

  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |-> access);

  a_read_data_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !read || apb_pslverr_o |-> apb_prdata_o == '0);

  a_unaligned_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_paddr_i[1:0] != 2'b00 |-> apb_pslverr_o);

  // Block registers end at IRQ_ENABLE, and pages 3, 6 and 7 hold no register
  a_unmapped_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && (apb_paddr_i[11:8] == 4'h3 || apb_paddr_i[11:8] >= 4'h6 ||
      (apb_paddr_i[11:8] == 4'h0 && apb_paddr_i[7:0] > REG_IRQ_ENABLE[7:0])) |-> apb_pslverr_o);

  a_partial_write_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pwrite_i && apb_pstrb_i != '1 |-> apb_pslverr_o);

  a_error_keeps_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |=> $stable(
      reg_seq_gcfg_q_o
  ) && $stable(
      reg_seq_chan_enable_q_o
  ) && $stable(
      reg_seq_group_enable_q_o
  ) && $stable(
      reg_seq_enable_q_o
  ) && $stable(
      reg_seq_tick_external_q_o
  ) && $stable(
      reg_seq_frame_period_q_o
  ) && $stable(
      reg_cap_prescale_q_o
  ) && $stable(
      irq_enable_q
  ));

  // ==========================================================================
  // Commits
  // ==========================================================================
  a_commit_first_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && commit.valid && !$past(
      commit.valid
  ) |-> commit.group == '0);

  a_commit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && !commit.last |=> commit.valid && commit.group == $past(
      commit.group
  ) + 1'b1);

  a_commit_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid |-> commit.last == (32'(commit.group) == GROUPS - 1));

  // Commits come only inside the frame, and frame done is its last cycle
  a_commit_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit.valid |-> seq_reg_busy_q_i);

  a_frame_done_ends_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_done_o |-> seq_reg_busy_q_i ##1 !seq_reg_busy_q_i);

  a_commit_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit.valid && !commit.enabled |-> commit.result == '0 && commit.chan == '0);

  // ==========================================================================
  // Results
  // ==========================================================================
  a_frame_done_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> frame_done_o == $past(
      commit.valid && commit.last
  ));

  a_frame_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_done_o |=> !frame_done_o);

  a_results_only_at_frame_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !frame_done_o |-> $stable(
      result_o
  ) && $stable(
      fail_o
  ));

  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_result
    a_invalid_result_holds_value :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      frame_done_o && !result_o[g].valid |-> result_o[g].value == $past(
        result_o[g].value
    ));
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  a_frame_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> frame_count_q == $past(
      frame_count_q
  ) + COUNT_W'(frame_done_o));

  a_overrun_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> overrun_count_q == $past(
      overrun_count_q
  ) + COUNT_W'($past(
      seq_reg_overrun_d_i
  )));

  // ==========================================================================
  // Pending clears
  // ==========================================================================
  a_clears_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_reg_tick_d_i && !clear_write |=> reg_seq_clear_q_o == '0);

  a_clears_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seq_reg_tick_d_i |=> (reg_seq_clear_q_o & $past(
      reg_seq_clear_q_o
  )) == $past(
      reg_seq_clear_q_o
  ));

  // ==========================================================================
  // Sticky bits, interrupts and fault record
  // ==========================================================================
  for (genvar c = 0; c < int'(CHANNELS); c++) begin : g_sticky
    a_sticky_set_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sticky_set[c] != '0 |=> (sticky_q[c] & $past(
        sticky_set[c]
    )) == $past(
        sticky_set[c]
    ));
  end

  a_irq_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_set != '0 |=> (irq_status_q & $past(
      irq_set
  )) == $past(
      irq_set
  ));

  a_irq_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));

  a_fault_first_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_valid_q && !fault_clear |=> fault_valid_q && $stable(
      fault_channel_q
  ) && $stable(
      fault_frame_q
  ));

  a_fault_latch_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch_any |=> fault_valid_q);

  a_fault_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_clear && !latch_any |=> !fault_valid_q);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_fault_clear_with_latch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_clear && latch_any);

  c_clear_write_at_tick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_write && seq_reg_tick_d_i);

  c_irq_clear_with_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set != '0 && irq_status_q != '0);

  c_error_access :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o);

endmodule

bind bya_voter_regs bya_voter_regs_chk #(
    .GROUPS(GROUPS)
) u_regs_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .apb_psel_i               (apb_psel_i),
    .apb_penable_i            (apb_penable_i),
    .apb_pwrite_i             (apb_pwrite_i),
    .apb_paddr_i              (apb_paddr_i),
    .apb_pstrb_i              (apb_pstrb_i),
    .apb_prdata_o             (apb_prdata_o),
    .apb_pready_o             (apb_pready_o),
    .apb_pslverr_o            (apb_pslverr_o),
    .seq_reg_tick_d_i         (seq_reg_tick_d_i),
    .seq_reg_overrun_d_i      (seq_reg_overrun_d_i),
    .seq_reg_busy_q_i         (seq_reg_busy_q_i),
    .vote_reg_commit_q_i      (vote_reg_commit_q_i),
    .reg_cap_prescale_q_o     (reg_cap_prescale_q_o),
    .reg_seq_enable_q_o       (reg_seq_enable_q_o),
    .reg_seq_tick_external_q_o(reg_seq_tick_external_q_o),
    .reg_seq_frame_period_q_o (reg_seq_frame_period_q_o),
    .reg_seq_gcfg_q_o         (reg_seq_gcfg_q_o),
    .reg_seq_chan_enable_q_o  (reg_seq_chan_enable_q_o),
    .reg_seq_group_enable_q_o (reg_seq_group_enable_q_o),
    .reg_seq_clear_q_o        (reg_seq_clear_q_o),
    .result_o                 (result_o),
    .frame_done_o             (frame_done_o),
    .fail_o                   (fail_o),
    .irq_o                    (irq_o),
    .clear_write              (clear_write),
    .fault_clear              (fault_clear),
    .latch_any                (latch_any),
    .fault_valid_q            (fault_valid_q),
    .fault_channel_q          (fault_channel_q),
    .fault_frame_q            (fault_frame_q),
    .frame_count_q            (frame_count_q),
    .overrun_count_q          (overrun_count_q),
    .irq_status_q             (irq_status_q),
    .irq_enable_q             (irq_enable_q),
    .irq_set                  (irq_set),
    .sticky_q                 (sticky_q),
    .sticky_set               (sticky_set)
);
