// ============================================================================
// bya_voter_tests_directed.svh : directed tests of the sensor voter
// ============================================================================

  localparam logic [31:0] FAULT_CLEAR = 32'h8000_0000;
  localparam int unsigned FRAME_CYCLES = GROUPS + DONE_DELAY;
  localparam longint DRIFT_ONE = 64'sd65536;

  // ==========================================================================
  // Smoke
  // ==========================================================================
  task automatic test_directed_smoke();
    bya_voter_sensor_t sensor;

    for (int g = 0; g < GROUPS; g++) set_truth(g, 1000 * (g + 1));
    sensor       = sensor_default();
    sensor.noise = 4;
    for (int c = 0; c < CHANNELS; c++) set_sensor(c, sensor);

    set_ctrl(1'b1, 1'b1);
    repeat (4) begin
      frame_sync_pulse();
      wait_frames(1);
    end
    dump_compare();
  endtask

  // ==========================================================================
  // Sensor helpers
  // ==========================================================================
  task automatic set_value(int unsigned channel, int value);
    bya_voter_sensor_t sensor;
    sensor             = sensor_default();
    sensor.stuck       = 1'b1;
    sensor.stuck_value = value;
    set_sensor(channel, sensor);
  endtask

  task automatic set_faulty(int unsigned channel, int value);
    bya_voter_sensor_t sensor;
    sensor             = sensor_default();
    sensor.stuck       = 1'b1;
    sensor.stuck_value = value;
    sensor.error_rate  = 1024;
    set_sensor(channel, sensor);
  endtask

  task automatic set_silent(int unsigned channel);
    bya_voter_sensor_t sensor;
    sensor        = sensor_default();
    sensor.period = 0;
    set_sensor(channel, sensor);
  endtask

  task automatic set_values(int unsigned group, int first, int second, int third);
    set_value(3 * group, first);
    set_value(3 * group + 1, second);
    set_value(3 * group + 2, third);
  endtask

  // ==========================================================================
  // Frame helpers
  // ==========================================================================
  // One external frame from idle, checking the latency of its frame done
  task automatic run_frame();
    longint unsigned frames_before;
    frames_before = sb_frames;
    frame_sync_pulse();
    wait_cycles(FRAME_CYCLES + 2);
    check(sb_frames == frames_before + 1 && port_done_cycle == port_sync_cycle + FRAME_CYCLES,
          $sformatf(
          "frame done in cycle %0d after a sync in cycle %0d", port_done_cycle, port_sync_cycle));
  endtask

  task automatic run_frames(int unsigned count);
    repeat (count) run_frame();
  endtask

  // Frame sync high in cycle first + offset for each offset, where the first
  // cycle starts at the next rising edge
  task automatic sync_offsets(int unsigned offsets[$]);
    int unsigned last;
    last = 0;
    foreach (offsets[i]) if (offsets[i] > last) last = offsets[i];
    for (int unsigned cycle_offset = 0; cycle_offset <= last; cycle_offset++) begin
      bit high;
      high = 1'b0;
      foreach (offsets[i]) if (offsets[i] == cycle_offset) high = 1'b1;
      @(posedge clk);
      frame_sync_manual <= high;
    end
    @(posedge clk);
    frame_sync_manual <= 1'b0;
  endtask

  // Syncs as above and one write that completes in cycle first + write_offset
  task automatic sync_and_write(int unsigned offsets[$], int unsigned write_offset,
                                logic [11:0] addr, logic [31:0] data);
    logic [63:0] first;
    @(negedge clk);
    first = cycle + 1;
    if (write_offset == 0) tb_error("sync_and_write needs a write offset of 1 or more");
    fork
      sync_offsets(offsets);
      begin
        repeat (write_offset - 1) @(posedge clk);
        apb_write(addr, data, 0);
      end
    join
    check(apb_driver.last_cycle == first + write_offset, $sformatf(
          "write completed in cycle %0d, meant for cycle %0d",
          apb_driver.last_cycle,
          first + write_offset
          ));
  endtask

  // Bounded wait for frame done
  task automatic wait_done_within(int unsigned limit, string what);
    for (int unsigned waited = 0; waited < limit; waited++) begin
      @(negedge clk);
      if (frame_done === 1'b1) return;
    end
    tb_error($sformatf("%s: no frame done within %0d cycles", what, limit));
  endtask

  // ==========================================================================
  // Check helpers
  // ==========================================================================
  task automatic read_word(logic [11:0] addr, output logic [31:0] data);
    apb_read(addr, data, 0);
  endtask

  task automatic expect_word(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    apb_read(addr, data, 0);
    if (data !== want) tb_error($sformatf("%s reads 0x%08x, expected 0x%08x", what, data, want));
  endtask

  task automatic expect_field(logic [11:0] addr, logic [31:0] mask, logic [31:0] want, string what);
    logic [31:0] data;
    apb_read(addr, data, 0);
    if ((data & mask) !== (want & mask)) begin
      tb_error($sformatf(
               "%s reads 0x%08x, expected 0x%08x under mask 0x%08x", what, data, want, mask));
    end
  endtask

  // Port and registers of one group's result
  task automatic expect_result(int unsigned group, int value, logic [2:0] usable,
                               logic [2:0] disagree, bit valid, bit degraded, bit failed);
    bya_voter_result_t        want;
    logic              [31:0] status;
    want.disagree = disagree;
    want.usable   = usable;
    want.fail     = failed;
    want.degraded = degraded;
    want.valid    = valid;
    want.value    = SAMPLE_W'(value);
    if (result[group] !== want) begin
      tb_error($sformatf("group %0d result %h, expected %h", group, result[group], want));
    end
    status = model.result_status_word(want);
    expect_word(result_reg(group, REG_RESULT_VALUE), 32'(value), $sformatf(
                "RESULT_VALUE[%0d]", group));
    expect_word(result_reg(group, REG_RESULT_STATUS), status, $sformatf("RESULT_STATUS[%0d]", group
                ));
  endtask

  task automatic expect_drift(int unsigned channel, longint estimate);
    logic [63:0] bits;
    logic [31:0] high;
    bits = 64'(estimate);
    high = {{23{bits[40]}}, bits[40:32]};
    expect_word(chan_reg(channel, REG_DRIFT_LO), bits[31:0], $sformatf("DRIFT_LO[%0d]", channel));
    expect_word(chan_reg(channel, REG_DRIFT_HI), high, $sformatf("DRIFT_HI[%0d]", channel));
  endtask

  function automatic logic [31:0] chan_word(logic [6:0] sticky, bit latched, bit cause_persist,
                                            bit cause_drift, int unsigned count);
    logic [31:0] word;
    word                               = '0;
    word[CSTAT_STICKY_W-1:0]           = sticky;
    word[CSTAT_LATCHED]                = latched;
    word[CSTAT_CAUSE_PERSIST]          = cause_persist;
    word[CSTAT_CAUSE_DRIFT]            = cause_drift;
    word[CSTAT_PERSIST_LSB+:PERSIST_W] = PERSIST_W'(count);
    return word;
  endfunction

  task automatic expect_chan(int unsigned channel, logic [6:0] sticky, bit latched,
                             bit cause_persist, bit cause_drift, int unsigned count);
    expect_word(chan_reg(channel, REG_CHAN_STATUS), chan_word(
                sticky, latched, cause_persist, cause_drift, count), $sformatf(
                "CHAN_STATUS[%0d]", channel));
  endtask

  function automatic logic [6:0] sticky_bit(int unsigned position);
    return 7'(1 << position);
  endfunction

  function automatic logic [31:0] fault_word(int unsigned channel, bit cause_persist,
                                             bit cause_drift);
    return FAULT_CLEAR | (32'(cause_drift) << FAULT_CAUSE_DRIFT) |
           (32'(cause_persist) << FAULT_CAUSE_PERSIST) | 32'(channel);
  endfunction

  // ==========================================================================
  // Common setup
  // ==========================================================================
  // External ticks and every channel at its group's base value
  task automatic directed_setup();
    for (int g = 0; g < GROUPS; g++) set_values(g, 1000 * (g + 1), 1000 * (g + 1), 1000 * (g + 1));
    set_ctrl(1'b1, 1'b1);
  endtask

  // ==========================================================================
  // Vote with three usable channels
  // ==========================================================================
  task automatic test_vote_three();
    directed_setup();
    set_values(0, 1000, 1010, 990);
    set_values(1, 500, 700, 500);
    set_values(2, -7, -7, -7);
    set_values(3, -100, -300, -200);
    run_frame();

    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
    expect_result(1, 500, 3'b111, 3'b010, 1, 0, 0);
    expect_result(2, -7, 3'b111, 3'b000, 1, 0, 0);
    expect_result(3, -200, 3'b111, 3'b011, 1, 0, 0);

    // DRIFT_SHIFT 8, so E is dev << 8 after one frame
    expect_drift(1, 10 <<< 8);
    expect_drift(2, -10 <<< 8);
    expect_drift(4, 200 <<< 8);
    expect_drift(3, 0);

    // Two disagree in group 3, so no estimate moves there
    expect_drift(9, 0);
    expect_drift(10, 0);
    expect_chan(4, sticky_bit(CSTAT_DISAGREE), 0, 0, 0, 1);
    expect_chan(9, sticky_bit(CSTAT_DISAGREE), 0, 0, 0, 1);
    expect_chan(11, '0, 0, 0, 0, 0);
    check(fail === 1'b0, "fail_o high with every group voting");
  endtask

  // ==========================================================================
  // Vote with two usable channels
  // ==========================================================================
  task automatic test_vote_two();
    group_cfg_t cfg;

    directed_setup();
    set_values(0, 1000, 1004, 0);
    set_faulty(2, 0);
    set_values(1, -5, 2, 0);
    set_faulty(5, 0);
    set_values(2, 100, 300, 0);
    set_faulty(8, 0);
    set_values(3, 0, -1000, -1003);
    set_faulty(9, 0);
    cfg = GROUP_RESET;
    cfg.drift_shift = 0;
    set_group(0, cfg);
    set_group(1, cfg);
    set_group(3, cfg);
    run_frame();

    // Even difference, odd difference with negative values, failed pair
    expect_result(0, 1002, 3'b011, 3'b000, 1, 0, 0);
    expect_drift(0, -2 * DRIFT_ONE);
    expect_drift(1, 2 * DRIFT_ONE);
    expect_result(1, -2, 3'b011, 3'b000, 1, 0, 0);
    expect_drift(3, -3 * DRIFT_ONE);
    expect_drift(4, 4 * DRIFT_ONE);
    expect_result(2, 0, 3'b011, 3'b000, 0, 0, 1);
    expect_drift(6, 0);
    expect_drift(7, 0);
    expect_result(3, -1002, 3'b110, 3'b000, 1, 0, 0);
    expect_drift(10, 2 * DRIFT_ONE);
    expect_drift(11, -1 * DRIFT_ONE);

    // Failed pair keeps its counts, the faulty channel counts up
    expect_chan(6, '0, 0, 0, 0, 0);
    expect_chan(8, sticky_bit(CSTAT_ERROR), 0, 0, 0, 1);
    check(fail === 1'b1, "fail_o low after a failed pair");
    expect_field(REG_STATUS, 32'h2, 32'h2, "STATUS.FAIL");

    // The pair agrees, then fails again and holds the last valid value
    set_values(2, 100, 164, 0);
    set_faulty(8, 0);
    run_frame();
    expect_result(2, 132, 3'b011, 3'b000, 1, 0, 0);
    check(fail === 1'b0, "fail_o high with every group voting");
    set_values(2, 100, 165, 0);
    set_faulty(8, 0);
    run_frame();
    expect_result(2, 132, 3'b011, 3'b000, 0, 0, 1);
  endtask

  // ==========================================================================
  // Vote with one and with no usable channel
  // ==========================================================================
  task automatic test_vote_one_none();
    group_cfg_t cfg;

    directed_setup();
    cfg = GROUP_RESET;
    cfg.single_ok = 1'b1;
    set_group(0, cfg);
    set_values(0, 777, 0, 0);
    set_faulty(1, 0);
    set_faulty(2, 0);
    set_values(1, 0, 0, -555);
    set_faulty(3, 0);
    set_faulty(4, 0);
    for (int c = 6; c < 9; c++) set_faulty(c, 0);
    run_frame();

    expect_result(0, 777, 3'b001, 3'b000, 1, 1, 0);
    expect_result(1, 0, 3'b100, 3'b000, 0, 0, 1);
    expect_result(2, 0, 3'b000, 3'b000, 0, 0, 1);
    expect_result(3, 4000, 3'b111, 3'b000, 1, 0, 0);
    expect_chan(0, '0, 0, 0, 0, 0);
    expect_chan(5, '0, 0, 0, 0, 0);
    check(fail === 1'b1, "fail_o low with failed groups");

    // Group 1 gets a valid vote, then loses every channel and holds it
    set_values(1, -555, -555, -555);
    run_frame();
    expect_result(1, -555, 3'b111, 3'b000, 1, 0, 0);
    for (int c = 3; c < 6; c++) set_faulty(c, 9);
    run_frame();
    expect_result(1, -555, 3'b000, 3'b000, 0, 0, 1);
    expect_field(REG_STATUS, 32'h2, 32'h2, "STATUS.FAIL");
  endtask

  // ==========================================================================
  // Extreme samples and deviation limits
  // ==========================================================================
  task automatic test_extreme_samples();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.drift_shift = 0;
    cfg.dev_limit   = 24'hFF_FFFF;
    cfg.drift_warn  = 24'hFF_FFFE;
    cfg.drift_limit = 24'hFF_FFFF;
    set_group(0, cfg);
    set_group(2, cfg);
    cfg.dev_limit = 24'hFF_FFFE;
    set_group(3, cfg);
    cfg           = GROUP_RESET;
    cfg.dev_limit = 0;
    set_group(1, cfg);

    set_values(0, SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MIN);
    set_values(1, 100, 100, 101);
    set_values(2, SAMPLE_MAX, SAMPLE_MIN, 0);
    set_faulty(8, 0);
    set_values(3, SAMPLE_MAX, SAMPLE_MIN, 0);
    set_faulty(11, 0);
    run_frame();

    // Deviation 2^24 - 1 within the largest limit, estimate equal to the
    // latch-out threshold and above the warning
    expect_result(0, SAMPLE_MIN, 3'b111, 3'b000, 1, 0, 0);
    expect_drift(0, longint'(24'hFF_FFFF) * DRIFT_ONE);
    expect_chan(0, sticky_bit(CSTAT_DRIFT_WARN), 0, 0, 0, 0);
    expect_result(1, 100, 3'b111, 3'b100, 1, 0, 0);
    expect_chan(5, sticky_bit(CSTAT_DISAGREE), 0, 0, 0, 1);

    // Pair at full range: mean -1, deviations 2^23 and -(2^23 - 1)
    expect_result(2, -1, 3'b011, 3'b000, 1, 0, 0);
    expect_drift(6, 64'sd1 <<< 39);
    expect_drift(7, -((64'sd1 <<< 39) - DRIFT_ONE));
    expect_result(3, 0, 3'b011, 3'b000, 0, 0, 1);
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
  endtask

  // Deviations of exactly plus and minus DEV_LIMIT agree, one more does not
  task automatic test_dev_limit_edges();
    group_cfg_t cfg;

    directed_setup();
    cfg           = GROUP_RESET;
    cfg.dev_limit = 24'h7F_FFFF;
    set_group(2, cfg);
    set_values(0, 1000, 1064, 936);
    set_values(1, 2000, 2065, 1935);
    set_values(2, SAMPLE_MAX, SAMPLE_MIN, 0);
    run_frame();

    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
    expect_result(1, 2000, 3'b111, 3'b110, 1, 0, 0);

    // Deviations 2^23 - 1 and -2^23 at a limit of 2^23 - 1, both estimates
    // past DRIFT_LIMIT at DRIFT_SHIFT 8
    expect_result(2, 0, 3'b111, 3'b010, 1, 0, 0);
    expect_drift(6, 64'sd2147483392);
    expect_drift(7, -64'sd2147483648);
    expect_chan(6, sticky_bit(CSTAT_DRIFT_WARN), 1, 0, 1, 0);
    expect_chan(7, sticky_bit(CSTAT_DISAGREE) | sticky_bit(CSTAT_DRIFT_WARN), 1, 0, 1, 1);
    expect_word(REG_FAULT_RECORD, fault_word(6, 0, 1), "FAULT_RECORD");
  endtask

  // DRIFT_SHIFT 0 and 15 with opposite full-range deviations in two frames
  task automatic test_drift_shift_limits();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.dev_limit   = 24'hFF_FFFF;
    cfg.drift_warn  = 24'hFF_FFFF;
    cfg.drift_limit = 24'hFF_FFFF;
    cfg.drift_shift = 0;
    set_group(0, cfg);
    cfg.drift_shift = 15;
    set_group(1, cfg);

    set_values(0, SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MIN);
    set_values(1, SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MIN);
    run_frame();
    expect_drift(0, 64'sd1099511562240);
    expect_drift(3, 64'sd33554430);

    set_values(0, SAMPLE_MIN, SAMPLE_MAX, SAMPLE_MAX);
    set_values(1, SAMPLE_MIN, SAMPLE_MAX, SAMPLE_MAX);
    run_frame();
    expect_drift(0, -64'sd1099511562240);
    expect_drift(3, -64'sd1024);
    expect_chan(0, '0, 0, 0, 0, 0);
    expect_chan(3, '0, 0, 0, 0, 0);
    expect_word(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
  endtask

  // ==========================================================================
  // TIMEOUT and RANGE edges
  // ==========================================================================
  // Ages move every 100 cycles here, and the tick is placed well away from an
  // age tick, so the snapshot age is the one read from the model just before.
  task automatic test_timeout_edges();
    group_cfg_t cfg;
    int              age;

    directed_setup();
    set_prescale(99);
    cfg         = GROUP_RESET;
    cfg.timeout = 4;
    set_group(0, cfg);
    cfg.timeout = 5;
    set_group(1, cfg);
    cfg.timeout = 0;
    set_group(2, cfg);
    cfg.timeout = 16'hFFFF;
    set_group(3, cfg);
    set_silent(0);
    set_silent(3);
    set_silent(11);

    while (!(model.age[0] == 4 && model.prescale_count > 20 && model.prescale_count < 60))
      @(negedge clk);
    age = model.age[3];
    check(age == 4, $sformatf("channels 0 and 3 differ in age (%0d)", age));
    run_frame();

    // Age 4: stale at TIMEOUT 4, usable at 5, every channel stale at 0
    expect_result(0, 1000, 3'b110, 3'b000, 1, 0, 0);
    expect_chan(0, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);
    expect_result(1, 2000, 3'b111, 3'b000, 1, 0, 0);
    expect_chan(3, '0, 0, 0, 0, 0);
    expect_result(2, 0, 3'b000, 3'b000, 0, 0, 1);
    expect_chan(6, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);

    // Channel 11 was sampled since reset, so it is fresh at 65,535
    expect_result(3, 4000, 3'b111, 3'b000, 1, 0, 0);
  endtask

  task automatic test_range_edges();
    group_cfg_t cfg;

    directed_setup();
    cfg           = GROUP_RESET;
    cfg.range_min = -100;
    cfg.range_max = 100;
    set_group(0, cfg);
    set_group(1, cfg);
    cfg.range_min = 200;
    set_group(2, cfg);
    set_values(0, -100, 100, 101);
    set_values(1, -101, 60, 100);
    set_values(2, 150, 150, 150);
    set_values(3, SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MAX);
    run_frame();

    expect_result(0, 0, 3'b011, 3'b000, 0, 0, 1);
    expect_chan(2, sticky_bit(CSTAT_RANGE), 0, 0, 0, 1);
    expect_chan(0, '0, 0, 0, 0, 0);
    expect_chan(1, '0, 0, 0, 0, 0);
    expect_result(1, 80, 3'b110, 3'b000, 1, 0, 0);
    expect_chan(3, sticky_bit(CSTAT_RANGE), 0, 0, 0, 1);
    expect_result(2, 0, 3'b000, 3'b000, 0, 0, 1);
    expect_chan(6, sticky_bit(CSTAT_RANGE), 0, 0, 0, 1);
    expect_result(3, SAMPLE_MAX, 3'b111, 3'b010, 1, 0, 0);
  endtask

  // One sample of value in cycle first + offset and none after, where the
  // first cycle starts at the next rising edge. Call at a falling edge.
  function automatic void sample_once(int unsigned channel, int value, int unsigned offset);
    bya_voter_sensor_t sensor;
    sensor = sensor_default();
    sensor.stuck = 1'b1;
    sensor.stuck_value = value;
    sensor.period = 1_000_000;
    sensor.phase       = int'((64'd1_000_000 - ((sensors.step_count + offset) % 64'd1_000_000)) %
                              64'd1_000_000);
    sensors.set(channel, sensor);
  endfunction

  // With an age tick in every cycle, the snapshot age of a channel last
  // sampled in cycle c is T - c
  task automatic test_sample_tick_edges();
    group_cfg_t cfg;

    directed_setup();
    set_prescale(0);
    cfg         = GROUP_RESET;
    cfg.timeout = 1;
    set_group(1, cfg);
    cfg.timeout = 2;
    set_group(3, cfg);

    // Tick in cycle first + 5
    @(negedge clk);
    sample_once(0, 1500, 5);
    sample_once(6, 3500, 6);
    sample_once(9, 4000, 4);
    sample_once(10, 4000, 3);
    sync_offsets('{5});
    wait_cycles(FRAME_CYCLES + 2);

    // Sample in the tick cycle is taken, the one after it is not
    expect_result(0, 1000, 3'b111, 3'b001, 1, 0, 0);
    expect_word(chan_reg(0, REG_CHAN_SAMPLE), 32'd1500, "CHAN_SAMPLE[0]");
    expect_result(2, 3000, 3'b111, 3'b000, 1, 0, 0);
    expect_word(chan_reg(6, REG_CHAN_SAMPLE), 32'd3500, "CHAN_SAMPLE[6]");

    // Sampled every cycle: age 0 at TIMEOUT 1. Ages 1 and 2 at TIMEOUT 2.
    expect_result(1, 2000, 3'b111, 3'b000, 1, 0, 0);
    expect_result(3, 4000, 3'b101, 3'b000, 1, 0, 0);
    expect_chan(9, '0, 0, 0, 0, 0);
    expect_chan(10, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);

    run_frame();
    expect_result(2, 3000, 3'b111, 3'b001, 1, 0, 0);
  endtask

  // ==========================================================================
  // Persistence limits
  // ==========================================================================
  task automatic test_persist_limits();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(0, cfg);
    cfg.persist = 15;
    set_group(1, cfg);
    set_faulty(0, 1000);
    set_faulty(3, 2000);
    run_frame();

    expect_chan(0, sticky_bit(CSTAT_ERROR), 1, 1, 0, 1);
    expect_word(REG_FAULT_RECORD, fault_word(0, 1, 0), "FAULT_RECORD");
    expect_word(REG_FAULT_FRAME, 32'd1, "FAULT_FRAME");
    expect_word(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS");

    // Latched out: counted as latched, no longer as an error
    run_frames(13);
    expect_chan(0, sticky_bit(CSTAT_ERROR) | sticky_bit(CSTAT_LATCHED_OUT), 1, 1, 0, 1);
    expect_chan(3, sticky_bit(CSTAT_ERROR), 0, 0, 0, 14);
    expect_word(REG_LATCHED, 32'h1, "LATCHED");
    run_frame();
    expect_chan(3, sticky_bit(CSTAT_ERROR), 1, 1, 0, 15);
    expect_word(REG_LATCHED, 32'h9, "LATCHED");
    expect_word(REG_FAULT_RECORD, fault_word(0, 1, 0), "FAULT_RECORD");
    run_frame();
    expect_chan(3, sticky_bit(CSTAT_ERROR) | sticky_bit(CSTAT_LATCHED_OUT), 1, 1, 0, 15);
  endtask

  // ==========================================================================
  // Latch-out
  // ==========================================================================
  // Channel 0 disagrees by 100 with PERSIST 1 and DRIFT_LIMIT 99
  task automatic test_latch_both_causes();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.persist     = 1;
    cfg.drift_shift = 0;
    cfg.drift_limit = 99;
    set_group(0, cfg);
    set_values(0, 1100, 1000, 1000);
    run_frame();

    expect_result(0, 1000, 3'b111, 3'b001, 1, 0, 0);
    expect_chan(0, sticky_bit(CSTAT_DISAGREE) | sticky_bit(CSTAT_DRIFT_WARN), 1, 1, 1, 1);
    expect_drift(0, 100 * DRIFT_ONE);
    expect_word(REG_FAULT_RECORD, fault_word(0, 1, 1), "FAULT_RECORD");
    expect_word(REG_LATCHED, 32'h1, "LATCHED");
    expect_word(REG_IRQ_STATUS, 32'h7, "IRQ_STATUS");
  endtask

  // Channels 4 and 5 latch out in one cycle, 4 by drift alone and 5 by both
  task automatic test_latch_two_channels();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.persist     = 1;
    cfg.drift_shift = 0;
    cfg.drift_warn  = 200;
    cfg.drift_limit = 50;
    set_group(1, cfg);
    set_values(1, 2000, 2060, 1900);
    run_frame();

    expect_result(1, 2000, 3'b111, 3'b100, 1, 0, 0);
    expect_chan(4, '0, 1, 0, 1, 0);
    expect_chan(5, sticky_bit(CSTAT_DISAGREE), 1, 1, 1, 1);
    expect_drift(4, 60 * DRIFT_ONE);
    expect_drift(5, -100 * DRIFT_ONE);
    expect_word(REG_FAULT_RECORD, fault_word(4, 0, 1), "FAULT_RECORD");
    expect_word(REG_LATCHED, 32'h30, "LATCHED");
  endtask

  // Clear of a latched channel and its return to the vote
  task automatic test_clear_readmission();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.persist     = 1;
    cfg.drift_shift = 0;
    cfg.drift_warn  = 200;
    set_group(0, cfg);
    set_values(0, 1100, 1000, 1000);
    run_frame();
    expect_chan(0, sticky_bit(CSTAT_DISAGREE), 1, 1, 0, 1);
    expect_drift(0, 100 * DRIFT_ONE);

    set_values(0, 1002, 1000, 1000);
    run_frame();
    expect_result(0, 1000, 3'b110, 3'b000, 1, 0, 0);
    expect_drift(0, 100 * DRIFT_ONE);

    clear_channels(32'h1);
    expect_word(REG_CHAN_CLEAR, 32'h1, "CHAN_CLEAR pending");
    expect_chan(0, sticky_bit(CSTAT_DISAGREE) | sticky_bit(CSTAT_LATCHED_OUT), 1, 1, 0, 1);
    run_frame();

    // Re-admitted in the clearing frame, estimate restarted from zero
    expect_word(REG_CHAN_CLEAR, 32'h0, "CHAN_CLEAR");
    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
    expect_chan(0, sticky_bit(CSTAT_DISAGREE) | sticky_bit(CSTAT_LATCHED_OUT), 0, 0, 0, 0);
    expect_drift(0, 2 * DRIFT_ONE);
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
    expect_word(REG_FAULT_RECORD, fault_word(0, 1, 0), "FAULT_RECORD kept");
  endtask

  // A clear of a channel that is not latched still zeroes its estimate and
  // persistence count
  task automatic test_clear_unlatched();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.drift_shift = 1;
    set_group(0, cfg);
    set_values(0, 1010, 1000, 1000);
    set_faulty(2, 1000);
    run_frame();
    expect_drift(0, 163_840);
    expect_chan(2, sticky_bit(CSTAT_ERROR), 0, 0, 0, 1);

    // Without the clear channel 0 would move to 114,688 and channel 2 count 2
    clear_channels(32'h5);
    set_value(0, 1002);
    run_frame();
    expect_drift(0, 32_768);
    expect_chan(2, sticky_bit(CSTAT_ERROR), 0, 0, 0, 1);
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
  endtask

  // A clear completing in the tick cycle waits for the next tick
  task automatic test_clear_in_tick_cycle();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(1, cfg);
    set_faulty(3, 2000);
    run_frame();
    expect_word(REG_LATCHED, 32'h8, "LATCHED");
    set_value(3, 2000);

    sync_and_write('{1}, 1, REG_CHAN_CLEAR, 32'h8);
    wait_cycles(FRAME_CYCLES + 2);
    expect_result(1, 2000, 3'b110, 3'b000, 1, 0, 0);
    expect_word(REG_CHAN_CLEAR, 32'h8, "CHAN_CLEAR pending");
    expect_word(REG_LATCHED, 32'h8, "LATCHED");

    run_frame();
    expect_word(REG_CHAN_CLEAR, 32'h0, "CHAN_CLEAR");
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
    expect_result(1, 2000, 3'b111, 3'b000, 1, 0, 0);
  endtask

  // A clear written during the frame in which the channel latches out
  task automatic test_clear_and_latch_one_frame();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(0, cfg);
    set_faulty(1, 1000);
    sync_and_write('{1}, 3, REG_CHAN_CLEAR, 32'h2);
    wait_cycles(FRAME_CYCLES + 2);
    expect_word(REG_LATCHED, 32'h2, "LATCHED after the latching frame");
    expect_word(REG_CHAN_CLEAR, 32'h2, "CHAN_CLEAR pending");
    expect_chan(1, sticky_bit(CSTAT_ERROR), 1, 1, 0, 1);

    set_value(1, 1000);
    run_frame();
    expect_word(REG_LATCHED, 32'h0, "LATCHED after the next tick");
    expect_chan(1, sticky_bit(CSTAT_ERROR), 0, 0, 0, 0);
    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
  endtask

  // ==========================================================================
  // Configuration in mid-frame
  // ==========================================================================
  task automatic test_config_mid_frame();
    directed_setup();
    set_values(0, 100, 100, 101);

    // Shadowed writes in the frame or in its tick cycle act from the next tick
    sync_and_write('{1}, 4, group_reg(0, REG_DEV_LIMIT), 32'd0);
    wait_cycles(FRAME_CYCLES);
    expect_result(0, 100, 3'b111, 3'b000, 1, 0, 0);
    sync_and_write('{1}, 2, REG_GROUP_ENABLE, 32'hE);
    wait_cycles(FRAME_CYCLES);
    expect_result(0, 100, 3'b111, 3'b100, 1, 0, 0);
    sync_and_write('{1}, 6, REG_CHAN_ENABLE, 32'hFFE);
    wait_cycles(FRAME_CYCLES);
    expect_result(0, 100, 3'b000, 3'b000, 0, 0, 0);
    expect_chan(2, sticky_bit(CSTAT_DISAGREE), 0, 0, 0, 1);

    apb_write(REG_GROUP_ENABLE, 32'hF, 0);
    sync_and_write('{1}, 1, group_reg(0, REG_DEV_LIMIT), 32'd64);
    wait_cycles(FRAME_CYCLES);
    expect_result(0, 100, 3'b110, 3'b000, 0, 0, 1);
    expect_chan(0, sticky_bit(CSTAT_DISABLED), 0, 0, 0, 0);
    expect_chan(2, sticky_bit(CSTAT_DISAGREE), 0, 0, 0, 1);

    // A clear of sticky bits in mid-frame
    sync_and_write('{1}, 5, chan_reg(2, REG_CHAN_STATUS), 32'h7F);
    wait_cycles(FRAME_CYCLES);
    expect_chan(2, '0, 0, 0, 0, 0);
    run_frame();
    expect_result(0, 100, 3'b110, 3'b000, 1, 0, 0);
  endtask

  // ==========================================================================
  // Tick sources
  // ==========================================================================
  task automatic test_tick_internal();
    logic [63:0] enabled_at;

    directed_setup();
    set_ctrl(1'b0, 1'b0);
    set_frame_period(31);
    set_ctrl(1'b1, 1'b0);
    enabled_at = apb_driver.last_cycle;
    port_done_cycles.delete();
    wait_cycles(4 * 32 + FRAME_CYCLES + 4);

    // First tick 31 cycles after the first enabled cycle, then every 32
    check(port_done_cycles.size() == 4, $sformatf("%0d frames done", port_done_cycles.size()));
    foreach (port_done_cycles[i]) begin
      check(port_done_cycles[i] == enabled_at + 32 * (i + 1) + FRAME_CYCLES, $sformatf(
            "frame %0d done in cycle %0d, enabled in cycle %0d", i, port_done_cycles[i], enabled_at
            ));
    end

    // Frame syncs are ignored under the internal source
    frame_sync_pulse();
    wait_cycles(40);
    expect_word(REG_OVERRUN_COUNT, 32'd0, "OVERRUN_COUNT");
  endtask

  // FRAME_PERIOD written below the timer's count raises a tick at once
  task automatic test_period_below_count();
    logic [63:0] written;

    directed_setup();
    set_frame_period(999);
    set_ctrl(1'b1, 1'b0);
    wait_cycles(500);
    set_frame_period(31);
    written = apb_driver.last_cycle;
    wait_cycles(FRAME_CYCLES + 2);
    check(port_done_cycle == written + 1 + FRAME_CYCLES, $sformatf(
          "frame done in cycle %0d, FRAME_PERIOD written in cycle %0d", port_done_cycle, written));
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    wait_cycles(32);
    check(port_done_cycle == written + 1 + 32 + FRAME_CYCLES, $sformatf(
          "second frame done in cycle %0d", port_done_cycle));
  endtask

  task automatic test_tick_switch();
    logic [31:0] count;

    directed_setup();
    set_frame_period(31);

    // External to internal in mid-frame: this frame completes, then timer ticks
    sync_and_write('{1}, 5, REG_CTRL, 32'h1);
    wait_cycles(FRAME_CYCLES);
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    wait_cycles(3 * 32);
    read_word(REG_FRAME_COUNT, count);
    check(count == 4, $sformatf("FRAME_COUNT %0d after three timer periods, expected 4", count));

    // Internal to external in mid-frame
    wait_ticks(1);
    wait_cycles(2);
    apb_write(REG_CTRL, 32'h3, 0);
    wait_cycles(3 * 32);
    read_word(REG_FRAME_COUNT, count);
    check(count == 5, $sformatf("FRAME_COUNT %0d after leaving the timer, expected 5", count));
    run_frame();
    expect_word(REG_FRAME_COUNT, 32'd6, "FRAME_COUNT");
  endtask

  // Syncs in flight, in the frame-done cycle and in the cycle after
  task automatic test_overrun();
    directed_setup();
    apb_write(REG_IRQ_ENABLE, 32'h10, 0);
    sync_offsets('{0, 1, 6, FRAME_CYCLES});
    wait_cycles(2);
    expect_word(REG_OVERRUN_COUNT, 32'd3, "OVERRUN_COUNT");
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    expect_word(REG_IRQ_STATUS, 32'h11, "IRQ_STATUS");
    check(irq === 1'b1, "irq_o low with OVERRUN set and enabled");

    sync_offsets('{0, FRAME_CYCLES + 1});
    wait_cycles(FRAME_CYCLES + 2);
    expect_word(REG_OVERRUN_COUNT, 32'd3, "OVERRUN_COUNT");
    expect_word(REG_FRAME_COUNT, 32'd3, "FRAME_COUNT");
    check(port_done_cycle == port_sync_cycle + FRAME_CYCLES,
          "the sync after frame done was not accepted");

    apb_write(REG_IRQ_STATUS, 32'h10, 0);
    @(negedge clk);
    check(irq === 1'b0, "irq_o high after OVERRUN was cleared");
  endtask

  // ==========================================================================
  // Group and block enables
  // ==========================================================================
  task automatic test_groups_disabled();
    directed_setup();
    run_frame();
    apb_write(REG_GROUP_ENABLE, 32'h0, 0);
    set_faulty(0, 1);
    run_frame();
    for (int g = 0; g < GROUPS; g++) expect_result(g, 1000 * (g + 1), 3'b000, 3'b000, 0, 0, 0);
    check(fail === 1'b0, "fail_o high with every group disabled");
    expect_chan(0, '0, 0, 0, 0, 0);
    expect_word(REG_FRAME_COUNT, 32'd2, "FRAME_COUNT");
  endtask

  task automatic test_group_enable_running();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 2;
    set_group(1, cfg);
    set_faulty(3, 2000);
    run_frame();
    expect_chan(3, sticky_bit(CSTAT_ERROR), 0, 0, 0, 1);

    // Disabled in mid-frame: this frame still counts, the next leaves it alone
    sync_and_write('{1}, 7, REG_GROUP_ENABLE, 32'hD);
    wait_cycles(FRAME_CYCLES);
    expect_chan(3, sticky_bit(CSTAT_ERROR), 1, 1, 0, 2);
    apb_write(chan_reg(3, REG_CHAN_STATUS), 32'h7F, 0);
    clear_channels(32'h8);
    run_frames(3);
    expect_result(1, 2000, 3'b000, 3'b000, 0, 0, 0);
    expect_chan(3, '0, 0, 0, 0, 0);
    expect_word(REG_CHAN_CLEAR, 32'h0, "CHAN_CLEAR");

    // Enabled in mid-frame: acts from the next tick
    sync_and_write('{1}, 3, REG_GROUP_ENABLE, 32'hF);
    wait_cycles(FRAME_CYCLES);
    expect_result(1, 2000, 3'b000, 3'b000, 0, 0, 0);
    run_frame();
    expect_result(1, 2000, 3'b110, 3'b000, 1, 0, 0);
    expect_chan(3, sticky_bit(CSTAT_ERROR), 0, 0, 0, 1);
  endtask

  // Disable during a frame: the frame completes, then syncs are ignored
  task automatic test_disable_mid_frame();
    directed_setup();
    sync_and_write('{1}, 4, REG_CTRL, 32'h2);
    wait_cycles(FRAME_CYCLES);
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
    sync_offsets('{0, 20});
    wait_cycles(FRAME_CYCLES + 2);
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    expect_word(REG_OVERRUN_COUNT, 32'd0, "OVERRUN_COUNT");
    expect_field(REG_STATUS, 32'h1, 32'h0, "STATUS.BUSY");
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic expect_reset_values();
    expect_word(REG_ID, VOTER_ID, "ID");
    expect_word(REG_VERSION, VOTER_VERSION, "VERSION");
    expect_word(REG_CONFIG, (32'(CHANNELS) << CONFIG_CHANNELS_LSB) |
                (32'(GROUPS) << CONFIG_GROUPS_LSB), "CONFIG");
    expect_word(REG_CTRL, 32'h0, "CTRL");
    expect_word(REG_STATUS, 32'h0, "STATUS");
    expect_word(REG_FRAME_PERIOD, FRAME_PERIOD_RESET, "FRAME_PERIOD");
    expect_word(REG_PRESCALE, PRESCALE_RESET, "PRESCALE");
    expect_word(REG_CHAN_ENABLE, (32'd1 << CHANNELS) - 1, "CHAN_ENABLE");
    expect_word(REG_GROUP_ENABLE, (32'd1 << GROUPS) - 1, "GROUP_ENABLE");
    expect_word(REG_CHAN_CLEAR, 32'h0, "CHAN_CLEAR");
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
    expect_word(REG_FRAME_COUNT, 32'h0, "FRAME_COUNT");
    expect_word(REG_OVERRUN_COUNT, 32'h0, "OVERRUN_COUNT");
    expect_word(REG_FAULT_RECORD, 32'h0, "FAULT_RECORD");
    expect_word(REG_FAULT_FRAME, 32'h0, "FAULT_FRAME");
    expect_word(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_word(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    for (int g = 0; g < GROUPS; g++) begin
      expect_word(group_reg(g, REG_GROUP_CFG), GROUP_CFG_RESET, "GROUP_CFG");
      expect_word(group_reg(g, REG_DEV_LIMIT), DEV_LIMIT_RESET, "DEV_LIMIT");
      expect_word(group_reg(g, REG_TIMEOUT), TIMEOUT_RESET, "TIMEOUT");
      expect_word(group_reg(g, REG_RANGE_MIN), RANGE_MIN_RESET, "RANGE_MIN");
      expect_word(group_reg(g, REG_RANGE_MAX), RANGE_MAX_RESET, "RANGE_MAX");
      expect_word(group_reg(g, REG_DRIFT_WARN), DRIFT_WARN_RESET, "DRIFT_WARN");
      expect_word(group_reg(g, REG_DRIFT_LIMIT), DRIFT_LIMIT_RESET, "DRIFT_LIMIT");
      expect_word(result_reg(g, REG_RESULT_VALUE), 32'h0, "RESULT_VALUE");
      expect_word(result_reg(g, REG_RESULT_STATUS), 32'h0, "RESULT_STATUS");
      check(result[g] === '0, $sformatf("result_o[%0d] not zero after reset", g));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      expect_word(chan_reg(c, REG_CHAN_STATUS), 32'h0, "CHAN_STATUS");
      expect_word(chan_reg(c, REG_DRIFT_LO), 32'h0, "DRIFT_LO");
      expect_word(chan_reg(c, REG_DRIFT_HI), 32'h0, "DRIFT_HI");
    end
    check(fail === 1'b0 && irq === 1'b0 && frame_done === 1'b0, "outputs not low after reset");
  endtask

  task automatic test_reset_alone();
    for (int c = 0; c < CHANNELS; c++) set_silent(c);
    apply_reset();
    expect_reset_values();
    for (int c = 0; c < CHANNELS; c++)
      expect_word(chan_reg(c, REG_CHAN_SAMPLE), 32'h0, "CHAN_SAMPLE");
  endtask

  // APB ready held low in reset, and served again from the first cycle after
  // it. The scoreboard follows every access outside reset.
  int unsigned reset_ready_errors;

  function automatic void expect_not_ready(string when);
    if (apb.pready !== 1'b0) begin
      reset_ready_errors++;
      if (reset_ready_errors <= 10) tb_error($sformatf("apb_pready_o %b in reset (%s)", apb.pready, when));
    end
  endfunction

  task automatic hold_reset_access(int unsigned cycles, logic [11:0] addr, logic [31:0] data);
    @(posedge clk);
    #3 rst_n = 1'b0;
    apb.psel    = 1'b1;
    apb.penable = 1'b1;
    apb.pwrite  = 1'b1;
    apb.paddr   = addr;
    apb.pwdata  = data;
    apb.pstrb   = 4'hF;
    #1 expect_not_ready("just after rst_ni fell");
    repeat (cycles) begin
      @(negedge clk);
      expect_not_ready("at a falling edge");
      @(posedge clk);
      #1 expect_not_ready("just after a rising edge");
    end
    @(negedge clk);
    expect_not_ready("in the last cycle of reset");
  endtask

  // Access phase at the falling edge of the current cycle, which must end it
  task automatic expect_served(string when);
    @(negedge clk);
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0) begin
      tb_error($sformatf("%s: apb_pready_o %b apb_pslverr_o %b", when, apb.pready, apb.pslverr));
    end
  endtask

  task automatic test_reset_apb_ready();
    logic [31:0] data;
    logic        slverr;
    reset_ready_errors = 0;

    // Setup phase in the first cycle after reset
    hold_reset_access(6, REG_PRESCALE, 32'd5);
    @(posedge clk);
    rst_n       <= 1'b1;
    apb.penable <= 1'b0;
    @(posedge clk);
    apb.penable <= 1'b1;
    expect_served("access set up in the first cycle after reset");
    @(posedge clk);
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    expect_word(REG_PRESCALE, 32'd5, "PRESCALE written just after reset");

    // Access phase in the first cycle after reset
    hold_reset_access(4, REG_PRESCALE, 32'd9);
    apb.penable = 1'b0;
    @(posedge clk);
    rst_n       <= 1'b1;
    apb.penable <= 1'b1;
    expect_served("access phase in the first cycle after reset");
    @(posedge clk);
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    expect_word(REG_PRESCALE, 32'd9, "PRESCALE written in the first cycle after reset");

    // Reset in the access phase of a write during a frame
    directed_setup();
    run_frame();
    frame_sync_pulse();
    wait_cycles(2);
    @(posedge clk);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'b1;
    apb.paddr   <= REG_IRQ_ENABLE;
    apb.pwdata  <= 32'h1F;
    apb.pstrb   <= 4'hF;
    @(posedge clk);
    apb.penable <= 1'b1;
    #2 rst_n = 1'b0;
    #1 expect_not_ready("in the access phase just after rst_ni fell");
    repeat (3) begin
      @(negedge clk);
      expect_not_ready("at a falling edge with the access still open");
      @(posedge clk);
    end
    rst_n <= 1'b1;
    apb_driver.idle();
    apb_access(REG_IRQ_ENABLE, 1'b0, '0, 4'h0, data, slverr);
    check(slverr === 1'b0, "read refused after a reset in an access phase");
    expect_reset_values();
    if (reset_ready_errors != 0) tb_error($sformatf("apb_pready_o high in %0d checks in reset", reset_ready_errors));
  endtask

  // Reset four cycles into a frame after a frame that set state
  task automatic test_reset_mid_frame();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(0, cfg);
    set_faulty(0, 1000);
    apb_write(REG_IRQ_ENABLE, 32'h1F, 0);
    run_frame();
    check(irq === 1'b1, "irq_o low after a frame");
    set_values(0, -1, -2, -3);
    frame_sync_pulse();
    wait_cycles(3);
    apply_reset();
    wait_cycles(FRAME_CYCLES + 4);
    check(port_done_cycle < port_sync_cycle, "frame done after a reset in mid-frame");
    expect_reset_values();

    // The block runs again from reset values
    directed_setup();
    run_frame();
    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
  endtask

  // An access and a sample in the first cycle after reset
  task automatic test_reset_first_cycle();
    bya_voter_sensor_t        sensor;
    logic              [31:0] data;
    logic                     slverr;
    longint unsigned          next_step;

    @(negedge clk);
    for (int c = 0; c < CHANNELS; c++) sensors.set(c, sensor_default());
    sensor        = sensor_default();
    sensor.period = 0;
    sensors.set(0, sensor);
    sensors.set(2, sensor);
    sensor             = sensor_default();
    sensor.stuck       = 1'b1;
    sensor.stuck_value = -4242;
    sensor.period      = 1_000_000;

    // The reset ends at the second edge from here, whose step drives the
    // sample into the first cycle after reset
    @(posedge clk);
    #3 rst_n = 1'b0;
    next_step    = sensors.step_count + 1;
    sensor.phase = int'((1_000_000 - (next_step % 1_000_000)) % 1_000_000);
    sensors.set(1, sensor);
    fork
      begin
        @(posedge clk);
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        #1;
        apb_access(REG_PRESCALE, 1'b1, 32'd7, 4'hF, data, slverr);
      end
    join
    check(slverr === 1'b0, "write in the first cycle after reset refused");
    expect_word(REG_PRESCALE, 32'd7, "PRESCALE written in the first cycle after reset");
    expect_word(chan_reg(1, REG_CHAN_SAMPLE), 32'(-4242), "CHAN_SAMPLE of the first-cycle sample");
    expect_word(chan_reg(0, REG_CHAN_SAMPLE), 32'h0, "CHAN_SAMPLE of a channel not sampled");

    // Only channel 1 is fresh, the others were never sampled
    set_ctrl(1'b1, 1'b1);
    run_frame();
    expect_result(0, 0, 3'b010, 3'b000, 0, 0, 1);
    expect_chan(0, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);
    expect_chan(1, '0, 0, 0, 0, 0);
    expect_chan(2, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);
  endtask

  // ==========================================================================
  // APB errors
  // ==========================================================================
  task automatic expect_refused_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                                      string what);
    logic [31:0] old_value;
    logic [31:0] new_value;

    read_word(addr, old_value);
    apb_write_strobe(addr, data, strobe, 1);
    read_word(addr, new_value);
    if (new_value !== old_value) begin
      tb_error($sformatf(
               "%s changed from 0x%08x to 0x%08x by a refused write", what, old_value, new_value));
    end
  endtask

  task automatic expect_unmapped(logic [11:0] addr);
    logic [31:0] data;
    apb_read(addr, data, 1);
    if (data !== 32'h0) tb_error($sformatf("unmapped read of 0x%03x returned 0x%08x", addr, data));
    apb_write(addr, 32'h0, 1);
    apb_write(addr, 32'hFFFF_FFFF, 1);
  endtask

  task automatic test_apb_errors();
    logic [11:0] addr[$];

    directed_setup();
    run_frame();

    // Unmapped, beyond GROUPS and CHANNELS, bits [1:0] set
    addr = '{
        12'h044,
        12'h048,
        12'h0FC,
        12'h11C,
        12'h1FC,
        12'h2FC,
        12'h3FC,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h00D,
        12'h402,
        12'h105
    };
    if (GROUPS < GROUPS_MAX) begin
      addr.push_back(group_reg(GROUPS, REG_GROUP_CFG));
      addr.push_back(group_reg(GROUPS, REG_DRIFT_LIMIT));
      addr.push_back(result_reg(GROUPS, REG_RESULT_VALUE));
      addr.push_back(result_reg(GROUPS, REG_RESULT_STATUS));
      addr.push_back(chan_reg(CHANNELS, REG_CHAN_STATUS));
      addr.push_back(chan_reg(CHANNELS + 2, REG_CHAN_SAMPLE));
    end
    addr.push_back(chan_reg(CHANNELS_MAX, REG_CHAN_STATUS));
    foreach (addr[i]) expect_unmapped(addr[i]);

    // Writes to read-only registers
    addr = '{
        REG_ID,
        REG_VERSION,
        REG_CONFIG,
        REG_STATUS,
        REG_LATCHED,
        REG_FRAME_COUNT,
        REG_OVERRUN_COUNT,
        REG_FAULT_FRAME,
        result_reg(0, REG_RESULT_VALUE),
        result_reg(GROUPS - 1, REG_RESULT_STATUS),
        chan_reg(0, REG_DRIFT_LO),
        chan_reg(1, REG_DRIFT_HI),
        chan_reg(CHANNELS - 1, REG_CHAN_SAMPLE)
    };
    foreach (addr[i]) begin
      expect_refused_write(addr[i], 32'h0, 4'hF, $sformatf("read-only 0x%03x", addr[i]));
      expect_refused_write(addr[i], 32'h1234_5678, 4'hF, $sformatf("read-only 0x%03x", addr[i]));
    end

    // Partial strobes, also with the bytes of a legal value
    expect_refused_write(REG_CTRL, 32'h0, 4'h7, "CTRL");
    expect_refused_write(REG_CTRL, 32'h0, 4'h1, "CTRL");
    expect_refused_write(REG_FRAME_PERIOD, 32'd40, 4'h1, "FRAME_PERIOD");
    expect_refused_write(group_reg(1, REG_DEV_LIMIT), 32'd5, 4'hE, "DEV_LIMIT");
    expect_refused_write(REG_IRQ_STATUS, 32'h1, 4'h0, "IRQ_STATUS");
    expect_refused_write(REG_CHAN_CLEAR, 32'h1, 4'hB, "CHAN_CLEAR");
    expect_refused_write(chan_reg(0, REG_CHAN_STATUS), 32'h7F, 4'h1, "CHAN_STATUS");

    // Out-of-range values
    expect_refused_write(REG_FRAME_PERIOD, 32'd30, 4'hF, "FRAME_PERIOD 30");
    expect_refused_write(REG_FRAME_PERIOD, 32'h0100_0000, 4'hF, "FRAME_PERIOD 2^24");
    expect_refused_write(REG_FRAME_PERIOD, 32'h0, 4'hF, "FRAME_PERIOD 0");
    expect_refused_write(REG_PRESCALE, 32'h0001_0000, 4'hF, "PRESCALE");
    expect_refused_write(REG_CTRL, 32'h4, 4'hF, "CTRL");
    expect_refused_write(REG_CHAN_ENABLE, 32'h1 << CHANNELS, 4'hF, "CHAN_ENABLE");
    expect_refused_write(REG_GROUP_ENABLE, 32'h1 << GROUPS, 4'hF, "GROUP_ENABLE");
    expect_refused_write(REG_CHAN_CLEAR, 32'h1 << CHANNELS, 4'hF, "CHAN_CLEAR");
    expect_refused_write(REG_FAULT_RECORD, 32'h1, 4'hF, "FAULT_RECORD");
    expect_refused_write(REG_FAULT_RECORD, 32'h8000_0001, 4'hF, "FAULT_RECORD");
    expect_refused_write(REG_IRQ_STATUS, 32'h20, 4'hF, "IRQ_STATUS");
    expect_refused_write(REG_IRQ_ENABLE, 32'h20, 4'hF, "IRQ_ENABLE");
    expect_refused_write(group_reg(0, REG_GROUP_CFG), 32'h80, 4'hF, "GROUP_CFG PERSIST 0");
    expect_refused_write(group_reg(0, REG_GROUP_CFG), 32'h283, 4'hF, "GROUP_CFG bit 9");
    expect_refused_write(group_reg(0, REG_GROUP_CFG), 32'h8000_0083, 4'hF, "GROUP_CFG bit 31");
    expect_refused_write(group_reg(1, REG_DEV_LIMIT), 32'h0100_0000, 4'hF, "DEV_LIMIT");
    expect_refused_write(group_reg(1, REG_TIMEOUT), 32'h0001_0000, 4'hF, "TIMEOUT");
    expect_refused_write(group_reg(2, REG_RANGE_MIN), 32'h0080_0000, 4'hF, "RANGE_MIN");
    expect_refused_write(group_reg(2, REG_RANGE_MIN), 32'hFF7F_FFFF, 4'hF, "RANGE_MIN");
    expect_refused_write(group_reg(2, REG_RANGE_MAX), 32'h8000_0000, 4'hF, "RANGE_MAX");
    expect_refused_write(group_reg(2, REG_RANGE_MAX), 32'h0100_0000, 4'hF, "RANGE_MAX");
    expect_refused_write(group_reg(3, REG_DRIFT_WARN), 32'h0100_0000, 4'hF, "DRIFT_WARN");
    expect_refused_write(group_reg(3, REG_DRIFT_LIMIT), 32'hFFFF_FFFF, 4'hF, "DRIFT_LIMIT");
    expect_refused_write(chan_reg(0, REG_CHAN_STATUS), 32'h80, 4'hF, "CHAN_STATUS bit 7");
    expect_refused_write(chan_reg(0, REG_CHAN_STATUS), 32'h100, 4'hF, "CHAN_STATUS bit 8");

    // Legal edges are accepted
    apb_write(REG_FRAME_PERIOD, 32'd31, 0);
    apb_write(REG_FRAME_PERIOD, 32'h00FF_FFFF, 0);
    expect_word(REG_FRAME_PERIOD, 32'h00FF_FFFF, "FRAME_PERIOD");
    apb_write(group_reg(0, REG_GROUP_CFG), 32'h1FF, 0);
    expect_word(group_reg(0, REG_GROUP_CFG), 32'h1FF, "GROUP_CFG");
    apb_write(group_reg(2, REG_RANGE_MIN), 32'hFF80_0000, 0);
    apb_write(group_reg(2, REG_RANGE_MAX), 32'hFF80_0000, 0);
    expect_word(group_reg(2, REG_RANGE_MAX), 32'hFF80_0000, "RANGE_MAX");
    apb_write(group_reg(3, REG_DRIFT_LIMIT), 32'h00FF_FFFF, 0);
    apb_write(REG_FAULT_RECORD, FAULT_CLEAR, 0);
    apb_write(REG_FAULT_RECORD, 32'h0, 0);
  endtask

  // ==========================================================================
  // Write-one-to-clear against setting events
  // ==========================================================================
  // State that changes in cycle X is set by the edge that ends cycle X - 1,
  // so the write that meets the setting event completes in cycle X - 1. A
  // write in cycle X clears the bit already set.
  task automatic test_w1c_same_cycle();
    group_cfg_t cfg;

    directed_setup();
    set_faulty(4, 2000);

    // FRAME_DONE cleared as frame done sets it stays set
    sync_and_write('{1}, FRAME_CYCLES, REG_IRQ_STATUS, 32'h1F);
    wait_cycles(2);
    expect_word(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
    sync_and_write('{1}, 1 + FRAME_CYCLES, REG_IRQ_STATUS, 32'h1F);
    wait_cycles(2);
    expect_word(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared in the frame-done cycle");

    // ERROR of channel 4 cleared as group 1's commit sets it stays set
    apb_write(chan_reg(4, REG_CHAN_STATUS), 32'h7F, 0);
    expect_chan(4, '0, 0, 0, 0, 2);
    sync_and_write('{1}, 1 + 1 + 8, chan_reg(4, REG_CHAN_STATUS), 32'h7F);
    wait_cycles(FRAME_CYCLES);
    expect_chan(4, sticky_bit(CSTAT_ERROR), 1, 1, 0, 3);

    // The same clear one cycle later takes effect
    sync_and_write('{1}, 1 + 1 + 9, chan_reg(4, REG_CHAN_STATUS), 32'h7F);
    wait_cycles(FRAME_CYCLES);
    expect_chan(4, '0, 1, 1, 0, 3);

    // GROUP_FAIL cleared as a failing frame sets it
    cfg         = GROUP_RESET;
    cfg.timeout = 0;
    set_group(2, cfg);
    apb_write(REG_IRQ_STATUS, 32'h1F, 0);
    sync_and_write('{1}, FRAME_CYCLES, REG_IRQ_STATUS, 32'h08);
    wait_cycles(2);
    expect_field(REG_IRQ_STATUS, 32'h8, 32'h8, "IRQ_STATUS.GROUP_FAIL");
  endtask

  // FAULT_RECORD cleared in the cycle of a new latch-out records it
  task automatic test_fault_clear_and_latch();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(0, cfg);
    set_group(1, cfg);
    set_faulty(0, 1000);
    run_frame();
    expect_word(REG_FAULT_RECORD, fault_word(0, 1, 0), "FAULT_RECORD");

    // Without a clear the first record stays
    set_faulty(3, 2000);
    run_frame();
    expect_word(REG_FAULT_RECORD, fault_word(0, 1, 0), "FAULT_RECORD");
    expect_word(REG_FAULT_FRAME, 32'd1, "FAULT_FRAME");

    set_faulty(4, 2000);
    sync_and_write('{1}, 1 + 1 + 8, REG_FAULT_RECORD, FAULT_CLEAR);
    wait_cycles(FRAME_CYCLES);
    expect_word(REG_FAULT_RECORD, fault_word(4, 1, 0), "FAULT_RECORD");
    expect_word(REG_FAULT_FRAME, 32'd3, "FAULT_FRAME");

    // A clear alone empties the record
    apb_write(REG_FAULT_RECORD, FAULT_CLEAR, 0);
    expect_word(REG_FAULT_RECORD, 32'h0, "FAULT_RECORD");
  endtask

  // ==========================================================================
  // Interrupt output
  // ==========================================================================
  task automatic test_irq_output();
    group_cfg_t cfg;

    directed_setup();
    run_frame();
    expect_word(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
    check(irq === 1'b0, "irq_o high with no enable");
    apb_write(REG_IRQ_ENABLE, 32'h1, 0);
    @(negedge clk);
    check(irq === 1'b1, "irq_o low with FRAME_DONE enabled");
    apb_write(REG_IRQ_ENABLE, 32'h1E, 0);
    @(negedge clk);
    check(irq === 1'b0, "irq_o high with FRAME_DONE masked");

    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(3, cfg);
    set_faulty(9, 4000);
    run_frame();
    expect_word(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS");
    check(irq === 1'b1, "irq_o low with LATCH_OUT enabled");
    apb_write(REG_IRQ_STATUS, 32'h2, 0);
    @(negedge clk);
    check(irq === 1'b0, "irq_o high after LATCH_OUT was cleared");
    expect_word(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS");
  endtask

  // ==========================================================================
  // Review findings
  // ==========================================================================
  // Block enabled with every group disabled, then one group disabled for more
  // frames than PERSIST with faulty channels
  task automatic test_vr1_disabled_group_bubble();
    group_cfg_t cfg;

    for (int g = 0; g < GROUPS; g++) set_values(g, 1000 * (g + 1), 1000 * (g + 1), 1000 * (g + 1));
    apb_write(REG_GROUP_ENABLE, 32'h0, 0);
    set_ctrl(1'b1, 1'b1);
    frame_sync_pulse();
    wait_done_within(FRAME_CYCLES + 2, "every group disabled");
    wait_cycles(2);
    check(port_done_cycle == port_sync_cycle + FRAME_CYCLES,
          "frame done late with every group disabled");
    for (int g = 0; g < GROUPS; g++) expect_result(g, 0, 3'b000, 3'b000, 0, 0, 0);
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    check(fail === 1'b0, "fail_o high with every group disabled");

    // Group 1 disabled with two faulty channels
    cfg         = GROUP_RESET;
    cfg.persist = 2;
    set_group(1, cfg);
    apb_write(REG_GROUP_ENABLE, 32'hD, 0);
    set_faulty(3, 2000);
    set_faulty(4, 2000);
    run_frames(6);
    expect_result(1, 0, 3'b000, 3'b000, 0, 0, 0);
    for (int c = 3; c < 6; c++) expect_chan(c, '0, 0, 0, 0, 0);
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
    expect_word(REG_FAULT_RECORD, 32'h0, "FAULT_RECORD");
    check(fail === 1'b0, "fail_o high with the failing group disabled");

    // Enabled again, its channels count and latch out after PERSIST frames
    apb_write(REG_GROUP_ENABLE, 32'hF, 0);
    run_frames(2);
    expect_chan(3, sticky_bit(CSTAT_ERROR), 1, 1, 0, 2);
    expect_word(REG_LATCHED, 32'h18, "LATCHED");
  endtask

  // DRIFT_LIMIT 2, DRIFT_SHIFT 1, one channel 3 LSB off in groups 0 and 1,
  // the same at DRIFT_LIMIT 3 in groups 2 and 3, which must never trip
  task automatic test_vr2_drift_full_precision();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.drift_shift = 1;
    cfg.drift_warn  = 1;
    cfg.drift_limit = 2;
    set_group(0, cfg);
    set_group(1, cfg);
    cfg.drift_warn  = 32;
    cfg.drift_limit = 3;
    set_group(2, cfg);
    set_group(3, cfg);
    set_value(0, 1003);
    set_value(3, 1997);
    set_value(6, 3003);
    set_value(9, 3997);

    // Frame 1: 1.5 LSB, above the warning only
    run_frame();
    expect_drift(0, 98_304);
    expect_drift(3, -98_304);
    expect_chan(0, sticky_bit(CSTAT_DRIFT_WARN), 0, 0, 0, 0);
    expect_word(REG_LATCHED, 32'h0, "LATCHED after frame 1");
    expect_word(REG_IRQ_STATUS, 32'h5, "IRQ_STATUS after frame 1");

    // Frame 2: 2.25 LSB, above DRIFT_LIMIT at full precision
    run_frame();
    expect_drift(0, 147_456);
    expect_drift(3, -147_456);
    expect_chan(0, sticky_bit(CSTAT_DRIFT_WARN), 1, 0, 1, 0);
    expect_chan(3, sticky_bit(CSTAT_DRIFT_WARN), 1, 0, 1, 0);
    expect_word(REG_LATCHED, 32'h9, "LATCHED after frame 2");
    expect_word(REG_FAULT_RECORD, fault_word(0, 0, 1), "FAULT_RECORD");
    expect_word(REG_FAULT_FRAME, 32'd2, "FAULT_FRAME");

    // 3 - 2^-16 after 18 frames, and -3 exactly, neither beyond 3
    run_frames(16);
    expect_drift(6, 196_607);
    expect_drift(9, -196_608);
    run_frames(2);
    expect_drift(6, 196_607);
    expect_drift(9, -196_608);
    expect_chan(6, '0, 0, 0, 0, 0);
    expect_chan(9, '0, 0, 0, 0, 0);
    expect_word(REG_LATCHED, 32'h9, "LATCHED after frame 20");
  endtask

  task automatic test_vr3_two_channel_exact_deviation();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.drift_shift = 0;
    for (int g = 0; g < 3; g++) set_group(g, cfg);
    set_values(0, 1003, 1000, 0);
    set_faulty(2, 0);
    set_values(1, -1000, -1003, 0);
    set_faulty(5, 0);
    set_values(2, 0, 1000, 1003);
    set_faulty(6, 0);
    run_frame();

    expect_result(0, 1001, 3'b011, 3'b000, 1, 0, 0);
    expect_drift(0, 2 * DRIFT_ONE);
    expect_drift(1, -1 * DRIFT_ONE);
    expect_result(1, -1002, 3'b011, 3'b000, 1, 0, 0);
    expect_drift(3, 2 * DRIFT_ONE);
    expect_drift(4, -1 * DRIFT_ONE);
    expect_result(2, 1001, 3'b110, 3'b000, 1, 0, 0);
    expect_drift(7, -1 * DRIFT_ONE);
    expect_drift(8, 2 * DRIFT_ONE);
  endtask

  // Sync in the frame-done cycle with a clear pending
  task automatic test_vr4_sync_in_done_cycle();
    group_cfg_t cfg;

    directed_setup();
    cfg         = GROUP_RESET;
    cfg.persist = 1;
    set_group(0, cfg);
    set_faulty(0, 1000);
    run_frame();
    expect_word(REG_LATCHED, 32'h1, "LATCHED");
    set_value(0, 1000);

    // Clear written in the frame, then a sync in its frame-done cycle
    @(negedge clk);
    fork
      sync_offsets('{0, FRAME_CYCLES});
      begin
        wait_cycles(2);
        apb_write(REG_CHAN_CLEAR, 32'h1, 0);
      end
    join
    wait_cycles(2);
    expect_word(REG_OVERRUN_COUNT, 32'd1, "OVERRUN_COUNT");
    expect_word(REG_FRAME_COUNT, 32'd2, "FRAME_COUNT");
    expect_field(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.OVERRUN");
    expect_field(REG_STATUS, 32'h1, 32'h0, "STATUS.BUSY");
    expect_word(REG_CHAN_CLEAR, 32'h1, "CHAN_CLEAR pending");
    expect_word(REG_LATCHED, 32'h1, "LATCHED");
    expect_result(0, 1000, 3'b110, 3'b000, 1, 0, 0);

    // The next accepted tick applies the clear
    run_frame();
    expect_word(REG_CHAN_CLEAR, 32'h0, "CHAN_CLEAR");
    expect_word(REG_LATCHED, 32'h0, "LATCHED");
    expect_result(0, 1000, 3'b111, 3'b000, 1, 0, 0);
    expect_word(REG_FRAME_COUNT, 32'd3, "FRAME_COUNT");
  endtask

  // Full-range opposite deviations at DRIFT_SHIFT 1: the difference of frame
  // 2 is about 1.65e12 and needs 42 bits
  task automatic test_vr5_drift_wide_difference();
    group_cfg_t cfg;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.drift_shift = 1;
    cfg.dev_limit   = 24'hFF_FFFF;
    cfg.drift_warn  = 24'hFF_FFFF;
    cfg.drift_limit = 24'hFF_FFFF;
    set_group(0, cfg);
    set_group(1, cfg);
    set_values(0, SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MIN);
    set_values(1, SAMPLE_MIN, SAMPLE_MAX, SAMPLE_MAX);
    run_frame();
    expect_drift(0, 64'sd549755781120);
    expect_drift(3, -64'sd549755781120);

    set_values(0, SAMPLE_MIN, SAMPLE_MAX, SAMPLE_MAX);
    set_values(1, SAMPLE_MAX, SAMPLE_MIN, SAMPLE_MIN);
    run_frame();
    expect_drift(0, -64'sd274877890560);
    expect_drift(3, 64'sd274877890560);
    expect_chan(0, '0, 0, 0, 0, 0);
    expect_chan(3, '0, 0, 0, 0, 0);
    for (int c = 1; c < 6; c++) if (c != 3) expect_drift(c, 0);
  endtask

  // Two latch-outs in one cycle, age after reset, ENABLE and TICK_SRC acting
  // from the next cycle
  task automatic test_vr6_record_age_ctrl();
    group_cfg_t        cfg;
    logic            [63:0] written;

    // Channels 0 and 1 never sampled since reset: stale at TIMEOUT 65,535
    for (int c = 0; c < CHANNELS; c++) set_value(c, 1000 * (c / 3 + 1));
    set_silent(0);
    set_silent(1);
    apply_reset();
    cfg           = GROUP_RESET;
    cfg.timeout   = 16'hFFFF;
    cfg.single_ok = 1'b1;
    set_group(0, cfg);

    // Sync in the cycle of the enabling write is ignored, the next is taken
    sync_and_write('{1, 2}, 1, REG_CTRL, 32'h3);
    wait_cycles(FRAME_CYCLES + 2);
    check(port_done_cycle == port_sync_cycle + FRAME_CYCLES, $sformatf(
          "frame done in cycle %0d, sync in cycle %0d", port_done_cycle, port_sync_cycle));
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    expect_word(REG_OVERRUN_COUNT, 32'd0, "OVERRUN_COUNT");
    expect_result(0, 1000, 3'b100, 3'b000, 1, 1, 0);
    expect_chan(0, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);
    expect_chan(1, sticky_bit(CSTAT_STALE), 0, 0, 0, 1);

    // Disable written in the cycle before a sync: no tick, no overrun
    sync_and_write('{2}, 1, REG_CTRL, 32'h2);
    wait_cycles(FRAME_CYCLES + 2);
    expect_word(REG_FRAME_COUNT, 32'd1, "FRAME_COUNT");
    expect_word(REG_OVERRUN_COUNT, 32'd0, "OVERRUN_COUNT");

    // Two channels of group 2 latch out in one cycle, channel 7 with both
    // causes and channel 8 by drift
    cfg             = GROUP_RESET;
    cfg.persist     = 1;
    cfg.drift_shift = 0;
    cfg.drift_limit = 50;
    set_group(2, cfg);
    set_values(2, 3000, 2850, 3060);
    set_ctrl(1'b1, 1'b1);
    run_frame();
    expect_result(2, 3000, 3'b111, 3'b010, 1, 0, 0);
    expect_chan(7, sticky_bit(CSTAT_DISAGREE) | sticky_bit(CSTAT_DRIFT_WARN), 1, 1, 1, 1);
    expect_chan(8, sticky_bit(CSTAT_DRIFT_WARN), 1, 0, 1, 0);
    expect_word(REG_FAULT_RECORD, fault_word(7, 1, 1), "FAULT_RECORD");
    expect_word(REG_FAULT_FRAME, 32'd2, "FAULT_FRAME");

    // Source change in mid-frame: the frame completes, the timer runs from the
    // cycle after the write
    set_frame_period(31);
    sync_and_write('{1}, 4, REG_CTRL, 32'h1);
    written = apb_driver.last_cycle;
    wait_cycles(32 + FRAME_CYCLES);
    check(port_done_cycle == written + 32 + FRAME_CYCLES, $sformatf(
          "timer frame done in cycle %0d, CTRL written in cycle %0d", port_done_cycle, written));
    expect_word(REG_FRAME_COUNT, 32'd4, "FRAME_COUNT");
  endtask

  // The longest frame period, 2^24 cycles, entered by a source change in
  // mid-frame. This test simulates about 16.8 million cycles.
  task automatic test_vr6_frame_period_max();
    logic [63:0] written;

    directed_setup();
    apb_write(REG_FRAME_PERIOD, 32'h0100_0000, 1);
    apb_write(REG_FRAME_PERIOD, 32'h00FF_FFFF, 0);
    expect_word(REG_FRAME_PERIOD, 32'h00FF_FFFF, "FRAME_PERIOD");
    run_frame();

    // The frame completes and the timer starts in the cycle after the write
    sync_and_write('{1}, 4, REG_CTRL, 32'h1);
    written = apb_driver.last_cycle;
    wait_cycles(FRAME_CYCLES);
    expect_word(REG_FRAME_COUNT, 32'd2, "FRAME_COUNT");

    // First timer tick 2^24 cycles after the write
    max_cycles = cycle + (64'd1 << 24) + 100_000;
    @(negedge clk);
    wait_cycles(int'(written + (64'd1 << 24) - 40 - cycle));
    expect_word(REG_FRAME_COUNT, 32'd2, "FRAME_COUNT before the timer tick");
    expect_field(REG_STATUS, 32'h1, 32'h0, "STATUS.BUSY before the timer tick");
    wait_cycles(60);
    expect_word(REG_FRAME_COUNT, 32'd3, "FRAME_COUNT after the timer tick");
    check(port_done_cycle == written + (64'd1 << 24) + FRAME_CYCLES, $sformatf(
          "timer frame done in cycle %0d, CTRL written in cycle %0d", port_done_cycle, written));
  endtask

  // ==========================================================================
  // Drift estimate reads across a change
  // ==========================================================================
  function automatic logic [31:0] drift_word(longint estimate, logic [11:0] offset);
    logic [63:0] bits;
    bits = 64'(estimate);
    return (offset == REG_DRIFT_HI) ? {{23{bits[DRIFT_W-1]}}, bits[DRIFT_W-1:32]} : bits[31:0];
  endfunction

  // Frame sync in cycle T and reads with no idle cycle between them, the
  // first access phase in T + first_access and the others two cycles apart
  task automatic sync_and_reads(logic [11:0] addr[$], int unsigned first_access,
                                output logic [63:0] tick, output logic [31:0] data[$]);
    @(negedge clk);
    tick = cycle + 2;
    data.delete();
    fork
      sync_offsets('{1});
      begin
        repeat (first_access + 1) @(posedge clk);
        foreach (addr[i]) begin
          apb.psel    <= 1'b1;
          apb.penable <= 1'b0;
          apb.pwrite  <= 1'b0;
          apb.paddr   <= addr[i];
          apb.pstrb   <= 4'h0;
          @(posedge clk);
          apb.penable <= 1'b1;
          @(negedge clk);
          data.push_back(apb.prdata);
          check(cycle == tick + first_access + 2 * i, $sformatf(
                "read %0d in cycle %0d after a tick in cycle %0d", i, cycle, tick));
          @(posedge clk);
        end
        apb.psel    <= 1'b0;
        apb.penable <= 1'b0;
      end
    join
  endtask

  // The two words of channel 0 of a group are read in the cycles either side
  // of the group's commit, so the first read returns the old estimate and the
  // second the new one. Reads between frame done and the next tick agree.
  task automatic test_drift_read_straddle();
    group_cfg_t         cfg;
    int unsigned        tested  [$];
    longint             estimate[GROUPS_MAX];
    logic        [11:0] order   [2][$];
    logic        [11:0] addr    [$];
    logic        [31:0] data    [$];
    logic        [63:0] tick;
    logic        [31:0] count_before;

    directed_setup();
    cfg             = GROUP_RESET;
    cfg.drift_shift = 0;
    for (int g = 0; g < GROUPS; g++) set_group(g, cfg);
    tested   = '{0, GROUPS - 1};
    order[0] = '{REG_DRIFT_LO, REG_DRIFT_HI};
    order[1] = '{REG_DRIFT_HI, REG_DRIFT_LO};

    // DRIFT_SHIFT 0 sets E to dev << 16 in one frame
    foreach (tested[i]) set_value(3 * tested[i], 1000 * (tested[i] + 1) + 10);
    run_frame();
    foreach (tested[i]) begin
      estimate[tested[i]] = longint'(10) <<< DRIFT_FRAC_W;
      expect_drift(3 * tested[i], estimate[tested[i]]);
    end

    // Reads one cycle before and one cycle after the commit, in both orders
    foreach (tested[i]) begin
      for (int k = 0; k < 2; k++) begin
        int unsigned g;
        int          deviation;
        longint      previous;
        g           = tested[i];
        previous    = estimate[g];
        deviation   = (previous > 0) ? -10 : 10;
        estimate[g] = longint'(deviation) <<< DRIFT_FRAC_W;
        set_value(3 * g, 1000 * (g + 1) + deviation);
        addr.delete();
        foreach (order[k][j]) addr.push_back(chan_reg(3 * g, order[k][j]));
        sync_and_reads(addr, g + COMMIT_DELAY - 1, tick, data);
        check(data[0] === drift_word(previous, order[k][0]), $sformatf(
              "group %0d: 0x%08x read before the commit, expected the old word 0x%08x", g,
              data[0], drift_word(previous, order[k][0])));
        check(data[1] === drift_word(estimate[g], order[k][1]), $sformatf(
              "group %0d: 0x%08x read after the commit, expected the new word 0x%08x", g,
              data[1], drift_word(estimate[g], order[k][1])));
        wait_idle();
        expect_drift(3 * g, estimate[g]);
      end
    end

    // A pending clear zeroes both words in T + 1
    clear_channels(32'h1);
    set_value(0, 1000 + 10);
    addr = '{chan_reg(0, REG_DRIFT_LO), chan_reg(0, REG_DRIFT_HI)};
    sync_and_reads(addr, 0, tick, data);
    check(data[0] === drift_word(estimate[0], REG_DRIFT_LO), $sformatf(
          "DRIFT_LO 0x%08x in the tick cycle, expected the old word", data[0]));
    check(data[1] === 32'h0, $sformatf("DRIFT_HI 0x%08x after the clear, expected zero", data[1]));
    wait_idle();
    estimate[0] = longint'(10) <<< DRIFT_FRAC_W;
    expect_drift(0, estimate[0]);

    // FRAME_COUNT alone misses a commit before frame done, STATUS.BUSY does not
    set_value(0, 1000 - 10);
    addr = '{REG_FRAME_COUNT, chan_reg(0, REG_DRIFT_LO), chan_reg(0, REG_DRIFT_HI), REG_STATUS,
             REG_FRAME_COUNT};
    read_word(REG_FRAME_COUNT, count_before);
    sync_and_reads(addr, COMMIT_DELAY - 3, tick, data);
    check(data[0] === count_before, "FRAME_COUNT changed before the frame");
    check(data[1] === drift_word(estimate[0], REG_DRIFT_LO), "DRIFT_LO is not the old word");
    estimate[0] = -(longint'(10) <<< DRIFT_FRAC_W);
    check(data[2] === drift_word(estimate[0], REG_DRIFT_HI), "DRIFT_HI is not the new word");
    check(data[3][STATUS_BUSY] === 1'b1, "STATUS.BUSY low during the frame");
    check(data[4] === count_before + 32'(COMMIT_DELAY + 5 >= GROUPS + DONE_DELAY), $sformatf(
          "FRAME_COUNT 0x%08x after the reads", data[4]));
    wait_idle();
    expect_drift(0, estimate[0]);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `BYA_VOTER_TEST("directed_smoke",                  test_directed_smoke())
  `BYA_VOTER_TEST("vote_three",                      test_vote_three())
  `BYA_VOTER_TEST("vote_two",                        test_vote_two())
  `BYA_VOTER_TEST("vote_one_none",                   test_vote_one_none())
  `BYA_VOTER_TEST("extreme_samples",                 test_extreme_samples())
  `BYA_VOTER_TEST("dev_limit_edges",                 test_dev_limit_edges())
  `BYA_VOTER_TEST("drift_shift_limits",              test_drift_shift_limits())
  `BYA_VOTER_TEST("timeout_edges",                   test_timeout_edges())
  `BYA_VOTER_TEST("range_edges",                     test_range_edges())
  `BYA_VOTER_TEST("sample_tick_edges",               test_sample_tick_edges())
  `BYA_VOTER_TEST("clear_unlatched",                 test_clear_unlatched())
  `BYA_VOTER_TEST("period_below_count",              test_period_below_count())
  `BYA_VOTER_TEST("persist_limits",                  test_persist_limits())
  `BYA_VOTER_TEST("latch_both_causes",               test_latch_both_causes())
  `BYA_VOTER_TEST("latch_two_channels",              test_latch_two_channels())
  `BYA_VOTER_TEST("clear_readmission",               test_clear_readmission())
  `BYA_VOTER_TEST("clear_in_tick_cycle",             test_clear_in_tick_cycle())
  `BYA_VOTER_TEST("clear_and_latch_one_frame",       test_clear_and_latch_one_frame())
  `BYA_VOTER_TEST("config_mid_frame",                test_config_mid_frame())
  `BYA_VOTER_TEST("tick_internal",                   test_tick_internal())
  `BYA_VOTER_TEST("tick_switch",                     test_tick_switch())
  `BYA_VOTER_TEST("overrun",                         test_overrun())
  `BYA_VOTER_TEST("groups_disabled",                 test_groups_disabled())
  `BYA_VOTER_TEST("group_enable_running",            test_group_enable_running())
  `BYA_VOTER_TEST("disable_mid_frame",               test_disable_mid_frame())
  `BYA_VOTER_TEST("reset_alone",                     test_reset_alone())
  `BYA_VOTER_TEST("reset_mid_frame",                 test_reset_mid_frame())
  `BYA_VOTER_TEST("reset_first_cycle",               test_reset_first_cycle())
  `BYA_VOTER_TEST("reset_apb_ready",                 test_reset_apb_ready())
  `BYA_VOTER_TEST("apb_errors",                      test_apb_errors())
  `BYA_VOTER_TEST("w1c_same_cycle",                  test_w1c_same_cycle())
  `BYA_VOTER_TEST("fault_clear_and_latch",           test_fault_clear_and_latch())
  `BYA_VOTER_TEST("irq_output",                      test_irq_output())
  `BYA_VOTER_TEST("vr1_disabled_group_bubble",       test_vr1_disabled_group_bubble())
  `BYA_VOTER_TEST("vr2_drift_full_precision",        test_vr2_drift_full_precision())
  `BYA_VOTER_TEST("vr3_two_channel_exact_deviation", test_vr3_two_channel_exact_deviation())
  `BYA_VOTER_TEST("vr4_sync_in_done_cycle",          test_vr4_sync_in_done_cycle())
  `BYA_VOTER_TEST("vr5_drift_wide_difference",       test_vr5_drift_wide_difference())
  `BYA_VOTER_TEST("vr6_record_age_ctrl",             test_vr6_record_age_ctrl())
  `BYA_VOTER_TEST("vr6_frame_period_max",            test_vr6_frame_period_max())
  `BYA_VOTER_TEST("drift_read_straddle",             test_drift_read_straddle())
