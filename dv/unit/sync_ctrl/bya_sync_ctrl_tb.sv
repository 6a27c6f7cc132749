// ============================================================================
// bya_sync_ctrl_tb.sv : unit testbench of the sync controller
// ============================================================================

module bya_sync_ctrl_tb;
  import bya_pkg::*;
  import bya_sync_ctrl_model_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int HISTORY = 64;
  localparam int STALL_LIMIT = 4000;
  localparam int RESTORE_CYCLES = 24;
  localparam int FLUSH_CYCLE = 4;
  localparam int REPLAY_CYCLES = 30;
  localparam int MERGE_CYCLES = 3;
  localparam logic [XLEN-1:0] ACT_ADDR = 32'h5000_0040;
  localparam logic [XLEN-1:0] DEV_ADDR = 32'h4000_0010;
  localparam logic [XLEN-1:0] RAM_ADDR = 32'h8002_0000;
  localparam logic [XLEN-1:0] HANDLER_PC = 32'h8000_0100;

  typedef enum int {
    K_ALU,
    K_MULTI,
    K_STORE,
    K_ACT,
    K_IRQ,
    K_WFI,
    K_LONG,
    K_SWAIT,
    K_DUNC,
    K_DLOG,
    K_DEV,
    K_DCONF,
    K_NUM
  } kind_e;

  // Stage of a device read at which a directed apply request is written
  typedef enum int {
    S_REQUEST,
    S_ISSUED,
    S_ANSWERED,
    S_COMMIT,
    S_NUM
  } dev_stage_e;

  typedef struct {
    kind_e kind;
    int    beats;
    int    wait_cycles;
  } instr_t;

  typedef struct {
    bya_epoch_id_t epoch;
    bya_icount_t   count;
  } entry_t;

  typedef struct {
    longint        due;
    bya_epoch_id_t epoch;
  } pending_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic             clk = 1'b0;
  logic             rst_n;
  bya_cfg_t         cfg;
  bya_commit_beat_t pri_beat;
  bya_commit_beat_t pri_beat_q;
  bya_commit_beat_t chk_beat;
  bya_commit_beat_t chk_beat_q;
  bya_core_in_t     core_in;
  bya_epoch_event_t confirm;
  bya_epoch_event_t chk_close;
  bya_mem_status_t  status;
  logic             log_high_water;
  logic             log_irq_halt;
  logic             log_replay;
  logic             merge_busy;
  logic             apply_req;
  bya_rollback_t    ctl;

  logic             halt_d;
  logic             preload_d;
  logic             apply_load_d;
  logic             idle_q;
  logic             stall_q;
  bya_close_t       close_d;
  bya_epoch_id_t    epoch_q;
  bya_instr_idx_t   pri_idx_q;
  bya_instr_idx_t   chk_idx_q;
  bya_fault_t       fault_q;
  bya_epoch_info_t  oldest_q;
  logic             confirmed_q;
  logic             apply_hold_q;

  always #5 clk = ~clk;

  bya_sync_ctrl u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .cfg_i                   (cfg),
      .pri_sync_commit_i       (pri_beat),
      .pri_sync_core_in_i      (core_in),
      .sig_sync_pri_commit_q_i (pri_beat_q),
      .sig_sync_chk_commit_q_i (chk_beat_q),
      .sig_sync_confirm_q_i    (confirm),
      .sig_sync_chk_close_q_i  (chk_close),
      .mem_sync_status_q_i     (status),
      .log_sync_high_water_q_i (log_high_water),
      .log_sync_irq_halt_d_i   (log_irq_halt),
      .log_sync_replay_q_i     (log_replay),
      .ckpt_sync_merge_busy_q_i(merge_busy),
      .rcv_sync_ctl_q_i        (ctl),
      .rcv_sync_apply_req_q_i  (apply_req),
      .sync_stg_halt_d_o       (halt_d),
      .sync_stg_preload_d_o    (preload_d),
      .sync_sig_close_d_o      (close_d),
      .sync_mem_epoch_q_o      (epoch_q),
      .sync_all_pri_idx_q_o    (pri_idx_q),
      .sync_mem_chk_idx_q_o    (chk_idx_q),
      .sync_rcv_fault_q_o      (fault_q),
      .sync_rcv_oldest_q_o     (oldest_q),
      .sync_rcv_apply_load_d_o (apply_load_d),
      .sync_rcv_idle_q_o       (idle_q),
      .sync_rcv_unconfirmed_q_o(),
      .sync_rcv_stall_q_o      (stall_q),
      .sync_mem_confirmed_q_o  (confirmed_q),
      .sync_mem_apply_hold_q_o (apply_hold_q)
  );

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  string                         test_name;
  int unsigned                   seed;
  int                            run_cycles;
  int                            weight         [  K_NUM];
  int                            commit_pct;
  int                            wait_min;
  int                            wait_max;
  int                            wfi_min;
  int                            wfi_max;
  int                            hw_pct;
  int                            log_hw_pct;
  int                            irq_halt_pct;
  int                            fault_gap;
  int                            apply_gap;
  int                            confirm_lat;
  instr_t                        plan           [      $];
  bya_cfg_t                      cfg_next;
  bit                            random_cfg;

  // ==========================================================================
  // Environment state
  // ==========================================================================
  longint                        cyc;
  bya_sync_ctrl_model            model;
  int                            failures;
  bit                            reported;
  bit                            trace;

  bit                            cur_valid;
  instr_t                        cur;
  int                            beats_done;
  int                            pre_wait;
  int                            post_wfi;
  logic               [XLEN-1:0] pc;
  int                            store_seq;
  bit                            hang;
  bit                            hw_level;
  bit                            log_hw_level;
  longint                        last_commit;

  // Device read of the current instruction, as the memory path would handle it
  bit                            dev_issued;
  int                            read_wait;
  int                            check_wait;
  int                            held_requests;
  int                            checked_reads;
  int                            dev_reads;
  bit                            stage_apply;
  int                            stage_next;
  longint                        stage_after;
  int                            stage_applies  [  S_NUM];

  bya_commit_beat_t              history        [HISTORY];
  longint                        preload_cycle;
  bit                            chk_hang;
  int                            chk_extra;

  entry_t                        sync_fifo      [      $];
  int                            sig_count;
  pending_t                      confirms       [      $];
  int                            merge_left;

  bit                            rcv_active;
  bit                            rcv_recovering;
  longint                        rcv_start;
  longint                        replay_until;
  bit                            ext_fault;
  bit                            fault_once;

  logic                          halt_next;
  bya_commit_beat_t              pri_beat_next;
  bya_commit_beat_t              chk_beat_next;
  bya_epoch_event_t              confirm_next;
  bya_epoch_event_t              chk_close_next;
  bya_rollback_t                 ctl_next;
  bit                            cfg_load;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic instr_t make_instr(kind_e kind);
    instr_t instr;
    instr.kind = kind;
    instr.beats = kind == K_MULTI ? $urandom_range(4, 2) : kind == K_IRQ ? 4 : 1;
    instr.wait_cycles = kind == K_WFI ? $urandom_range(wfi_max, wfi_min) :
        $urandom_range(wait_max, wait_min);
    return instr;
  endfunction

  function automatic instr_t random_instr();
    int total = 0;
    int pick;
    foreach (weight[k]) total += weight[k];
    pick = $urandom_range(total - 1);
    foreach (weight[k]) begin
      if (pick < weight[k]) return make_instr(kind_e'(k));
      pick -= weight[k];
    end
    return make_instr(K_ALU);
  endfunction

  // ==========================================================================
  // Test setup
  // ==========================================================================
  task automatic setup();
    cfg          = CFG_RESET;
    cfg.interval = ICOUNT_W'(16);
    cfg.delay    = DELAY_W'(8);
    foreach (weight[k]) weight[k] = 0;
    weight[K_ALU] = 100;
    commit_pct    = 100;
    wait_min      = 10;
    wait_max      = 40;
    wfi_min       = 20;
    wfi_max       = 60;
    hw_pct        = 0;
    log_hw_pct    = 0;
    irq_halt_pct  = 0;
    fault_gap     = 0;
    apply_gap     = 0;
    confirm_lat   = 2;
    random_cfg    = 0;
    run_cycles    = 3000;

    case (test_name)
      "count":   ;
      "age_stall": begin
        cfg.interval = ICOUNT_W'(48);
        commit_pct = 25;
        weight[K_LONG] = 15;
      end
      "age_wfi": begin
        cfg.interval    = ICOUNT_W'(64);
        cfg.watchdog    = WDOG_W'(64);
        weight[K_WFI]   = 8;
        weight[K_MULTI] = 10;
        wfi_min         = 100;
        wfi_max         = 300;
        run_cycles      = 6000;
      end
      "stores": begin
        cfg.interval = ICOUNT_W'(256);
        weight[K_STORE] = 60;
      end
      "actuator": begin
        cfg.interval = ICOUNT_W'(256);
        weight[K_ACT] = 15;
        weight[K_STORE] = 20;
      end
      "irq": begin
        cfg.interval = ICOUNT_W'(256);
        weight[K_IRQ] = 15;
        commit_pct = 80;
      end
      "high_water": begin
        cfg.interval = ICOUNT_W'(256);
        hw_pct = 3;
        log_hw_pct = 3;
        weight[K_MULTI] = 30;
      end
      "forced": begin
        cfg.interval = ICOUNT_W'(256);
        weight[K_SWAIT] = 8;
        weight[K_DUNC] = 8;
        weight[K_DLOG] = 8;
        weight[K_MULTI] = 20;
      end
      "limit_d32": begin
        cfg.delay    = DELAY_W'(32);
        cfg.interval = ICOUNT_W'(256);
        repeat (30) begin
          plan.push_back(make_instr(K_ALU));
          plan.push_back(make_instr(K_ACT));
          plan.push_back(make_instr(K_ACT));
          plan.push_back(make_instr(K_ACT));
          plan.push_back(make_instr(K_ACT));
        end
        weight[K_ACT] = 40;
      end
      "multibeat": begin
        weight[K_MULTI] = 60;
        weight[K_IRQ] = 10;
        weight[K_STORE] = 20;
        commit_pct = 70;
        irq_halt_pct = 10;
        hw_pct = 2;
      end
      "wdog_devread": begin
        cfg.interval   = ICOUNT_W'(256);
        cfg.watchdog   = WDOG_W'(64);
        weight[K_LONG] = 3;
        wait_min       = 200;
        wait_max       = 500;
        run_cycles     = 6000;
      end
      "wdog_wfi": begin
        cfg.interval  = ICOUNT_W'(256);
        cfg.watchdog  = WDOG_W'(64);
        weight[K_WFI] = 3;
        wfi_min       = 200;
        wfi_max       = 500;
        run_cycles    = 6000;
      end
      "wdog_halt": begin
        cfg.delay    = DELAY_W'(32);
        cfg.watchdog = WDOG_W'(64);
        weight[K_ACT] = 10;
      end
      "wdog_hung": begin
        cfg.watchdog = WDOG_W'(64);
        weight[K_MULTI] = 20;
      end
      "timeout": weight[K_STORE] = 20;
      "ahead": begin
        weight[K_STORE] = 20;
        commit_pct = 30;
      end
      "ahead_wfi": begin
        repeat (40) plan.push_back(make_instr(K_ALU));
        plan.push_back('{kind: K_WFI, beats: 1, wait_cycles: 2000});
      end
      "apply": begin
        cfg.interval    = ICOUNT_W'(256);
        weight[K_MULTI] = 20;
        weight[K_LONG]  = 5;
        weight[K_STORE] = 20;
        commit_pct      = 80;
      end
      "apply_fault": begin
        weight[K_MULTI] = 20;
        weight[K_STORE] = 20;
        commit_pct      = 80;
      end
      "escalate": begin
        weight[K_MULTI] = 30;
        run_cycles = 1500;
      end
      "rollback": begin
        weight[K_MULTI] = 20;
        weight[K_STORE] = 20;
        weight[K_ACT]   = 5;
        commit_pct      = 80;
        fault_gap       = 400;
        run_cycles      = 6000;
      end
      "confirmed_commit": begin
        weight[K_WFI] = 10;
        weight[K_DCONF] = 3;
        wfi_min = 40;
        wfi_max = 120;
        run_cycles = 8000;
      end
      "forced_confirm": begin
        cfg.interval = ICOUNT_W'(256);
        weight[K_DCONF] = 8;
        weight[K_MULTI] = 20;
        weight[K_STORE] = 10;
      end
      "apply_device": begin
        cfg.interval = ICOUNT_W'(64);
        weight[K_DEV] = 15;
        weight[K_DUNC] = 5;
        weight[K_LONG] = 5;
        weight[K_STORE] = 10;
        wait_min = 20;
        wait_max = 60;
        commit_pct = 80;
        stage_apply = 1;
        run_cycles = 8000;
      end
      "random": begin
        foreach (weight[k]) weight[k] = 4;
        weight[K_ALU] = 60;
        weight[K_MULTI] = 20;
        weight[K_STORE] = 15;
        commit_pct = 70;
        hw_pct = 1;
        log_hw_pct = 1;
        irq_halt_pct = 2;
        fault_gap = 1500;
        apply_gap = 1200;
        random_cfg = 1;
        confirm_lat = $urandom_range(4, 1);
        cfg.delay = DELAY_W'($urandom_range(32, 1));
        run_cycles = 20000;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        failures++;
      end
    endcase
  endtask

  // Events placed at fixed cycles by the directed tests
  task automatic test_hooks();
    case (test_name)
      "wdog_hung": if (cyc == 500) hang = 1;
      "timeout": if (cyc == 500) chk_hang = 1;
      "ahead": if (cyc == 500) chk_extra = 20;
      "ahead_wfi": if (cyc == 400) chk_extra = 1;
      "apply": begin
        if (cyc == 400) begin
          apply_req = 1;
          cfg_next = cfg;
          cfg_next.delay = DELAY_W'(32);
          cfg_next.interval = ICOUNT_W'(64);
        end
        if (cyc == 1600) begin
          apply_req = 1;
          cfg_next = cfg;
          cfg_next.delay = DELAY_W'(3);
          cfg_next.interval = ICOUNT_W'(16);
        end
      end
      "wdog_halt": if (cyc == 400 || cyc == 1600) apply_req = 1;
      "escalate": if (cyc == 500) ext_fault = 1;
      "apply_fault": begin
        if (cyc == 400 || cyc == 1600) begin
          apply_req = 1;
          cfg_next = cfg;
          cfg_next.delay = DELAY_W'(cyc == 400 ? 20 : 5);
          cfg_next.interval = ICOUNT_W'(cyc == 400 ? 32 : 16);
          fault_once = 0;
        end
        if (cyc == 403) ext_fault = 1;
        // The second fault arrives once the apply holds the primary
        if (cyc > 1600 && apply_req && halt_d && !rcv_active && !rcv_recovering && !fault_once)
        begin
          ext_fault  = 1;
          fault_once = 1;
        end
      end
      default: ;
    endcase
    if (fault_gap != 0 && !rcv_active && $urandom_range(fault_gap - 1) == 0) ext_fault = 1;
    if (apply_gap != 0 && !apply_req && $urandom_range(apply_gap - 1) == 0) begin
      apply_req = 1;
      cfg_next  = cfg;
      if (random_cfg) begin
        cfg_next.delay = DELAY_W'($urandom_range(32, 1));
        cfg_next.interval = ICOUNT_W'($urandom_range(64, 16));
      end
    end
  endtask

  // ==========================================================================
  // Primary core
  // ==========================================================================
  function automatic bit device_kind(kind_e kind);
    return kind inside {K_LONG, K_DUNC, K_DLOG, K_DEV, K_DCONF};
  endfunction

  // Directed apply written at one stage of a device read's life, the stages in turn
  task automatic stage_hook(dev_stage_e stage);
    if (!stage_apply || apply_req || rcv_active || rcv_recovering) return;
    if (cyc < stage_after || int'(stage) != stage_next) return;
    apply_req = 1;
    cfg_next = cfg;
    cfg_next.delay = DELAY_W'($urandom_range(32, 1));
    stage_applies[stage]++;
    stage_next  = (stage_next + 1) % S_NUM;
    stage_after = cyc + 200;
  endtask

  task automatic drive_primary();
    pri_beat = '0;
    status   = '0;
    if (chance(hw_pct)) hw_level = !hw_level;
    status.high_water = hw_level;
    if (hang) return;
    if (post_wfi > 0) begin
      post_wfi--;
      return;
    end
    if (!cur_valid) begin
      cur        = plan.size() != 0 ? plan.pop_front() : random_instr();
      cur_valid  = 1;
      beats_done = 0;
      pre_wait   = cur.kind inside {K_LONG, K_SWAIT, K_DUNC, K_DLOG} ? cur.wait_cycles : 0;
      dev_issued = 0;
      read_wait  = 0;
      check_wait = -1;
    end

    // A device-class request that is not yet on AR waits while an apply holds it, and is
    // then not owed
    if (device_kind(cur.kind) && !dev_issued) begin
      if (apply_hold_q) begin
        status.request_held = 1;
        held_requests++;
        return;
      end
      stage_hook(S_REQUEST);
      if (cur.kind inside {K_DUNC, K_DLOG} && pre_wait > 0) begin
        status.owed                = 1;
        status.devload_wait_unconf = cur.kind == K_DUNC;
        status.devload_wait_log    = cur.kind == K_DLOG;
        status.request_held        = 1;
        pre_wait--;
        return;
      end
      // A checked read waits for its older instructions to be confirmed, then for the
      // checker's request
      if (cur.kind == K_DCONF && check_wait != 0) begin
        status.owed         = 1;
        status.request_held = 1;
        if (check_wait < 0 && confirmed_q) check_wait = int'(cfg.delay) + 5;
        if (check_wait < 0) status.devload_wait_confirm = 1;
        else check_wait--;
        return;
      end
      dev_issued = 1;
      dev_reads++;
      if (cur.kind == K_DCONF) checked_reads++;
      read_wait = cur.kind == K_LONG ? pre_wait : $urandom_range(6, 1);
      pre_wait  = 0;
      stage_hook(S_ISSUED);
    end

    // Device read on AR until R, then answered until its load commits
    if (dev_issued) begin
      status.device_busy = 1;
      if (read_wait > 0) begin
        status.owed = 1;
        read_wait--;
        return;
      end
      stage_hook(S_ANSWERED);
    end

    // Request waiting on the memory path
    if (pre_wait > 0) begin
      status.owed         = 1;
      status.store_wait   = cur.kind == K_SWAIT;
      status.request_held = cur.kind == K_SWAIT;
      pre_wait--;
      return;
    end
    if (core_in.halt || !chance(commit_pct)) return;

    pri_beat.valid    = 1;
    pri_beat.last     = beats_done + 1 == cur.beats;
    pri_beat.pc       = pc;
    pri_beat.next_pc  = cur.kind == K_IRQ ? HANDLER_PC : pc + 4;
    pri_beat.rd_valid = !(cur.kind inside {K_STORE, K_ACT, K_SWAIT, K_WFI});
    pri_beat.rd_index = IMAGE_IDX_W'(beats_done + 1);
    pri_beat.rd_value = $urandom;
    if (pri_beat.last) begin
      case (cur.kind)
        K_STORE, K_SWAIT, K_ACT: begin
          pri_beat.mem_valid = 1;
          pri_beat.mem_write = 1;
          pri_beat.mem_size  = 2'd2;
          pri_beat.mem_addr  = cur.kind == K_ACT ? ACT_ADDR : RAM_ADDR + 32'(4 * (store_seq % 64));
          pri_beat.mem_wdata = $urandom;
          pri_beat.mem_wstrb = 4'hF;
          store_seq++;
        end
        K_LONG, K_DUNC, K_DLOG, K_DEV, K_DCONF: begin
          pri_beat.mem_valid = 1;
          pri_beat.mem_size  = 2'd2;
          pri_beat.mem_addr  = DEV_ADDR;
          stage_hook(S_COMMIT);
        end
        K_IRQ: begin
          pri_beat.trap      = 1;
          pri_beat.interrupt = 1;
        end
        K_WFI: begin
          pri_beat.wfi = 1;
          post_wfi     = cur.wait_cycles;
        end
        default: ;
      endcase
      pc          = pri_beat.next_pc;
      cur_valid   = 0;
      last_commit = cyc;
    end
    beats_done++;
  endtask

  // ==========================================================================
  // Checker core, the primary's beats D cycles later
  // ==========================================================================
  task automatic drive_checker();
    longint from = cyc - longint'(cfg.delay);
    chk_beat = '0;
    if (!ctl.halt_both && !chk_hang && from > preload_cycle && from >= 0) begin
      chk_beat = history[from%HISTORY];
    end
    if (!chk_beat.valid && chk_extra > 0 && !ctl.halt_both) begin
      chk_beat.valid = 1;
      chk_beat.last  = 1;
      chk_extra--;
    end
  endtask

  // ==========================================================================
  // Signature unit emulation
  // ==========================================================================
  task automatic signature_side();
    chk_close_next = '0;
    confirm_next   = '0;
    if (merge_left > 0) merge_left--;
    if (ctl.flush) begin
      sync_fifo.delete();
      confirms.delete();
      sig_count = 0;
      return;
    end
    if (chk_beat_q.valid && chk_beat_q.last) sig_count++;
    if (sync_fifo.size() != 0 && sig_count == int'(sync_fifo[0].count)) begin
      chk_close_next = '{valid: 1'b1, epoch: sync_fifo[0].epoch};
      confirms.push_back('{due: cyc + 1 + confirm_lat, epoch: sync_fifo[0].epoch});
      void'(sync_fifo.pop_front());
      sig_count = 0;
    end
    if (close_d.valid) begin
      sync_fifo.push_back('{epoch: close_d.epoch, count: close_d.count});
      if (sync_fifo.size() > SYNC_FIFO_DEPTH) begin
        $display("ERROR cycle %0d: sync-point FIFO overflow", cyc);
        failures++;
      end
    end
    if (confirms.size() != 0 && confirms[0].due <= cyc + 1 && !ctl_next.hold_confirm) begin
      confirm_next = '{valid: 1'b1, epoch: confirms[0].epoch};
      void'(confirms.pop_front());
      merge_left = MERGE_CYCLES;
    end
  endtask

  // ==========================================================================
  // Recovery unit emulation
  // ==========================================================================
  task automatic recovery_side();
    longint step;
    if (!rcv_active && (fault_q.valid || ext_fault)) begin
      rcv_active = 1;
      rcv_start  = cyc;
    end
    ext_fault = 0;
    if (rcv_recovering && confirm.valid) rcv_recovering = 0;

    ctl_next = '0;
    // Escalation holds the safe state until reset instead of rolling back
    if (rcv_active && test_name == "escalate") begin
      ctl_next.safe_state = 1;
    end else if (rcv_active) begin
      step                   = cyc + 1 - rcv_start;
      ctl_next.hold_confirm  = 1;
      ctl_next.halt_both     = 1;
      ctl_next.flush         = step == FLUSH_CYCLE;
      // Keep both cores halted through the preload cycle, because this restore is shorter
      // than D and the emulated line still holds beats from before the fault
      ctl_next.preload       = step == RESTORE_CYCLES;
      ctl_next.release_cores = step == RESTORE_CYCLES;
      if (step > RESTORE_CYCLES) begin
        ctl_next.hold_confirm = 0;
        ctl_next.halt_both    = 0;
        rcv_active            = 0;
        rcv_recovering        = 1;
        replay_until          = cyc + 1 + REPLAY_CYCLES;
      end
    end
    ctl_next.recovery = rcv_active | rcv_recovering;

    // Restart the primary at the rollback point
    if (ctl.flush) begin
      cur_valid  = 0;
      pre_wait   = 0;
      post_wfi   = 0;
      hang       = 0;
      chk_hang   = 0;
      chk_extra  = 0;
      dev_issued = 0;
      read_wait  = 0;
      check_wait = -1;
      pc         = model.next_pc;
    end
    if (ctl.preload || preload_d) preload_cycle = cyc;
    if (apply_load_d) cfg_load = 1;
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================
  task automatic drive();
    ctl          = ctl_next;
    confirm      = confirm_next;
    chk_close    = chk_close_next;
    core_in      = '0;
    core_in.halt = halt_next;
    pri_beat_q   = pri_beat_next;
    chk_beat_q   = chk_beat_next;
    if (cfg_load) begin
      cfg       = cfg_next;
      apply_req = 0;
      cfg_load  = 0;
    end
    test_hooks();

    drive_primary();
    drive_checker();
    history[cyc%HISTORY] = pri_beat;
    if (chance(log_hw_pct)) log_hw_level = !log_hw_level;
    log_high_water = log_hw_level;
    log_irq_halt   = chance(irq_halt_pct);
    log_replay     = cyc < replay_until;
    merge_busy     = merge_left > 0;
  endtask

  task automatic evaluate();
    model_in_t  in;
    model_out_t out;
    in = '{
        cfg: cfg,
        beat: pri_beat,
        core_halt: core_in.halt,
        chk_last: chk_beat.valid & chk_beat.last,
        confirm: confirm,
        chk_close: chk_close,
        status: status,
        log_high_water: log_high_water,
        log_irq_halt: log_irq_halt,
        log_replay: log_replay,
        merge_busy: merge_busy,
        apply_req: apply_req,
        ctl: ctl
    };
    out = '{
        halt: halt_d,
        preload: preload_d,
        close: close_d,
        epoch: epoch_q,
        pri_idx: pri_idx_q,
        chk_idx: chk_idx_q,
        fault: fault_q,
        oldest: oldest_q,
        apply_load: apply_load_d,
        idle: idle_q,
        stall: stall_q,
        confirmed: confirmed_q,
        apply_hold: apply_hold_q
    };
    model.step(in, out);
    if (trace) begin
      $display(
          "%0d beat %0b%0b halt %0b close %0b/%0d/%0d pri %0d chk %0d cbeat %0b ctl %b fault %0b D %0d apply %0b/%0b",
          cyc, pri_beat.valid, pri_beat.last, halt_d, close_d.valid, close_d.epoch, close_d.count,
          pri_idx_q, chk_idx_q, chk_beat.valid, ctl, fault_q.valid, cfg.delay, apply_req,
          apply_load_d);
    end

    halt_next     = halt_d;
    pri_beat_next = pri_beat;
    chk_beat_next = chk_beat;
    recovery_side();
    signature_side();
  endtask

  // ==========================================================================
  // Result
  // ==========================================================================
  function automatic void expect_at_least(int value, int floor, string what);
    if (value < floor) begin
      $display("ERROR %s: %0d, expected at least %0d", what, value, floor);
      failures++;
    end
  endfunction

  function automatic void expect_faults(int ahead, int timeout, int watchdog);
    if (model.faults[F_AHEAD] != ahead || model.faults[F_TIMEOUT] != timeout ||
        model.faults[F_WATCHDOG] != watchdog) begin
      $display("ERROR faults ahead %0d timeout %0d watchdog %0d, expected %0d %0d %0d",
               model.faults[F_AHEAD], model.faults[F_TIMEOUT], model.faults[F_WATCHDOG], ahead,
               timeout, watchdog);
      failures++;
    end
  endfunction

  task automatic judge();
    case (test_name)
      "count": expect_at_least(model.reasons[R_COUNT], 20, "count closes");
      "age_stall": expect_at_least(model.reasons[R_AGE], 10, "age closes");
      "age_wfi": expect_at_least(model.reasons[R_AGE], 5, "age closes");
      "stores": expect_at_least(model.reasons[R_STORES], 10, "store closes");
      "actuator": expect_at_least(model.reasons[R_ACTUATOR], 10, "actuator closes");
      "irq": expect_at_least(model.reasons[R_IRQ], 10, "interrupt closes");
      "high_water": begin
        expect_at_least(model.reasons[R_HIGH_WATER], 5, "store high-water closes");
        expect_at_least(model.reasons[R_LOG_HIGH_WATER], 5, "log high-water closes");
      end
      "forced": begin
        expect_at_least(model.reasons[R_STORE_WAIT], 5, "store wait closes");
        expect_at_least(model.reasons[R_DEV_UNCONF], 5, "device wait closes");
        expect_at_least(model.reasons[R_DEV_LOG], 5, "log wait closes");
      end
      "limit_d32": begin
        expect_at_least(model.limit_halts, 20, "three-epoch halts");
        expect_at_least(model.reasons[R_ACTUATOR], 60, "actuator closes");
      end
      "multibeat": expect_at_least(model.closes, 50, "closes");
      "wdog_hung": begin
        expect_faults(0, 0, 1);
        expect_at_least(model.flushes, 1, "rollbacks");
      end
      "timeout": expect_faults(0, 1, 0);
      "ahead", "ahead_wfi": expect_faults(1, 0, 0);
      "apply": begin
        expect_at_least(model.loads, 2, "applies");
        expect_at_least(model.reasons[R_APPLY], 1, "apply closes");
      end
      "wdog_halt": expect_at_least(model.loads, 2, "applies");
      "apply_fault": begin
        expect_at_least(model.loads, 2, "applies");
        expect_at_least(model.aborts, 2, "aborted applies");
      end
      "escalate": begin
        expect_at_least(model.reasons[R_HALT_BOTH], 1, "escalation closes");
        expect_at_least(model.closes - model.reasons[R_HALT_BOTH], 20, "closes before escalation");
      end
      "rollback": begin
        expect_at_least(model.flushes, 5, "rollbacks");
        expect_at_least(model.reasons[R_HALT_BOTH], 1, "rollback closes");
      end
      "confirmed_commit": begin
        expect_at_least(model.confirmed_drops, 20, "commits with every epoch confirmed");
        expect_at_least(checked_reads, 5, "checked reads");
      end
      "forced_confirm": begin
        expect_at_least(model.reasons[R_DEV_CONFIRM], 5, "confirmation wait closes");
        expect_at_least(checked_reads, 10, "checked reads");
      end
      "apply_device": begin
        expect_at_least(model.loads, 4, "applies");
        expect_at_least(model.busy_waits, 10, "apply cycles waiting for device_busy");
        expect_at_least(held_requests, 1, "cycles with a device request held for an apply");
        foreach (stage_applies[i]) begin
          expect_at_least(stage_applies[i], 1, $sformatf(
                          "applies at device read stage %s", dev_stage_e'(i)));
        end
      end
      "random": begin
        expect_at_least(model.closes, 200, "closes");
        expect_at_least(model.flushes, 2, "rollbacks");
        expect_at_least(model.loads, 2, "applies");
      end
      default: ;
    endcase
    if (!(test_name inside {"wdog_hung", "timeout", "ahead", "ahead_wfi"})) expect_faults(0, 0, 0);
    expect_at_least(model.commits, 200, "commits");
  endtask

  task automatic report();
    failures += model.errors;
    failures += int'(u_dut.u_sync_ctrl_chk.fail_count);
    $display("summary: cycles %0d commits %0d closes %0d limit halts %0d applies %0d rollbacks %0d",
             cyc, model.commits, model.closes, model.limit_halts, model.loads, model.flushes);
    $display("summary: device reads %0d checked %0d held cycles %0d apply busy waits %0d",
             dev_reads, checked_reads, held_requests, model.busy_waits);
    $display("summary: confirmed cycles %0d commits while confirmed %0d", model.confirmed_cycles,
             model.confirmed_drops);
    reported = 1;
    if (failures == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  endtask

  final begin
    if (!reported) $display("TEST FAILED: %s", test_name);
  end

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    model         = new();
    failures      = 0;
    reported      = 0;
    cur_valid     = 0;
    pre_wait      = 0;
    post_wfi      = 0;
    pc            = RESET_PC;
    store_seq     = 0;
    hang          = 0;
    hw_level      = 0;
    log_hw_level  = 0;
    last_commit   = 0;
    dev_issued    = 0;
    read_wait     = 0;
    check_wait    = -1;
    held_requests = 0;
    checked_reads = 0;
    dev_reads     = 0;
    stage_apply   = 0;
    stage_next    = 0;
    stage_after   = 300;
    foreach (stage_applies[i]) stage_applies[i] = 0;
    preload_cycle  = -1;
    chk_hang       = 0;
    chk_extra      = 0;
    sig_count      = 0;
    merge_left     = 0;
    rcv_active     = 0;
    rcv_recovering = 0;
    rcv_start      = 0;
    replay_until   = 0;
    ext_fault      = 0;
    fault_once     = 0;
    halt_next      = 0;
    pri_beat_next  = '0;
    chk_beat_next  = '0;
    confirm_next   = '0;
    chk_close_next = '0;
    ctl_next       = '0;
    cfg_load       = 0;
    apply_req      = 0;
    foreach (history[i]) history[i] = '0;
    setup();
    cfg_next       = cfg;

    cyc            = 0;
    pri_beat       = '0;
    chk_beat       = '0;
    pri_beat_q     = '0;
    chk_beat_q     = '0;
    core_in        = '0;
    confirm        = '0;
    chk_close      = '0;
    status         = '0;
    ctl            = '0;
    log_high_water = 0;
    log_irq_halt   = 0;
    log_replay     = 0;
    merge_busy     = 0;
    rst_n          = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    while (cyc < run_cycles) begin
      @(negedge clk);
      drive();
      #1;
      evaluate();
      // Cycle watchdog of the bench
      if (cyc - last_commit > STALL_LIMIT) begin
        $display("ERROR cycle %0d: no primary commit for %0d cycles", cyc, STALL_LIMIT);
        failures++;
        break;
      end
      cyc++;
    end
    judge();
    report();
  end

endmodule
