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
    apb_expect(REG_SPEC_BASE, 32'h0, "SPEC_BASE");
    apb_expect(REG_SPEC_MASK, 32'h0, "SPEC_MASK");
    apb_expect(REG_SPEC_BASE + REG_ACTIVE_OFFSET, 32'h0, "active SPEC_BASE");
    apb_expect(REG_SPEC_MASK + REG_ACTIVE_OFFSET, 32'h0, "active SPEC_MASK");
    for (int unsigned offset = REG_DELAY; offset <= REG_WATCHDOG; offset += 4) begin
      logic [31:0] shadow;
      apb_read(12'(offset), shadow);
      apb_expect(12'(offset) + REG_ACTIVE_OFFSET, shadow, "active copy");
    end
    apb_read(REG_STATUS, value);
    if (value[5:0] != 0 || value[STATUS_REPLAY_DIFF] || value[9:8] != 0) begin
      tb_error($sformatf("STATUS 0x%08x after reset", value));
    end
    if (!value[STATUS_IDLE]) tb_error("STATUS.idle low after reset");
    for (int unsigned offset = REG_FAULT_CAUSE; offset <= REG_WERR_ADDR; offset += 4) begin
      apb_expect(12'(offset), 32'h0, "fault record");
    end
    apb_expect(REG_STALL_CYCLES, 32'h0, "STALL_CYCLES");
    apb_expect(REG_CONFIRMED_EPOCHS, 32'h0, "CONFIRMED_EPOCHS");
    apb_expect(REG_ROLLBACKS, 32'h0, "ROLLBACKS");
    apb_expect(REG_ECC_CORRECTED, 32'h0, "ECC_CORRECTED");
    apb_expect(REG_REPLAY_DIFFS, 32'h0, "REPLAY_DIFFS");

    // Cycle counter against the testbench count
    apb_read(REG_CYCLES_LO, value);
    cycles = apb_last_cycle;
    $display("tb: CYCLES %0d, testbench cycle %0d", value, cycles);
    if (value != cycles[31:0]) tb_error($sformatf("CYCLES %0d, testbench counted %0d", value, cycles));
    apb_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI");

    // Unmapped addresses
    unmapped = '{12'h040, 12'h074, 12'h0A8, 12'h0DC, 12'h100, 12'hFFC};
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
    sensor = SENSOR_BASE + 32'h200;
    declare_latched(sensor, 32'hFFFF_FFFC);
    u_mem.preload_latched(sensor, 32'h5E45_0001);
    set_spec_window(sensor, 32'hFFFF_FFFC);
    configure(16, 64);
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
    declare_latched(LATCHED_BASE, LATCHED_MASK);
    u_mem.add_fifo(SEQUENCE_BASE, SEQUENCE_BYTES);
    u_model_pri.load_trace({base, ".trace"});
    u_model_chk.load_trace({base, ".trace"});
    $display("tb: %s, %0d image words, %0d records", program_name, words, u_model_pri.trace_length());
    release_cores();
  endtask

  // The done word that Spike's run stored
  function logic [31:0] trace_done_word();
    for (int i = int'(u_model_pri.trace.size()) - 1; i >= 0; i--) begin
      if (u_model_pri.trace[i].mem_valid && u_model_pri.trace[i].mem_write &&
          u_model_pri.trace[i].mem_addr == 32'h8000_FFFC) return u_model_pri.trace[i].mem_data;
    end
    tb_error("the trace stores no done word");
    return '0;
  endfunction

  task test_pitch(string program_name, int unsigned delay, int unsigned interval,
                            bit measure_stall);
    logic [31:0] done;
    longint stalled;
    logic [31:0] want;
    set_spec_window(LATCHED_BASE, LATCHED_MASK);
    configure(delay, interval);
    u_mem.ready_percent    = measure_stall ? 100 : 80;
    u_mem.read_latency_max = measure_stall ? 2 : 6;
    start_trace(program_name);
    wait_quiet(400_000);
    check_end();
    done = u_mem.read_word(32'h8000_FFFC);
    want = trace_done_word();
    if (done != want) tb_error($sformatf("done word 0x%08x, expected 0x%08x", done, want));
    if (u_model_pri.retired() != u_model_pri.trace_length()) tb_error("trace not completed");
    stalled = halt_cycles + held_cycles + store_wait_cycles + devload_wait_cycles;
    $display("tb: primary cycles %0d, halt %0d, held %0d, store wait %0d, device load wait %0d",
             primary_cycles, halt_cycles, held_cycles, store_wait_cycles, devload_wait_cycles);
    $display("tb: request to AR of normal loads %0d to %0d cycles, of device loads at least %0d",
             load_issue_min, load_issue_max, window_issue_min);
    $display("tb: read mix of %0d instructions: %0d speculative reads, %0d checked reads, %0d actuator writes",
             u_ref.pri_idx, u_ref.device_reads.size() - u_ref.side_effect_reads(),
             u_ref.side_effect_reads(), u_ref.actuator_stores);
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
    set_spec_window(LATCHED_BASE, LATCHED_MASK);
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
    want = trace_done_word();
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
    test_pitch_rollback("pitch_main", "commit", 1'b1, 5968, 8, 256);
    read_fault(cause, instr_idx, fault_cycle);
    if (instr_idx > 5965) begin
      tb_error($sformatf("the failed epoch starts at %0d, after the WFI at 5965", instr_idx));
    end
  endtask

  // ==========================================================================
  // Second review cases and replay corners
  // ==========================================================================
  // Primary device request sent to a wrong address by a transient
  task test_r2_1_devread_corrupt(int unsigned delay);
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] sensor;
    logic [31:0] wrong;
    int unsigned right_reads;
    int unsigned wrong_reads;
    bit done;
    configure(delay, 64);
    sensor = SENSOR_BASE + 32'h500;
    wrong  = sensor ^ 32'h10;
    u_mem.preload_sensor(sensor, 32'h5E45_0521);
    alu_program(ops, 40);
    ops.push_back(op_load(31, sensor));
    ops.push_back(op_alu(10, 32'h1, 31));
    alu_program(ops, 100);
    u_seq_pri.corrupt_request(40, 32'h0000_0010);
    start_program(ops, 1'b0);
    right_reads = 0;
    wrong_reads = 0;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && !axi_arprot[2]) begin
          if (axi_araddr == sensor) right_reads++;
          if (axi_araddr == wrong) wrong_reads++;
        end
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_DEVREQ, fault_cycle);
    measure_restore(fault_cycle);
    $display("tb: AXI reads at 0x%08x %0d, at 0x%08x %0d", sensor, right_reads, wrong, wrong_reads);
    if (wrong_reads != 0 || u_mem.sensor_reads.exists(wrong)) tb_error("the wrong address was read");
    if (right_reads != 1 || u_mem.sensor_reads[sensor] != 1) begin
      tb_error($sformatf("sensor read %0d times, expected once", right_reads));
    end
    if (u_seq_pri.image_word(31) != 32'h5E45_0521 || u_seq_chk.image_word(31) != 32'h5E45_0521) begin
      tb_error("device data did not reach both cores");
    end
  endtask

  // Checker hangs before a device load and never sends its request
  task test_r2_1_devreq_missing();
    seq_op_t ops[$];
    longint fault_cycle;
    longint request_cycle;
    logic [31:0] sensor;
    int unsigned reads;
    bit done;
    configure(8, 64);
    sensor = SENSOR_BASE + 32'h540;
    u_mem.preload_sensor(sensor, 32'h5E45_0540);
    alu_program(ops, 40);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 100);
    u_seq_chk.hang_at(40);
    start_program(ops, 1'b0);
    request_cycle = -1;
    reads         = 0;
    done          = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (request_cycle < 0 && pri_data_req.valid && !pri_core_in.halt && pri_data_req.addr == sensor) begin
          request_cycle = longint'(cycle);
        end
        if (axi_arvalid && axi_arready && axi_araddr == sensor) reads++;
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_DEVREQ, fault_cycle);
    measure_restore(fault_cycle);
    if (request_cycle < 0) begin
      tb_error("the primary never requested the device load");
      return;
    end
    // Two cycles on top of the window, one to register the request and one
    // to register the fault
    measure("devreq_missing_wait", fault_cycle - request_cycle, cfg_delay + DEVREQ_MARGIN + 2);
    if (fault_cycle - request_cycle < cfg_delay + DEVREQ_MARGIN - 2) begin
      tb_error($sformatf("DEVREQ %0d cycles after the request, before D + 16",
                         fault_cycle - request_cycle));
    end
    if (reads != 1 || u_mem.sensor_reads[sensor] != 1) tb_error($sformatf("sensor read %0d times", reads));
    if (u_seq_pri.image_word(31) != 32'h5E45_0540 || u_seq_chk.image_word(31) != 32'h5E45_0540) begin
      tb_error("device data did not reach both cores");
    end
  endtask

  // Two actuator writes, each closing its own epoch, the first one corrupted
  task test_r2_2_confirm_after_mismatch();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] addr_a;
    logic [31:0] addr_b;
    logic [31:0] data_a;
    logic [31:0] data_b;
    logic [31:0] mask;
    longint a_commits[$];
    longint b_commits[$];
    int unsigned rerun_actuator;
    longint a_writes[$];
    longint b_writes[$];
    int unsigned bad_data;
    bit done;
    configure(8, 64);
    addr_a = ACTUATOR_BASE + 32'h40;
    addr_b = ACTUATOR_BASE + 32'h44;
    data_a = 32'hA5A5_0001;
    data_b = 32'hB5B5_0002;
    mask   = 32'h0000_0F00;
    alu_program(ops, 20);
    ops.push_back(op_store(addr_a, data_a, 4'hF));
    ops.push_back(op_store(addr_b, data_b, 4'hF));
    alu_program(ops, 60);
    u_seq_pri.corrupt_commit(20, mask);
    start_program(ops, 1'b0);
    bad_data       = 0;
    rerun_actuator = 0;
    done           = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && pri_commit.mem_write &&
            pri_commit.mem_addr == addr_a) a_commits.push_back(longint'(cycle));
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && pri_commit.mem_write &&
            pri_commit.mem_addr == addr_b) b_commits.push_back(longint'(cycle));
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && pri_commit.mem_write &&
            restore_count != 0 && !pri_restore.active) rerun_actuator++;
        if (axi_awvalid && axi_awready) begin
          if (axi_awaddr == addr_a) a_writes.push_back(longint'(cycle));
          if (axi_awaddr == addr_b) b_writes.push_back(longint'(cycle));
        end
        if (axi_wvalid && axi_wready && axi_wdata == (data_a ^ mask)) bad_data++;
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join

    // The reference model also counts the actuator stores of the discarded run
    // toward its lower bound of epochs, so the bound takes the re-run's count.
    u_ref.actuator_stores = rerun_actuator;
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    foreach (a_commits[i]) $display("tb: store A committed at %0d", a_commits[i]);
    foreach (b_commits[i]) $display("tb: store B committed at %0d", b_commits[i]);
    foreach (a_writes[i]) $display("tb: store A on AW at %0d", a_writes[i]);
    foreach (b_writes[i]) $display("tb: store B on AW at %0d", b_writes[i]);
    if (bad_data != 0) tb_error("the corrupted data of store A reached W");
    if (a_commits.size() != 2) begin
      tb_error($sformatf("store A committed %0d times, expected a run and a re-execution",
                         a_commits.size()));
    end
    if (a_writes.size() != 1 || b_writes.size() != 1) begin
      tb_error($sformatf("A written %0d times and B %0d times, expected once each", a_writes.size(),
                         b_writes.size()));
    end else begin
      if (a_writes[0] >= b_writes[0]) tb_error("B reached AXI before A");
      if (a_commits.size() == 2 && b_writes[0] <= a_commits[1]) begin
        tb_error("B was released before the re-execution of A");
      end
    end
    if (u_mem.device_writes.size() != 2) begin
      tb_error($sformatf("%0d writes at the actuator, expected 2", u_mem.device_writes.size()));
    end else begin
      if (u_mem.device_writes[0].addr != addr_a || u_mem.device_writes[0].data != data_a ||
          u_mem.device_writes[1].addr != addr_b || u_mem.device_writes[1].data != data_b) begin
        tb_error($sformatf("actuator saw 0x%08x/0x%08x then 0x%08x/0x%08x",
                           u_mem.device_writes[0].addr, u_mem.device_writes[0].data,
                           u_mem.device_writes[1].addr, u_mem.device_writes[1].data));
      end
    end
  endtask

  // Primary hangs on its way out of WFI while the checker wakes
  task test_r2_3_wfi_no_wake(int unsigned delay, int unsigned interval);
    seq_op_t ops[$];
    longint fault_cycle;
    longint wake_cycle;
    longint checker_cycle;
    logic [31:0] status;
    int unsigned wfi_retired;
    configure(delay, interval);
    ops.push_back(op_irq_enable());
    alu_program(ops, 30);
    wfi_retired = ops.size() + 1;
    ops.push_back(op_wfi());
    alu_program(ops, 60);
    u_seq_pri.hang_at(wfi_retired);
    u_ref.checker_may_lead = 1'b1;
    start_program(ops, 1'b0);
    while (!(u_seq_pri.idle_after_wfi() && pri_retired() == wfi_retired)) @(posedge clk);

    // Every epoch confirmed and both cores idle before the wake
    wait_cycles(3 * cfg_interval + cfg_delay + 40);
    apb_read(REG_STATUS, status);
    if (status[9:8] != 0) tb_error($sformatf("%0d epochs unconfirmed at the wake", status[9:8]));
    if (chk_retired() != wfi_retired || !u_seq_chk.idle_after_wfi()) tb_error("checker not idle in WFI");
    raise_irq(3'b100);
    wake_cycle    = longint'(cycle);
    checker_cycle = -1;
    fork
      while (checker_cycle < 0 && longint'(cycle) - wake_cycle < 2000) begin
        @(negedge clk);
        if (chk_commit.valid) checker_cycle = longint'(cycle);
      end
      wait_quiet(40_000);
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_CHECKER_AHEAD, fault_cycle);
    if (checker_cycle < 0) begin
      tb_error("the checker never committed after the WFI");
      return;
    end
    measure($sformatf("wfi_no_wake_d%0d_i%0d", cfg_delay, cfg_interval), fault_cycle - checker_cycle,
            cfg_delay + cfg_interval + 12);
    measure_restore(fault_cycle);
    if (u_ref.interrupts != 1) tb_error($sformatf("%0d interrupt entries in the primary, expected 1",
                                                  u_ref.interrupts));
  endtask

  // Actuator write then actuator read, with a rollback across the read
  task test_r2_5_actuator_order();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] control;
    logic [31:0] status_reg;
    logic [31:0] echo;
    logic [31:0] cause;
    logic [31:0] instr_idx;
    longint aw_addr[$];
    int unsigned b_count;
    int unsigned status_commits;
    int unsigned bad_values;
    int unsigned reads;
    bit done;
    configure(8, 64);

    // The device model treats the actuator region as read-once device registers
    u_mem.device_base    = 32'h4000_0000;
    u_mem.device_mask    = 32'hE000_0000;
    u_mem.device_latency = 6;
    control    = ACTUATOR_BASE + 32'h10;
    status_reg = ACTUATOR_BASE + 32'h14;
    echo       = ACTUATOR_BASE + 32'h20;
    u_mem.preload_sensor(status_reg, 32'h57A7_0001);
    u_mem.preload_sensor(echo, 32'hEC40_0002);
    u_mem.expect_write_before_read(control, status_reg);
    u_mem.expect_write_before_read(echo, echo);
    alu_program(ops, 20);
    ops.push_back(op_store(control, 32'hC7A1_0001, 4'hF));
    ops.push_back(op_load(31, status_reg));
    ops.push_back(op_alu(10, 32'h1, 31));
    ops.push_back(op_store(echo, 32'h1234_5678, 4'hF));
    ops.push_back(op_load(30, echo));
    ops.push_back(op_alu(11, 32'h1, 30));
    alu_program(ops, 60);
    u_seq_chk.corrupt_commit(22, 32'h0000_0200);
    start_program(ops, 1'b0);
    b_count        = 0;
    status_commits = 0;
    bad_values     = 0;
    reads          = 0;
    done           = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && !pri_commit.mem_write &&
            !pri_commit.trap && pri_commit.mem_addr == status_reg) begin
          status_commits++;
          if (pri_commit.rd_value != 32'h57A7_0001) bad_values++;
        end
        if (pri_commit.valid && pri_commit.last && pri_commit.mem_valid && !pri_commit.mem_write &&
            !pri_commit.trap && pri_commit.mem_addr == echo && pri_commit.rd_value != 32'hEC40_0002) begin
          tb_error($sformatf("load of the written actuator register got 0x%08x, not the device value",
                             pri_commit.rd_value));
        end
        if (axi_arvalid && axi_arready && (axi_araddr == status_reg || axi_araddr == echo)) begin
          int write_position;
          reads++;
          write_position = -1;
          foreach (aw_addr[i]) begin
            if (aw_addr[i] == ((axi_araddr == echo) ? echo : control)) write_position = i;
          end
          if (write_position < 0 || b_count <= write_position) begin
            tb_error($sformatf("read of 0x%08x before the B of the older actuator write", axi_araddr));
          end
        end
        if (axi_bvalid && axi_bready) b_count++;
        if (axi_awvalid && axi_awready) aw_addr.push_back(axi_awaddr);
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    read_fault(cause, instr_idx, fault_cycle);
    if (instr_idx > 21) tb_error($sformatf("failed epoch starts at %0d, after the load at 21", instr_idx));
    if (status_commits != 2) begin
      tb_error($sformatf("actuator load committed %0d times, expected a run and a replay",
                         status_commits));
    end
    if (reads != 2 || u_mem.sensor_reads[status_reg] != 1 || u_mem.sensor_reads[echo] != 1) begin
      tb_error($sformatf("%0d actuator reads, expected one of each register", reads));
    end
    if (u_seq_pri.image_word(31) != 32'h57A7_0001 || u_seq_chk.image_word(31) != 32'h57A7_0001) begin
      tb_error("replayed actuator data did not reach both cores");
    end
    if (bad_values != 0) tb_error($sformatf("%0d actuator loads with wrong data", bad_values));
    if (u_mem.device_writes.size() != 2) begin
      tb_error($sformatf("%0d actuator writes, expected 2", u_mem.device_writes.size()));
    end
  endtask

  // Replayed interrupt that the restored state masks
  task test_rb_replay_irq_untaken();
    seq_op_t ops[$];
    longint fault_cycle;
    bit replay_irq_seen;
    bit done;
    configure(8, 64);
    alu_program(ops, 200);

    // A transient sets mstatus.MIE in the primary only, which then takes an interrupt
    u_seq_pri.corrupt_register(70, IMG_MSTATUS, 32'h0000_0008);
    u_ref.strict_replay = 1'b0;
    start_program(ops, 1'b0);
    while (pri_retired() < 75) @(posedge clk);
    raise_irq(3'b010);
    replay_irq_seen = 1'b0;
    done            = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (restore_count != 0 && irq == '0 && pri_core_in.irq != '0) replay_irq_seen = 1'b1;
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    if (u_ref.interrupts != 1) begin
      tb_error($sformatf("%0d interrupt entries, expected the faulty run's only", u_ref.interrupts));
    end
    if (!replay_irq_seen) tb_error("the logged interrupt was not presented during the replay");
    if (u_seq_pri.image_word(IMG_MSTATUS) != 32'h0 || u_seq_chk.image_word(IMG_MSTATUS) != 32'h0) begin
      tb_error("mstatus differs from the fault-free run");
    end
    expect_replay_diffs(1);
  endtask

  // Both cores hang during re-execution before the replayed device load. With
  // INTERVAL 256 the watchdog fires inside recovery, before the restarted epoch
  // can close. With INTERVAL 64 the age trigger confirms that epoch first, and
  // the hang is an ordinary fault while replay is still active.
  task test_rb_second_rollback_replay(bit in_recovery);
    seq_op_t ops[$];
    longint fault_cycle;
    longint second_cycle;
    logic [31:0] sensor;
    logic [31:0] status;
    logic [31:0] first_cause;
    logic [31:0] first_idx;
    int unsigned sensor_ars;
    int unsigned late_starts;
    bit ar_busy;
    bit aw_busy;
    bit done;
    sensor = SENSOR_BASE + 32'h600;
    declare_latched(sensor, 32'hFFFF_FFFC);
    u_mem.preload_latched(sensor, 32'h5EC0_0006);
    set_spec_window(sensor, 32'hFFFF_FFFC);
    configure(8, in_recovery ? 256 : 64, 64);
    alu_program(ops, 84);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 100);
    u_seq_chk.corrupt_commit(94, 32'h0000_0040);
    u_seq_pri.hang_at_rerun(82);
    u_seq_chk.hang_at_rerun(82);
    start_program(ops, 1'b0);
    sensor_ars  = 0;
    late_starts = 0;
    ar_busy     = 1'b0;
    aw_busy     = 1'b0;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && axi_araddr == sensor) sensor_ars++;
        if (safe_state_cycle >= 0 && longint'(cycle) > safe_state_cycle) begin
          if ((axi_arvalid && !ar_busy) || (axi_awvalid && !aw_busy)) late_starts++;
        end
        ar_busy = axi_arvalid && !axi_arready;
        aw_busy = axi_awvalid && !axi_awready;
      end
      begin
        while (restore_count == 0 && !safe_state) @(posedge clk);
        read_fault(first_cause, first_idx, fault_cycle);
        apb_write(REG_CTRL, CTRL_CLR_FAULT);
        wait_cycles(20);
        apb_read(REG_STATUS, status);
        if (!status[STATUS_REPLAY]) tb_error("replay not active during the re-execution");
        if (!status[STATUS_RECOVERY]) tb_error("recovery not active during the re-execution");
        wait_quiet(20_000, in_recovery);
        if (in_recovery) wait_cycles(300);
        done = 1'b1;
      end
    join
    if (!in_recovery) begin
      check_end(2, 1'b1);
      expect_fault(CAUSE_WATCHDOG, second_cycle);
      if (sensor_ars != 1 || u_mem.sensor_reads[sensor] != 1) begin
        tb_error($sformatf("sensor read %0d times, expected once", sensor_ars));
      end
      if (u_seq_pri.image_word(31) != 32'h5EC0_0006 || u_seq_chk.image_word(31) != 32'h5EC0_0006) begin
        tb_error("replayed device data lost across the second rollback");
      end
      return;
    end
    if (!safe_state) begin
      tb_error("no safe state after a fault during recovery");
      return;
    end
    expect_fault(CAUSE_WATCHDOG, second_cycle);
    measure("second_fault_to_safe_state", safe_state_cycle - second_cycle, SAFE_STATE_BOUND);
    apb_expect(REG_ROLLBACKS, 32'd1, "ROLLBACKS");
    if (late_starts != 0) tb_error($sformatf("%0d AXI transfers started in safe state", late_starts));
    if (sensor_ars != 1 || u_mem.sensor_reads[sensor] != 1) begin
      tb_error($sformatf("sensor read %0d times, expected once", sensor_ars));
    end
    check_quiet_after_safe();
  endtask

  // Fault record cleared between two faults
  task test_reg_clr_fault();
    seq_op_t ops[$];
    logic [31:0] value;
    logic [31:0] first_cause;
    logic [31:0] first_idx;
    logic [31:0] second_idx;
    logic [31:0] cause;
    longint first_cycle;
    longint second_cycle;
    int unsigned polls;
    configure(8, 64);
    alu_program(ops, 600);
    u_seq_chk.corrupt_commit(100, 32'h0000_0001);
    u_seq_chk.hang_at(400);
    start_program(ops, 1'b0);
    while (restore_count == 0) @(posedge clk);

    // Wait for the end of recovery
    polls = 0;
    do begin
      apb_read(REG_STATUS, value);
      polls++;
    end while (value[STATUS_RECOVERY] && polls < 1000);
    if (value[STATUS_RECOVERY]) tb_error("recovery did not end");
    if (!value[STATUS_FAULT_VALID]) tb_error("STATUS.fault_valid low after the first fault");
    read_fault(first_cause, first_idx, first_cycle);
    if (!first_cause[31] || first_cause[3:0] != CAUSE_MISMATCH) begin
      tb_error($sformatf("FAULT_CAUSE 0x%08x after the first fault", first_cause));
    end

    // Clear, then the record must be free again
    apb_write(REG_CTRL, CTRL_CLR_FAULT);
    apb_read(REG_FAULT_CAUSE, value);
    if (value[31]) tb_error($sformatf("FAULT_CAUSE 0x%08x still valid after CLR_FAULT", value));
    apb_read(REG_STATUS, value);
    if (value[STATUS_FAULT_VALID]) tb_error("STATUS.fault_valid high after CLR_FAULT");
    if (pri_retired() >= 380) tb_error("the clear came too late for the second fault");
    wait_quiet(40_000);
    check_end(2, 1'b1);
    expect_fault(CAUSE_TIMEOUT, second_cycle);
    read_fault(cause, second_idx, second_cycle);
    if (second_idx <= first_idx || second_idx > 400) begin
      tb_error($sformatf("second record at instruction %0d, first at %0d", second_idx, first_idx));
    end
    if (second_cycle <= first_cycle) tb_error("second record keeps the first fault's cycle");
  endtask

  // STALL_CYCLES against the testbench's own count. The pitch-loop programs
  // never wait for a store slot, and a store backlog on slow writes covers it.
  task test_stall_counter(string program_name, int unsigned delay, int unsigned interval);
    seq_op_t ops[$];
    logic [31:0] counter;
    longint own;
    longint halted;
    longint store_held;
    longint devload_held;
    longint not_accepted;
    longint device_loads;
    longint start_cycle;
    bit store_open;
    bit devload_open;
    bit done;
    if (program_name != "store_backlog") set_spec_window(LATCHED_BASE, LATCHED_MASK);
    configure(delay, interval);
    u_mem.ready_percent    = 100;
    u_mem.read_latency_max = 2;
    if (program_name == "store_backlog") begin
      u_mem.write_latency_min = 100;
      u_mem.write_latency_max = 150;
      for (int i = 0; i < 240; i++) begin
        ops.push_back(op_store(DATA_BASE + 32'(4 * (i % 96)), 32'h0F00_0000 + i, 4'hF));
        if (i % 16 == 15) ops.push_back(op_load(3, SENSOR_BASE + 32'(4 * (i % 8))));
      end
    end
    apb_write(REG_CTRL, CTRL_CLR_COUNTERS);
    start_cycle  = longint'(apb_last_cycle);
    own          = 0;
    halted       = 0;
    store_held   = 0;
    devload_held = 0;
    not_accepted = 0;
    device_loads = 0;
    store_open   = 1'b0;
    devload_open = 1'b0;
    done         = 1'b0;
    fork
      while (!done) begin
        bit held;
        @(negedge clk);
        held = 1'b0;
        if (store_open && pri_core_in.data_rsp_valid) store_open = 1'b0;
        if (devload_open && axi_arvalid && !axi_arprot[2] && u_ref.device_class(axi_araddr)) begin
          devload_open = 1'b0;
        end
        if (pri_core_in.halt) begin
          halted++;
          held = 1'b1;
        end else if (store_open) begin
          store_held++;
          held = 1'b1;
        end else if (devload_open) begin
          devload_held++;
          held = 1'b1;
        end
        if (held) own++;
        if (pri_data_req.valid && !pri_core_in.halt) begin
          if (!pri_core_in.data_ready) not_accepted++;
          else if (pri_data_req.write) store_open = 1'b1;
          else if (u_ref.device_class(pri_data_req.addr)) begin
            devload_open = 1'b1;
            device_loads++;
          end
        end
      end
      begin
        if (program_name == "store_backlog") start_program(ops, 1'b0);
        else start_trace(program_name);
        wait_quiet(400_000);
        wait_cycles(20);
        apb_read(REG_STALL_CYCLES, counter);
        done = 1'b1;
      end
    join
    check_end();
    $display("tb: from cycle %0d: halt %0d, store held %0d, device load held %0d, requests not accepted %0d",
             start_cycle, halted, store_held, devload_held, not_accepted);
    $display("tb: STALL_CYCLES %0d, testbench count %0d", counter, own);
    // The testbench counts every cycle between a device load's request and
    // its AR. The time a read that waits for none of the counted reasons
    // takes to reach AR is not specified, so up to one cycle per device load
    // may be left out of the counter.
    if (longint'(counter) > own || longint'(counter) + device_loads < own) begin
      tb_error($sformatf("STALL_CYCLES %0d, testbench counted %0d less at most one per device load (%0d)",
                         counter, own, device_loads));
    end
    if (program_name == "store_backlog" && store_held == 0 && not_accepted == 0) begin
      tb_error("no store waited for a slot");
    end
  endtask

  // Device load answered with SLVERR, then a rollback across it
  task test_axi_device_read_error();
    seq_op_t ops[$];
    longint fault_cycle;
    logic [31:0] sensor;
    int unsigned error_reads;
    int unsigned sensor_ars;
    bit done;
    configure(8, 64);
    sensor = SENSOR_BASE + 32'h700;
    u_mem.read_error_at[sensor] = 1'b1;
    u_seq_pri.expect_access_fault = 1'b1;
    u_seq_chk.expect_access_fault = 1'b1;
    alu_program(ops, 70);
    ops.push_back(op_load(31, sensor));
    alu_program(ops, 100);
    u_seq_chk.corrupt_commit(85, 32'h0000_0004);
    start_program(ops, 1'b0);
    error_reads = 0;
    sensor_ars  = 0;
    done        = 1'b0;
    fork
      while (!done) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && axi_araddr == sensor) sensor_ars++;
        if (axi_rvalid && axi_rready && axi_rresp != RESP_OKAY) error_reads++;
      end
      begin
        wait_quiet(40_000);
        done = 1'b1;
      end
    join

    // The reference model pairs a device read with a committed load, and this
    // load commits a trap entry instead, so its read is consumed here.
    if (sensor_ars == 1 && error_reads == 1) u_ref.device_loads++;
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    measure_restore(fault_cycle);
    if (sensor_ars != 1 || u_mem.sensor_reads[sensor] != 1 || error_reads != 1) begin
      tb_error($sformatf("sensor read %0d times with %0d errors, expected one failed read", sensor_ars,
                         error_reads));
    end
    if (u_seq_pri.access_faults != 2 || u_seq_chk.access_faults != 2) begin
      tb_error($sformatf("access-fault traps %0d and %0d, expected the run and the replay in each core",
                         u_seq_pri.access_faults, u_seq_chk.access_faults));
    end
    if (u_seq_pri.image_word(IMG_MCAUSE) != 32'd5 || u_seq_chk.image_word(IMG_MCAUSE) != 32'd5 ||
        u_seq_pri.image_word(IMG_MTVAL) != sensor || u_seq_chk.image_word(IMG_MTVAL) != sensor) begin
      tb_error("load access-fault trap state differs");
    end
    if (u_seq_pri.image_word(31) != 32'h0202_0202 || u_seq_chk.image_word(31) != 32'h0202_0202) begin
      tb_error($sformatf("x31 0x%08x after one handler run, expected 0x02020202",
                         u_seq_pri.image_word(31)));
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
      "pitch_main_rb_load":    test_pitch_rollback("pitch_main", "load", 1'b1, 2019, 8, 256);
      "pitch_store_rb_reg":    test_pitch_rollback("pitch_store", "register", 1'b1, 3000, 32, 16);
      "pitch_irq_rb_commit":   test_pitch_rollback("pitch_irq", "commit", 1'b0, 9000, 16, 64);
      "dr10_apply_fault":      test_dr10_apply_fault();
      "fault_checker_ahead":   test_fault_event("checker_ahead");
      "fault_timeout":         test_fault_event("timeout");
      "fault_devreq":          test_fault_event("devreq");
      "pitch_main_rb_wfi":     test_pitch_rollback_wfi();
      "r2_1_devread_corrupt":        test_r2_1_devread_corrupt(8);
      "r2_1_devread_corrupt_d32":    test_r2_1_devread_corrupt(32);
      "r2_1_devreq_missing":         test_r2_1_devreq_missing();
      "r2_2_confirm_after_mismatch": test_r2_2_confirm_after_mismatch();
      "r2_3_wfi_no_wake":            test_r2_3_wfi_no_wake(8, 64);
      "r2_3_wfi_no_wake_d32_i16":    test_r2_3_wfi_no_wake(32, 16);
      "r2_5_actuator_order":         test_r2_5_actuator_order();
      "rb_replay_irq_untaken":       test_rb_replay_irq_untaken();
      "rb_second_rollback_replay":   test_rb_second_rollback_replay(1'b1);
      "rb_rollback_during_replay":   test_rb_second_rollback_replay(1'b0);
      "reg_clr_fault":               test_reg_clr_fault();
      "stall_counter_d8_i256":       test_stall_counter("pitch_main", 8, 256);
      "stall_counter_d32_i16":       test_stall_counter("pitch_main", 32, 16);
      "stall_counter_store_wait":    test_stall_counter("store_backlog", 32, 16);
      "axi_device_read_error":       test_axi_device_read_error();
      default: begin
        bit found;
        run_test_devread(name, found);
        if (!found) run_test_regs(name, found);
        if (!found) run_test_campaign(name, found);
        if (!found) run_test_closure(name, found);
        if (!found) run_test_reqpath(name, found);
        if (!found) run_test_probe(name, found);
        if (!found) run_test_events(name, found);
        if (!found) run_test_apb(name, found);
        if (!found) tb_error($sformatf("unknown test %s", name));
      end
    endcase
  endtask
