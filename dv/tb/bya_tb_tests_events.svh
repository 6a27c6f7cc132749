// ============================================================================
// bya_tb_tests_events.svh : top-level tests, long core reset and meeting events
// ============================================================================

  // ==========================================================================
  // Cores held in reset
  // ==========================================================================
  localparam int unsigned EVENTS_RESET_DELAY    = 8;
  localparam int unsigned EVENTS_RESET_INTERVAL = 256;
  localparam int unsigned EVENTS_RESET_WATCHDOG = 4096;

  // Both cores stay in their own reset until the testbench cycle reaches
  // until_cycle. Cycle 0 is the first cycle after the block's reset.
  task events_hold(longint until_cycle);
    logic [31:0] value;
    bit          done;
    bit          reported;
    done     = 1'b0;
    reported = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (!reported && (safe_state || pri_restore.active || chk_restore.active)) begin
          tb_error($sformatf("cores in reset: safe state %0b, restore %0b %0b", safe_state,
                             pri_restore.active, chk_restore.active));
          reported = 1'b1;
        end
        if (!reported && (pri_commit.valid || chk_commit.valid || pri_fetch_req.valid ||
                          pri_data_req.valid || chk_fetch_req.valid || chk_data_req.valid)) begin
          tb_error("a core held in reset presents a beat or a request");
          reported = 1'b1;
        end
      end
      begin
        while (longint'(cycle) < until_cycle) begin
          wait_cycles(500);
          apb_read(REG_STATUS, value);
          if (value[STATUS_SAFE_STATE] || value[STATUS_RECOVERY] || value[STATUS_FAULT_VALID]) begin
            if (!reported) tb_error($sformatf("STATUS 0x%08x with the cores in reset", value));
            reported = 1'b1;
          end
        end
        done = 1'b1;
      end
    join
    $display("tb: cores released at cycle %0d", cycle);
    apb_expect(REG_FAULT_CAUSE, 32'h0, "FAULT_CAUSE after the hold");
    apb_expect(REG_ROLLBACKS, 32'h0, "ROLLBACKS after the hold");
    apb_expect(REG_CONFIRMED_EPOCHS, 32'h0, "CONFIRMED_EPOCHS after the hold");
  endtask

  // At the reset values the hold ends at cycle hold_cycles. Another watchdog
  // goes in by an apply, and the hold then runs from the end of that apply.
  task test_events_reset_hold(int unsigned watchdog, longint hold_cycles);
    seq_op_t ops[$];
    cfg_delay = EVENTS_RESET_DELAY;
    if (watchdog != EVENTS_RESET_WATCHDOG) begin
      configure(EVENTS_RESET_DELAY, EVENTS_RESET_INTERVAL, watchdog);
    end else begin
      apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(EVENTS_RESET_DELAY), "active DELAY");
      apb_expect(REG_WATCHDOG + REG_ACTIVE_OFFSET, 32'(EVENTS_RESET_WATCHDOG), "active WATCHDOG");
    end
    if (watchdog != EVENTS_RESET_WATCHDOG) hold_cycles += longint'(cycle);
    $display("tb: cores held in reset to cycle %0d, WATCHDOG %0d", hold_cycles, watchdog);
    events_hold(hold_cycles);

    // Normal operation afterwards
    random_data_init(16);
    random_program(ops, 400, 1'b1, 1'b0);
    start_program(ops, 1'b1);
    wait_quiet(60_000);
    check_end();
    apb_expect(REG_FAULT_CAUSE, 32'h0, "FAULT_CAUSE at the end");
  endtask

  // ==========================================================================
  // Epochs and restores seen by the testbench
  // ==========================================================================
  // Each close is kept with the run it ended in, where a run ends at a
  // restore. The close checker holds every close to the close triggers, so
  // the indices are legal epoch boundaries.
  typedef struct {
    longint unsigned end_idx;
    longint          cycle;
    int unsigned     run;
  } events_close_t;

  typedef struct {
    longint      start_cycle;
    longint      last_commit;
    logic [31:0] pc;
    int          restart_idx;
  } events_restore_t;

  events_close_t   events_closes[$];
  events_restore_t events_restores[$];
  longint          events_chk_commit[int unsigned];
  longint          events_last_commit;
  bit              events_stop;
  bit              events_hang_rerun;
  int unsigned     events_hang_offset;

  task events_watch();
    longint unsigned seen;
    bit              restoring;
    bit              fell;
    events_closes.delete();
    events_restores.delete();
    events_chk_commit.delete();
    events_last_commit = -1;
    seen      = u_close.closes;
    restoring = 1'b0;
    fell      = 1'b0;
    while (!events_stop) begin
      @(negedge clk);

      // Position after a restore, one cycle after its end
      if (fell) begin
        events_restores[$].restart_idx = int'(pri_retired());
        if (events_hang_rerun && events_restores.size() == 1) begin
          u_seq_pri.hang_at(pri_retired() + events_hang_offset);
          u_seq_chk.hang_at(pri_retired() + events_hang_offset);
        end
        fell = 1'b0;
      end

      if (u_close.closes != seen) begin
        seen = u_close.closes;
        events_closes.push_back('{u_close.pri_idx, longint'(cycle), events_restores.size()});
      end
      if (pri_commit.valid && pri_commit.last && !pri_restore.active) events_last_commit = longint'(cycle);
      if (chk_commit.valid && chk_commit.last && events_restores.size() == 0) begin
        events_chk_commit[chk_retired()] = longint'(cycle);
      end
      if (pri_restore.active && !restoring) events_restores.push_back('{longint'(cycle), events_last_commit, 'x, -1});
      if (pri_restore.active && pri_restore.write && pri_restore.index == IMG_PC) begin
        events_restores[$].pc = pri_restore.value;
      end
      fell      = restoring && !pri_restore.active;
      restoring = pri_restore.active;
    end
  endtask

  // Epochs standing before instruction idx when restore number run began:
  // closes of earlier runs up to their restore point, and every close of
  // this run so far. Also whether idx starts an epoch.
  function automatic int unsigned events_before(int unsigned run, longint unsigned idx,
                                                output bit is_start);
    int unsigned count;
    count    = 0;
    is_start = (idx == 0);
    foreach (events_closes[i]) begin
      if (events_closes[i].run > run) continue;
      if (events_closes[i].run < run &&
          events_closes[i].end_idx > longint'(events_restores[events_closes[i].run].restart_idx)) continue;
      if (events_closes[i].run == run && run < events_restores.size() &&
          events_closes[i].cycle > events_restores[run].start_cycle) continue;
      if (events_closes[i].end_idx <= idx) count++;
      if (events_closes[i].end_idx == idx) is_start = 1'b1;
    end
    return count;
  endfunction

  // ==========================================================================
  // One run of a meeting case
  // ==========================================================================
  typedef struct {
    int          setting;
    bit          safe;
    logic [31:0] cause;
    logic [31:0] instr_idx;
    logic [31:0] pc;
    longint      fault_cycle;
    int          restart_idx;
    logic [31:0] restore_pc;
    int unsigned confirmed;
    int unsigned expected;
    logic [31:0] status;
    longint      close_cycle;
    longint      last_commit;
    longint      offset;
  } events_step_t;

  localparam int unsigned EVENTS_A_DELAY     = 1;
  localparam int unsigned EVENTS_A_INTERVAL  = 152;
  localparam int unsigned EVENTS_A_TURNS     = 40;
  localparam int unsigned EVENTS_A_STOP      = 140;
  localparam int unsigned EVENTS_B_DELAY     = 5;
  localparam int unsigned EVENTS_B_INTERVAL  = 64;
  localparam int unsigned EVENTS_B_TURNS     = 24;
  localparam int unsigned EVENTS_B_READ      = 8 * 12 + 7;
  localparam int unsigned EVENTS_C_DELAY     = 32;
  localparam int unsigned EVENTS_C_INTERVAL  = 196;
  localparam int unsigned EVENTS_C_UPSET     = 150;
  localparam int unsigned EVENTS_C_STOP      = 3;
  localparam int unsigned EVENTS_MARGIN      = 16;
  localparam int unsigned EVENTS_LATENCY     = 2;
  localparam int unsigned EVENTS_PROBE_WATCH = 4096;
  localparam logic [31:0] EVENTS_FLIP        = 32'h0000_0010;

  // Loop turn of case A: six ALU instructions, a load inside the window, a store
  function void events_program_a(ref seq_op_t ops[$]);
    ops.delete();
    for (int unsigned turn = 0; turn < EVENTS_A_TURNS; turn++) begin
      for (int unsigned i = 0; i < 6; i++) ops.push_back(op_alu(1 + i, 32'(turn * 8 + i), i % 3));
      ops.push_back(op_load(10, LATCHED_BASE + 32'(4 * (turn % 16))));
      ops.push_back(op_store(DATA_BASE + 32'(4 * (turn % 16)), 32'(turn), 4'hF, 10));
    end
  endfunction

  // Loop turn of case B: seven ALU instructions and a FIFO pop outside the window
  function void events_program_b(ref seq_op_t ops[$]);
    ops.delete();
    for (int unsigned turn = 0; turn < EVENTS_B_TURNS; turn++) begin
      for (int unsigned i = 0; i < 7; i++) ops.push_back(op_alu(1 + i, 32'(turn * 8 + i), i % 3));
      ops.push_back(op_load(12, SEQUENCE_BASE));
    end
  endfunction

  task events_run(string kind, int setting, output events_step_t step);
    seq_op_t     ops[$];
    logic [31:0] value;
    longint      offset;
    bit          is_start;
    bit          escalates;
    fault_record_t record;
    int unsigned event_run;

    // Fresh block and cores for every step
    reset_block(4);
    rst_n = 1'b1;
    u_seq_pri.injections.delete();
    u_seq_chk.injections.delete();
    u_seq_pri.rewind_count = 0;
    u_seq_chk.rewind_count = 0;
    events_hang_rerun = 1'b0;

    // Fixed AXI latencies, so that every step repeats the same timing
    u_mem.read_latency_min  = EVENTS_LATENCY;
    u_mem.read_latency_max  = EVENTS_LATENCY;
    u_mem.write_latency_min = EVENTS_LATENCY;
    u_mem.write_latency_max = EVENTS_LATENCY;
    step = '{setting: setting, safe: 1'b0, cause: '0, instr_idx: '0, pc: '0, fault_cycle: -1,
             restart_idx: -1, restore_pc: 'x, confirmed: 0, expected: 0, status: '0,
             close_cycle: -1, last_commit: -1, offset: 0};

    case (kind)
      "a": begin
        declare_latched(LATCHED_BASE, LATCHED_MASK);
        set_spec_window(LATCHED_BASE, LATCHED_MASK);
        configure(EVENTS_A_DELAY, EVENTS_A_INTERVAL, setting);
        events_program_a(ops);
        u_seq_pri.hang_at(EVENTS_A_STOP);
        u_seq_chk.hang_at(EVENTS_A_STOP);
      end
      "b": begin
        u_mem.add_fifo(SEQUENCE_BASE, SEQUENCE_BYTES);
        for (int i = 0; i < 2 * EVENTS_B_TURNS; i++) u_mem.push_fifo(SEQUENCE_BASE, sequence_value(i));
        configure(EVENTS_B_DELAY, EVENTS_B_INTERVAL);
        u_mem.read_latency_min = setting;
        u_mem.read_latency_max = setting;
        events_program_b(ops);
        u_seq_chk.corrupt_request(EVENTS_B_READ, EVENTS_FLIP);
      end
      default: begin
        configure(EVENTS_C_DELAY, EVENTS_C_INTERVAL, setting);
        alu_program(ops, 700);
        u_seq_chk.corrupt_commit(EVENTS_C_UPSET, 32'h0000_0004);
        events_hang_rerun  = 1'b1;
        events_hang_offset = EVENTS_C_STOP;
      end
    endcase
    event_run = (kind == "c") ? 1 : 0;
    escalates = 1'b0;

    // Run, with CONFIRMED_EPOCHS read between the event and the restore's end
    events_stop = 1'b0;
    fork
      events_watch();
      begin
        start_program(ops, kind == "b");
        if (kind == "c") begin
          while (events_restores.size() == 0 || events_restores[0].restart_idx < 0) @(posedge clk);
          apb_write(REG_CTRL, CTRL_CLR_FAULT);
        end
        while (events_restores.size() <= event_run && !safe_state && !cores_finished()) @(posedge clk);
        if (safe_state) begin
          escalates = 1'b1;
          wait_cycles(20);
          apb_read(REG_CONFIRMED_EPOCHS, value);
          step.confirmed = value;
        end else if (events_restores.size() > event_run) begin
          apb_read(REG_CONFIRMED_EPOCHS, value);
          step.confirmed = value;
          if (!pri_restore.active) tb_error("CONFIRMED_EPOCHS read after the restore ended");
        end
        if (!escalates) wait_quiet(60_000);
        events_stop = 1'b1;
      end
    join

    // Outcome
    step.safe = escalates;
    apb_read(REG_STATUS, step.status);
    read_record(record);
    cycles_offset(offset);
    step.cause       = record.cause;
    step.instr_idx   = record.instr_idx;
    step.pc          = record.pc;
    step.fault_cycle = longint'(record.cycle) + offset;
    if (events_restores.size() > event_run) begin
      step.restart_idx = events_restores[event_run].restart_idx;
      step.restore_pc  = events_restores[event_run].pc;
      step.last_commit = events_restores[event_run].last_commit;
    end
    foreach (events_closes[i]) begin
      if (events_closes[i].run == event_run && events_closes[i].cycle >= step.last_commit &&
          step.close_cycle < 0) step.close_cycle = events_closes[i].cycle;
    end

    if (escalates) begin
      // Only the epochs before the first restore point were confirmed
      step.expected = events_before(0, events_restores[0].restart_idx, is_start);
      if (!step.status[STATUS_SAFE_STATE]) tb_error("safe state without STATUS.safe_state");
      if (record.instr_idx != 32'(events_restores[0].restart_idx) ||
          record.pc != op_pc(events_restores[0].restart_idx)) begin
        tb_error($sformatf("record names instruction %0d pc 0x%08x, yet the failed epoch starts at %0d",
                           record.instr_idx, record.pc, events_restores[0].restart_idx));
      end
      if (step.status[9:8] == 0) begin
        tb_error($sformatf("STATUS 0x%08x shows no unconfirmed epoch, yet instructions %0d to %0d were never confirmed",
                           step.status, events_restores[0].restart_idx,
                           events_restores[0].restart_idx + EVENTS_C_STOP - 1));
      end
    end else begin
      check_end(event_run + 1, 1'b1);
      if (!record.cause[31] || record.cause[3:0] != 4'((kind == "b") ? CAUSE_DEVREQ : CAUSE_WATCHDOG)) begin
        tb_error($sformatf("FAULT_CAUSE 0x%08x, expected a valid %s", record.cause,
                           (kind == "b") ? "DEVREQ" : "WATCHDOG"));
      end
      step.expected = events_before(event_run, record.instr_idx, is_start);
      if (!is_start) tb_error($sformatf("FAULT_INSTR_IDX %0d starts no epoch", record.instr_idx));
      if (record.instr_idx != 32'(step.restart_idx)) begin
        tb_error($sformatf("FAULT_INSTR_IDX %0d, yet the restore put the cores at instruction %0d",
                           record.instr_idx, step.restart_idx));
      end
      if (record.pc !== step.restore_pc) begin
        tb_error($sformatf("FAULT_PC 0x%08x, yet the restore wrote PC 0x%08x", record.pc, step.restore_pc));
      end
      if (record.pc != op_pc(record.instr_idx)) begin
        tb_error($sformatf("FAULT_PC 0x%08x is not the PC of instruction %0d", record.pc, record.instr_idx));
      end
      if (event_run == 0 && record.cause[9:8] != 2'(step.expected)) begin
        tb_error($sformatf("FAULT_CAUSE epoch %0d, yet %0d epochs come before it", record.cause[9:8],
                           step.expected));
      end
    end
    if (kind == "b") begin
      if (events_chk_commit.exists(EVENTS_B_READ - 1)) begin
        step.offset = step.fault_cycle - events_chk_commit[EVENTS_B_READ - 1];
      end else begin
        tb_error("the checker never committed the instruction before the checked read");
      end
    end
    if (step.confirmed != step.expected) begin
      tb_error($sformatf("CONFIRMED_EPOCHS %0d at the event, yet %0d epochs come before the one discarded",
                         step.confirmed, step.expected));
    end
    $display("tb: step %0d: %s, fault cycle %0d%s, record epoch %0d instruction %0d pc 0x%08x, restore to %0d pc 0x%08x, CONFIRMED_EPOCHS %0d (expected %0d), STATUS 0x%08x",
             setting, escalates ? "safe state" : "rollback", step.fault_cycle,
             (kind == "b") ? $sformatf(" (%0d after the checker's last beat before the checked read)", step.offset) : "",
             record.cause[9:8],
             record.instr_idx, record.pc, step.restart_idx, step.restore_pc, step.confirmed, step.expected,
             step.status);
  endtask

  // ==========================================================================
  // Meeting point of B
  // ==========================================================================
  // Each read latency gives its own epochs, and the event meets the confirm
  // of the epoch before the checked read at several of them. An event that
  // names an older epoch came no later than that confirm, and one that names
  // the checked read's own epoch came after it. The sweep must show both.
  function void events_meeting_b(events_step_t steps[$]);
    string older;
    string newer;
    older = "";
    newer = "";
    foreach (steps[i]) begin
      if (steps[i].instr_idx < EVENTS_B_READ) older = {older, $sformatf(" %0d (cycle %0d)", steps[i].setting,
                                                                           steps[i].fault_cycle)};
      else newer = {newer, $sformatf(" %0d", steps[i].setting)};
    end
    $display("tb: DEVREQ no later than the confirm at read latencies%s", older);
    $display("tb: DEVREQ after the confirm at read latencies%s", newer);
    if (older == "" || newer == "") tb_error("the read latencies never place the event on both sides of the confirm");
  endfunction

  // ==========================================================================
  // Sweeps across the meeting point
  // ==========================================================================
  // A and C step WATCHDOG one cycle at a time around the confirm of the last
  // epoch before the event, placed by a first run with a long watchdog. B
  // steps the AXI read latency, which moves the checked read against the
  // confirm of the epoch closed before it.
  task test_events_sweep(string kind);
    events_step_t steps[$];
    events_step_t step;
    int           low;
    int           high;
    int           meeting;
    int unsigned  errors_before;

    if (kind == "b") begin
      low  = 1;
      high = 16;
    end else begin
      events_run(kind, EVENTS_PROBE_WATCH, step);
      if (step.close_cycle < 0 || step.last_commit < 0) begin
        tb_error("the first run shows no close after the primary stopped");
        return;
      end
      low  = int'(step.close_cycle - step.last_commit) - int'(EVENTS_MARGIN / 2);
      high = int'(step.close_cycle - step.last_commit) + int'((kind == "a") ? EVENTS_A_DELAY : EVENTS_C_DELAY) +
             int'(EVENTS_MARGIN);
      if (low < 64) low = 64;
      $display("tb: the primary stops at cycle %0d and its last epoch closes at cycle %0d, so WATCHDOG runs from %0d to %0d",
               step.last_commit, step.close_cycle, low, high);
    end

    for (int setting = low; setting <= high; setting++) begin
      errors_before = total_errors();
      events_run(kind, setting, step);
      steps.push_back(step);
      if (total_errors() != errors_before) $display("tb: step %0d is inconsistent", setting);

      // At the meeting point C must end as one cycle earlier
      if (kind == "c" && steps.size() >= 2 && step.safe && steps[$-1].safe &&
          (step.status != steps[$-1].status || step.confirmed != steps[$-1].confirmed)) begin
        tb_error($sformatf("WATCHDOG %0d: safe state with STATUS 0x%08x and CONFIRMED_EPOCHS %0d, at %0d 0x%08x and %0d",
                           setting, step.status, step.confirmed, setting - 1, steps[$-1].status,
                           steps[$-1].confirmed));
      end
    end

    // The sweep must cross from the older outcome to the newer one
    if (kind == "b") begin
      events_meeting_b(steps);
      return;
    end
    meeting = -1;
    for (int i = 1; i < steps.size(); i++) begin
      if (kind == "c" ? (steps[i-1].safe && !steps[i].safe) :
                        (steps[i].instr_idx > steps[i-1].instr_idx)) begin
        if (meeting >= 0) tb_error("the outcome changes more than once across the sweep");
        meeting = i - 1;
      end
      if (kind == "c" && !steps[i-1].safe && steps[i].safe) tb_error("safe state again at a longer watchdog");
    end
    if (meeting < 0) begin
      tb_error($sformatf("the sweep from %0d to %0d never crosses the confirm", low, high));
    end else begin
      $display("tb: meeting point at WATCHDOG %0d, fault event in cycle %0d", steps[meeting].setting,
               steps[meeting].fault_cycle);
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_events(string name, output bit found);
    found = 1'b1;
    case (name)
      "events_reset_hold":       test_events_reset_hold(EVENTS_RESET_WATCHDOG, 12_800);
      "events_reset_hold_short": test_events_reset_hold(64, 640);
      "events_watchdog_confirm": test_events_sweep("a");
      "events_devreq_confirm":   test_events_sweep("b");
      "events_recovery_confirm": test_events_sweep("c");
      default: found = 1'b0;
    endcase
  endtask
