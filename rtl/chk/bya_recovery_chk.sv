// ============================================================================
// bya_recovery_chk.sv : assertions of the recovery manager
// ============================================================================

// Lint without assertions sees the inputs as unread, and the checker reads only some fields
// verilator lint_off UNUSEDSIGNAL
// Assertions sample the reset as a plain signal in disable iff
// verilator lint_off SYNCASYNCNET
module bya_recovery_chk
  import bya_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              apb_psel_i,
    input logic                              apb_penable_i,
    input logic                              apb_pwrite_i,
    input logic             [APB_ADDR_W-1:0] apb_paddr_i,
    input logic             [    DATA_W-1:0] apb_pwdata_i,
    input logic             [    STRB_W-1:0] apb_pstrb_i,
    input logic             [    DATA_W-1:0] apb_prdata_o,
    input logic                              apb_pready_o,
    input logic                              apb_pslverr_o,
    input logic                              pri_rcv_halt_q_i,
    input bya_fault_t                        sig_rcv_fault_q_i,
    input bya_fault_t                        sync_rcv_fault_q_i,
    input bya_fault_t                        mem_rcv_fault_q_i,
    input logic                              log_rcv_diff_q_i,
    input bya_epoch_event_t                  sig_rcv_confirm_q_i,
    input logic                              sync_rcv_apply_load_d_i,
    input logic                              ckpt_rcv_restore_done_q_i,
    input logic                              ckpt_rcv_ecc_fatal_q_i,
    input logic                              ckpt_rcv_inject_done_q_i,
    input bya_rollback_t                     rcv_all_ctl_q_o,
    input logic                              rcv_sync_apply_req_q_o,
    input bya_ecc_inject_t                   rcv_ckpt_inject_q_o,
    input logic                              rcv_safe_state_q_o,
    input bya_cfg_t                          shadow_q,
    input bya_cfg_t                          active_q,
    input logic                              rollback,
    input logic                              over_budget,
    input logic                              in_recovery,
    input logic                              overdue,
    input logic             [    DATA_W-1:0] replay_diffs_q,
    input logic                              replay_diff_seen_q
);

  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h034;
  localparam int unsigned CTRL_CLR_COUNTERS = 2;
  localparam int unsigned CTRL_W = 4;

  logic          past_valid_q;
  logic          access;
  logic          fault_any;
  bya_rollback_t ctl;

  // Writes that complete without error, taken from the ports alone, so that the design's own
  // decode of its selects in the setup phase is checked against them
  logic          write_done;
  logic          inject_write;
  logic          clr_counters;

  assign access = apb_psel_i & apb_penable_i & apb_pready_o;
  assign write_done = access & apb_pwrite_i & ~apb_pslverr_o;
  assign inject_write = write_done && apb_paddr_i == REG_ECC_INJECT;
  assign clr_counters = write_done && apb_paddr_i == REG_CTRL && apb_pwdata_i[CTRL_CLR_COUNTERS];
  assign fault_any = sig_rcv_fault_q_i.valid | sync_rcv_fault_q_i.valid | mem_rcv_fault_q_i.valid;
  assign ctl = rcv_all_ctl_q_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  function automatic logic cfg_ok(bya_cfg_t cfg);
    return cfg.delay >= DELAY_W'(DELAY_MIN) && cfg.delay <= DELAY_W'(DELAY_MAX) &&
        cfg.interval >= ICOUNT_W'(INTERVAL_MIN) && cfg.interval <= ICOUNT_W'(INTERVAL_MAX) &&
        cfg.watchdog >= WDOG_W'(WATCHDOG_MIN) && cfg.retry_window != '0 &&
        (cfg.dev_base & ~cfg.dev_mask) == '0 && (cfg.act_base & ~cfg.act_mask) == '0 &&
        ~|(cfg.dev_mask[ADDR_W-2:0] & ~cfg.dev_mask[ADDR_W-1:1]) &&
        ~|(cfg.act_mask[ADDR_W-2:0] & ~cfg.act_mask[ADDR_W-1:1]) &&
        ~|(cfg.spec_mask[ADDR_W-2:0] & ~cfg.spec_mask[ADDR_W-1:1]) &&
        cfg.spec_mask[1:0] == '0 && cfg.spec_base[1:0] == '0 &&
        (cfg.spec_base & ~cfg.spec_mask) == '0;
  endfunction

  // ==========================================================================
  // APB target
  // ==========================================================================
  // The register is chosen in the setup phase, so a requester that skips the setup phase or
  // changes the transfer before its access phase is reported here, not as a register fault
  a_requester_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && access |-> $past(
      apb_psel_i && !(apb_penable_i && apb_pready_o)
  ));

  a_requester_holds_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && access |-> $stable(
      apb_pwrite_i
  ) && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwdata_i
  ) && $stable(
      apb_pstrb_i
  ));

  a_pready_low_in_first_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !past_valid_q |-> !apb_pready_o);

  a_pready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> apb_pready_o);

  a_prdata_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(access && !apb_pwrite_i) |-> apb_prdata_o == '0);

  a_pslverr_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |-> access);

  a_ctrl_upper_bits_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pwrite_i && apb_paddr_i == REG_CTRL && apb_pwdata_i[DATA_W-1:CTRL_W] != '0 |->
      apb_pslverr_o);

  a_shadow_only_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_done |=> $stable(shadow_q));

  a_shadow_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_ok(shadow_q));

  a_active_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_ok(active_q));

  a_active_changes_at_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sync_rcv_apply_load_d_i |=> $stable(
      active_q
  ));

  a_apply_request_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_rcv_apply_load_d_i |=> !rcv_sync_apply_req_q_o);

  a_inject_self_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ckpt_rcv_inject_done_q_i && !inject_write |=> !rcv_ckpt_inject_q_o.armed);

  // ==========================================================================
  // Rollback sequence
  // ==========================================================================
  a_flush_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl.flush |=> !ctl.flush);

  a_flush_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl.flush |-> ctl.halt_both && $past(
      ctl.halt_both
  ) && $past(
      pri_rcv_halt_q_i
  ));

  a_restore_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl.restore_start |-> $past(ctl.flush));

  a_release_after_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl.release_cores |-> $past(
      ckpt_rcv_restore_done_q_i
  ) && ctl.preload && !ctl.halt_both);

  a_release_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl.release_cores |=> !ctl.release_cores && ctl.recovery);

  a_halt_holds_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl.halt_both |-> ctl.hold_confirm);

  a_rollback_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rollback |-> !over_budget);

  a_rollback_starts_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rollback |=> ctl.halt_both && ctl.hold_confirm && ctl.recovery);

  // Every fault event, whatever its source, blocks the confirm of its own cycle
  a_no_confirm_at_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_any || ckpt_rcv_ecc_fatal_q_i || overdue |-> !sig_rcv_confirm_q_i.valid);

  // ==========================================================================
  // Escalation
  // ==========================================================================
  a_safe_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rcv_safe_state_q_o |=> rcv_safe_state_q_o);

  a_safe_halts_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rcv_safe_state_q_o |-> ctl.halt_both && ctl.hold_confirm && !ctl.recovery);

  a_safe_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rcv_safe_state_q_o == ctl.safe_state);

  a_safe_has_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      rcv_safe_state_q_o
  ) |-> $past(
      fault_any || ckpt_rcv_ecc_fatal_q_i || overdue
  ));

  a_replay_diff_no_escalation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_rcv_diff_q_i && !fault_any && !ckpt_rcv_ecc_fatal_q_i && !overdue &&
    !rcv_safe_state_q_o |=> !rcv_safe_state_q_o);

  // ==========================================================================
  // Replay differences
  // ==========================================================================
  a_replay_diffs_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_rcv_diff_q_i && !clr_counters |=> replay_diffs_q == $past(
      replay_diffs_q
  ) + 1'b1);

  a_replay_diffs_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !log_rcv_diff_q_i && !clr_counters |=> $stable(
      replay_diffs_q
  ));

  a_replay_diffs_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_counters |=> replay_diffs_q == DATA_W'($past(
      log_rcv_diff_q_i
  )));

  a_replay_diff_status_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_rcv_diff_q_i |=> replay_diff_seen_q);

  a_replay_diff_status_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_counters && !log_rcv_diff_q_i |=> !replay_diff_seen_q);

  a_ecc_fatal_escalates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ckpt_rcv_ecc_fatal_q_i |=> rcv_safe_state_q_o);

  a_recovery_fault_escalates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_any && in_recovery |=> rcv_safe_state_q_o);

  a_budget_escalates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_any && !ctl.recovery && !ctl.safe_state && over_budget |=> rcv_safe_state_q_o);

