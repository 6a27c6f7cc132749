// ============================================================================
// bya_sync_ctrl_chk.sv : assertions bound to the sync controller
// ============================================================================

// verilator lint_off UNUSEDSIGNAL
// Whole structs are taken in although each property reads a few fields
module bya_sync_ctrl_chk
  import bya_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input bya_cfg_t                      cfg_i,
    input bya_commit_beat_t              pri_sync_commit_i,
    input bya_epoch_event_t              sig_sync_confirm_q_i,
    input bya_epoch_event_t              sig_sync_chk_close_q_i,
    input bya_mem_status_t               mem_sync_status_q_i,
    input logic                          ckpt_sync_merge_busy_q_i,
    input bya_rollback_t                 rcv_sync_ctl_q_i,
    input logic                          rcv_sync_apply_req_q_i,
    input logic                          sync_stg_halt_d_o,
    input logic                          sync_stg_preload_d_o,
    input bya_close_t                    sync_sig_close_d_o,
    input bya_epoch_id_t                 sync_mem_epoch_q_o,
    input bya_fault_t                    sync_rcv_fault_q_o,
    input logic                          sync_rcv_apply_load_d_o,
    input logic                          sync_rcv_idle_q_o,
    input logic                          sync_mem_confirmed_q_o,
    input logic                          sync_mem_apply_hold_q_o,
    input bya_epoch_id_t                 oldest_id_q,
    input bya_epoch_id_t                 closed_q,
    input logic                          open_busy_q,
    input logic                          open_ready_q,
    input bya_icount_t                   count_q,
    input logic             [       2:0] store_cnt_q,
    input bya_instr_idx_t                pri_idx_q,
    input bya_instr_idx_t                chk_cnt_q,
    input logic                          pri_committed_q,
    input logic             [WDOG_W-1:0] wd_count_q,
    input logic                          halt_apply,
    input logic                          apply_abort
);

  // ==========================================================================
  // Failure count, read by the unit testbench
  // ==========================================================================
  int unsigned fail_count = 0;

  function automatic void fail(string name);
    fail_count++;
    $error("%m: %s failed", name);
  endfunction

  // ==========================================================================
  // Shorthands
  // ==========================================================================
  logic              beat_valid;
  logic              beat_last;
  logic              beat_store;
  logic              close;
  logic              flush;
  logic        [2:0] unconfirmed;
  bya_icount_t       count_now;
  logic        [2:0] stores_now;
  logic              confirm;
  logic              device_busy;
  logic              all_confirmed_next;

  assign beat_valid  = pri_sync_commit_i.valid;
  assign beat_last   = beat_valid & pri_sync_commit_i.last;
  assign beat_store  = beat_last & pri_sync_commit_i.mem_valid & pri_sync_commit_i.mem_write;
  assign close       = sync_sig_close_d_o.valid;
  assign flush       = rcv_sync_ctl_q_i.flush;
  assign unconfirmed = {1'b0, closed_q} + {2'b00, open_busy_q};
  assign count_now   = open_busy_q ? count_q : '0;
  assign stores_now  = open_busy_q ? store_cnt_q : '0;
  assign confirm     = sig_sync_confirm_q_i.valid;
  assign device_busy = mem_sync_status_q_i.device_busy;

  // Every instruction committed so far is in a confirmed epoch once this cycle ends
  always_comb begin
    all_confirmed_next = (closed_q - EPOCH_ID_W'(confirm)) == '0 && !open_busy_q && !beat_valid;
  end

  // ==========================================================================
  // Halt latency
  // ==========================================================================
  a_halt_stops_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_stg_halt_d_o |=> !beat_valid)
  else fail("a_halt_stops_commit");

  // ==========================================================================
  // Close rules
  // ==========================================================================
  a_close_has_instr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |-> sync_sig_close_d_o.count != '0)
  else fail("a_close_has_instr");

  a_close_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close |-> sync_sig_close_d_o.count <= cfg_i.interval)
  else fail("a_close_count_max");

  a_close_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close && beat_valid |-> beat_last)
  else fail("a_close_on_last_beat");

  a_close_whole_instr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close && !beat_valid |-> open_ready_q)
  else fail("a_close_whole_instr");

  a_close_open_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close |-> sync_sig_close_d_o.epoch == sync_mem_epoch_q_o)
  else fail("a_close_open_epoch");

  a_close_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close |=> sync_mem_epoch_q_o == $past(
      sync_mem_epoch_q_o
  ) + 1'b1)
  else fail("a_close_advances");

  a_epoch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !close && !flush |=> $stable(
      sync_mem_epoch_q_o
  ))
  else fail("a_epoch_stable");

  a_no_close_at_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> !close)
  else fail("a_no_close_at_flush");

  // ==========================================================================
  // Close triggers on the beat
  // ==========================================================================
  a_count_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_last && !flush && count_now + 1'b1 == cfg_i.interval |-> close)
  else fail("a_count_trigger");

  a_store_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_store && !flush && stores_now == 3'(EPOCH_STORE_LIMIT - 1) |-> close)
  else fail("a_store_trigger");

  a_actuator_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_store && !flush && in_region(
      {pri_sync_commit_i.mem_addr[ADDR_W-1:2], 2'b00}, cfg_i.act_base, cfg_i.act_mask
  ) |-> close)
  else fail("a_actuator_trigger");

  a_irq_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_last && !flush && pri_sync_commit_i.trap && pri_sync_commit_i.interrupt |-> close)
  else fail("a_irq_trigger");

  // ==========================================================================
  // Unconfirmed epochs
  // ==========================================================================
  a_unconfirmed_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unconfirmed <= 3'(MAX_UNCONFIRMED))
  else fail("a_unconfirmed_max");

  a_confirm_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sig_sync_confirm_q_i.valid |-> closed_q != '0 && sig_sync_confirm_q_i.epoch == oldest_id_q)
  else fail("a_confirm_oldest");

  a_chk_close_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sig_sync_chk_close_q_i.valid && !flush |->
      2'(sig_sync_chk_close_q_i.epoch - oldest_id_q) < closed_q)
  else fail("a_chk_close_closed");

  a_idle_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_idle_q_o == (closed_q == '0 && !open_busy_q))
  else fail("a_idle_status");

  // ==========================================================================
  // Rollback
  // ==========================================================================
  a_flush_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush |=> closed_q == '0 && !open_busy_q && chk_cnt_q == pri_idx_q)
  else fail("a_flush_clean");

  // ==========================================================================
  // Fault report
  // ==========================================================================
  a_fault_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_fault_q_o.valid |=> !sync_rcv_fault_q_o.valid)
  else fail("a_fault_pulse");

  a_fault_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_fault_q_o.valid |-> sync_rcv_fault_q_o.pri_sig == '0 &&
      sync_rcv_fault_q_o.chk_sig == '0 && (sync_rcv_fault_q_o.cause == CAUSE_TIMEOUT ||
      sync_rcv_fault_q_o.cause == CAUSE_WATCHDOG || sync_rcv_fault_q_o.cause == CAUSE_CHECKER_AHEAD))
  else fail("a_fault_shape");

  // ==========================================================================
  // Progress watchdog
  // ==========================================================================
  a_watchdog_idle_before_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pri_committed_q |-> wd_count_q == '0)
  else fail("a_watchdog_idle_before_commit");

  a_committed_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |=> pri_committed_q)
  else fail("a_committed_set");

  a_committed_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pri_committed_q |=> pri_committed_q)
  else fail("a_committed_sticky");

  // ==========================================================================
  // Parameter apply
  // ==========================================================================
  a_apply_load_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_apply_load_d_o |=> !sync_rcv_apply_load_d_o)
  else fail("a_apply_load_pulse");

  a_apply_load_preload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_apply_load_d_o == sync_stg_preload_d_o)
  else fail("a_apply_load_preload");

  a_apply_load_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_apply_load_d_o |-> sync_stg_halt_d_o && $past(
      sync_stg_halt_d_o
  ))
  else fail("a_apply_load_halted");

  a_apply_load_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_apply_load_d_o |-> closed_q == '0 && !open_busy_q &&
      !mem_sync_status_q_i.owed && !ckpt_sync_merge_busy_q_i)
  else fail("a_apply_load_quiet");

  a_apply_load_device_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_rcv_apply_load_d_o |-> !device_busy)
  else fail("a_apply_load_device_idle");

  a_apply_halt_device_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(halt_apply) |-> !device_busy)
  else fail("a_apply_halt_device_idle");

  // ==========================================================================
  // Apply hold toward the memory path
  // ==========================================================================
  a_apply_hold_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      sync_mem_apply_hold_q_o
  ) |-> $past(
      rcv_sync_apply_req_q_i
  ))
  else fail("a_apply_hold_rise");

  a_apply_hold_until_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_mem_apply_hold_q_o && !sync_rcv_apply_load_d_o && !apply_abort |=>
      sync_mem_apply_hold_q_o)
  else fail("a_apply_hold_until_load");

  a_apply_load_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_apply_load_d_o |-> sync_mem_apply_hold_q_o)
  else fail("a_apply_load_under_hold");

  a_apply_hold_ends_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_rcv_apply_load_d_o |=> !sync_mem_apply_hold_q_o)
  else fail("a_apply_hold_ends_at_load");

  a_apply_halt_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_apply |-> sync_mem_apply_hold_q_o)
  else fail("a_apply_halt_under_hold");

  // ==========================================================================
  // Confirmed output
  // ==========================================================================
  a_confirmed_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |=> !sync_mem_confirmed_q_o)
  else fail("a_confirmed_after_commit");

  a_confirmed_only_if :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !all_confirmed_next |=> !sync_mem_confirmed_q_o)
  else fail("a_confirmed_only_if");

  a_confirmed_when_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      all_confirmed_next && !flush |=> sync_mem_confirmed_q_o)
  else fail("a_confirmed_when_all");

