// ============================================================================
// bya_tb_tests_devread.svh : device reads, replay differences and apply hold
// ============================================================================

  // ==========================================================================
  // Device registers and checks
  // ==========================================================================
  localparam logic [31:0] EVENTS_VALUE = 32'h0000_0E07;

  function logic [31:0] sequence_value(int unsigned pop);
    return 32'h5E90_0000 | 32'(pop);
  endfunction

  // Latched samples, a sample sequence FIFO and a clear-on-read status
  function void device_setup();
    declare_latched(LATCHED_BASE, LATCHED_MASK);
    u_mem.add_fifo(SEQUENCE_BASE, SEQUENCE_BYTES);
    for (int i = 0; i < 16; i++) u_mem.push_fifo(SEQUENCE_BASE, sequence_value(i));
    u_mem.add_clear_on_read(EVENTS_ADDR, EVENTS_VALUE);
  endfunction

  // Window over the latched samples, loaded by the apply of configure
  task spec_setup(int unsigned delay, int unsigned interval,
                  int unsigned watchdog = WATCHDOG_RESET);
    device_setup();
    set_spec_window(LATCHED_BASE, LATCHED_MASK);
    configure(delay, interval, watchdog);
    apb_expect(REG_SPEC_BASE + REG_ACTIVE_OFFSET, LATCHED_BASE | SPEC_ENABLE, "active SPEC_BASE");
    apb_expect(REG_SPEC_MASK + REG_ACTIVE_OFFSET, LATCHED_MASK, "active SPEC_MASK");
  endtask

  function logic [31:0] latched_value(logic [31:0] addr);
    return {addr[15:0], 16'h1A7C};
  endfunction

  // A difference is counted and flagged, and is never a fault event by itself
  task expect_replay_diffs(int unsigned count);
    logic [31:0] value;
    logic [31:0] status;
    apb_read(REG_REPLAY_DIFFS, value);
    apb_read(REG_STATUS, status);
    $display("tb: REPLAY_DIFFS %0d, STATUS 0x%08x", value, status);
    if (value != count) tb_error($sformatf("REPLAY_DIFFS %0d, expected %0d", value, count));
    if (status[STATUS_REPLAY_DIFF] != (count != 0)) begin
      tb_error($sformatf("STATUS.replay_difference %0b with %0d differences expected",
                         status[STATUS_REPLAY_DIFF], count));
    end
  endtask

  task expect_reads(logic [31:0] addr, int unsigned count, string what);
    int unsigned seen;
    seen = u_ref.reads_at(addr);
    if (seen != count) tb_error($sformatf("%s at 0x%08x read %0d times, expected %0d", what, addr,
                                          seen, count));
  endtask

  task expect_register(int unsigned index, logic [31:0] want, string what);
    if (u_seq_pri.image_word(index) != want || u_seq_chk.image_word(index) != want) begin
      tb_error($sformatf("%s: x%0d is 0x%08x and 0x%08x, expected 0x%08x", what, index,
                         u_seq_pri.image_word(index), u_seq_chk.image_word(index), want));
    end
  endtask

  function void filler(ref seq_op_t ops[$], input int unsigned count);
    for (int i = 0; i < count; i++) ops.push_back(op_alu(1 + i % 8, 32'(i) * 32'h0104_0081, i % 5));
  endfunction

  // ==========================================================================
  // Corrupted device read, in and out of the window
  // ==========================================================================
  // The primary's load address is corrupted inside the window. The wrong,
  // latched register is read once, the signatures differ, and replay ends at
  // that entry, so the corrected run reads the right register.
  task test_r2_1_window(int unsigned delay);
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] sensor;
    logic [31:0] wrong;
    sensor = LATCHED_BASE + 32'h500;
    wrong  = sensor ^ 32'h10;
    spec_setup(delay, 64);
    filler(ops, 40);
    ops.push_back(op_load(31, sensor));
    ops.push_back(op_alu(10, 32'h1, 31));
    filler(ops, 100);
    u_seq_pri.corrupt_address(40, 32'h0000_0010);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    expect_reads(wrong, 1, "wrong register");
    expect_reads(sensor, 1, "sensor");
    expect_register(31, latched_value(sensor), "sensor value");
    expect_replay_diffs(1);
  endtask

  // ==========================================================================
  // DR-11: apply written in each cycle of a device read's life
  // ==========================================================================
  // One device load per round, each at its own latched register. The apply of
  // round k flips the window over the register, so a held request is
  // classified again. It is started k / 2 cycles after the commit four
  // instructions ahead of the load, which with the bus's own latency sweeps
  // it from before the request to after the load's commit.
  task test_dr11_apply(int unsigned delay);
    seq_op_t ops[$];
    int unsigned rounds;
    logic [31:0] reg_addr[];
    longint request_cycle[];
    longint ar_cycle[];
    longint r_cycle[];
    longint commit_cycle[];
    longint apply_cycle[];
    int unsigned phase_hits [5];
    logic [31:0] value;
    bit window_on;
    bit done;
    int round;
    int unsigned load_index;
    rounds = 2 * (delay + 24);
    reg_addr      = new[rounds];
    request_cycle = new[rounds];
    ar_cycle      = new[rounds];
    r_cycle       = new[rounds];
    commit_cycle  = new[rounds];
    apply_cycle   = new[rounds];
    device_setup();
    configure(delay, 64);
    u_mem.device_latency   = 6;
    u_mem.read_latency_min = 2;
    u_mem.read_latency_max = 2;
    for (int k = 0; k < int'(rounds); k++) begin
      reg_addr[k]      = LATCHED_BASE + 32'h800 + 32'(4 * k);
      request_cycle[k] = -1;
      ar_cycle[k]      = -1;
      r_cycle[k]       = -1;
      commit_cycle[k]  = -1;
      apply_cycle[k]   = -1;
      filler(ops, 30);
      ops.push_back(op_load(20, reg_addr[k]));
      ops.push_back(op_alu(21, 32'h1, 20));
      filler(ops, 50);
    end
    load_index = 30;
    window_on = 1'b0;
    done      = 1'b0;
    round     = -1;
    fork
      begin
        int current;
        current = -1;
        while (!done) begin
          @(negedge clk);
          if (pri_commit.valid && pri_commit.last && restore_count == 0 &&
              pri_retired() >= 82 * (round + 1) + load_index - 4) begin
            round = round + 1;
          end
          for (int k = 0; k < int'(rounds); k++) begin
            if (pri_data_req.valid && !pri_core_in.halt && pri_data_req.addr == reg_addr[k] &&
                request_cycle[k] < 0) begin
              request_cycle[k] = longint'(cycle);
            end
            if (axi_arvalid && axi_arready && axi_araddr == reg_addr[k]) begin
              ar_cycle[k] = longint'(cycle);
              current = k;
            end
            if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid &&
                pri_commit.mem_addr == reg_addr[k]) commit_cycle[k] = longint'(cycle);
          end
          if (axi_rvalid && axi_rready && current >= 0) begin
            r_cycle[current] = longint'(cycle);
            current = -1;
          end
        end
      end
      begin
        // Both window states see every offset
        start_program(ops, 1'b0);
        for (int k = 0; k < int'(rounds); k++) begin
          window_on = !window_on;
          set_spec_window(LATCHED_BASE, LATCHED_MASK, window_on);
          while (round < k) @(posedge clk);
          repeat (k / 2) @(posedge clk);
          apb_write(REG_CTRL, CTRL_APPLY);
          apply_cycle[k] = longint'(apb_driver.last_cycle);
          $display("tb: round %0d apply written at %0d", k, apply_cycle[k]);
          wait_apply_done();
          apb_read(REG_SPEC_BASE + REG_ACTIVE_OFFSET, value);
          if (value[0] != window_on) tb_error($sformatf("round %0d: SPEC_EN %0b after the apply", k,
                                                        value[0]));
        end
        wait_quiet(400_000);
        done = 1'b1;
      end
    join
    check_end();

    // Where each apply landed in the read's life
    for (int k = 0; k < int'(rounds); k++) begin
      int phase;
      if (apply_cycle[k] < 0 || request_cycle[k] < 0 || commit_cycle[k] < 0) begin
        tb_error($sformatf("round %0d incomplete", k));
        continue;
      end
      if (ar_cycle[k] < 0 || apply_cycle[k] < ar_cycle[k]) phase = 0;
      else if (apply_cycle[k] < r_cycle[k]) phase = 1;
      else if (apply_cycle[k] < commit_cycle[k]) phase = 2;
      else if (apply_cycle[k] == commit_cycle[k]) phase = 3;
      else phase = 4;
      phase_hits[phase]++;
      $display("tb: round %0d request %0d AR %0d R %0d commit %0d apply %0d", k, request_cycle[k],
               ar_cycle[k], r_cycle[k], commit_cycle[k], apply_cycle[k]);
      if (u_ref.reads_at(reg_addr[k]) != 1) begin
        tb_error($sformatf("round %0d: register read %0d times", k, u_ref.reads_at(reg_addr[k])));
      end
    end
    $display("tb: applies before AR %0d, AR to R %0d, R to commit %0d, at commit %0d, after %0d",
             phase_hits[0], phase_hits[1], phase_hits[2], phase_hits[3], phase_hits[4]);
    for (int phase = 0; phase < 4; phase++) begin
      if (phase_hits[phase] == 0) tb_error($sformatf("no apply landed in phase %0d of a read", phase));
    end
    expect_register(21, latched_value(reg_addr[rounds-1]) + 1, "last round's value");
  endtask

  // ==========================================================================
  // DR-12: WFI longer than INTERVAL, then a fault in the next epoch
  // ==========================================================================
  // The wake without a trap is logged at the WFI's index after its epoch was
  // confirmed. Replay must start after it, so the latched reads of the next
  // epoch are answered from the log and read once.
  task test_dr12_wfi_wake();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] cause;
    logic [31:0] instr_idx;
    int unsigned wfi_index;
    spec_setup(8, 64);
    filler(ops, 10);
    wfi_index = ops.size();
    ops.push_back(op_wfi());
    filler(ops, 4);
    ops.push_back(op_load(20, LATCHED_BASE + 32'h20));
    filler(ops, 1);
    ops.push_back(op_load(21, LATCHED_BASE + 32'h24));
    filler(ops, 1);
    ops.push_back(op_load(22, LATCHED_BASE + 32'h28));
    filler(ops, 6);
    ops.push_back(op_load(23, SEQUENCE_BASE));
    filler(ops, 1);
    ops.push_back(op_load(24, EVENTS_ADDR));
    filler(ops, 60);
    wfi_wake_delay = 3 * cfg_interval;
    u_seq_chk.corrupt_commit(wfi_index + 12, 32'h0000_0100);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    read_fault(cause, instr_idx, fault_cycle);
    if (instr_idx != wfi_index + 1) begin
      tb_error($sformatf("failed epoch starts at %0d, expected %0d after the WFI", instr_idx,
                         wfi_index + 1));
    end
    for (int i = 0; i < 3; i++) expect_reads(LATCHED_BASE + 32'h20 + 32'(4 * i), 1, "latched sample");
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_reads(EVENTS_ADDR, 1, "event status");
    expect_register(23, sequence_value(0), "sequence word");
    expect_register(24, EVENTS_VALUE, "event status");
    expect_replay_diffs(0);
  endtask

  // ==========================================================================
  // DR-13: the faulty run skips a WFI
  // ==========================================================================
  // A transient sets the flag that the WFI loop tests, so the primary skips
  // the WFI, makes latched reads and waits at a checked read that the checker,
  // asleep in the WFI, never confirms. In replay the WFI has no logged wake,
  // which ends replay, and the live interrupt wakes the core.
  task test_dr13_skipped_wfi();
    seq_op_t ops[$];
    logic [31:0] cause;
    logic [31:0] instr_idx;
    longint fault_cycle;
    int unsigned wfi_index;
    spec_setup(8, 64);
    u_ref.strict_replay = 1'b0;
    ops.push_back(op_irq_enable());
    for (int i = 0; i < 10; i++) ops.push_back(op_alu(1 + i % 4, 32'(i)));
    wfi_index = ops.size();
    ops.push_back(op_wfi_unless(29));
    ops.push_back(op_load(20, LATCHED_BASE + 32'h40));
    ops.push_back(op_alu(1, 32'h7));
    ops.push_back(op_load(21, LATCHED_BASE + 32'h44));
    ops.push_back(op_alu(2, 32'h9));
    ops.push_back(op_load(23, SEQUENCE_BASE));
    filler(ops, 60);
    u_seq_pri.corrupt_register(wfi_index, 29, 32'h0000_0001);
    wfi_wake_delay = 100;
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    read_fault(cause, instr_idx, fault_cycle);
    if (cause[3:0] != CAUSE_TIMEOUT && cause[3:0] != CAUSE_DEVREQ) begin
      tb_error($sformatf("fault cause %0d, expected a checker timeout or a missing checker request",
                         cause[3:0]));
    end
    if (u_ref.interrupts != 1) tb_error($sformatf("%0d interrupt entries, expected the live wake",
                                                  u_ref.interrupts));
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_register(23, sequence_value(0), "sequence word");
    expect_register(20, latched_value(LATCHED_BASE + 32'h40), "latched sample");
    expect_replay_diffs(1);
  endtask

  // ==========================================================================
  // DR-14: mis-addressed channel select before a device read
  // ==========================================================================
  // The fault sends the select store to RAM. A checked read waits for the
  // store's epoch and never reads the old channel. A read in the window reads
  // it once, and the select store's commit in replay ends replay.
  task test_dr14_select(bit in_window);
    seq_op_t ops[$];
    longint fault_cycle;
    longint ram_writes;
    logic [31:0] ram_addr;
    bit done;
    device_setup();
    if (in_window) begin
      declare_latched(RESULT_ADDR, 32'hFFFF_FFFC);
      set_spec_window(RESULT_ADDR, 32'hFFFF_FFFC);
    end
    u_mem.add_channel_select(SELECT_ADDR, RESULT_ADDR, 32'd3);
    configure(8, 64);
    ram_addr = SELECT_ADDR ^ 32'hC010_0000;
    filler(ops, 30);
    ops.push_back(op_store(SELECT_ADDR, 32'd7, 4'hF));
    ops.push_back(op_load(31, RESULT_ADDR));
    ops.push_back(op_alu(10, 32'h1, 31));
    filler(ops, 80);
    u_seq_pri.corrupt_address(30, 32'hC010_0000);
    start_program(ops, 1'b0);
    ram_writes = 0;
    done = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_awvalid && axi_awready && axi_awaddr == ram_addr) ram_writes++;
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    if (ram_writes != 0) tb_error("the faulty select store reached AXI");
    if (u_mem.select_writes != 1 || u_mem.select_value != 32'd7) begin
      tb_error($sformatf("%0d channel selects, channel %0d", u_mem.select_writes, u_mem.select_value));
    end
    expect_reads(RESULT_ADDR, in_window ? 2 : 1, "channel result");
    expect_register(31, u_mem.channel_value(32'd7), "channel result");
    expect_replay_diffs(in_window ? 1 : 0);
  endtask

  // ==========================================================================
  // DR-15: a faulty run never reads a side-effecting register
  // ==========================================================================
  task test_dr15(string variant);
    seq_op_t ops[$];
    longint fault_cycle;
    spec_setup(8, 64);
    filler(ops, 25);
    ops.push_back(op_load(20, LATCHED_BASE + 32'h10));
    filler(ops, 2);
    ops.push_back(op_load(21, SEQUENCE_BASE));
    filler(ops, 1);
    ops.push_back(op_load(22, SEQUENCE_BASE + 32'h4));
    filler(ops, 1);
    ops.push_back(op_load(23, EVENTS_ADDR));
    filler(ops, 80);
    case (variant)
      // Upset in an older instruction of the same epoch
      "older": u_seq_pri.corrupt_commit(20, 32'h0000_0400);
      // Upset that turns a latched read into a FIFO pop
      "address": u_seq_pri.corrupt_address(25, 32'h0000_1000);
      default: tb_error("unknown variant");
    endcase
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(variant == "address" ? CAUSE_DEVREQ : CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    expect_reads(SEQUENCE_BASE + 32'h10, 0, "FIFO at the faulty address");
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_reads(SEQUENCE_BASE + 32'h4, 1, "sequence FIFO");
    expect_reads(EVENTS_ADDR, 1, "event status");
    expect_register(20, latched_value(LATCHED_BASE + 32'h10), "latched sample");
    expect_register(21, sequence_value(0), "first pop");
    expect_register(22, sequence_value(1), "second pop");
    expect_register(23, EVENTS_VALUE, "event status");
    if (u_mem.fifo_left(SEQUENCE_BASE) != 14) begin
      tb_error($sformatf("%0d FIFO entries left, expected 14", u_mem.fifo_left(SEQUENCE_BASE)));
    end
  endtask

  // ==========================================================================
  // Replay differences
  // ==========================================================================
  // Three latched reads in the failed epoch. The primary reads a wrong,
  // latched register for one of them, so replay ends at that entry. Later
  // entries are read again, which the window allows.
  function void replay_program(ref seq_op_t ops[$], output logic [31:0] sample[3]);
    filler(ops, 8);
    for (int i = 0; i < 3; i++) begin
      sample[i] = LATCHED_BASE + 32'h80 + 32'(4 * i);
      ops.push_back(op_load(20 + i, sample[i]));
      filler(ops, 5);
    end
    filler(ops, 100);
    ops.push_back(op_load(24, SEQUENCE_BASE));
    filler(ops, 6);
    ops.push_back(op_load(25, LATCHED_BASE + 32'hC0));
    filler(ops, 60);
  endfunction

  task test_replay_diff(int unsigned position);
    seq_op_t ops[$];
    logic [31:0] sample[3];
    longint fault_cycle;
    spec_setup(8, 64);
    replay_program(ops, sample);
    u_seq_pri.corrupt_address(8 + 6 * position, 32'h0000_0100);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    expect_reads(sample[position] ^ 32'h100, 1, "wrong register");
    for (int i = 0; i < 3; i++) begin
      expect_reads(sample[i], (i > int'(position)) ? 2 : 1, "latched sample");
      expect_register(20 + i, latched_value(sample[i]), "latched sample");
    end
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_register(24, sequence_value(0), "sequence word");
    expect_replay_diffs(1);

    // CLR_COUNTERS clears the count and the flag
    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    expect_replay_diffs(0);
  endtask

  // The checker's address is corrupted instead. The primary's log matches the
  // re-execution, so replay answers every read and there is no difference.
  task test_replay_match_checker();
    seq_op_t ops[$];
    logic [31:0] sample[3];
    longint fault_cycle;
    spec_setup(8, 64);
    replay_program(ops, sample);
    u_seq_chk.corrupt_address(14, 32'h0000_0100);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    expect_reads(sample[1] ^ 32'h100, 0, "checker's wrong register");
    for (int i = 0; i < 3; i++) begin
      expect_reads(sample[i], 1, "latched sample");
      expect_register(20 + i, latched_value(sample[i]), "latched sample");
    end
    expect_replay_diffs(0);
  endtask

  // The same upset also corrupts an older commit, so the rollback comes while
  // the faulty run's slow read is still pending in the log
  task test_replay_diff_pending();
    seq_op_t ops[$];
    logic [31:0] sample[3];
    logic [31:0] wrong;
    longint fault_cycle;
    longint wrong_ar;
    longint wrong_r;
    bit done;
    spec_setup(8, 64);
    u_mem.device_latency = 300;
    replay_program(ops, sample);
    wrong = sample[0] ^ 32'h100;
    u_seq_pri.corrupt_commit(4, 32'h0000_0800);
    u_seq_pri.corrupt_address(8, 32'h0000_0100);
    start_program(ops, 1'b0);
    wrong_ar = -1;
    wrong_r  = -1;
    done     = 1'b0;
    fork
      begin
        bit waiting;
        waiting = 1'b0;
        while (!done) begin
          @(negedge clk);
          if (axi_rvalid && axi_rready && waiting && wrong_r < 0) wrong_r = longint'(cycle);
          if (axi_arvalid && axi_arready && axi_araddr == wrong) begin
            wrong_ar = longint'(cycle);
            waiting  = 1'b1;
          end
        end
      end
      begin
        wait_quiet(60_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: wrong read issued at %0d, returned at %0d, restore %0d to %0d", wrong_ar, wrong_r,
             restore_start_cycle, restore_end_cycle);
    if (!(wrong_ar >= 0 && wrong_ar < restore_start_cycle && wrong_r > restore_start_cycle)) begin
      tb_error("the faulty run's read was not pending at the rollback");
    end
    expect_reads(wrong, 1, "wrong register");
    expect_reads(sample[0], 1, "latched sample");
    for (int i = 0; i < 3; i++) expect_register(20 + i, latched_value(sample[i]), "latched sample");
    expect_replay_diffs(1);
  endtask

  // A second rollback once the difference has ended replay and recovery is
  // over. Its replay holds the checked pop and matches.
  task test_replay_diff_second_rollback();
    seq_op_t ops[$];
    logic [31:0] sample[3];
    longint fault_cycle;
    spec_setup(8, 64);
    replay_program(ops, sample);
    u_seq_pri.corrupt_address(8, 32'h0000_0100);
    u_seq_chk.corrupt_commit_rerun(130, 32'h0000_0200, 1);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(2, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    expect_reads(SEQUENCE_BASE, 1, "sequence FIFO");
    expect_reads(LATCHED_BASE + 32'hC0, 1, "latched sample");
    expect_register(24, sequence_value(0), "sequence word");
    expect_register(25, latched_value(LATCHED_BASE + 32'hC0), "latched sample");
    for (int i = 0; i < 3; i++) expect_register(20 + i, latched_value(sample[i]), "latched sample");
    expect_replay_diffs(1);
  endtask

  // A second fault after the difference, in the first epoch after the
  // restore, is a fault during recovery
  task test_replay_diff_live_fault();
    seq_op_t ops[$];
    logic [31:0] sample[3];
    logic [31:0] first_cause;
    logic [31:0] first_idx;
    longint first_cycle;
    longint second_cycle;
    spec_setup(8, 64);
    replay_program(ops, sample);
    u_seq_pri.corrupt_address(8, 32'h0000_0100);
    u_seq_chk.corrupt_commit_rerun(30, 32'h0000_0200, 1);
    start_program(ops, 1'b0);
    while (restore_count == 0 && !safe_state) @(posedge clk);
    read_fault(first_cause, first_idx, first_cycle);
    apb_write(REG_CTRL, CTRL_CLR_FAULT);
    wait_quiet(20_000, 1'b1);
    if (!safe_state) begin
      tb_error("no safe state after a fault during recovery");
      return;
    end
    expect_fault(CAUSE_MISMATCH, second_cycle);
    measure("replay_diff_live_fault_to_safe_state", safe_state_cycle - second_cycle, SAFE_STATE_BOUND);
    apb_expect(REG_ROLLBACKS, 32'd1, "ROLLBACKS");
    expect_replay_diffs(1);
    check_quiet_after_safe();
  endtask

  // ==========================================================================
  // Random device traffic with one fault
  // ==========================================================================
  // Latched reads in the window, FIFO pops, clear-on-read status, actuator
  // writes and memory traffic, with one upset at a random instruction
  task test_random_devread();
    seq_op_t ops[$];
    seq_op_t op;
    int unsigned delay;
    int unsigned interval;
    int unsigned intervals[4];
    int unsigned count;
    int unsigned target;
    int unsigned kind;
    int unsigned pops;
    int unsigned roll;
    int unsigned loads[$];
    intervals = '{16, 32, 64, 256};
    delay     = 1 + $urandom % 32;
    interval  = intervals[$urandom % 4];
    count     = 400;
    spec_setup(delay, interval);
    for (int i = 16; i < 64; i++) u_mem.push_fifo(SEQUENCE_BASE, sequence_value(i));
    u_mem.ready_percent    = 60 + $urandom % 40;
    u_mem.read_latency_max = 2 + $urandom % 8;
    u_mem.device_latency   = $urandom % 20;
    random_data_init(16);
    pops = 0;
    for (int i = 0; i < int'(count); i++) begin
      roll = $urandom % 100;
      if (roll < 40) begin
        op = op_alu(1 + $urandom % 19, $urandom, $urandom % 20);
      end else if (roll < 55) begin
        op = op_store(DATA_BASE + 4 * ($urandom % 16), $urandom, random_strobe(), $urandom % 20);
      end else if (roll < 70) begin
        op = op_load(1 + $urandom % 19, DATA_BASE + 4 * ($urandom % 16));
      end else if (roll < 85) begin
        op = op_load(20 + $urandom % 8, LATCHED_BASE + 4 * ($urandom % 16));
        loads.push_back(i);
      end else if (roll < 89 && pops < 60) begin
        op = op_load(28, SEQUENCE_BASE + 4 * (pops % 64));
        pops++;
      end else if (roll < 91) begin
        op = op_load(29, EVENTS_ADDR);
      end else if (roll < 95) begin
        op = op_store(ACTUATOR_BASE + 4 * ($urandom % 4), $urandom, 4'hF, $urandom % 20);
      end else begin
        op = op_alu(1 + $urandom % 19, $urandom, $urandom % 20, 1 + $urandom % 10);
      end
      ops.push_back(op);
    end
    kind   = $urandom % 3;
    target = 20 + $urandom % (count - 80);
    case (kind)
      0: begin
        while (loads.size() > 1 && loads[0] < target) void'(loads.pop_front());
        target = loads[0];
        u_seq_pri.corrupt_address(target, 32'h0000_0100);
      end
      1: u_seq_pri.corrupt_commit(target, 32'h0000_0010);
      default: u_seq_chk.corrupt_commit(target, 32'h0000_0010);
    endcase
    $display("tb: random D %0d INTERVAL %0d, fault kind %0d at instruction %0d, %0d pops", delay,
             interval, kind, target, pops);
    start_program(ops, 1'b0);
    wait_quiet(150_000);
    check_end(1, 1'b1);
    if (u_mem.fifo_left(SEQUENCE_BASE) != 64 - pops) begin
      tb_error($sformatf("%0d FIFO entries left after %0d pops", u_mem.fifo_left(SEQUENCE_BASE),
                         pops));
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_devread(string name, output bit found);
    found = 1'b1;
    case (name)
      "r2_1_devread_corrupt_window":     test_r2_1_window(8);
      "r2_1_devread_corrupt_window_d32": test_r2_1_window(32);
      "dr11_apply_devread":              test_dr11_apply(8);
      "dr11_apply_devread_d32":          test_dr11_apply(32);
      "dr12_wfi_wake_replay":            test_dr12_wfi_wake();
      "dr13_skipped_wfi":                test_dr13_skipped_wfi();
      "dr14_select_checked":             test_dr14_select(1'b0);
      "dr14_select_window":              test_dr14_select(1'b1);
      "dr15_faulty_older":               test_dr15("older");
      "dr15_faulty_address":             test_dr15("address");
      "replay_diff_first":               test_replay_diff(0);
      "replay_diff_middle":              test_replay_diff(1);
      "replay_diff_last":                test_replay_diff(2);
      "replay_diff_pending":             test_replay_diff_pending();
      "replay_match_checker":            test_replay_match_checker();
      "replay_diff_second_rollback":     test_replay_diff_second_rollback();
      "replay_diff_live_fault":          test_replay_diff_live_fault();
      "random_devread":                  test_random_devread();
      default:                           found = 1'b0;
    endcase
  endtask
