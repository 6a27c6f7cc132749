// ============================================================================
// bya_tb_tests_probe.svh : top-level tests, corner probes
// ============================================================================

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  // Recovery and replay both over, by STATUS
  task wait_recovery_over(int unsigned limit = 4000);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
    end while ((status[STATUS_RECOVERY] || status[STATUS_REPLAY]) && polls < limit);
    if (status[STATUS_RECOVERY] || status[STATUS_REPLAY]) begin
      tb_error($sformatf("recovery or replay still active after %0d polls (STATUS 0x%08x)", polls,
                         status));
    end
  endtask

  // Cycle of the primary's next accepted data request to addr, or -1
  task wait_request(logic [31:0] addr, int unsigned limit, output longint seen);
    int unsigned waited;
    seen   = -1;
    waited = 0;
    while (seen < 0 && waited < limit) begin
      @(negedge clk);
      waited++;
      if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt &&
          pri_data_req.addr == addr) begin
        seen = longint'(cycle);
      end
    end
    if (seen < 0) tb_error($sformatf("no data request to 0x%08x within %0d cycles", addr, limit));
  endtask

  // ==========================================================================
  // Rollback with the store FIFO full
  // ==========================================================================
  // D 32 and INTERVAL 16, writes answered after 250 to 350 cycles and B and R
  // valid held back. Once a store has waited 16 cycles for its slot, the
  // primary's store is upset. Loads read words stored two or one stores
  // earlier, so they take bytes from the FIFO. Everything from the upset on
  // must be dropped, and the rest written once and in order.
  task test_probe_fifo_full_rollback();
    seq_op_t ops[$];
    longint fault_cycle;
    int held;
    int peak;
    bit request_write;
    int unsigned corrupt_at;
    bit armed;
    max_cycles = 150_000;
    configure(32, 16);
    u_mem.write_latency_min = 250;
    u_mem.write_latency_max = 350;
    u_mem.ready_percent     = 50;
    u_mem.valid_percent     = 30;
    for (int i = 0; i < 400; i++) begin
      ops.push_back(op_store(DATA_BASE + 32'h100 + 32'(4 * (i % 96)), 32'h0F00_0000 + i,
                             (i % 5 == 0) ? 4'b0110 : 4'hF));
      if (i % 6 == 5) begin
        ops.push_back(op_load(3 + i % 20, DATA_BASE + 32'h100 + 32'(4 * ((i - 2) % 96))));
        ops.push_back(op_load(4 + i % 20, DATA_BASE + 32'h101 + 32'(4 * ((i - 1) % 96)), 2'd0));
      end
    end
    start_program(ops, 1'b0);
    armed      = 1'b0;
    corrupt_at = 0;
    held       = 0;
    peak       = 0;
    request_write = 1'b0;
    while (!armed && longint'(cycle) < 60_000 && !primary_finished()) begin
      @(negedge clk);

      // Entries held: slots granted to stores less write responses
      if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt) begin
        request_write = pri_data_req.write;
      end
      if (pri_core_in.data_rsp_valid && request_write) held++;
      if (axi_bvalid && axi_bready) held--;
      if (held > peak) peak = held;
      if (pri_retired() > 100 && store_outstanding && longint'(cycle) - store_request_cycle > 16 &&
          !pri_restore.active) begin
        corrupt_at = pri_retired();
        u_seq_pri.corrupt_commit(corrupt_at, 32'h0000_F000);
        armed = 1'b1;
      end
    end
    if (!armed) begin
      tb_error($sformatf("no store waited for a FIFO slot (at most %0d entries)", peak));
      return;
    end
    $display("tb: store of instruction %0d upset while waiting for a slot, %0d slots held by the count at the ports",
             corrupt_at, held);
    wait_quiet(100_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    if (u_seq_pri.rewind_count != 1 || u_seq_chk.rewind_count != 1) tb_error("cores not restored once");
  endtask

  // ==========================================================================
  // Read error on a device read pending at a rollback
  // ==========================================================================
  // A latched register in the window answers SLVERR after 250 cycles, so the
  // rollback comes while the read is in flight. The re-executed load must take
  // the logged error as an access fault, without a second read.
  task test_probe_devread_error_pending();
    seq_op_t ops[$];
    longint fault_cycle;
    longint read_issue;
    longint read_return;
    logic [1:0] read_resp;
    logic [31:0] sensor;
    int unsigned reads;
    bit done;
    max_cycles = 60_000;
    sensor = SENSOR_BASE + 32'h240;
    declare_latched(sensor, 32'hFFFF_FFFC);
    u_mem.preload_latched(sensor, 32'h5E45_0240);
    u_mem.read_error_at[sensor] = 1'b1;
    set_spec_window(sensor, 32'hFFFF_FFFC);
    configure(16, 64);
    u_mem.device_latency = 250;
    u_seq_pri.expect_access_fault = 1'b1;
    u_seq_chk.expect_access_fault = 1'b1;
    alu_program(ops, 64);
    ops.push_back(op_load(31, sensor));
    ops.push_back(op_alu(10, 32'h1, 31));
    filler(ops, 100);
    u_seq_chk.corrupt_commit(10, 32'h0000_0080);
    start_program(ops, 1'b0);
    read_issue  = -1;
    read_return = -1;
    read_resp   = RESP_OKAY;
    reads       = 0;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && axi_araddr == sensor) begin
          reads++;
          if (read_issue < 0) read_issue = longint'(cycle);
        end
        if (read_issue >= 0 && read_return < 0 && axi_rvalid && axi_rready) begin
          read_return = longint'(cycle);
          read_resp   = axi_rresp;
        end
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: device read issued at %0d, returned at %0d (resp %0d), restore %0d to %0d",
             read_issue, read_return, read_resp, restore_start_cycle, restore_end_cycle);
    if (!(read_issue >= 0 && read_issue < restore_start_cycle && read_return > restore_start_cycle)) begin
      tb_error("the device read was not in flight when the rollback started");
    end
    if (reads != 1 || u_mem.sensor_reads[sensor] != 1) tb_error($sformatf("sensor read %0d times", reads));
    if (u_seq_pri.access_faults != 1 || u_seq_chk.access_faults != 1) begin
      tb_error($sformatf("access-fault traps %0d and %0d, expected one in each core",
                         u_seq_pri.access_faults, u_seq_chk.access_faults));
    end
    expect_register(IMG_MCAUSE, 32'd5, "mcause");
    expect_register(IMG_MTVAL, sensor, "mtval");
    expect_register(10, 32'h0202_0203, "value after one handler run");
  endtask

  // ==========================================================================
  // Write error on a confirmed store during a rollback
  // ==========================================================================
  // Two confirmed stores, one to RAM and one to the actuator, get SLVERR on B
  // while a later epoch is rolled back. A checked read of the actuator region
  // then waits for that failed B. Nothing is written twice, the error is
  // recorded, and the read goes on.
  task test_probe_werr_rollback();
    seq_op_t ops[$];
    longint fault_cycle;
    longint error_b[$];
    logic [31:0] status;
    logic [31:0] err_data;
    logic [31:0] err_act;
    logic [31:0] act_read;
    int unsigned during;
    bit done;
    max_cycles = 60_000;
    configure(8, 16);
    u_mem.write_latency_min = 50;
    u_mem.write_latency_max = 90;
    err_data = DATA_BASE + 32'h48;
    err_act  = ACTUATOR_BASE + 32'h8;
    act_read = ACTUATOR_BASE + 32'hC;
    u_mem.write_error_at[err_data] = 1'b1;
    u_mem.write_error_at[err_act]  = 1'b1;
    u_mem.write_word(act_read, 32'hAC7E_000C);
    alu_program(ops, 10);
    for (int i = 0; i < 4; i++) ops.push_back(op_store(DATA_BASE + 32'h40 + 32'(4 * i), 32'h5700_0040 + i, 4'hF));
    ops.push_back(op_store(err_act, 32'hAC70_0008, 4'hF));
    alu_program(ops, 24);
    ops.push_back(op_load(31, act_read));
    ops.push_back(op_alu(10, 32'h1, 31));
    filler(ops, 40);
    u_seq_chk.corrupt_commit(20, 32'h0000_0040);
    start_program(ops, 1'b0);
    done = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_bvalid && axi_bready && axi_bresp != RESP_OKAY) error_b.push_back(longint'(cycle));
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    during = 0;
    foreach (error_b[i]) begin
      $display("tb: failed B at %0d (fault %0d, restore %0d to %0d)", error_b[i], fault_cycle,
               restore_start_cycle, restore_end_cycle);
      if (error_b[i] >= fault_cycle && error_b[i] <= restore_end_cycle) during++;
    end
    if (error_b.size() != 2) tb_error($sformatf("%0d failed write responses, expected 2", error_b.size()));
    if (during == 0) tb_error("no failed write response arrived during the rollback");
    apb_read(REG_STATUS, status);
    if (!status[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error low after failed writes");
    apb_expect(REG_WERR_ADDR, err_data, "WERR_ADDR");
    if (u_mem.device_write_count[err_act] != 1) begin
      tb_error($sformatf("failed actuator write issued %0d times", u_mem.device_write_count[err_act]));
    end
    expect_reads(act_read, 1, "actuator register");
    expect_register(10, 32'hAC7E_000D, "actuator read");
  endtask

  // ==========================================================================
  // Interrupt during the restore or the replay
  // ==========================================================================
  // Four latched reads sit in the failed epoch, so replay lasts past the
  // restore. The line rises during the restore, or after the first replayed
  // read. Live lines are masked until the last entry is consumed, so the trap
  // comes after the last logged read and there is no replay difference.
  task test_probe_irq_recovery(bit in_replay);
    seq_op_t ops[$];
    longint fault_cycle;
    longint raise_cycle;
    int unsigned first_entry;
    int unsigned last_entry;
    int trap_index;
    bit done;
    max_cycles = 60_000;
    spec_setup(8, 64);
    u_ref.strict_replay = 1'b0;
    ops.push_back(op_irq_enable());
    filler(ops, 20);
    first_entry = ops.size();
    for (int i = 0; i < 4; i++) begin
      last_entry = ops.size();
      ops.push_back(op_load(20 + i, LATCHED_BASE + 32'h30 + 32'(4 * i)));
      filler(ops, 3);
    end
    filler(ops, 10);
    ops.push_back(op_load(25, SEQUENCE_BASE));
    filler(ops, 60);
    u_seq_chk.corrupt_commit(last_entry + 2, 32'h0000_0100);
    start_program(ops, 1'b0);
    trap_index  = -1;
    raise_cycle = -1;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (restore_count != 0 && trap_index < 0 && pri_commit.valid && pri_commit.last &&
            pri_commit.trap && pri_commit.interrupt) begin
          trap_index = int'(pri_retired());
        end
      end
      begin
        if (!in_replay) begin
          while (!pri_restore.active) @(negedge clk);
          repeat (20) @(negedge clk);
        end else begin
          while (restore_count == 0) @(negedge clk);
          while (!(pri_commit.valid && pri_commit.last && pri_commit.mem_valid &&
                   pri_commit.mem_addr == LATCHED_BASE + 32'h30)) begin
            @(negedge clk);
          end
        end
        raise_irq(3'b001);
        raise_cycle = longint'(cycle);
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: line raised at %0d, restore %0d to %0d, trap at instruction %0d, last entry %0d",
             raise_cycle, restore_start_cycle, restore_end_cycle, trap_index, last_entry);
    if (u_ref.interrupts != 1) tb_error($sformatf("%0d interrupt entries, expected 1", u_ref.interrupts));
    if (trap_index < 0) tb_error("the raised line was never taken");
    else if (trap_index <= int'(last_entry)) begin
      tb_error($sformatf("interrupt taken at instruction %0d, before the last logged read at %0d",
                         trap_index, last_entry));
    end
    for (int i = 0; i < 4; i++) begin
      expect_reads(LATCHED_BASE + 32'h30 + 32'(4 * i), 1, "latched sample");
      expect_register(20 + i, latched_value(LATCHED_BASE + 32'h30 + 32'(4 * i)), "latched sample");
    end
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_register(25, sequence_value(0), "sequence word");
    expect_replay_diffs(0);
    if (first_entry == 0) tb_error("program has no logged read");
  endtask

  // ==========================================================================
  // WFI alone in its epoch, with the checker 32 cycles behind
  // ==========================================================================
  // An actuator write closes the epoch before the WFI, so the WFI opens the
  // next one and the age trigger closes it while the primary sleeps. The
  // checker's copy of the WFI is upset. The wake comes either before the
  // mismatch (and is logged) or long after the restore, with the watchdog at
  // its minimum of 64 cycles.
  task test_probe_wfi_boundary(bit wake_late);
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] cause;
    logic [31:0] instr_idx;
    int unsigned wfi_index;
    max_cycles = 60_000;
    configure(32, 16, 64);
    alu_program(ops, 20);
    ops.push_back(op_store(ACTUATOR_BASE + 32'h10, 32'hAC70_0010, 4'hF));
    wfi_index = ops.size();
    ops.push_back(op_wfi());
    alu_program(ops, 60);
    wfi_wake_delay = wake_late ? 200 : 6;
    u_seq_chk.corrupt_commit(wfi_index, 32'h0000_0004);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    read_fault(cause, instr_idx, fault_cycle);
    if (instr_idx != wfi_index) begin
      tb_error($sformatf("failed epoch starts at %0d, expected the WFI at %0d", instr_idx, wfi_index));
    end
    if (u_ref.interrupts != 0) tb_error($sformatf("%0d interrupt entries, expected none",
                                                  u_ref.interrupts));
    if (u_mem.device_writes.size() != 1) begin
      tb_error($sformatf("%0d actuator writes, expected 1", u_mem.device_writes.size()));
    end
    expect_replay_diffs(0);
  endtask

  // ==========================================================================
  // Retry budget
  // ==========================================================================
  // RETRY_BUDGET 3. Three checker faults, each after the previous recovery,
  // are rolled back. A fourth in the same window escalates with cause BUDGET
  // within 8 cycles. With a window of 3,000 cycles and the fourth fault more
  // than a window after the third rollback, it is rolled back instead.
  task test_probe_budget(bit past_window);
    seq_op_t ops[$];
    longint fault_cycle;
    longint third_restore;
    int unsigned at_instr;
    max_cycles = 120_000;
    configure(8, 64, WATCHDOG_RESET, 3, past_window ? 3000 : RETRY_WINDOW_RESET);
    alu_program(ops, 9000);
    start_program(ops, 1'b0);
    third_restore = -1;
    for (int n = 0; n < 4; n++) begin
      if (n == 3 && past_window) begin
        while (longint'(cycle) - third_restore < 3200) @(posedge clk);
      end else begin
        wait_cycles(60);
      end
      at_instr = chk_retired() + 48;
      u_seq_chk.corrupt_commit(at_instr, 32'h0000_0200 << n);
      $display("tb: fault %0d at checker instruction %0d, cycle %0d", n + 1, at_instr, cycle);
      while (restore_count == n && !safe_state && longint'(cycle) < max_cycles - 1000) @(posedge clk);
      if (safe_state) break;
      if (n == 2) third_restore = longint'(cycle);
      if (n < 3) begin
        wait_recovery_over();
        apb_write(REG_CTRL, CTRL_CLR_FAULT);
      end
    end
    if (!past_window) begin
      wait_quiet(20_000, 1'b1);
      if (!safe_state) begin
        tb_error("no safe state on the fourth fault in the window");
        return;
      end
      expect_fault(CAUSE_BUDGET, fault_cycle);
      measure("budget_fourth_to_safe_state", safe_state_cycle - fault_cycle, SAFE_STATE_BOUND);
      apb_expect(REG_ROLLBACKS, 32'd3, "ROLLBACKS");
      check_quiet_after_safe();
      return;
    end
    wait_quiet(40_000);
    check_end(4, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
  endtask

  // ==========================================================================
  // Apply written while a checked read waits
  // ==========================================================================
  // Each round pops the sample FIFO with a checked read. The apply of round k
  // changes D between 32 and 3 and is written 4k cycles after the pop's
  // request is accepted, so at D 32 it sweeps the wait for the checker's
  // request. A held pop is classified again after the load and must be read
  // once, with its own sample.
  task test_probe_apply_checked_read();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    logic [31:0] popped[$];
    longint accepted[$];
    longint request;
    longint issue[$];
    longint applied[$];
    int unsigned rounds;
    bit done;
    max_cycles = 150_000;
    rounds = 12;
    device_setup();
    apply_start(32, 64);
    for (int k = 0; k < int'(rounds); k++) begin
      filler(ops, 30);
      ops.push_back(op_load(20, SEQUENCE_BASE));
      ops.push_back(op_alu(21, 32'h1, 20));
      filler(ops, 60);
    end
    cfg = model_cfg;
    cfg.delay = 3;
    write_shadows(cfg);
    done = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt &&
            pri_data_req.addr == SEQUENCE_BASE) accepted.push_back(longint'(cycle));
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && !pri_commit.mem_write &&
            !pri_commit.trap && pri_commit.mem_addr == SEQUENCE_BASE) popped.push_back(pri_commit.rd_value);
        if (axi_arvalid && axi_arready && axi_araddr == SEQUENCE_BASE) issue.push_back(longint'(cycle));
      end
      begin
        start_program(ops, 1'b0);
        for (int k = 0; k < int'(rounds); k++) begin
          // Shadows of round k are written before its pop
          if (k != 0) begin
            cfg = model_cfg;
            cfg.delay = (k % 2 == 0) ? 3 : 32;
            write_shadows(cfg);
          end
          while (accepted.size() <= k && longint'(cycle) < 100_000) @(negedge clk);
          if (accepted.size() <= k) begin
            tb_error($sformatf("pop %0d never accepted", k));
            break;
          end
          request = accepted[k];
          while (longint'(cycle) < request + 4 * k) @(posedge clk);
          applied.push_back(longint'(cycle));
          $display("tb: round %0d pop accepted at %0d, apply to D %0d written %0d cycles later", k,
                   request, cfg.delay, longint'(cycle) - request);
          apply_ctrl(cfg);
        end
        wait_quiet(100_000);
        done = 1'b1;
      end
    join
    check_end();
    foreach (issue[i]) $display("tb: pop %0d on AR at %0d", i, issue[i]);
    if (popped.size() != rounds) tb_error($sformatf("%0d pops committed, expected %0d", popped.size(), rounds));
    foreach (popped[k]) begin
      if (popped[k] != sequence_value(k)) begin
        tb_error($sformatf("pop %0d committed 0x%08x, expected 0x%08x", k, popped[k], sequence_value(k)));
      end
    end
    expect_reads(SEQUENCE_BASE, rounds, "sequence FIFO");
    if (u_mem.fifo_left(SEQUENCE_BASE) != 16 - rounds) begin
      tb_error($sformatf("%0d FIFO entries left, expected %0d", u_mem.fifo_left(SEQUENCE_BASE), 16 - rounds));
    end
  endtask

  // ==========================================================================
  // Checker fault during replay, after recovery has ended
  // ==========================================================================
  // Latched reads every second instruction fill the log over three epochs.
  // Once the first epoch after the restore is confirmed and replay is still
  // running, the checker is upset again. That is a second ordinary rollback,
  // which replays the remaining entries once more. A checked pop after the
  // reads must still be read once.
  task test_probe_checker_fault_in_replay();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] status;
    logic [31:0] sample;
    int unsigned logged_to;
    int unsigned second_at;
    int unsigned polls;
    bit injected;
    max_cycles = 80_000;
    spec_setup(32, 16);
    filler(ops, 20);
    for (int i = 0; i < 40; i++) begin
      ops.push_back(op_load(10 + i % 16, LATCHED_BASE + 32'h100 + 32'(4 * i)));
      filler(ops, 1);
    end
    ops.push_back(op_load(30, SEQUENCE_BASE));
    ops.push_back(op_alu(31, 32'h1, 30));
    filler(ops, 80);
    u_seq_chk.corrupt_commit(24, 32'h0000_0100);
    start_program(ops, 1'b0);
    while (!pri_restore.active && longint'(cycle) < 20_000) @(negedge clk);
    logged_to = u_ref.pri_max_idx;
    while (restore_count == 0 && longint'(cycle) < 20_000) @(negedge clk);

    // Recovery over while replay goes on
    injected = 1'b0;
    polls    = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
      if (!status[STATUS_RECOVERY] && status[STATUS_REPLAY]) begin
        second_at = chk_retired() + 2;
        u_seq_chk.corrupt_commit(second_at, 32'h0000_0400);
        injected = 1'b1;
      end
    end while (!injected && status[STATUS_REPLAY] && polls < 2000);
    $display("tb: first run reached instruction %0d, second fault at %0d (injected %0b)", logged_to,
             second_at, injected);
    if (!injected) tb_error("replay ended before recovery did, so no fault could be placed in it");
    else if (second_at >= logged_to) tb_error("second fault lies after the logged reads");
    wait_quiet(40_000);
    check_end(injected ? 2 : 1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    for (int i = 0; i < 40; i++) begin
      sample = LATCHED_BASE + 32'h100 + 32'(4 * i);
      expect_reads(sample, 1, "latched sample");
    end
    for (int i = 24; i < 40; i++) begin
      expect_register(10 + i % 16, latched_value(LATCHED_BASE + 32'h100 + 32'(4 * i)), "latched sample");
    end
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_register(31, sequence_value(0) + 1, "sequence word");
    expect_replay_diffs(0);
  endtask

  // ==========================================================================
  // Watchdog at its minimum
  // ==========================================================================
  // Fetches and loads answered after 70 to 110 cycles and writes after 120 to
  // 160, with ready and valid held back. The block owes the primary its
  // responses, so none of this is a divergence.
  task test_probe_watchdog_slow_bus();
    seq_op_t ops[$];
    max_cycles = 150_000;
    random_data_init(16);
    configure(8, 64, 64);
    u_mem.read_latency_min  = 70;
    u_mem.read_latency_max  = 110;
    u_mem.write_latency_min = 120;
    u_mem.write_latency_max = 160;
    u_mem.ready_percent     = 40;
    u_mem.valid_percent     = 60;
    store_program(ops, 120, 0);
    start_program(ops, 1'b1);
    wait_quiet(120_000);
    check_end();
  endtask

  // A latched read in the window takes 300 cycles and is still pending when
  // a rollback restores both cores. The re-executed load waits for the logged
  // data far longer than the watchdog of 64 cycles, and is owed it.
  task test_probe_watchdog_pending_replay();
    seq_op_t ops[$];
    longint fault_cycle;
    longint read_issue;
    longint read_return;
    logic [31:0] sensor;
    int unsigned reads;
    bit done;
    max_cycles = 60_000;
    sensor = SENSOR_BASE + 32'h280;
    declare_latched(sensor, 32'hFFFF_FFFC);
    u_mem.preload_latched(sensor, 32'h5E45_0280);
    set_spec_window(sensor, 32'hFFFF_FFFC);
    configure(16, 64, 64);
    u_mem.device_latency = 300;
    alu_program(ops, 64);
    ops.push_back(op_load(31, sensor));
    ops.push_back(op_alu(10, 32'h1, 31));
    alu_program(ops, 100);
    u_seq_chk.corrupt_commit(10, 32'h0000_0080);
    start_program(ops, 1'b0);
    read_issue  = -1;
    read_return = -1;
    reads       = 0;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && axi_araddr == sensor) begin
          reads++;
          if (read_issue < 0) read_issue = longint'(cycle);
        end
        if (read_issue >= 0 && read_return < 0 && axi_rvalid && axi_rready) read_return = longint'(cycle);
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: device read issued at %0d, returned at %0d, restore %0d to %0d", read_issue,
             read_return, restore_start_cycle, restore_end_cycle);
    if (!(read_issue >= 0 && read_issue < restore_start_cycle && read_return > restore_end_cycle + 64)) begin
      tb_error("the logged read did not keep the re-executed load waiting past the watchdog");
    end
    if (reads != 1 || u_mem.sensor_reads[sensor] != 1) tb_error($sformatf("sensor read %0d times", reads));
    expect_register(31, 32'h5E45_0280, "logged device data");
  endtask

  // ==========================================================================
  // Reset of the block around a checked read
  // ==========================================================================
  // The block and both cores are reset while a checked pop waits for the
  // checker's request, or after it is issued on AR and before R. After reset
  // the program pops again, and gets the next sample if the first pop reached
  // the device.
  task test_probe_reset_checked_read(bit issued);
    seq_op_t ops[$];
    seq_op_t rerun[$];
    longint request;
    bit ar_seen;
    int unsigned waited;
    max_cycles = 60_000;
    device_setup();
    configure(8, 64);
    u_mem.device_latency = 60;
    filler(ops, 30);
    ops.push_back(op_load(20, SEQUENCE_BASE));
    ops.push_back(op_alu(21, 32'h1, 20));
    filler(ops, 40);
    start_program(ops, 1'b0);
    wait_request(SEQUENCE_BASE, 5000, request);
    ar_seen = 1'b0;
    waited  = 0;
    if (issued) begin
      while (!ar_seen && waited < 500) begin
        @(negedge clk);
        waited++;
        if (axi_arvalid && axi_arready && axi_araddr == SEQUENCE_BASE) ar_seen = 1'b1;
      end
      if (!ar_seen) tb_error("the checked pop never reached AR");
      repeat (3) @(negedge clk);
      if (axi_rvalid) tb_error("the pop answered before the reset");
    end else begin
      repeat (4) begin
        @(negedge clk);
        if (axi_arvalid && axi_araddr == SEQUENCE_BASE) ar_seen = 1'b1;
      end
      if (ar_seen) tb_error("the checked pop left before the checker's request could arrive");
    end
    $display("tb: reset at cycle %0d, pop requested at %0d, issued %0b", cycle, request, ar_seen);
    reset_block(4);
    filler(rerun, 10);
    rerun.push_back(op_load(20, SEQUENCE_BASE));
    rerun.push_back(op_alu(21, 32'h1, 20));
    filler(rerun, 30);
    restart_after_reset(rerun);
    wait_quiet(40_000);
    check_end();
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO after reset");
    expect_register(20, sequence_value(issued ? 1 : 0), "pop after reset");
    if (u_mem.fifo_left(SEQUENCE_BASE) != (issued ? 14 : 15)) begin
      tb_error($sformatf("%0d FIFO entries left, expected %0d", u_mem.fifo_left(SEQUENCE_BASE),
                         issued ? 14 : 15));
    end
  endtask

  // ==========================================================================
  // Two faults in one epoch, one in each core
  // ==========================================================================
  // The primary's x5 is upset and reaches a commit nine instructions later,
  // and the checker's load three instructions after the upset returns wrong
  // data. One rollback restores both.
  task test_probe_two_faults();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] cause;
    logic [31:0] instr_idx;
    max_cycles = 60_000;
    random_data_init(16);
    configure(8, 64);
    store_program(ops, 300, 0);
    u_seq_pri.corrupt_register(128, 5, 32'h0000_0100);
    u_seq_chk.corrupt_load(131, 32'h0000_00FF);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    read_fault(cause, instr_idx, fault_cycle);
    if (instr_idx > 128) tb_error($sformatf("failed epoch starts at %0d, after the upset at 128", instr_idx));
    if (u_seq_pri.rewind_count != 1 || u_seq_chk.rewind_count != 1) tb_error("cores not restored once");
  endtask

  // ==========================================================================
  // Apply written during a restore
  // ==========================================================================
  // The apply changes D from 8 to 16 and INTERVAL to 32. It must stay pending
  // through recovery and replay, and then load.
  task test_probe_apply_in_restore();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    longint fault_cycle;
    logic [31:0] status;
    logic [31:0] active_delay;
    int unsigned polls;
    int unsigned recovery_polls;
    device_setup();
    set_spec_window(LATCHED_BASE, LATCHED_MASK);
    max_cycles = 60_000;
    apply_start(8, 64);
    filler(ops, 20);
    for (int i = 0; i < 3; i++) begin
      ops.push_back(op_load(20 + i, LATCHED_BASE + 32'h60 + 32'(4 * i)));
      filler(ops, 3);
    end
    filler(ops, 200);
    u_seq_chk.corrupt_commit(34, 32'h0000_0100);
    cfg = model_cfg;
    cfg.delay    = 16;
    cfg.interval = 32;
    write_shadows(cfg);
    start_program(ops, 1'b0);
    while (!pri_restore.active && longint'(cycle) < 20_000) @(negedge clk);
    follow_stop  = 1'b0;
    follow_armed = 1'b0;
    fork
      follow_delay(cfg.delay);
      begin
        apb_write(REG_CTRL, CTRL_APPLY);
        $display("tb: apply written at %0d, restore started at %0d", apb_driver.last_cycle,
                 restore_start_cycle);
        polls          = 0;
        recovery_polls = 0;
        do begin
          apb_read(REG_STATUS, status);
          polls++;
          if (status[STATUS_RECOVERY] || status[STATUS_REPLAY]) begin
            recovery_polls++;
            if (!status[STATUS_APPLY_PENDING]) tb_error("apply loaded during recovery or replay");
            apb_read(REG_DELAY + REG_ACTIVE_OFFSET, active_delay);
            if (active_delay != 32'd8) tb_error($sformatf("active DELAY %0d during recovery", active_delay));
          end else begin
            follow_armed = 1'b1;
          end
        end while (status[STATUS_APPLY_PENDING] && polls < 4000);
        if (status[STATUS_APPLY_PENDING]) tb_error("parameter apply never completed");
        models_take(cfg);
        follow_stop = 1'b1;
      end
    join
    u_ref.delay = cfg.delay;
    cfg_delay   = cfg.delay;
    $display("tb: %0d of %0d polls saw recovery or replay", recovery_polls, polls);
    if (recovery_polls == 0) tb_error("no poll saw the recovery, so the apply was not written inside it");
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'd16, "active DELAY");
    apb_expect(REG_INTERVAL + REG_ACTIVE_OFFSET, 32'd32, "active INTERVAL");
    for (int i = 0; i < 3; i++) begin
      expect_reads(LATCHED_BASE + 32'h60 + 32'(4 * i), 1, "latched sample");
      expect_register(20 + i, latched_value(LATCHED_BASE + 32'h60 + 32'(4 * i)), "latched sample");
    end
    expect_replay_diffs(0);
  endtask

  // ==========================================================================
  // Safe state with AXI transfers open
  // ==========================================================================
  // RETRY_BUDGET 0, so the first fault escalates. Stores drain against a
  // slow, stalling bus and a latched read takes 200 cycles, so reads and
  // writes are open when safe state is raised. Transfers already started
  // must complete, and no new one may start.
  task test_probe_safe_state_transfers();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] sensor;
    int ar_count;
    int r_count;
    int aw_count;
    int w_count;
    int b_count;
    int reads_open;
    int writes_open;
    int late_starts;
    bit ar_busy;
    bit aw_busy;
    bit w_busy;
    bit done;
    max_cycles = 60_000;
    sensor = SENSOR_BASE + 32'h2C0;
    declare_latched(sensor, 32'hFFFF_FFFC);
    u_mem.preload_latched(sensor, 32'h5E45_02C0);
    set_spec_window(sensor, 32'hFFFF_FFFC);
    configure(8, 16, WATCHDOG_RESET, 0, RETRY_WINDOW_RESET);
    u_mem.device_latency    = 200;
    u_mem.ready_percent     = 25;
    u_mem.write_latency_min = 40;
    u_mem.write_latency_max = 80;
    for (int i = 0; i < 60; i++) begin
      ops.push_back(op_store(DATA_BASE + 32'(4 * (i % 32)), 32'h5AFE_0000 + i, 4'hF));
      if (i == 48) ops.push_back(op_load(31, sensor));
    end
    filler(ops, 40);
    u_seq_chk.corrupt_commit(46, 32'h0000_0010);
    start_program(ops, 1'b0);
    ar_count    = 0;
    r_count     = 0;
    aw_count    = 0;
    w_count     = 0;
    b_count     = 0;
    late_starts = 0;
    ar_busy     = 1'b0;
    aw_busy     = 1'b0;
    w_busy      = 1'b0;
    reads_open  = -1;
    writes_open = -1;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (safe_state_cycle >= 0 && longint'(cycle) > safe_state_cycle) begin
          if ((axi_arvalid && !ar_busy) || (axi_awvalid && !aw_busy)) late_starts++;
          if (reads_open < 0) begin
            reads_open  = ar_count - r_count + int'(ar_busy);
            writes_open = aw_count - b_count + int'(aw_busy);
          end
        end
        if (axi_arvalid && axi_arready) ar_count++;
        if (axi_rvalid && axi_rready) r_count++;
        if (axi_awvalid && axi_awready) aw_count++;
        if (axi_wvalid && axi_wready) w_count++;
        if (axi_bvalid && axi_bready) b_count++;
        ar_busy = axi_arvalid && !axi_arready;
        aw_busy = axi_awvalid && !axi_awready;
        w_busy  = axi_wvalid && !axi_wready;
      end
      begin
        wait_quiet(20_000, 1'b1);
        if (safe_state) wait_cycles(1000);
        done = 1'b1;
      end
    join
    if (!safe_state) begin
      tb_error("no safe state with a retry budget of 0");
      return;
    end
    expect_fault(CAUSE_BUDGET, fault_cycle);
    measure("budget_zero_open_transfers_to_safe_state", safe_state_cycle - fault_cycle, SAFE_STATE_BOUND);
    $display("tb: at safe state %0d reads and %0d writes open; in all AR %0d R %0d AW %0d W %0d B %0d",
             reads_open, writes_open, ar_count, r_count, aw_count, w_count, b_count);
    if (reads_open <= 0 && writes_open <= 0) tb_error("no AXI transfer was open at safe state");
    if (ar_count != r_count) tb_error($sformatf("%0d reads never completed after safe state", ar_count - r_count));
    if (aw_count != w_count || aw_count != b_count) begin
      tb_error($sformatf("writes left open after safe state: AW %0d, W %0d, B %0d", aw_count, w_count, b_count));
    end
    if (ar_busy || aw_busy || w_busy) tb_error("a valid is still waiting at the end");
    if (late_starts != 0) tb_error($sformatf("%0d AXI transfers started in safe state", late_starts));
    check_quiet_after_safe();
  endtask

  // ==========================================================================
  // Checked read behind a failing epoch at D 32
  // ==========================================================================
  // The primary's last instruction before a checked pop is upset. The pop is
  // presented at the forced close, the checker then fails that epoch and
  // never presents its own request. The rollback must cancel the wait for
  // it, or a DEVREQ fault would land inside the restore and raise safe state.
  task test_probe_devreq_flush();
    seq_op_t ops[$];
    longint fault_cycle;
    longint request;
    max_cycles = 40_000;
    device_setup();
    configure(32, 64);
    filler(ops, 30);
    ops.push_back(op_load(21, SEQUENCE_BASE));
    ops.push_back(op_alu(22, 32'h1, 21));
    filler(ops, 60);
    u_seq_pri.corrupt_commit(29, 32'h0000_0400);
    request = -1;
    fork
      while (request < 0 && longint'(cycle) < 10_000) begin
        @(negedge clk);
        if (pri_data_req.valid && !pri_core_in.halt && pri_data_req.addr == SEQUENCE_BASE) begin
          request = longint'(cycle);
        end
      end
      begin
        start_program(ops, 1'b0);
        wait_quiet(20_000);
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: pop first presented at %0d, fault at %0d, restore %0d to %0d", request, fault_cycle,
             restore_start_cycle, restore_end_cycle);
    if (request < 0 || request >= restore_start_cycle ||
        request + cfg_delay + DEVREQ_MARGIN <= restore_start_cycle) begin
      tb_error("the pop was not presented with its checker window reaching into the restore");
    end
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_register(22, sequence_value(0) + 1, "pop");
  endtask

  // ==========================================================================
  // Interrupt while a checked read waits
  // ==========================================================================
  // With interrupts enabled and D 32, the line rises in the cycle the pop is
  // first presented, while it waits for its epoch and the checker. The core
  // takes the interrupt at the boundary if the pop is not yet accepted, and
  // runs the pop after the handler. Either way the register is read once, by
  // the pop that commits, and nothing is a fault.
  task test_probe_irq_checked_read();
    seq_op_t ops[$];
    longint presented;
    longint accepted;
    longint trap_cycle;
    int unsigned pops;
    bit done;
    max_cycles = 40_000;
    device_setup();
    configure(32, 64);
    ops.push_back(op_irq_enable());
    filler(ops, 30);
    ops.push_back(op_load(21, SEQUENCE_BASE));
    ops.push_back(op_alu(22, 32'h1, 21));
    filler(ops, 60);
    presented  = -1;
    accepted   = -1;
    trap_cycle = -1;
    pops       = 0;
    done       = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (presented < 0 && pri_data_req.valid && !pri_core_in.halt && pri_data_req.addr == SEQUENCE_BASE) begin
          presented = longint'(cycle);
          raise_irq(3'b100);
        end
        if (accepted < 0 && pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt &&
            pri_data_req.addr == SEQUENCE_BASE) accepted = longint'(cycle);
        if (trap_cycle < 0 && pri_commit.valid && pri_commit.last && pri_commit.trap &&
            pri_commit.interrupt) trap_cycle = longint'(cycle);
        if (axi_arvalid && axi_arready && axi_araddr == SEQUENCE_BASE) pops++;
      end
      begin
        start_program(ops, 1'b0);
        wait_quiet(20_000);
        done = 1'b1;
      end
    join
    $display("tb: pop presented at %0d, accepted at %0d, interrupt entry at %0d, %0d reads", presented,
             accepted, trap_cycle, pops);
    check_end();
    if (presented < 0) tb_error("the pop was never presented");
    if (u_ref.interrupts != 1) tb_error($sformatf("%0d interrupt entries, expected 1", u_ref.interrupts));
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_register(22, sequence_value(0) + 1, "pop");
  endtask

  // ==========================================================================
  // Apply while both cores sleep in WFI
  // ==========================================================================
  // A primary idle after WFI does not delay an apply, so an apply from D 8
  // to D 20 must load long before the wake, 1,500 idle cycles later.
  task test_probe_apply_in_wfi();
    seq_op_t ops[$];
    apply_cfg_t cfg;
    longint written;
    int unsigned wfi_index;
    max_cycles = 40_000;
    apply_start(8, 64);
    alu_program(ops, 40);
    wfi_index = ops.size();
    ops.push_back(op_wfi());
    alu_program(ops, 60);
    wfi_wake_delay = 1500;
    cfg = model_cfg;
    cfg.delay = 20;
    write_shadows(cfg);
    start_program(ops, 1'b0);
    while (!(u_seq_pri.idle_after_wfi() && pri_retired() == wfi_index + 1) && longint'(cycle) < 10_000) begin
      @(posedge clk);
    end
    wait_cycles(3 * cfg_interval + cfg_delay + 40);
    if (!u_seq_chk.idle_after_wfi()) tb_error("checker not idle in the WFI");
    written = longint'(cycle);
    apply_ctrl(cfg);
    if (irq != '0) tb_error("the wake came before the apply loaded");
    $display("tb: apply written at %0d, loaded by %0d, cores still asleep %0b", written, apb_last_cycle,
             u_seq_pri.idle_after_wfi() && u_seq_chk.idle_after_wfi());
    if (!u_seq_pri.idle_after_wfi()) tb_error("the primary left the WFI during the apply");
    wait_quiet(20_000);
    check_end();
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'd20, "active DELAY");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_probe(string name, output bit found);
    found = 1'b1;
    case (name)
      "probe_fifo_full_rollback":       test_probe_fifo_full_rollback();
      "probe_devread_error_pending":    test_probe_devread_error_pending();
      "probe_werr_rollback":            test_probe_werr_rollback();
      "probe_irq_in_restore":           test_probe_irq_recovery(1'b0);
      "probe_irq_in_replay":            test_probe_irq_recovery(1'b1);
      "probe_wfi_boundary_wake_early":  test_probe_wfi_boundary(1'b0);
      "probe_wfi_boundary_wake_late":   test_probe_wfi_boundary(1'b1);
      "probe_budget_fourth":            test_probe_budget(1'b0);
      "probe_budget_past_window":       test_probe_budget(1'b1);
      "probe_apply_checked_read":       test_probe_apply_checked_read();
      "probe_checker_fault_in_replay":  test_probe_checker_fault_in_replay();
      "probe_watchdog_slow_bus":        test_probe_watchdog_slow_bus();
      "probe_watchdog_pending_replay":  test_probe_watchdog_pending_replay();
      "probe_reset_checked_waiting":    test_probe_reset_checked_read(1'b0);
      "probe_reset_checked_issued":     test_probe_reset_checked_read(1'b1);
      "probe_two_faults":               test_probe_two_faults();
      "probe_apply_in_restore":         test_probe_apply_in_restore();
      "probe_safe_state_transfers":     test_probe_safe_state_transfers();
      "probe_devreq_flush":             test_probe_devreq_flush();
      "probe_irq_checked_read":         test_probe_irq_checked_read();
      "probe_apply_in_wfi":             test_probe_apply_in_wfi();
      default: found = 1'b0;
    endcase
  endtask
