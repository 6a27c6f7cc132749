// ============================================================================
// bya_tb_tests.svh : top-level tests, included in the testbench module
// ============================================================================

  // ==========================================================================
  // Registers
  // ==========================================================================
  task test_reg_reset();
    logic [31:0] value;
    logic [63:0] cycles;
    logic [11:0] unmapped[6];

    // First access right after reset
    apb_expect(REG_ID, 32'h4259_4443, "ID");
    apb_expect(REG_VERSION, 32'h0001_0000, "VERSION");
    apb_expect(REG_CTRL, 32'h0, "CTRL");
    apb_expect(REG_DELAY, 32'(DELAY_RESET), "DELAY");
    apb_expect(REG_INTERVAL, 32'(INTERVAL_RESET), "INTERVAL");
    apb_expect(REG_DEV_BASE, DEV_BASE_RESET, "DEV_BASE");
    apb_expect(REG_DEV_MASK, DEV_MASK_RESET, "DEV_MASK");
    apb_expect(REG_ACT_BASE, ACT_BASE_RESET, "ACT_BASE");
    apb_expect(REG_ACT_MASK, ACT_MASK_RESET, "ACT_MASK");
    apb_expect(REG_RETRY_BUDGET, 32'(RETRY_BUDGET_RESET), "RETRY_BUDGET");
    apb_expect(REG_RETRY_WINDOW, RETRY_WINDOW_RESET, "RETRY_WINDOW");
    apb_expect(REG_WATCHDOG, 32'(WATCHDOG_RESET), "WATCHDOG");
    apb_expect(REG_ECC_INJECT, 32'h0, "ECC_INJECT");
    for (int unsigned offset = REG_DELAY; offset <= REG_WATCHDOG; offset += 4) begin
      logic [31:0] shadow;
      apb_read(12'(offset), shadow);
      apb_expect(12'(offset) + REG_ACTIVE_OFFSET, shadow, "active copy");
    end
    apb_read(REG_STATUS, value);
    if (value[5:0] != 0 || value[9:8] != 0) tb_error($sformatf("STATUS 0x%08x after reset", value));
    if (!value[STATUS_IDLE]) tb_error("STATUS.idle low after reset");
    for (int unsigned offset = REG_FAULT_CAUSE; offset <= REG_WERR_ADDR; offset += 4) begin
      apb_expect(12'(offset), 32'h0, "fault record");
    end
    apb_expect(REG_STALL_CYCLES, 32'h0, "STALL_CYCLES");
    apb_expect(REG_CONFIRMED_EPOCHS, 32'h0, "CONFIRMED_EPOCHS");
    apb_expect(REG_ROLLBACKS, 32'h0, "ROLLBACKS");
    apb_expect(REG_ECC_CORRECTED, 32'h0, "ECC_CORRECTED");

    // Cycle counter against the testbench count
    apb_read(REG_CYCLES_LO, value);
    cycles = apb_last_cycle;
    $display("tb: CYCLES %0d, testbench cycle %0d", value, cycles);
    if (value != cycles[31:0]) tb_error($sformatf("CYCLES %0d, testbench counted %0d", value, cycles));
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI");

    // Unmapped addresses
    unmapped = '{12'h038, 12'h03C, 12'h0A8, 12'h0D8, 12'h100, 12'hFFC};
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], value, 1'b1);
      apb_write(unmapped[i], 32'h1, 1'b1);
    end
  endtask

  task test_reg_access();
    logic [11:0] offsets[9];
    logic [31:0] legal[9];
    logic [31:0] value;
    logic [11:0] read_only[8];

    // Legal shadow values stay out of the active copies until apply
    offsets = '{REG_DELAY, REG_INTERVAL, REG_DEV_BASE, REG_DEV_MASK, REG_ACT_BASE, REG_ACT_MASK,
                REG_RETRY_BUDGET, REG_RETRY_WINDOW, REG_WATCHDOG};
    legal   = '{32'd32, 32'd65536, 32'h6000_0000, 32'hFF00_0000, 32'h7000_0000, 32'hFFFF_F000,
                32'd15, 32'd1, 32'd64};
    foreach (offsets[i]) begin
      apb_write(offsets[i], legal[i]);
      apb_expect(offsets[i], legal[i], "shadow");
    end
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(DELAY_RESET), "active DELAY before apply");
    apb_expect(REG_INTERVAL + REG_ACTIVE_OFFSET, 32'(INTERVAL_RESET), "active INTERVAL before apply");
    apb_write(REG_CTRL, CTRL_APPLY);
    wait_apply_done();
    foreach (offsets[i]) apb_expect(offsets[i] + REG_ACTIVE_OFFSET, legal[i], "active copy");

    // Limits that are still legal
    apb_write(REG_DELAY, 32'd1);
    apb_expect(REG_DELAY, 32'd1, "DELAY minimum");
    apb_write(REG_INTERVAL, 32'd16);
    apb_expect(REG_INTERVAL, 32'd16, "INTERVAL minimum");
    apb_write(REG_WATCHDOG, 32'h000F_FFFF);
    apb_expect(REG_WATCHDOG, 32'h000F_FFFF, "WATCHDOG maximum");
    apb_write(REG_RETRY_BUDGET, 32'd0);
    apb_expect(REG_RETRY_BUDGET, 32'd0, "RETRY_BUDGET minimum");
    apb_write(REG_RETRY_WINDOW, 32'hFFFF_FFFF);
    apb_expect(REG_RETRY_WINDOW, 32'hFFFF_FFFF, "RETRY_WINDOW maximum");

    // Out-of-range writes are refused and change nothing
    apb_write(REG_DELAY, 32'd0, 1'b1);
    apb_write(REG_DELAY, 32'd33, 1'b1);
    apb_expect(REG_DELAY, 32'd1, "DELAY after refused writes");
    apb_write(REG_INTERVAL, 32'd15, 1'b1);
    apb_write(REG_INTERVAL, 32'd65537, 1'b1);
    apb_expect(REG_INTERVAL, 32'd16, "INTERVAL after refused writes");
    apb_write(REG_DEV_MASK, 32'hF0F0_0000, 1'b1);
    apb_write(REG_DEV_BASE, 32'h6100_0001, 1'b1);
    apb_expect(REG_DEV_MASK, 32'hFF00_0000, "DEV_MASK after refused writes");
    apb_expect(REG_DEV_BASE, 32'h6000_0000, "DEV_BASE after refused writes");
    apb_write(REG_ACT_MASK, 32'h0000_FFFF, 1'b1);
    apb_write(REG_ACT_BASE, 32'h7000_0100, 1'b1);
    apb_expect(REG_ACT_MASK, 32'hFFFF_F000, "ACT_MASK after refused writes");
    apb_expect(REG_ACT_BASE, 32'h7000_0000, "ACT_BASE after refused writes");
    apb_write(REG_RETRY_BUDGET, 32'd16, 1'b1);
    apb_expect(REG_RETRY_BUDGET, 32'd0, "RETRY_BUDGET after refused write");
    apb_write(REG_RETRY_WINDOW, 32'd0, 1'b1);
    apb_expect(REG_RETRY_WINDOW, 32'hFFFF_FFFF, "RETRY_WINDOW after refused write");
    apb_write(REG_WATCHDOG, 32'd63, 1'b1);
    apb_write(REG_WATCHDOG, 32'h0010_0000, 1'b1);
    apb_expect(REG_WATCHDOG, 32'h000F_FFFF, "WATCHDOG after refused writes");
    apb_write(REG_ECC_INJECT, 32'(84), 1'b1);
    apb_write(REG_ECC_INJECT, 32'(39) << 8, 1'b1);
    apb_write(REG_ECC_INJECT, 32'(39) << 16, 1'b1);
    apb_expect(REG_ECC_INJECT, 32'h0, "ECC_INJECT after refused writes");
    apb_write(REG_ECC_INJECT, 32'(83) | (32'(38) << 8) | (32'(2) << 16));
    apb_expect(REG_ECC_INJECT, 32'(83) | (32'(38) << 8) | (32'(2) << 16), "ECC_INJECT");
    apb_write(REG_ECC_INJECT, 32'h0);

    // Read-only registers
    read_only = '{REG_ID, REG_VERSION, REG_STATUS, REG_FAULT_CAUSE, REG_CYCLES_LO,
                  REG_CONFIRMED_EPOCHS, REG_ROLLBACKS, REG_DELAY + REG_ACTIVE_OFFSET};
    foreach (read_only[i]) begin
      apb_read(read_only[i], value);
      apb_write(read_only[i], ~value, 1'b1);
      if (read_only[i] != REG_STATUS && read_only[i] != REG_CYCLES_LO) begin
        apb_expect(read_only[i], value, "read-only register after write");
      end
    end
    apb_expect(REG_CTRL, 32'h0, "CTRL");

    // Counter clear
    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    apb_read(REG_CYCLES_LO, value);
    if (value > 16) tb_error($sformatf("CYCLES %0d just after CLR_COUNTERS", value));
  endtask

  // ==========================================================================
  // End to end with directed and random programs
  // ==========================================================================
  task test_smoke_alu();
    seq_op_t ops[$];
    logic [31:0] value;
    alu_program(ops, 600);
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
    apb_read(REG_CONFIRMED_EPOCHS, value);
    if (value != 3) tb_error($sformatf("CONFIRMED_EPOCHS %0d, expected 3 (601 instructions)", value));
  endtask

  // Same program after an apply that keeps every value
  task test_smoke_apply(int unsigned delay, int unsigned interval);
    seq_op_t ops[$];
    configure(delay, interval);
    alu_program(ops, 600);
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
  endtask

  task test_smoke_mem();
    seq_op_t ops[$];
    random_data_init(16);
    for (int i = 0; i < 40; i++) begin
      ops.push_back(op_store(DATA_BASE + 4 * (i % 16), 32'h1111_0000 + i, 4'hF));
      ops.push_back(op_load(1 + i % 30, DATA_BASE + 4 * ((i * 7) % 16)));
      ops.push_back(op_alu(1 + (i + 3) % 30, 32'(i), 1 + i % 30));
    end
    start_program(ops, 1'b1);
    wait_quiet(40_000);
    check_end();
  endtask

  // Random programs, timing and parameters from the seed
  task test_random(bit devices, bit interrupts, bit backpressure);
    seq_op_t ops[$];
    int unsigned delay;
    int unsigned interval;
    int unsigned intervals[4];
    intervals = '{16, 32, 64, 256};
    delay     = 1 + $urandom % 32;
    interval  = intervals[$urandom % 4];
    if (backpressure) begin
      u_mem.ready_percent     = 30 + $urandom % 60;
      u_mem.valid_percent     = 40 + $urandom % 60;
      u_mem.read_latency_max  = 2 + $urandom % 12;
      u_mem.write_latency_max = 2 + $urandom % 12;
    end
    $display("tb: random D %0d INTERVAL %0d ready %0d%%", delay, interval, u_mem.ready_percent);
    configure(delay, interval);
    random_data_init(16);
    random_program(ops, 500, devices, interrupts);
    if (interrupts) begin
      wfi_wake_delay     = 5 + $urandom % 40;
      irq_random_percent = 5;
    end
    start_program(ops, 1'($urandom));
    fork
      begin
        // Register reads alongside the traffic
        logic [31:0] value;
        while (!cores_finished()) begin
          apb_read(REG_STATUS, value);
          apb_read(REG_CONFIRMED_EPOCHS, value);
          wait_cycles($urandom % 50);
        end
      end
      wait_quiet(150_000);
    join
    check_end();
  endtask

  // ==========================================================================
  // Design review cases
  // ==========================================================================
  // Three back-to-back actuator writes with two epochs closed
  task test_dr1_actuator_burst();
    seq_op_t ops[$];
    int unsigned seen;
    int unsigned halted;
    configure(32, 16);
    alu_program(ops, 32);
    for (int i = 0; i < 3; i++) ops.push_back(op_store(ACTUATOR_BASE + 32'(4 * i), 32'hA000 + i, 4'hF));
    for (int i = 0; i < 40; i++) ops.push_back(op_alu(1 + i % 30, 32'(i)));
    start_program(ops, 1'b0);
    seen   = 0;
    halted = 0;
    fork
      while (seen < 3) begin
        @(negedge clk);
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && pri_commit.mem_write) begin
          @(negedge clk);
          $display("tb: actuator write %0d, halt in the next cycle %0b, commit %0b", seen,
                   pri_core_in.halt, pri_commit.valid);
          if (pri_core_in.halt) halted++;
          else if (seen < 2) tb_error($sformatf("no halt after actuator write %0d", seen));
          seen++;
        end
      end
      wait_quiet(20_000);
    join
    check_end();
    if (u_ref.actuator_stores != 3 || u_mem.device_writes.size() != 3) begin
      tb_error($sformatf("%0d actuator writes at the device, expected 3", u_mem.device_writes.size()));
    end
  endtask

  // Store then a load of the same word in the next cycle, every strobe pattern
  task test_dr2_store_load();
    seq_op_t ops[$];
    logic [31:0] addr;
    random_data_init(16);
    for (int strobe = 1; strobe < 16; strobe++) begin
      addr = DATA_BASE + 32'(4 * (strobe % 16));
      ops.push_back(op_store(addr, 32'h1234_5678 * strobe, 4'(strobe), strobe % 5));
      ops.push_back(op_load(1 + strobe, addr));
      ops.push_back(op_store(addr, 32'h9ABC_DEF0 ^ strobe, 4'(~strobe)));
      ops.push_back(op_load(2 + strobe, addr, 2'd0));
      ops.push_back(op_load(3 + strobe, addr + 1, 2'd0));
      ops.push_back(op_load(4 + strobe, addr + 2, 2'd1));
      ops.push_back(op_store(addr, 32'h0F0F_0F0F + strobe, 4'(strobe)));
      ops.push_back(op_store(addr, 32'hF0F0_F0F0 - strobe, 4'b0001 << (strobe % 4)));
      ops.push_back(op_load(5 + strobe, addr));
    end
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
  endtask

  // Write one device register, then read another of the same device
  task test_dr4_device_order();
    seq_op_t ops[$];
    logic [31:0] control;
    u_mem.device_latency = 6;
    for (int i = 0; i < 8; i++) begin
      control = SENSOR_BASE + 32'h100 + 32'(16 * i);
      u_mem.expect_write_before_read(control, control + 4);
      ops.push_back(op_alu(1, 32'(i)));
      ops.push_back(op_store(control, 32'hC0DE_0000 + i, 4'hF));
      ops.push_back(op_load(2 + i, control + 4));
      ops.push_back(op_alu(12, 32'(i), 2 + i));
    end
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
    if (u_mem.device_writes.size() != 8) tb_error("device writes missing");
  endtask

  // Release latency with seven stores queued ahead of an actuator write
  task test_dr6_release(int unsigned delay);
    seq_op_t ops[$];
    int unsigned worst;
    configure(delay, 256);
    for (int group = 0; group < 4; group++) begin
      for (int i = 0; i < 7; i++) ops.push_back(op_store(DATA_BASE + 32'(4 * (i + 8 * group)),
                                                           32'(i), 4'hF));
      ops.push_back(op_store(ACTUATOR_BASE + 32'(4 * group), 32'hAC70_0000 + group, 4'hF));
      for (int i = 0; i < 20 + 5 * group; i++) ops.push_back(op_alu(1 + i % 30, 32'(i)));
    end
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
    worst = 0;
    for (int i = 0; i < 4; i++) begin
      $display("tb: actuator write %0d left %0d cycles after its commit", i,
               u_ref.release_latency(i));
      if (u_ref.release_latency(i) > worst) worst = u_ref.release_latency(i);
    end
    if (u_ref.release_count != 4) tb_error($sformatf("%0d actuator writes released", u_ref.release_count));
    measure($sformatf("release_latency_d%0d", delay), worst, delay + 20);
  endtask

  // Detection latency from the first diverging commit
  task test_dr7_detect(int unsigned delay, int unsigned interval, string shape);
    seq_op_t ops[$];
    longint fault_cycle;
    int unsigned corrupt_at;
    configure(delay, interval);
    corrupt_at = 0;
    case (shape)
      "ipc1": begin
        alu_program(ops, 1500);
        if (delay < interval) corrupt_at = 2 * interval;
      end
      "stall": begin
        for (int i = 0; i < 400; i++) ops.push_back(op_alu(1 + i % 30, 32'(i), 0, (i % 10 == 3) ? 20 : 0));
      end
      "wfi": begin
        alu_program(ops, 10);
        ops.push_back(op_wfi());
        alu_program(ops, 300);
        wfi_wake_delay = 3 * interval;
      end
      default: tb_error("unknown detection shape");
    endcase
    watch_instr = corrupt_at;
    u_seq_pri.corrupt_commit(corrupt_at, 32'h0000_0100);
    start_program(ops, 1'b0);
    wait_quiet(60_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    if (watch_commit_cycle < 0) tb_error("the corrupted commit was not seen");
    measure($sformatf("detection_%s_d%0d_i%0d", shape, delay, interval),
            fault_cycle - watch_commit_cycle, delay + interval + 12);
    measure_restore(fault_cycle);
  endtask

  // Slow device reads and long WFIs are not faults, but a hung primary is
  task test_dr9(string shape);
    seq_op_t ops[$];
    longint fault_cycle;
    configure(DELAY_RESET, 64, 64);
    case (shape)
      "slow_device": begin
        u_mem.device_latency = 200;
        alu_program(ops, 20);
        ops.push_back(op_load(5, SENSOR_BASE + 32'h40));
        alu_program(ops, 20);
        ops.push_back(op_load(6, SENSOR_BASE + 32'h44));
        alu_program(ops, 20);
      end
      "long_wfi": begin
        alu_program(ops, 20);
        ops.push_back(op_wfi());
        alu_program(ops, 20);
        wfi_wake_delay = 300;
      end
      "hung": begin
        alu_program(ops, 300);
        u_seq_pri.hang_at(100);
        u_seq_chk.hang_at(100);
      end
      default: tb_error("unknown watchdog shape");
    endcase
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    if (shape == "hung") begin
      check_end(1, 1'b1);
      expect_fault(CAUSE_WATCHDOG, fault_cycle);
      measure_restore(fault_cycle);
    end else begin
      check_end();
    end
  endtask

  // ==========================================================================
  // AXI errors
  // ==========================================================================
  task test_axi_read_error();
    seq_op_t ops[$];
    random_data_init(16);
    u_mem.read_error_at[DATA_BASE + 32'h20] = 1'b1;
    u_mem.read_error_at[op_pc(30)] = 1'b1;
    u_seq_pri.expect_access_fault = 1'b1;
    u_seq_chk.expect_access_fault = 1'b1;
    for (int i = 0; i < 60; i++) begin
      if (i % 10 == 4) ops.push_back(op_load(3, DATA_BASE + 32'h20));
      else if (i % 3 == 0) ops.push_back(op_store(DATA_BASE + 32'(4 * (i % 8)), 32'(i), 4'hF));
      else ops.push_back(op_load(4, DATA_BASE + 32'(4 * (i % 8))));
    end
    start_program(ops, 1'b1);
    wait_quiet(40_000);
    check_end();
    if (u_seq_pri.access_faults != 7) begin
      tb_error($sformatf("%0d access-fault traps, expected 7 (6 loads, 1 fetch)",
                         u_seq_pri.access_faults));
    end
  endtask

  task test_axi_write_error();
    seq_op_t ops[$];
    logic [31:0] status;
    u_mem.write_error_at[DATA_BASE + 32'h44] = 1'b1;
    u_mem.write_error_at[DATA_BASE + 32'h48] = 1'b1;
    for (int i = 0; i < 30; i++) begin
      ops.push_back(op_store(DATA_BASE + 32'h40 + 32'(4 * (i % 4)), 32'(i), 4'hF));
      ops.push_back(op_alu(1, 32'(i)));
    end
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
    apb_read(REG_STATUS, status);
    if (!status[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error low after failed writes");
    apb_expect(REG_WERR_ADDR, DATA_BASE + 32'h44, "WERR_ADDR");
    apb_write(REG_CTRL, CTRL_CLR_WERR);
    apb_read(REG_STATUS, status);
    if (status[STATUS_WRITE_ERROR]) tb_error("STATUS.write_error still high after CLR_WERR");
  endtask

  // ==========================================================================
  // Reset in the middle of traffic
  // ==========================================================================
  task test_reset_traffic();
    seq_op_t ops[$];
    u_mem.ready_percent = 60;
    u_mem.read_latency_max  = 8;
    u_mem.write_latency_max = 8;
    configure(5, 32);
    random_data_init(16);
    random_program(ops, 400, 1'b1, 1'b0);
    start_program(ops, 1'b1);
    wait_cycles(700 + $urandom % 200);
    $display("tb: reset at cycle %0d, primary at %0d, AXI reads %0d writes %0d", cycle,
             pri_retired(), u_mem.total_reads, u_mem.total_writes);
    @(negedge clk);
    rst_n     = 1'b0;
    pri_rst_n = 1'b0;
    chk_rst_n = 1'b0;
    apb_driver.idle();
    wait_cycles(3);
    @(negedge clk);
    u_ref.reset_state();
    u_ref.memory   = u_mem.memory;
    u_ref.interval = INTERVAL_RESET;
    u_ref.delay    = DELAY_RESET;
    cfg_delay    = DELAY_RESET;
    cfg_interval = INTERVAL_RESET;
    rst_n = 1'b1;

    // Access in the first cycle after reset
    apb_expect(REG_ID, 32'h4259_4443, "ID after reset");
    apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, 32'(DELAY_RESET), "active DELAY after reset");
    apb_expect(REG_CONFIRMED_EPOCHS, 32'h0, "CONFIRMED_EPOCHS after reset");
    random_program(ops, 300, 1'b1, 1'b0);
    start_program(ops, 1'b1);
    wait_quiet(60_000);
    check_end();
  endtask

  // Reset while the cores run, and core traffic in the first cycle after reset
  task test_reset_first_cycle();
    seq_op_t ops[$];
    random_data_init(16);
    random_program(ops, 200, 1'b0, 1'b0);
    u_seq_pri.load_program(ops, 1'b1);
    u_seq_chk.load_program(ops, 1'b1);
    @(negedge clk);
    rst_n     = 1'b0;
    pri_rst_n = 1'b1;
    chk_rst_n = 1'b1;
    wait_cycles(4);
    @(negedge clk);
    rst_n        = 1'b1;
    stall_enable = 1'b1;
    wait_quiet(40_000);
    check_end();
  endtask

  // APB writes with partial strobes are refused
  task test_apb_strobes();
    logic [31:0] unused;
    logic slverr;
    apb_driver.access(REG_DELAY, 1'b1, 32'd4, 4'b0001, unused, slverr);
    if (!slverr) tb_error("write with partial strobes completed without PSLVERR");
    apb_driver.access(REG_INTERVAL, 1'b1, 32'd32, 4'b1110, unused, slverr);
    if (!slverr) tb_error("write with partial strobes completed without PSLVERR");
    apb_expect(REG_DELAY, 32'(DELAY_RESET), "DELAY after a partial-strobe write");
    apb_expect(REG_INTERVAL, 32'(INTERVAL_RESET), "INTERVAL after a partial-strobe write");
  endtask

  // ==========================================================================
  // Rollback
  // ==========================================================================
  function void store_program(ref seq_op_t ops[$], input int unsigned count,
                                        input int unsigned base_word);
    for (int i = 0; i < count; i++) begin
      if (i % 3 == 1) ops.push_back(op_store(DATA_BASE + 32'(4 * (base_word + i)), 32'h5700_0000 + i,
                                             4'hF, i % 9));
      else if (i % 7 == 5) ops.push_back(op_load(1 + i % 30, DATA_BASE + 32'(4 * (base_word + i - 4))));
      else ops.push_back(op_alu(1 + i % 30, 32'(i) * 32'h0101_0103, i % 11));
    end
  endfunction

  // Mismatch while a later epoch is already buffered
  task test_rb_later_epoch();
    seq_op_t ops[$];
    longint fault_cycle;
    configure(32, 16);
    store_program(ops, 300, 0);
    u_seq_chk.corrupt_commit(40, 32'h8000_0000);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
  endtask

  // Rollback of a store that had already forwarded to a load
  task test_rb_forwarded_store();
    seq_op_t ops[$];
    longint fault_cycle;
    random_data_init(16);
    configure(8, 64);
    alu_program(ops, 70);
    ops.push_back(op_store(DATA_BASE + 32'h8, 32'h1111_2222, 4'hF));
    ops.push_back(op_load(5, DATA_BASE + 32'h8));
    ops.push_back(op_store(DATA_BASE + 32'h8, 32'h3333_4444, 4'b0110));
    ops.push_back(op_load(6, DATA_BASE + 32'h8));
    ops.push_back(op_load(7, DATA_BASE + 32'h9, 2'd0));
    alu_program(ops, 100);
    u_seq_pri.corrupt_commit(70, 32'h00FF_0000);
    u_seq_pri.corrupt_commit(72, 32'h0000_0400);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
  endtask

  // ECC error injected into the image word read during the restore
  task test_rb_ecc(bit double_bit);
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] value;
    int unsigned word;
    configure(8, 64);
    word = 10;
    alu_program(ops, 400);
    apb_write(REG_ECC_INJECT, 32'h8000_0000 | (32'(double_bit) << 24) | (32'(17) << 16) |
                              (32'(5) << 8) | 32'(word));
    u_seq_chk.corrupt_commit(200, 32'h0000_0001);
    start_program(ops, 1'b0);
    if (double_bit) begin
      wait_quiet(20_000, 1'b1);
      if (!safe_state) begin
        tb_error("no safe state after an uncorrectable image word");
        return;
      end
      wait_cycles(cfg_delay + 20);
      apb_read(REG_STATUS, value);
      if (!value[STATUS_SAFE_STATE]) tb_error("STATUS.safe_state low in safe state");
      apb_read(REG_ECC_INJECT, value);
      if (value[31]) tb_error("ECC_INJECT still armed after use");
      if (restore_word_cycle[word - 1] <= 0) tb_error("restore never reached the injected word");
      else measure("ecc_fatal_to_safe_state", safe_state_cycle - restore_word_cycle[word - 1] - 1,
                   SAFE_STATE_BOUND);
      check_quiet_after_safe();
      return;
    end
    wait_quiet(40_000);
    check_end(1, 1'b1);
    apb_expect(REG_ECC_CORRECTED, 32'd1, "ECC_CORRECTED");
    apb_read(REG_ECC_INJECT, value);
    if (value[31]) tb_error("ECC_INJECT still armed after use");
    if (u_seq_pri.rewind_count != 1 || u_seq_chk.rewind_count != 1) tb_error("cores not restored");
  endtask

  // After safe state, neither core commits and no transfer starts
  task check_quiet_after_safe();
    int unsigned commits;
    int unsigned starts;
    commits = 0;
    starts  = 0;
    wait_cycles(cfg_delay + 4);
    repeat (200) begin
      @(negedge clk);
      if (pri_commit.valid || chk_commit.valid) commits++;
      if ((axi_arvalid && axi_arready) || (axi_awvalid && axi_awready)) starts++;
    end
    if (commits != 0) tb_error($sformatf("%0d commits in safe state", commits));
    if (starts != 0) tb_error($sformatf("%0d AXI transfers in safe state", starts));
    if (!safe_state) tb_error("safe state dropped");
  endtask

  // Interrupt taken by the primary inside the stagger window, then a rollback
  task test_rb_irq_stagger();
    seq_op_t ops[$];
    longint fault_cycle;
    configure(32, 256);
    ops.push_back(op_irq_enable());
    alu_program(ops, 300);
    u_seq_pri.corrupt_commit(100, 32'h0000_0010);
    start_program(ops, 1'b0);
    while (pri_retired() < 102) @(posedge clk);
    raise_irq(3'b010);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    if (u_ref.interrupts < 2) tb_error($sformatf("interrupt entries %0d, expected the first run and the replay",
                                                 u_ref.interrupts));
    measure_restore(fault_cycle);
  endtask

  // Full store FIFO at the smallest interval and largest stagger
  task test_fifo_full(bit with_fault);
    seq_op_t ops[$];
    longint fault_cycle;
    configure(32, 16);
    u_mem.write_latency_min = 100;
    u_mem.write_latency_max = 150;
    u_mem.ready_percent     = 50;
    for (int i = 0; i < 240; i++) begin
      ops.push_back(op_store(DATA_BASE + 32'(4 * (i % 96)), 32'h0F00_0000 + i, 4'hF));
      if (i % 16 == 15) ops.push_back(op_load(3, DATA_BASE + 32'(4 * (i % 96))));
    end
    if (with_fault) u_seq_chk.corrupt_commit(150, 32'h0000_0002);
    start_program(ops, 1'b0);
    wait_quiet(80_000);
    check_end(with_fault ? 1 : 0, with_fault);
    $display("tb: store slot wait %0d cycles (longest %0d), request held %0d, halt %0d",
             store_wait_cycles, store_wait_max, held_cycles, halt_cycles);
    if (store_wait_max < 16 && held_cycles == 0) tb_error("no store ever waited for a FIFO slot");
    if (with_fault) begin
      expect_fault(CAUSE_MISMATCH, fault_cycle);
      measure_restore(fault_cycle);
    end
  endtask

  // Second fault during re-execution escalates
  task test_rb_second_fault();
    seq_op_t ops[$];
    configure(8, 64);
    alu_program(ops, 400);
    u_seq_chk.corrupt_commit(100, 32'h0000_0020);
    u_seq_chk.corrupt_commit(100, 32'h0000_0020);
    start_program(ops, 1'b0);
    wait_quiet(20_000, 1'b1);
    if (!safe_state) begin
      tb_error("no safe state after a fault during recovery");
      return;
    end
    apb_expect(REG_ROLLBACKS, 32'd1, "ROLLBACKS");
    check_quiet_after_safe();
  endtask

  // Retry budget
  task test_rb_budget(int unsigned budget, int unsigned window, bit expect_safe);
    seq_op_t ops[$];
    longint fault_cycle;
    configure(8, 64, WATCHDOG_RESET, budget, window);
    alu_program(ops, 3000);
    u_seq_chk.corrupt_commit(100, 32'h0000_0040);
    u_seq_chk.corrupt_commit(2500, 32'h0000_0040);
    start_program(ops, 1'b0);
    wait_quiet(40_000, expect_safe);
    if (expect_safe) begin
      if (!safe_state) begin
        tb_error("no safe state with the retry budget exhausted");
        return;
      end
      if (budget == 0) begin
        expect_fault(CAUSE_BUDGET, fault_cycle);
        measure("budget_fault_to_safe_state", safe_state_cycle - fault_cycle, SAFE_STATE_BOUND);
        apb_expect(REG_ROLLBACKS, 32'd0, "ROLLBACKS");
      end else begin
        apb_expect(REG_ROLLBACKS, 32'(budget), "ROLLBACKS");
      end
      check_quiet_after_safe();
      return;
    end
    check_end(2, 1'b1);
  endtask

  // Device read in flight when the rollback starts
  task test_rb_devread(int unsigned latency);
    seq_op_t ops[$];
    longint fault_cycle;
    longint read_issue;
    longint read_return;
    logic [31:0] sensor;
    configure(16, 64);
    sensor = SENSOR_BASE + 32'h200;
    u_mem.preload_sensor(sensor, 32'h5E45_0001);
    u_mem.device_latency = latency;
    alu_program(ops, 64);
    ops.push_back(op_load(31, sensor));
    ops.push_back(op_alu(10, 32'h1, 31));
    alu_program(ops, 100);
    u_seq_chk.corrupt_commit(10, 32'h0000_0080);
    start_program(ops, 1'b0);
    read_issue  = -1;
    read_return = -1;
    fork
      while (read_return < 0) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && axi_araddr == sensor) read_issue = longint'(cycle);
        if (read_issue >= 0 && axi_rvalid && axi_rready) read_return = longint'(cycle);
      end
      wait_quiet(40_000);
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: device read issued at %0d, returned at %0d, restore %0d to %0d", read_issue,
             read_return, restore_start_cycle, restore_end_cycle);
    if (!(read_issue >= 0 && read_issue < restore_start_cycle)) begin
      tb_error("the device read was not in flight when the rollback started");
    end
    if (u_mem.sensor_reads[sensor] != 1) tb_error($sformatf("sensor read %0d times",
                                                              u_mem.sensor_reads[sensor]));
    if (u_seq_pri.image_word(31) != 32'h5E45_0001 || u_seq_chk.image_word(31) != 32'h5E45_0001) begin
      tb_error("logged device data did not reach both cores");
    end
  endtask

  // ==========================================================================
  // Pitch-loop programs on the trace-driven core models
  // ==========================================================================
  task start_trace(string program_name);
    string base;
    int words;
    base = {cases_dir, "/pitch/", program_name};
    use_model = 1'b1;
    u_ref.strict_replay = 1'b0;
    words = u_mem.load_hex({base, ".img"}, 32'h0);
    if (words <= 0) tb_error($sformatf("no memory image in %s.img", base));
    u_ref.memory = u_mem.memory;
    u_model_pri.load_trace({base, ".trace"});
    u_model_chk.load_trace({base, ".trace"});
    $display("tb: %s, %0d image words, %0d records", program_name, words, u_model_pri.trace_length());
    release_cores();
  endtask

  task test_pitch(string program_name, int unsigned delay, int unsigned interval,
                            bit measure_stall);
    logic [31:0] done;
    longint stalled;
    logic [31:0] want;
    if (delay != DELAY_RESET || interval != INTERVAL_RESET) configure(delay, interval);
    u_mem.ready_percent    = measure_stall ? 100 : 80;
    u_mem.read_latency_max = measure_stall ? 2 : 6;
    start_trace(program_name);
    wait_quiet(400_000);
    check_end();
    done = u_mem.read_word(32'h8000_FFFC);
    want = (program_name == "pitch_store") ? 32'h600D_0400 : 32'h600D_0500;
    if (done != want) tb_error($sformatf("done word 0x%08x, expected 0x%08x", done, want));
    if (u_model_pri.retired() != u_model_pri.trace_length()) tb_error("trace not completed");
    stalled = halt_cycles + held_cycles + store_wait_cycles + devload_wait_cycles;
    $display("tb: primary cycles %0d, halt %0d, held %0d, store wait %0d, device load wait %0d",
             primary_cycles, halt_cycles, held_cycles, store_wait_cycles, devload_wait_cycles);
    if (measure_stall) begin
      measure($sformatf("stall_cost_%s_d%0d_i%0d_bp", program_name, delay, interval),
              (stalled * 10000) / primary_cycles, (delay == 8) ? 300 : 2500);
    end
  endtask

  // A fault in one core during a pitch-loop program, recovered by one rollback
  task test_pitch_rollback(string program_name, string kind, bit on_checker,
                           int unsigned at_record, int unsigned delay, int unsigned interval);
    logic [31:0] done;
    logic [31:0] want;
    longint fault_cycle;
    configure(delay, interval);
    case (kind)
      "commit":
      if (on_checker) u_model_chk.corrupt_commit(at_record, 32'h0000_0100);
      else u_model_pri.corrupt_commit(at_record, 32'h0000_0100);
      "register":
      if (on_checker) u_model_chk.corrupt_register(at_record, 2, 32'h0000_0040);
      else u_model_pri.corrupt_register(at_record, 2, 32'h0000_0040);
      "load":
      if (on_checker) u_model_chk.corrupt_load(at_record, 32'h0001_0000);
      else u_model_pri.corrupt_load(at_record, 32'h0001_0000);
      default: tb_error("unknown fault kind");
    endcase
    start_trace(program_name);
    wait_quiet(400_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    done = u_mem.read_word(32'h8000_FFFC);
    want = (program_name == "pitch_store") ? 32'h600D_0400 : 32'h600D_0500;
    if (done != want) tb_error($sformatf("done word 0x%08x, expected 0x%08x", done, want));
  endtask

  // Apply with a device-region change pending while a mismatch is found
  task test_dr10_apply_fault();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] sensor;
    configure(8, 64);
    sensor = SENSOR_BASE + 32'h300;
    u_mem.preload_sensor(sensor, 32'h0DE7_1CE5);
    alu_program(ops, 60);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 300);
    u_seq_chk.corrupt_commit(62, 32'h0000_0008);
    apb_write(REG_DEV_BASE, 32'h6000_0000);
    start_program(ops, 1'b0);
    while (pri_retired() < 64) @(posedge clk);
    apb_write(REG_CTRL, CTRL_APPLY);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    apb_expect(REG_DEV_BASE + REG_ACTIVE_OFFSET, 32'h6000_0000, "active DEV_BASE after the apply");
    if (u_mem.sensor_reads[sensor] != 1) begin
      tb_error($sformatf("sensor read %0d times", u_mem.sensor_reads[sensor]));
    end
    if (u_seq_pri.image_word(31) != 32'h0DE7_1CE5) tb_error("replayed device data lost");
  endtask

  // Fault events other than a signature mismatch, each recovered by a rollback
  task test_fault_event(string kind);
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] sensor;
    int unsigned cause;
    configure(8, 64);
    sensor = SENSOR_BASE + 32'h400;
    u_mem.preload_sensor(sensor, 32'h0BAD_F00D);
    alu_program(ops, 90);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 200);
    case (kind)
      "checker_ahead": begin
        u_seq_pri.hang_at(80);
        u_ref.checker_may_lead = 1'b1;
        cause = CAUSE_CHECKER_AHEAD;
      end
      "timeout": begin
        u_seq_chk.hang_at(100);
        cause = CAUSE_TIMEOUT;
      end
      "devreq": begin
        u_seq_chk.corrupt_request(90, 32'h0000_0010);
        cause = CAUSE_DEVREQ;
      end
      default: tb_error("unknown fault event");
    endcase
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(cause, fault_cycle);
    measure_restore(fault_cycle);
    if (u_mem.sensor_reads[sensor] != 1) begin
      tb_error($sformatf("sensor read %0d times", u_mem.sensor_reads[sensor]));
    end
    if (u_mem.sensor_reads.exists(sensor ^ 32'h10)) tb_error("the checker's wrong address was read");
    if (u_seq_pri.image_word(31) != 32'h0BAD_F00D) tb_error("device data lost");
  endtask

  // Rollback across the last WFI of pitch_main, which ends without a trap entry
  task test_pitch_rollback_wfi();
    logic [31:0] cause;
    logic [31:0] instr_idx;
    longint fault_cycle;
    test_pitch_rollback("pitch_main", "commit", 1'b1, 5690, 8, 256);
    read_fault(cause, instr_idx, fault_cycle);
    if (instr_idx > 5687) begin
      tb_error($sformatf("the failed epoch starts at %0d, after the WFI at 5687", instr_idx));
    end
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test(string name);
    case (name)
      "reg_reset":            test_reg_reset();
      "reg_access":           test_reg_access();
      "smoke_alu":            test_smoke_alu();
      "smoke_mem":            test_smoke_mem();
      "smoke_apply_d8_i256":  test_smoke_apply(8, 256);
      "smoke_apply_d8_i64":   test_smoke_apply(8, 64);
      "smoke_apply_d4_i64":   test_smoke_apply(4, 64);
      "smoke_apply_d16_i64":  test_smoke_apply(16, 64);
      "smoke_apply_d32_i64":  test_smoke_apply(32, 64);
      "random_mem":           test_random(1'b0, 1'b0, 1'b0);
      "random_bp":            test_random(1'b0, 1'b0, 1'b1);
      "random_dev":           test_random(1'b1, 1'b0, 1'b1);
      "random_irq":           test_random(1'b1, 1'b1, 1'b1);
      "dr1_actuator_burst":   test_dr1_actuator_burst();
      "dr2_store_load":       test_dr2_store_load();
      "dr4_device_order":     test_dr4_device_order();
      "dr6_release_d8":       test_dr6_release(8);
      "dr6_release_d32":      test_dr6_release(32);
      "dr7_ipc1_d8_i256":     test_dr7_detect(8, 256, "ipc1");
      "dr7_ipc1_d32_i16":     test_dr7_detect(32, 16, "ipc1");
      "dr7_stall_d8_i256":    test_dr7_detect(8, 256, "stall");
      "dr7_wfi_d8_i256":      test_dr7_detect(8, 256, "wfi");
      "dr7_wfi_d32_i16":      test_dr7_detect(32, 16, "wfi");
      "dr9_slow_device":      test_dr9("slow_device");
      "dr9_long_wfi":         test_dr9("long_wfi");
      "dr9_hung_primary":     test_dr9("hung");
      "axi_read_error":       test_axi_read_error();
      "axi_write_error":      test_axi_write_error();
      "reset_traffic":        test_reset_traffic();
      "reset_first_cycle":    test_reset_first_cycle();
      "apb_strobes":          test_apb_strobes();
      "rb_later_epoch":       test_rb_later_epoch();
      "rb_forwarded_store":   test_rb_forwarded_store();
      "rb_ecc_single":        test_rb_ecc(1'b0);
      "rb_ecc_double":        test_rb_ecc(1'b1);
      "rb_irq_stagger":       test_rb_irq_stagger();
      "fifo_full":            test_fifo_full(1'b0);
      "rb_fifo_full":         test_fifo_full(1'b1);
      "rb_second_fault":      test_rb_second_fault();
      "rb_budget_zero":       test_rb_budget(0, RETRY_WINDOW_RESET, 1'b1);
      "rb_budget_exceeded":   test_rb_budget(1, RETRY_WINDOW_RESET, 1'b1);
      "rb_budget_window":     test_rb_budget(1, 2000, 1'b0);
      "rb_devread_early":     test_rb_devread(40);
      "rb_devread_late":      test_rb_devread(250);
      "pitch_main_default": test_pitch("pitch_main", DELAY_RESET, INTERVAL_RESET, 1'b0);
      "pitch_main_d1_i16": test_pitch("pitch_main", 1, 16, 1'b0);
      "pitch_main_d1_i256": test_pitch("pitch_main", 1, 256, 1'b0);
      "pitch_main_d8_i16": test_pitch("pitch_main", 8, 16, 1'b0);
      "pitch_main_d8_i256": test_pitch("pitch_main", 8, 256, 1'b0);
      "pitch_main_d32_i16": test_pitch("pitch_main", 32, 16, 1'b0);
      "pitch_main_d32_i256": test_pitch("pitch_main", 32, 256, 1'b0);
      "dr5_stall_main_d8_i256": test_pitch("pitch_main", 8, 256, 1'b1);
      "dr5_stall_main_d32_i16": test_pitch("pitch_main", 32, 16, 1'b1);
      "pitch_store_default": test_pitch("pitch_store", DELAY_RESET, INTERVAL_RESET, 1'b0);
      "pitch_store_d1_i16": test_pitch("pitch_store", 1, 16, 1'b0);
      "pitch_store_d1_i256": test_pitch("pitch_store", 1, 256, 1'b0);
      "pitch_store_d8_i16": test_pitch("pitch_store", 8, 16, 1'b0);
      "pitch_store_d8_i256": test_pitch("pitch_store", 8, 256, 1'b0);
      "pitch_store_d32_i16": test_pitch("pitch_store", 32, 16, 1'b0);
      "pitch_store_d32_i256": test_pitch("pitch_store", 32, 256, 1'b0);
      "dr5_stall_store_d8_i256": test_pitch("pitch_store", 8, 256, 1'b1);
      "dr5_stall_store_d32_i16": test_pitch("pitch_store", 32, 16, 1'b1);
      "pitch_irq_default": test_pitch("pitch_irq", DELAY_RESET, INTERVAL_RESET, 1'b0);
      "pitch_irq_d1_i16": test_pitch("pitch_irq", 1, 16, 1'b0);
      "pitch_irq_d1_i256": test_pitch("pitch_irq", 1, 256, 1'b0);
      "pitch_irq_d8_i16": test_pitch("pitch_irq", 8, 16, 1'b0);
      "pitch_irq_d8_i256": test_pitch("pitch_irq", 8, 256, 1'b0);
      "pitch_irq_d32_i16": test_pitch("pitch_irq", 32, 16, 1'b0);
      "pitch_irq_d32_i256": test_pitch("pitch_irq", 32, 256, 1'b0);
      "dr5_stall_irq_d8_i256": test_pitch("pitch_irq", 8, 256, 1'b1);
      "dr5_stall_irq_d32_i16": test_pitch("pitch_irq", 32, 16, 1'b1);
      "pitch_main_rb_commit":  test_pitch_rollback("pitch_main", "commit", 1'b1, 1500, 8, 256);
      "pitch_main_rb_load":    test_pitch_rollback("pitch_main", "load", 1'b1, 2022, 8, 256);
      "pitch_store_rb_reg":    test_pitch_rollback("pitch_store", "register", 1'b1, 3000, 32, 16);
      "pitch_irq_rb_commit":   test_pitch_rollback("pitch_irq", "commit", 1'b0, 9000, 16, 64);
      "dr10_apply_fault":      test_dr10_apply_fault();
      "fault_checker_ahead":   test_fault_event("checker_ahead");
      "fault_timeout":         test_fault_event("timeout");
      "fault_devreq":          test_fault_event("devreq");
      "pitch_main_rb_wfi":     test_pitch_rollback_wfi();
      default:                tb_error($sformatf("unknown test %s", name));
    endcase
  endtask