endmodule

bind bya_sync_ctrl bya_sync_ctrl_chk u_sync_ctrl_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .cfg_i                   (cfg_i),
    .pri_sync_commit_i       (pri_sync_commit_i),
    .sig_sync_confirm_q_i    (sig_sync_confirm_q_i),
    .sig_sync_chk_close_q_i  (sig_sync_chk_close_q_i),
    .mem_sync_status_q_i     (mem_sync_status_q_i),
    .ckpt_sync_merge_busy_q_i(ckpt_sync_merge_busy_q_i),
    .rcv_sync_ctl_q_i        (rcv_sync_ctl_q_i),
    .rcv_sync_apply_req_q_i  (rcv_sync_apply_req_q_i),
    .sync_stg_halt_d_o       (sync_stg_halt_d_o),
    .sync_stg_preload_d_o    (sync_stg_preload_d_o),
    .sync_sig_close_d_o      (sync_sig_close_d_o),
    .sync_mem_epoch_q_o      (sync_mem_epoch_q_o),
    .sync_rcv_fault_q_o      (sync_rcv_fault_q_o),
    .sync_rcv_apply_load_d_o (sync_rcv_apply_load_d_o),
    .sync_rcv_idle_q_o       (sync_rcv_idle_q_o),
    .sync_mem_confirmed_q_o  (sync_mem_confirmed_q_o),
    .sync_mem_apply_hold_q_o (sync_mem_apply_hold_q_o),
    .oldest_id_q             (oldest_id_q),
    .closed_q                (closed_q),
    .open_busy_q             (open_busy_q),
    .open_ready_q            (open_ready_q),
    .count_q                 (count_q),
    .store_cnt_q             (store_cnt_q),
    .pri_idx_q               (pri_idx_q),
    .chk_cnt_q               (chk_cnt_q),
    .pri_committed_q         (pri_committed_q),
    .wd_count_q              (wd_count_q),
    .halt_apply              (halt_apply),
    .apply_abort             (apply_abort)
);
