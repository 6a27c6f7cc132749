// ============================================================================
// bya_sync_ctrl_model.sv : reference model of the epoch rules
// ============================================================================

package bya_sync_ctrl_model_pkg;
  import bya_pkg::*;

  // ==========================================================================
  // Model ports
  // ==========================================================================
  typedef struct packed {
    bya_cfg_t         cfg;
    bya_commit_beat_t beat;
    logic             core_halt;
    logic             chk_last;
    bya_epoch_event_t confirm;
    bya_epoch_event_t chk_close;
    bya_mem_status_t  status;
    logic             log_high_water;
    logic             log_irq_halt;
    logic             log_replay;
    logic             merge_busy;
    logic             apply_req;
    bya_rollback_t    ctl;
  } model_in_t;

  typedef struct packed {
    logic            halt;
    logic            preload;
    bya_close_t      close;
    bya_epoch_id_t   epoch;
    bya_instr_idx_t  pri_idx;
    bya_instr_idx_t  chk_idx;
    bya_fault_t      fault;
    bya_epoch_info_t oldest;
    logic            apply_load;
    logic            idle;
    logic            stall;
    logic            confirmed;
    logic            apply_hold;
  } model_out_t;

  // Close reasons and fault kinds counted for the test summary
  typedef enum int {
    R_COUNT,
    R_AGE,
    R_STORES,
    R_ACTUATOR,
    R_IRQ,
    R_HIGH_WATER,
    R_LOG_HIGH_WATER,
    R_STORE_WAIT,
    R_DEV_UNCONF,
    R_DEV_LOG,
    R_DEV_CONFIRM,
    R_APPLY,
    R_HALT_BOTH,
    R_NUM
  } reason_e;

  typedef enum int {
    F_AHEAD,
    F_TIMEOUT,
    F_WATCHDOG,
    F_NUM
  } fault_kind_e;

  typedef enum int {
    A_IDLE,
    A_HOLD,
    A_CLOSE,
    A_DRAIN,
    A_SETTLE,
    A_LOAD
  } apply_phase_e;

  localparam int FAULT_NEED[F_NUM] = '{4, 3, 3};
  localparam int FAULT_SLACK = 4;

  // Cycles after the acceptance of an apply before device_busy is read, so that a read issued
  // before the memory path saw the hold is counted
  localparam int HOLD_CYCLES = 2;

  class bya_sync_ctrl_model;

    // ========================================================================
    // Epoch state
    // ========================================================================
    longint                     cycle;
    int                         open_id;
    int                         closed           [    $];
    bya_epoch_info_t            starts           [    4];
    bit                         open_busy;
    bit                         open_mid;
    int                         instr_count;
    int                         store_count;
    longint                     first_cycle;
    bya_instr_idx_t             pri_count;
    bya_instr_idx_t             chk_count;
    logic            [XLEN-1:0] next_pc;

    bit                         waiting          [    4];
    longint                     close_cycle      [    4];
    bit                         wfi_idle;
    int                         wd_count;
    bit                         muted;
    longint                     seen_first       [F_NUM];
    longint                     seen_last        [F_NUM];

    apply_phase_e               phase;
    int                         settle;
    int                         hold_wait;
    bit                         confirmed_exp;
    bit                         flushed;

    // ========================================================================
    // Results
    // ========================================================================
    int                         errors;
    int                         closes;
    int                         commits;
    int                         limit_halts;
    int                         loads;
    int                         flushes;
    int                         aborts;
    int                         busy_waits;
    int                         confirmed_drops;
    int                         confirmed_cycles;
    int                         reasons          [R_NUM];
    int                         faults           [F_NUM];

    function new();
      cycle            = 0;
      open_id          = 0;
      open_busy        = 0;
      open_mid         = 0;
      instr_count      = 0;
      store_count      = 0;
      first_cycle      = 0;
      pri_count        = '0;
      chk_count        = '0;
      next_pc          = RESET_PC;
      wfi_idle         = 0;
      wd_count         = 0;
      muted            = 0;
      phase            = A_IDLE;
      settle           = 0;
      hold_wait        = 0;
      // Nothing is committed at reset, so nothing is unconfirmed
      confirmed_exp    = 1;
      flushed          = 0;
      busy_waits       = 0;
      confirmed_drops  = 0;
      confirmed_cycles = 0;
      errors           = 0;
      closes           = 0;
      commits          = 0;
      limit_halts      = 0;
      loads            = 0;
      flushes          = 0;
      aborts           = 0;
      foreach (waiting[i]) waiting[i] = 0;
      foreach (reasons[i]) reasons[i] = 0;
      foreach (faults[i]) faults[i] = 0;
      foreach (seen_first[i]) begin
        seen_first[i] = -1;
        seen_last[i]  = -100;
      end
    endfunction

    function void check(bit ok, string what);
      if (!ok) begin
        errors++;
        if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
      end
    endfunction

    // First instruction of the oldest unconfirmed epoch
    function bya_epoch_info_t oldest();
      if (closed.size() != 0) return starts[closed[0]];
      if (open_busy) return starts[open_id];
      return '{epoch: EPOCH_ID_W'(open_id), start_idx: pri_count, start_pc: next_pc};
    endfunction

    function int fault_kind(bya_cause_e cause);
      case (cause)
        CAUSE_CHECKER_AHEAD: return F_AHEAD;
        CAUSE_TIMEOUT: return F_TIMEOUT;
        CAUSE_WATCHDOG: return F_WATCHDOG;
        default: return -1;
      endcase
    endfunction

    // ========================================================================
    // One clock cycle
    // ========================================================================
    function void step(model_in_t in, model_out_t out);
      bit              beat_valid;
      bit              beat_last;
      bit              store;
      bit              actuator;
      bit              irq_entry;
      bit              level;
      bit              age_due;
      bit              exp_close;
      bit              exp_halt;
      bit              apply_halt;
      bit              abort_now;
      bit              ready;
      bit              masked;
      bit              cond         [F_NUM];
      bit              why          [R_NUM];
      int              closed_after;
      int              kind;
      int              interval;
      bya_epoch_info_t rollback;
      apply_phase_e    phase_next;
      bya_instr_idx_t  chk_start;
      bya_instr_idx_t  pri_start;

      chk_start = chk_count;
      pri_start = pri_count;
      beat_valid = in.beat.valid;
      beat_last = beat_valid && in.beat.last;
      store = beat_last && in.beat.mem_valid && in.beat.mem_write;
      actuator = store &&
          in_region({in.beat.mem_addr[31:2], 2'b00}, in.cfg.act_base, in.cfg.act_mask);
      irq_entry = beat_last && in.beat.trap && in.beat.interrupt;
      interval = int'(in.cfg.interval);

      // Registered outputs show the state left by the previous cycle
      check(out.epoch == EPOCH_ID_W'(open_id), $sformatf(
            "open epoch %0d, expected %0d", out.epoch, open_id));
      check(out.pri_idx == pri_count, $sformatf(
            "primary index %0d, expected %0d", out.pri_idx, pri_count));
      check(out.chk_idx == chk_count, $sformatf(
            "checker index %0d, expected %0d", out.chk_idx, chk_count));
      check(out.idle == (closed.size() == 0 && !open_busy), "idle status");
      check(out.oldest == oldest(), $sformatf("oldest %p, expected %p", out.oldest, oldest()));
      check(out.stall == (in.core_halt | in.status.request_held), "stall status");

      // Confirmed: high only if nothing committed so far is unconfirmed, and high whenever
      // that holds, except in the cycle after a rollback's flush
      check(!out.confirmed || confirmed_exp, "confirmed high with an unconfirmed instruction");
      check(out.confirmed || !confirmed_exp || flushed, "confirmed low with every epoch confirmed");
      if (out.confirmed) confirmed_cycles++;
      if (out.confirmed && beat_valid) confirmed_drops++;

      // Apply hold from the acceptance of the request until the load
      check(out.apply_hold == (phase != A_IDLE), $sformatf(
            "apply hold %0b in apply phase %s", out.apply_hold, phase.name()));

      // Fault report against the conditions seen earlier
      if (out.fault.valid) begin
        kind = fault_kind(out.fault.cause);
        check(kind >= 0, $sformatf("fault cause %0d", out.fault.cause));
        if (kind >= 0) begin
          check(cycle - seen_last[kind] <= FAULT_SLACK, $sformatf(
                "unexpected fault %s", out.fault.cause.name()));
          faults[kind]++;
        end
        check(out.fault.pri_sig == '0 && out.fault.chk_sig == '0, "fault signatures not zero");
        muted = 1;
        foreach (seen_first[i]) seen_first[i] = -1;
      end else begin
        foreach (seen_first[i]) begin
          if (seen_first[i] >= 0 && cycle - seen_first[i] > FAULT_NEED[i]) begin
            check(0, $sformatf("missing fault of kind %0d seen since %0d", i, seen_first[i]));
            seen_first[i] = -1;
          end
        end
      end

      // Close decision
      age_due = open_busy && cycle - first_cycle >= longint'(interval - 1);
      foreach (why[i]) why[i] = 0;
      why[R_AGE]            = age_due;
      why[R_HIGH_WATER]     = in.status.high_water;
      why[R_LOG_HIGH_WATER] = in.log_high_water;
      why[R_STORE_WAIT]     = in.status.store_wait;
      why[R_DEV_UNCONF]     = in.status.devload_wait_unconf;
      why[R_DEV_LOG]        = in.status.devload_wait_log;
      why[R_DEV_CONFIRM]    = in.status.devload_wait_confirm;
      why[R_APPLY]          = phase == A_CLOSE;
      why[R_HALT_BOTH]      = in.ctl.halt_both | in.ctl.safe_state;
      level                 = 0;
      foreach (why[i]) level |= why[i];
      if (beat_valid) begin
        why[R_COUNT] = beat_last && instr_count + 1 == interval;
        why[R_STORES] = store && store_count + 1 == EPOCH_STORE_LIMIT;
        why[R_ACTUATOR] = actuator;
        why[R_IRQ] = irq_entry;
        exp_close = beat_last && (level || why[R_COUNT] || why[R_STORES] || actuator || irq_entry);
      end else begin
        exp_close = instr_count > 0 && !open_mid && level;
      end
      if (in.ctl.flush) exp_close = 0;

      // Halt for the next cycle
      closed_after = closed.size() - int'(in.confirm.valid) + int'(exp_close);
      apply_halt = (phase == A_CLOSE && (exp_close || (!open_busy && !beat_valid))) ||
          phase == A_DRAIN || phase == A_SETTLE || phase == A_LOAD;
      exp_halt = closed_after >= MAX_UNCONFIRMED || apply_halt || in.ctl.halt_both ||
          in.ctl.safe_state || in.log_irq_halt;
      abort_now = in.ctl.recovery || in.ctl.halt_both || in.ctl.hold_confirm || in.ctl.safe_state ||
          out.fault.valid;

      check(out.close.valid == exp_close, $sformatf(
            "close %0b, expected %0b", out.close.valid, exp_close));
      if (exp_close && out.close.valid) begin
        check(out.close.epoch == EPOCH_ID_W'(open_id), "close epoch");
        check(out.close.count == ICOUNT_W'(instr_count + int'(beat_last)), $sformatf(
              "close count %0d, expected %0d", out.close.count, instr_count + int'(beat_last)));
      end
      check(out.halt == exp_halt, $sformatf("halt %0b, expected %0b", out.halt, exp_halt));
      check(out.apply_load == (phase == A_LOAD && !abort_now), "apply load");
      check(out.preload == out.apply_load, "preload with apply load");
      check(closed_after <= MAX_UNCONFIRMED, "more than three unconfirmed epochs");
      if (closed_after >= MAX_UNCONFIRMED) limit_halts++;

      // Apply sequence
      ready = closed.size() == 0 && !open_busy && !in.status.owed && !in.status.device_busy &&
          !in.merge_busy && !in.log_replay;
      phase_next = phase;
      case (phase)
        A_IDLE:
        if (in.apply_req && !in.log_replay && !abort_now) begin
          phase_next = A_HOLD;
          hold_wait  = HOLD_CYCLES;
        end
        A_HOLD:
        if (hold_wait > 0) begin
          hold_wait--;
        end else if (in.status.device_busy) begin
          busy_waits++;
        end else begin
          phase_next = A_CLOSE;
        end
        A_CLOSE: if (apply_halt) phase_next = A_DRAIN;
        A_DRAIN:
        if (ready) begin
          phase_next = A_SETTLE;
          settle     = int'(in.cfg.delay);
        end
        A_SETTLE:
        if (!ready) phase_next = A_DRAIN;
        else if (settle <= 1) phase_next = A_LOAD;
        else settle--;
        A_LOAD: begin
          phase_next = A_IDLE;
          if (!abort_now) loads++;
        end
        default: phase_next = A_IDLE;
      endcase
      if (abort_now && phase != A_IDLE) begin
        if (phase != A_LOAD) aborts++;
        phase_next = A_IDLE;
      end
      phase = phase_next;

      // Confirm of the oldest closed epoch
      if (in.confirm.valid) begin
        check(closed.size() != 0 && closed[0] == int'(in.confirm.epoch),
              "confirm of a wrong epoch");
        if (closed.size() != 0) void'(closed.pop_front());
      end

      // Primary beat
      if (beat_valid && !in.ctl.flush) begin
        if (!open_busy) begin
          open_busy = 1;
          first_cycle = cycle;
          starts[open_id] = '{
              epoch: EPOCH_ID_W'(open_id),
              start_idx: pri_count,
              start_pc: in.beat.pc
          };
        end
        open_mid = !beat_last;
        if (beat_last) begin
          instr_count++;
          commits++;
          pri_count++;
          next_pc = in.beat.next_pc;
          if (store) store_count++;
        end
      end
      if (exp_close) begin
        closes++;
        foreach (why[i]) if (why[i]) reasons[i]++;
        closed.push_back(open_id);
        waiting[open_id]     = 1;
        close_cycle[open_id] = cycle;
        open_id              = (open_id + 1) % 4;
        open_busy            = 0;
        open_mid             = 0;
        instr_count          = 0;
        store_count          = 0;
      end

      // Checker
      if (in.chk_last) chk_count++;
      if (in.chk_close.valid) waiting[in.chk_close.epoch] = 0;

      // Watchdog and WFI
      if (beat_valid) wd_count = 0;
      else if (!in.status.owed && !in.core_halt && !wfi_idle) wd_count++;
      if (beat_valid) wfi_idle = beat_last && in.beat.wfi;

      // Rollback and halt of both cores
      if (in.ctl.flush) begin
        rollback = oldest();
        flushes++;
        closed.delete();
        open_id     = int'(rollback.epoch);
        open_busy   = 0;
        open_mid    = 0;
        instr_count = 0;
        store_count = 0;
        pri_count   = rollback.start_idx;
        chk_count   = rollback.start_idx;
        next_pc     = rollback.start_pc;
        wfi_idle    = 0;
        muted       = 0;
      end
      if (in.ctl.flush || in.ctl.halt_both) begin
        foreach (waiting[i]) waiting[i] = 0;
        wd_count = 0;
      end
      confirmed_exp = closed.size() == 0 && !open_busy;
      flushed = in.ctl.flush;

      // Fault conditions of this cycle
      masked = muted || in.ctl.hold_confirm || in.ctl.halt_both || in.ctl.safe_state ||
          in.ctl.flush;
      // The checker can pass the primary for a cycle only at the edge of a count, so
      // the ahead fault is required only when the condition persists
      cond[F_AHEAD] = chk_start > pri_start;
      cond[F_TIMEOUT] = 0;
      foreach (waiting[i]) begin
        if (waiting[i] && cycle >= close_cycle[i] + in.cfg.delay + CHECKER_MARGIN + 1)
          cond[F_TIMEOUT] = 1;
      end
      cond[F_WATCHDOG] = wd_count >= int'(in.cfg.watchdog);
      foreach (cond[i]) begin
        if (cond[i] && !masked) begin
          if (seen_first[i] < 0) seen_first[i] = cycle;
          seen_last[i] = cycle;
        end else begin
          seen_first[i] = -1;
        end
      end
      cycle++;
    endfunction
  endclass

endpackage
