// ============================================================================
// bya_tb_tests_closure.svh : top-level tests, mutant and coverage closure
// ============================================================================

  // ==========================================================================
  // Longest interval
  // ==========================================================================
  // Stores close most epochs here; the last one closes on its age after the
  // full interval.
  task test_long_interval(int unsigned delay);
    seq_op_t ops[$];
    configure(delay, 65536);
    random_data_init(16);
    random_program(ops, 400, 1'b0, 1'b0);
    start_program(ops, 1'b0);
    wait_quiet(100_000);
    check_end();
  endtask

  // ==========================================================================
  // Write-back of a corrected image word
  // ==========================================================================
  // One stored image word is upset before the run, as a particle strike would
  // do. The first restore corrects it and writes it back, so the second
  // restore reads a clean word and ECC_CORRECTED counts it once.
  task test_ckpt_upset_writeback();
    seq_op_t ops[$];
    logic [31:0] value;
    localparam int unsigned WORD = 40;
    configure(8, 64);
    alu_program(ops, 400);
    // The checker's rule that only a merge or a write-back changes the image
    // is off for the cycle of the upset.
    $assertoff(0, u_dut.u_state_ckpt.u_state_ckpt_chk);
    @(negedge clk);
    u_dut.u_state_ckpt.image_code_q[WORD][3] <= ~u_dut.u_state_ckpt.image_code_q[WORD][3];
    repeat (2) @(negedge clk);
    $asserton(0, u_dut.u_state_ckpt.u_state_ckpt_chk);
    u_seq_chk.corrupt_commit(100, 32'h0000_0001);
    u_seq_chk.corrupt_commit(300, 32'h0000_0001);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(2, 1'b1);
    apb_read(REG_ECC_CORRECTED, value);
    if (value != 32'd1) begin
      tb_error($sformatf("ECC_CORRECTED %0d after two restores of one upset word, expected 1", value));
    end
    if (u_seq_pri.image_word(WORD) != 32'd0 || u_seq_chk.image_word(WORD) != 32'd0) begin
      tb_error("restored word differs from its reset value");
    end
  endtask

  // ==========================================================================
  // External interrupt replayed after a rollback
  // ==========================================================================
  // The checker fails after the primary took an external interrupt, so the
  // replay must present line 2 again at the same instruction, and the replay
  // ends without a difference.
  task test_rb_irq_external();
    seq_op_t ops[$];
    longint fault_cycle;
    configure(32, 256);
    ops.push_back(op_irq_enable());
    alu_program(ops, 300);
    u_seq_chk.corrupt_commit(100, 32'h0000_0010);
    start_program(ops, 1'b0);
    while (pri_retired() < 102) @(posedge clk);
    raise_irq(3'b100);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    if (u_ref.interrupts < 2) begin
      tb_error($sformatf("interrupt entries %0d, expected the first run and the replay", u_ref.interrupts));
    end
    apb_expect(REG_REPLAY_DIFFS, 32'd0, "REPLAY_DIFFS");
  endtask

  // ==========================================================================
  // Exact epoch count
  // ==========================================================================
  // A one-beat ALU stream commits once a cycle, so every epoch closes on its
  // instruction count and the reference model's count of closes is exact.
  task test_epoch_count(int unsigned delay, int unsigned interval);
    seq_op_t ops[$];
    logic [31:0] value;
    configure(delay, interval);
    alu_program(ops, 10 * interval);
    start_program(ops, 1'b0);
    wait_quiet(20_000);
    check_end();
    apb_read(REG_CONFIRMED_EPOCHS, value);
    if (value != u_ref.predicted_closes) begin
      tb_error($sformatf("CONFIRMED_EPOCHS %0d, the model closes %0d epochs", value, u_ref.predicted_closes));
    end
  endtask

  // ==========================================================================
  // Mismatches in back-to-back epochs
  // ==========================================================================
  // Each actuator store closes its own epoch, so the checker fails two epochs
  // one instruction apart. Only the first is a fault event, and the second
  // must neither confirm nor count as a fault during recovery.
  task test_rb_mismatch_burst();
    seq_op_t ops[$];
    longint fault_cycle;
    configure(8, 16);
    alu_program(ops, 40);
    for (int i = 0; i < 6; i++) begin
      ops.push_back(op_store(ACTUATOR_BASE + 32'(4 * i), 32'h5A00_0000 + 32'(i), 4'hF, 1 + i));
    end
    alu_program(ops, 60);
    u_seq_chk.corrupt_commit(41, 32'h0000_0100);
    u_seq_chk.corrupt_commit(42, 32'h0000_0100);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
  endtask

  // ==========================================================================
  // Corrected word followed by a merge
  // ==========================================================================
  // A single-bit error in one word is corrected in the first restore. The
  // program then writes that word in a confirmed epoch, and the second
  // rollback must restore the newer value.
  task test_rb_ecc_then_merge(int unsigned word);
    seq_op_t ops[$];
    logic [31:0] value;
    configure(8, 64);
    alu_program(ops, 200);
    value = 32'hC0DE_0000 + 32'(word);
    ops.push_back(op_csr_multi(word - 2, value - 2));
    alu_program(ops, 200);
    apb_write(REG_ECC_INJECT, 32'h8000_0000 | (32'(5) << 8) | 32'(word));
    u_seq_chk.corrupt_commit(100, 32'h0000_0001);
    u_seq_chk.corrupt_commit(330, 32'h0000_0001);
    start_program(ops, 1'b0);
    wait_quiet(40_000);
    check_end(2, 1'b1);
    apb_expect(REG_ECC_CORRECTED, 32'd1, "ECC_CORRECTED");
    if (u_seq_pri.image_word(word) != value || u_seq_chk.image_word(word) != value) begin
      tb_error($sformatf("image word %0d is 0x%08x and 0x%08x after the second restore, expected 0x%08x",
                         word, u_seq_pri.image_word(word), u_seq_chk.image_word(word), value));
    end
  endtask

  // ==========================================================================
  // Replay log high-water mark
  // ==========================================================================
  // Device reads with nothing else to close the epoch fill the log up to
  // its high-water mark of 192 entries, which must close the epoch.
  task test_log_high_water();
    seq_op_t ops[$];
    configure(8, 65536);
    for (int i = 0; i < 230; i++) ops.push_back(op_load(1 + i % 30, SENSOR_BASE + 32'(4 * (i % 4))));
    alu_program(ops, 20);
    start_program(ops, 1'b0);
    wait_quiet(150_000);
    check_end();
    if (u_ref.device_reads.size() != 230) begin
      tb_error($sformatf("%0d device reads on AXI, expected 230", u_ref.device_reads.size()));
    end
  endtask

  // ==========================================================================
  // Replay log filled by reads in the speculative window
  // ==========================================================================
  // Reads in the window force no close, so back-to-back sensor reads fill
  // the log up to its high-water mark. With a long D the epochs behind the
  // high-water close keep their entries until they are confirmed, which may
  // fill the log and hold a read for log space.
  task test_log_spec_fill(int unsigned delay);
    seq_op_t ops[$];
    u_mem.read_latency_min = 1;
    u_mem.read_latency_max = 1;
    u_mem.device_latency   = 0;
    u_mem.ready_percent    = 100;
    u_mem.valid_percent    = 100;
    apb_write(REG_SPEC_MASK, 32'hFFFF_FF00);
    apb_write(REG_SPEC_BASE, SENSOR_BASE | 32'h1);
    configure(delay, 65536);
    for (int i = 0; i < 600; i++) ops.push_back(op_load(1 + i % 30, SENSOR_BASE + 32'(4 * (i % 32))));
    alu_program(ops, 20);
    start_program(ops, 1'b0);
    wait_quiet(200_000);
    check_end();
    if (u_ref.device_reads.size() != 600) begin
      tb_error($sformatf("%0d device reads on AXI, expected 600", u_ref.device_reads.size()));
    end
  endtask

  // ==========================================================================
  // Store waiting for a slot in an open epoch
  // ==========================================================================
  // Writes drain slowly, so the FIFO fills with confirmed stores and stores
  // wait for a slot behind a few ALU instructions each. The FIFO's own
  // high-water close comes first, so the store-wait close is not reached.
  task test_store_wait_close();
    seq_op_t ops[$];
    configure(8, 256);
    u_mem.write_latency_min = 60;
    u_mem.write_latency_max = 90;
    u_mem.ready_percent     = 40;
    for (int i = 0; i < 200; i++) begin
      ops.push_back(op_store(DATA_BASE + 32'(4 * (i % 64)), 32'h7700_0000 + i, 4'hF));
      if (i % 5 == 4) alu_program(ops, 3);
    end
    start_program(ops, 1'b0);
    wait_quiet(120_000);
    check_end();
    if (store_wait_max < 16 && held_cycles == 0) tb_error("no store ever waited for a FIFO slot");
  endtask

  // ==========================================================================
  // Replay difference at the last logged entry
  // ==========================================================================
  // Replay must end at the skipped entry itself. A run that went on in replay
  // would only stop at the program's closing WFI, so the count is read while
  // the restored run is still well short of it.
  task expect_replay_ended(int unsigned index);
    logic [31:0] status;
    logic [31:0] diffs;
    while (restore_count == 0 || pri_restore.active) @(posedge clk);
    while (pri_retired() < index) @(posedge clk);
    apb_read(REG_STATUS, status);
    apb_read(REG_REPLAY_DIFFS, diffs);
    $display("tb: at instruction %0d STATUS 0x%08x, REPLAY_DIFFS %0d", pri_retired(), status, diffs);
    if (status[STATUS_REPLAY]) tb_error("replay still active after the skipped entry");
    if (!status[STATUS_REPLAY_DIFF] || diffs != 32'd1) begin
      tb_error($sformatf("REPLAY_DIFFS %0d, STATUS 0x%08x after the skipped entry, expected 1",
                         diffs, status));
    end
  endtask

  // The primary's base register is upset at a RAM load, which reads a
  // latched register in the window instead. That read is the only logged
  // entry, and the restored run commits the RAM load at its index.
  task test_replay_diff_last_entry_devread();
    seq_op_t ops[$];
    logic [31:0] cause;
    logic [31:0] instr_idx;
    logic [31:0] ram_addr;
    logic [31:0] sensor;
    longint fault_cycle;
    localparam int unsigned LOAD_INDEX = 30;
    ram_addr = DATA_BASE + 32'h500;
    sensor   = LATCHED_BASE + 32'h500;
    spec_setup(8, 64);
    init_memory(ram_addr, 32'h0DA7_A500);
    filler(ops, LOAD_INDEX);
    ops.push_back(op_load(20, ram_addr));
    ops.push_back(op_alu(10, 32'h1, 20));
    filler(ops, 400);
    u_seq_pri.corrupt_address(LOAD_INDEX, DATA_BASE ^ LATCHED_BASE);
    start_program(ops, 1'b0);
    expect_replay_ended(150);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    read_fault(cause, instr_idx, fault_cycle);
    if (cause[3:0] != CAUSE_MISMATCH && cause[3:0] != CAUSE_DEVREQ) begin
      tb_error($sformatf("fault cause %0d, expected a mismatch or a differing checker request",
                         cause[3:0]));
    end
    if (instr_idx > LOAD_INDEX) begin
      tb_error($sformatf("failed epoch starts at %0d, after the load at %0d", instr_idx, LOAD_INDEX));
    end
    expect_reads(sensor, 1, "latched register of the faulty run");
    expect_register(20, 32'h0DA7_A500, "RAM word");
    expect_replay_diffs(1);
  endtask

  // A transient sets mstatus.MIE in the primary only, so it takes the one
  // logged interrupt. The restored core has it clear and commits the
  // recorded instruction instead.
  task test_replay_diff_last_entry_irq();
    seq_op_t ops[$];
    longint fault_cycle;
    configure(8, 64);
    alu_program(ops, 400);
    u_seq_pri.corrupt_register(70, IMG_MSTATUS, 32'h0000_0008);
    u_ref.strict_replay = 1'b0;
    start_program(ops, 1'b0);
    while (pri_retired() < 75) @(posedge clk);
    raise_irq(3'b010);
    expect_replay_ended(200);
    wait_quiet(40_000);
    check_end(1, 1'b1);
    expect_fault(CAUSE_MISMATCH, fault_cycle);
    if (u_ref.interrupts != 1) begin
      tb_error($sformatf("%0d interrupt entries, expected the faulty run's only", u_ref.interrupts));
    end
    if (u_seq_pri.image_word(IMG_MSTATUS) != 32'h0 || u_seq_chk.image_word(IMG_MSTATUS) != 32'h0) begin
      tb_error("mstatus differs from the fault-free run");
    end
    expect_replay_diffs(1);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  task run_test_closure(string name, output bit found);
    found = 1'b1;
    case (name)
      "long_interval_d1":               test_long_interval(1);
      "long_interval_d8":               test_long_interval(8);
      "long_interval_d32":              test_long_interval(32);
      "ckpt_upset_writeback":           test_ckpt_upset_writeback();
      "rb_irq_external":                test_rb_irq_external();
      "epoch_count_d8_i16":             test_epoch_count(8, 16);
      "epoch_count_d1_i64":             test_epoch_count(1, 64);
      "rb_mismatch_burst":              test_rb_mismatch_burst();
      "rb_ecc_then_merge_w83":          test_rb_ecc_then_merge(83);
      "rb_ecc_then_merge_w40":          test_rb_ecc_then_merge(40);
      "log_high_water":                 test_log_high_water();
      "store_wait_close":               test_store_wait_close();
      "log_spec_fill_d8":               test_log_spec_fill(8);
      "log_spec_fill_d32":              test_log_spec_fill(32);
      "replay_diff_last_entry_devread": test_replay_diff_last_entry_devread();
      "replay_diff_last_entry_irq":     test_replay_diff_last_entry_irq();
      default:                          found = 1'b0;
    endcase
  endtask
