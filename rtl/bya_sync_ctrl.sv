// ============================================================================
// bya_sync_ctrl.sv : epoch bookkeeping, close triggers and primary halt
// ============================================================================

module bya_sync_ctrl
  import bya_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  bya_cfg_t               cfg_i,
    input  bya_commit_beat_t       pri_sync_commit_i,
    input  bya_core_in_t           pri_sync_core_in_i,
    input  bya_commit_beat_t       sig_sync_pri_commit_q_i,
    input  bya_commit_beat_t       sig_sync_chk_commit_q_i,
    input  bya_epoch_event_t       sig_sync_confirm_q_i,
    input  bya_epoch_event_t       sig_sync_chk_close_q_i,
    input  bya_mem_status_t        mem_sync_status_q_i,
    input  logic                   log_sync_high_water_q_i,
    input  logic                   log_sync_irq_halt_d_i,
    input  logic                   log_sync_replay_q_i,
    input  logic                   ckpt_sync_merge_busy_q_i,
    input  bya_rollback_t          rcv_sync_ctl_q_i,
    input  logic                   rcv_sync_apply_req_q_i,
    output logic                   sync_stg_halt_d_o,
    output logic                   sync_stg_preload_d_o,
    output bya_close_t             sync_sig_close_d_o,
    output bya_epoch_id_t          sync_mem_epoch_q_o,
    output bya_instr_idx_t         sync_all_pri_idx_q_o,
    output bya_instr_idx_t         sync_mem_chk_idx_q_o,
    output bya_fault_t             sync_rcv_fault_q_o,
    output bya_epoch_info_t        sync_rcv_oldest_q_o,
    output logic                   sync_rcv_apply_load_d_o,
    output logic                   sync_rcv_idle_q_o,
    output logic             [1:0] sync_rcv_unconfirmed_q_o,
    output logic                   sync_rcv_stall_q_o,
    output logic                   sync_mem_confirmed_q_o,
    output logic                   sync_mem_apply_hold_q_o
);

  // ==========================================================================
  // Local constants and types
  // ==========================================================================
  localparam int unsigned EPOCH_SLOTS = 2 ** EPOCH_ID_W;
  localparam int unsigned STORE_CNT_W = $clog2(EPOCH_STORE_LIMIT);

  localparam bya_epoch_id_t CLOSED_FULL = EPOCH_ID_W'(MAX_UNCONFIRMED);
  localparam bya_epoch_id_t CLOSED_EDGE = EPOCH_ID_W'(MAX_UNCONFIRMED - 1);
  localparam logic [STORE_CNT_W-1:0] STORE_LAST = STORE_CNT_W'(EPOCH_STORE_LIMIT - 1);

  // device_busy is read from the third cycle after an apply is accepted, so that a device
  // read issued on AR in the acceptance cycle, before the hold was seen, is in the status
  localparam logic [DELAY_W-1:0] HOLD_SETTLE = DELAY_W'(2'd2);

  typedef enum logic [2:0] {
    APPLY_IDLE,
    APPLY_HOLD,
    APPLY_CLOSE,
    APPLY_DRAIN,
    APPLY_SETTLE,
    APPLY_LOAD
  } apply_state_e;

  // ==========================================================================
  // State
  // ==========================================================================
  bya_epoch_id_t                    open_id_q;
  bya_epoch_id_t                    oldest_id_q;
  logic                             open_busy_q;
  logic                             open_ready_q;
  bya_icount_t                      count_q;
  bya_icount_t                      remain_q;
  logic                             count_hit_q;
  bya_icount_t                      age_left_q;
  logic                             age_due_q;
  logic           [STORE_CNT_W-1:0] store_cnt_q;

  bya_instr_idx_t                   pri_idx_q;
  logic           [       XLEN-1:0] next_pc_q;
  bya_instr_idx_t                   chk_cnt_q;
  bya_instr_idx_t                   chk_cnt_inc_q;
  bya_instr_idx_t                   start_idx_q     [EPOCH_SLOTS];
  logic           [       XLEN-1:0] start_pc_q      [EPOCH_SLOTS];

  logic           [EPOCH_SLOTS-1:0] tmo_active_q;
  logic           [    DELAY_W-1:0] tmo_timer_q     [EPOCH_SLOTS];
  logic                             wfi_idle_q;
  logic                             pri_committed_q;
  logic           [     WDOG_W-1:0] wd_count_q;
  logic                             fault_mute_q;

  apply_state_e                     apply_state_q;
  logic           [    DELAY_W-1:0] settle_q;

  // ==========================================================================
  // Primary beat decode
  // ==========================================================================
  logic                             beat_valid;
  logic                             beat_last;
  logic                             beat_store;
  logic                             beat_actuator;
  logic                             beat_irq_entry;
  logic                             first_beat;

  assign beat_valid = pri_sync_commit_i.valid;
  assign beat_last = beat_valid & pri_sync_commit_i.last;
  assign beat_store = beat_last & pri_sync_commit_i.mem_valid & pri_sync_commit_i.mem_write;
  assign beat_actuator = beat_store & in_region(
      {pri_sync_commit_i.mem_addr[ADDR_W-1:2], 2'b00}, cfg_i.act_base, cfg_i.act_mask
  );
  assign beat_irq_entry = beat_last & pri_sync_commit_i.trap & pri_sync_commit_i.interrupt;
  assign first_beat = beat_valid & ~open_busy_q;

  // ==========================================================================
  // Close decision
  // ==========================================================================
  logic flush;
  logic confirm;
  logic apply_force;
  logic forced_close;
  logic level_close;
  logic close_d;
  logic count_hit;
  logic store_hit;

  assign flush = rcv_sync_ctl_q_i.flush;
  assign confirm = sig_sync_confirm_q_i.valid;

  assign forced_close = mem_sync_status_q_i.store_wait | mem_sync_status_q_i.devload_wait_unconf |
      mem_sync_status_q_i.devload_wait_log | mem_sync_status_q_i.devload_wait_confirm |
      apply_force | rcv_sync_ctl_q_i.halt_both | rcv_sync_ctl_q_i.safe_state;
  // Epoch counters are stale while the epoch is empty and are reloaded then, so that
  // none of them waits on close_d
  assign level_close = forced_close | (age_due_q & open_busy_q) | mem_sync_status_q_i.high_water |
      log_sync_high_water_q_i;
  assign count_hit = count_hit_q & open_busy_q;
  assign store_hit = open_busy_q && store_cnt_q == STORE_LAST;

  // A beat-less close needs a whole instruction in the epoch and none half committed
  always_comb begin
    close_d = 1'b0;
    if (beat_last) begin
      close_d = level_close | count_hit | beat_actuator | beat_irq_entry | (beat_store & store_hit);
    end else if (!beat_valid) begin
      close_d = open_ready_q & level_close;
    end
    close_d = close_d & ~flush;
  end

  assign sync_sig_close_d_o = '{
          valid: close_d,
          epoch: open_id_q,
          count: !open_busy_q ? ICOUNT_W'(beat_last) : count_q + ICOUNT_W'(beat_last)
      };

  // ==========================================================================
  // Primary halt
  // ==========================================================================
  // Everything but close_d comes from flops, so the beat sees one compare and a few gates
  bya_epoch_id_t closed_q;
  bya_epoch_id_t closed_kept;
  logic          halt_apply;
  logic          halt_limit;

  assign closed_q = open_id_q - oldest_id_q;
  assign closed_kept = closed_q - EPOCH_ID_W'(confirm);
  assign halt_limit = (closed_kept == CLOSED_FULL) | ((closed_kept == CLOSED_EDGE) & close_d);

  assign sync_stg_halt_d_o = halt_limit | halt_apply | rcv_sync_ctl_q_i.halt_both |
      rcv_sync_ctl_q_i.safe_state | log_sync_irq_halt_d_i;

  // ==========================================================================
  // Open epoch state
  // ==========================================================================
  bya_epoch_id_t open_id_nf;
  bya_epoch_id_t oldest_id_d;
  logic          open_busy_nf;

  assign oldest_id_d  = oldest_id_q + EPOCH_ID_W'(confirm);
  assign open_id_nf   = open_id_q + EPOCH_ID_W'(close_d);
  assign open_busy_nf = (open_busy_q | beat_valid) & ~close_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_id_q    <= '0;
      oldest_id_q  <= '0;
      open_busy_q  <= 1'b0;
      open_ready_q <= 1'b0;
    end else begin
      oldest_id_q <= oldest_id_d;
      if (flush) begin
        open_id_q    <= oldest_id_d;
        open_busy_q  <= 1'b0;
        open_ready_q <= 1'b0;
      end else if (close_d) begin
        open_id_q    <= open_id_nf;
        open_busy_q  <= 1'b0;
        open_ready_q <= 1'b0;
      end else if (beat_valid) begin
        open_busy_q  <= 1'b1;
        open_ready_q <= beat_last;
      end
    end
  end

  // Instruction and store counts
  bya_icount_t interval_m1;
  bya_icount_t interval_m2;

  assign interval_m1 = cfg_i.interval - 1'b1;
  assign interval_m2 = cfg_i.interval - ICOUNT_W'(2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      store_cnt_q <= '0;
    end else if (!open_busy_q) begin
      count_q     <= ICOUNT_W'(beat_last);
      store_cnt_q <= STORE_CNT_W'(beat_store);
    end else begin
      if (beat_last) count_q <= count_q + 1'b1;
      if (beat_store) store_cnt_q <= store_cnt_q + 1'b1;
    end
  end

  // Count trigger, flagged one instruction ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q    <= INTERVAL_RESET;
      count_hit_q <= 1'b0;
    end else if (!open_busy_q) begin
      remain_q    <= beat_last ? interval_m1 : cfg_i.interval;
      count_hit_q <= 1'b0;
    end else if (beat_last) begin
      remain_q    <= remain_q - 1'b1;
      count_hit_q <= remain_q == ICOUNT_W'(2'd2);
    end
  end

  // Age trigger, running from the first beat whatever the primary does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_left_q <= INTERVAL_RESET - 1'b1;
      age_due_q  <= 1'b0;
    end else if (!open_busy_q) begin
      age_left_q <= beat_valid ? interval_m2 : interval_m1;
      age_due_q  <= 1'b0;
    end else if (age_left_q != '0) begin
      age_left_q <= age_left_q - 1'b1;
      age_due_q  <= age_left_q == ICOUNT_W'(1'b1);
    end
  end

  // ==========================================================================
  // Instruction indices and oldest epoch
  // ==========================================================================
  logic                       chk_last;
  bya_instr_idx_t             chk_idx_now;
  bya_instr_idx_t             pri_idx_nf;
  logic            [XLEN-1:0] next_pc_nf;
  logic                       unconf_nf;
  bya_epoch_info_t            oldest_nf;
  logic                       unconf_kept;
  bya_epoch_info_t            rollback;

  assign pri_idx_nf = beat_last ? pri_idx_q + 1'b1 : pri_idx_q;
  assign next_pc_nf = beat_last ? pri_sync_commit_i.next_pc : next_pc_q;
  assign unconf_nf = (open_id_nf != oldest_id_d) | open_busy_nf;

  // Rollback point from flops alone, as no beat arrives while both cores are halted
  assign unconf_kept = (open_id_q != oldest_id_d) | open_busy_q;
  assign rollback = unconf_kept ?
      '{
          epoch: oldest_id_d,
          start_idx: start_idx_q[oldest_id_d],
          start_pc: start_pc_q[oldest_id_d]
      } :
      '{epoch: oldest_id_d, start_idx: pri_idx_q, start_pc: next_pc_q};

  // An epoch opened and closed by the same beat has no table entry yet
  always_comb begin
    if (!unconf_nf) begin
      oldest_nf = '{epoch: open_id_nf, start_idx: pri_idx_nf, start_pc: next_pc_nf};
    end else if (first_beat && oldest_id_d == open_id_q) begin
      oldest_nf = '{epoch: open_id_q, start_idx: pri_idx_q, start_pc: pri_sync_commit_i.pc};
    end else begin
      oldest_nf = '{
          epoch: oldest_id_d,
          start_idx: start_idx_q[oldest_id_d],
          start_pc: start_pc_q[oldest_id_d]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_idx_q           <= '0;
      next_pc_q           <= RESET_PC;
      sync_rcv_oldest_q_o <= '{epoch: '0, start_idx: '0, start_pc: RESET_PC};
    end else begin
      if (flush) begin
        sync_rcv_oldest_q_o <= rollback;
        pri_idx_q           <= rollback.start_idx;
        next_pc_q           <= rollback.start_pc;
      end else begin
        sync_rcv_oldest_q_o <= oldest_nf;
        if (beat_last) begin
          pri_idx_q <= pri_idx_nf;
          next_pc_q <= next_pc_nf;
        end
      end
    end
  end

  // Start of every open epoch, data only
  always_ff @(posedge clk_i) begin
    if (first_beat && !flush) begin
      start_idx_q[open_id_q] <= pri_idx_q;
      start_pc_q[open_id_q]  <= pri_sync_commit_i.pc;
    end
  end

  // Only the registered checker beat arrives here, so the count is kept with its increment
  // and the beat selects between them. The increment catches up in the cycle after a
  // flush, when the halted checker has no beat.
  assign chk_last    = sig_sync_chk_commit_q_i.valid & sig_sync_chk_commit_q_i.last;
  assign chk_idx_now = chk_last ? chk_cnt_inc_q : chk_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_cnt_q     <= '0;
      chk_cnt_inc_q <= INSTR_IDX_W'(1'b1);
    end else if (flush) begin
      chk_cnt_q <= rollback.start_idx;
    end else if (chk_last) begin
      chk_cnt_q     <= chk_cnt_inc_q;
      chk_cnt_inc_q <= chk_cnt_inc_q + 1'b1;
    end else begin
      chk_cnt_inc_q <= chk_cnt_q + 1'b1;
    end
  end

  assign sync_mem_epoch_q_o   = open_id_q;
  assign sync_all_pri_idx_q_o = pri_idx_q;
  assign sync_mem_chk_idx_q_o = chk_idx_now;

  // ==========================================================================
  // Checker arrival timeout
  // ==========================================================================
  logic                   timer_clear;
  logic [EPOCH_SLOTS-1:0] tmo_expired;
  logic [    DELAY_W-1:0] tmo_limit;

  assign timer_clear = flush | rcv_sync_ctl_q_i.halt_both;
  // D plus the margin stays below 64, so the timers share the delay width
  assign tmo_limit   = cfg_i.delay + DELAY_W'(CHECKER_MARGIN);

  for (genvar slot = 0; slot < EPOCH_SLOTS; slot++) begin : g_tmo
    logic start;
    logic stop;

    assign start = close_d && open_id_q == EPOCH_ID_W'(unsigned'(slot));
    assign stop = sig_sync_chk_close_q_i.valid && sig_sync_chk_close_q_i.epoch == EPOCH_ID_W'(unsigned'(slot));
    assign tmo_expired[slot] = tmo_active_q[slot] && tmo_timer_q[slot] == '0 && !stop;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tmo_active_q[slot] <= 1'b0;
        tmo_timer_q[slot]  <= '0;
      end else if (timer_clear) begin
        tmo_active_q[slot] <= 1'b0;
      end else if (start) begin
        tmo_active_q[slot] <= 1'b1;
        tmo_timer_q[slot]  <= tmo_limit;
      end else if (stop) begin
        tmo_active_q[slot] <= 1'b0;
      end else if (tmo_active_q[slot] && tmo_timer_q[slot] != '0) begin
        tmo_timer_q[slot] <= tmo_timer_q[slot] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Progress watchdog
  // ==========================================================================
  // The system may hold the cores in reset for longer than the block, so the watchdog
  // starts at the primary's first beat after reset. A rollback leaves the flag set.
  logic wd_run;
  logic wd_hit;

  assign wd_run = pri_committed_q & ~beat_valid & ~mem_sync_status_q_i.owed &
      ~pri_sync_core_in_i.halt & ~wfi_idle_q;
  assign wd_hit = wd_count_q == cfg_i.watchdog;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_committed_q <= 1'b0;
      wfi_idle_q      <= 1'b0;
      wd_count_q      <= '0;
    end else begin
      if (beat_valid) pri_committed_q <= 1'b1;

      if (flush) wfi_idle_q <= 1'b0;
      else if (beat_valid) wfi_idle_q <= beat_last & pri_sync_commit_i.wfi;

      if (beat_valid || timer_clear) wd_count_q <= '0;
      else if (wd_run && !wd_hit) wd_count_q <= wd_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Fault report
  // ==========================================================================
  logic       ahead;
  logic       timeout;
  logic       fault_fire;
  bya_cause_e fault_cause;

  assign ahead = chk_cnt_q > pri_idx_q;
  assign timeout = |tmo_expired;
  assign fault_fire = (ahead | timeout | wd_hit) & ~fault_mute_q & ~flush &
      ~rcv_sync_ctl_q_i.hold_confirm & ~rcv_sync_ctl_q_i.halt_both & ~rcv_sync_ctl_q_i.safe_state;
  assign fault_cause = ahead ? CAUSE_CHECKER_AHEAD : timeout ? CAUSE_TIMEOUT : CAUSE_WATCHDOG;

  // One report per rollback, because the recovery unit escalates a second one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_rcv_fault_q_o <= '{valid: 1'b0, cause: CAUSE_NONE, pri_sig: '0, chk_sig: '0};
      fault_mute_q       <= 1'b0;
    end else begin
      sync_rcv_fault_q_o <= '{
          valid: fault_fire,
          cause: fault_fire ? fault_cause : CAUSE_NONE,
          pri_sig: '0,
          chk_sig: '0
      };
      if (flush) fault_mute_q <= 1'b0;
      else if (fault_fire) fault_mute_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Parameter apply
  // ==========================================================================
  apply_state_e               apply_state_d;
  logic         [DELAY_W-1:0] settle_d;
  logic                       apply_abort;
  logic                       apply_ready;
  logic                       device_busy;

  assign device_busy = mem_sync_status_q_i.device_busy;
  assign apply_abort = rcv_sync_ctl_q_i.recovery | rcv_sync_ctl_q_i.halt_both |
      rcv_sync_ctl_q_i.hold_confirm | rcv_sync_ctl_q_i.safe_state | sync_rcv_fault_q_o.valid;
  assign apply_ready = closed_q == '0 && !open_busy_q && !mem_sync_status_q_i.owed &&
      !device_busy && !ckpt_sync_merge_busy_q_i && !log_sync_replay_q_i;

  // Halt only once the open epoch is empty, since a close never splits an instruction
  assign apply_force = apply_state_q == APPLY_CLOSE;
  assign halt_apply = (apply_force & (close_d | (~open_busy_q & ~beat_valid))) |
      apply_state_q == APPLY_DRAIN | apply_state_q == APPLY_SETTLE | apply_state_q == APPLY_LOAD;

  // The hold state lets a device read already issued commit before the halt, because an
  // answered load cannot commit under halt and the apply would then wait for it forever
  always_comb begin
    apply_state_d = apply_state_q;
    settle_d      = settle_q;

    case (apply_state_q)
      APPLY_IDLE: begin
        if (rcv_sync_apply_req_q_i && !log_sync_replay_q_i && !apply_abort) begin
          apply_state_d = APPLY_HOLD;
          settle_d      = HOLD_SETTLE;
        end
      end
      APPLY_HOLD: begin
        if (settle_q != '0) begin
          settle_d = settle_q - 1'b1;
        end else if (!device_busy) begin
          apply_state_d = APPLY_CLOSE;
        end
      end
      APPLY_CLOSE: begin
        if (halt_apply) apply_state_d = APPLY_DRAIN;
      end
      APPLY_DRAIN: begin
        if (apply_ready) begin
          apply_state_d = APPLY_SETTLE;
          settle_d      = cfg_i.delay;
        end
      end
      APPLY_SETTLE: begin
        settle_d = settle_q - 1'b1;
        if (!apply_ready) apply_state_d = APPLY_DRAIN;
        else if (settle_q <= DELAY_W'(1'b1)) apply_state_d = APPLY_LOAD;
      end
      APPLY_LOAD: apply_state_d = APPLY_IDLE;
      default: apply_state_d = APPLY_IDLE;
    endcase

    if (apply_abort) apply_state_d = APPLY_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_state_q           <= APPLY_IDLE;
      settle_q                <= '0;
      sync_mem_apply_hold_q_o <= 1'b0;
    end else begin
      apply_state_q           <= apply_state_d;
      settle_q                <= settle_d;
      sync_mem_apply_hold_q_o <= apply_state_d != APPLY_IDLE;
    end
  end

  assign sync_rcv_apply_load_d_o = apply_state_q == APPLY_LOAD && !apply_abort;
  assign sync_stg_preload_d_o    = sync_rcv_apply_load_d_o;

  // ==========================================================================
  // Status toward the recovery unit and the memory path
  // ==========================================================================
  // Confirmed needs no close decision: any beat leaves an epoch unconfirmed, whether it
  // closes one or not. It stays low in the cycle after a flush.
  logic confirmed_d;

  assign confirmed_d = ~beat_valid & ~open_busy_q & (open_id_q == oldest_id_d) & ~flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_rcv_idle_q_o        <= 1'b1;
      sync_rcv_unconfirmed_q_o <= '0;
      sync_mem_confirmed_q_o   <= 1'b1;
    end else begin
      sync_rcv_idle_q_o        <= flush | ~unconf_nf;
      sync_rcv_unconfirmed_q_o <= 2'(closed_q) + 2'(open_busy_q);
      sync_mem_confirmed_q_o   <= confirmed_d;
    end
  end

  assign sync_rcv_stall_q_o = pri_sync_core_in_i.halt | mem_sync_status_q_i.request_held;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Registered primary beat, other cfg fields and bundle fields belong to other units
  wire unused_inputs;
  assign unused_inputs = ^{
      sig_sync_pri_commit_q_i,
      sig_sync_confirm_q_i.epoch,
      sig_sync_chk_commit_q_i,
      pri_sync_core_in_i,
      cfg_i,
      mem_sync_status_q_i.count,
      rcv_sync_ctl_q_i.restore_start,
      rcv_sync_ctl_q_i.preload,
      rcv_sync_ctl_q_i.release_cores,
      pri_sync_commit_i
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