endmodule

bind bya_recovery bya_recovery_chk u_recovery_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .apb_psel_i               (apb_psel_i),
    .apb_penable_i            (apb_penable_i),
    .apb_pwrite_i             (apb_pwrite_i),
    .apb_paddr_i              (apb_paddr_i),
    .apb_pwdata_i             (apb_pwdata_i),
    .apb_pstrb_i              (apb_pstrb_i),
    .apb_prdata_o             (apb_prdata_o),
    .apb_pready_o             (apb_pready_o),
    .apb_pslverr_o            (apb_pslverr_o),
    .pri_rcv_halt_q_i         (pri_rcv_halt_q_i),
    .sig_rcv_fault_q_i        (sig_rcv_fault_q_i),
    .sync_rcv_fault_q_i       (sync_rcv_fault_q_i),
    .mem_rcv_fault_q_i        (mem_rcv_fault_q_i),
    .log_rcv_diff_q_i         (log_rcv_diff_q_i),
    .sig_rcv_confirm_q_i      (sig_rcv_confirm_q_i),
    .sync_rcv_apply_load_d_i  (sync_rcv_apply_load_d_i),
    .ckpt_rcv_restore_done_q_i(ckpt_rcv_restore_done_q_i),
    .ckpt_rcv_ecc_fatal_q_i   (ckpt_rcv_ecc_fatal_q_i),
    .ckpt_rcv_inject_done_q_i (ckpt_rcv_inject_done_q_i),
    .rcv_all_ctl_q_o          (rcv_all_ctl_q_o),
    .rcv_sync_apply_req_q_o   (rcv_sync_apply_req_q_o),
    .rcv_ckpt_inject_q_o      (rcv_ckpt_inject_q_o),
    .rcv_safe_state_q_o       (rcv_safe_state_q_o),
    .shadow_q                 (u_regs.shadow_q),
    .active_q                 (u_regs.active_q),
    .rollback                 (u_seq.rollback),
    .over_budget              (u_seq.over_budget),
    .in_recovery              (u_seq.in_recovery),
    .overdue                  (u_seq.overdue),
    .replay_diffs_q           (u_regs.replay_diffs_q),
    .replay_diff_seen_q       (u_regs.replay_diff_seen_q)
);
