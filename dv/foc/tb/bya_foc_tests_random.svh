// ============================================================================
// bya_foc_tests_random.svh : random tests on fixed seeds
// ============================================================================

  // ==========================================================================
  // Profiles
  // ==========================================================================
  // Rates are per 1024 actions.
  typedef struct {
    int unsigned cycles;
    int unsigned reconfig_rate;
    int unsigned reference_rate;
    int unsigned config_rate;
    int unsigned trip_rate;
    int unsigned apb_rate;
    int unsigned reset_rate;
    int unsigned gap_max;
    bit          motor_random;
    bit          adc_errors;
  } random_profile_t;

  function automatic random_profile_t profile_default();
    random_profile_t profile;
    profile.cycles         = 40_000;
    profile.reconfig_rate  = 0;
    profile.reference_rate = 200;
    profile.config_rate    = 60;
    profile.trip_rate      = 0;
    profile.apb_rate       = 60;
    profile.reset_rate     = 0;
    profile.gap_max        = 600;
    profile.motor_random   = 1'b0;
    profile.adc_errors     = 1'b0;
    return profile;
  endfunction

  random_profile_t profile;
  int              random_period;

  // ==========================================================================
  // Set-up
  // ==========================================================================
  task automatic random_motors();
    @(negedge clk);
    for (int a = 0; a < AXES; a++) begin
      motor[a].resistance   = rng.between(0.25, 1.0);
      motor[a].inductance_d = rng.between(1200.0, 6000.0);
      motor[a].inductance_q = motor[a].inductance_d * rng.between(1.0, 1.8);
      motor[a].flux         = rng.between(0.0, 2500.0);
      motor[a].pole_pairs   = rng.range(1, 12);
      motor[a].set_electrical_speed(rng.between(-3.0, 3.0), rng.chance(512) ? 1.0e-6 : 0.0);
      motor[a].speed_target = rng.between(-3.0, 3.0) * 6.283185307179586 / 65536.0 /
          motor[a].pole_pairs;
    end
  endtask

  task automatic random_adc_setup();
    @(negedge clk);
    adc.delay_min = rng.range(0, 8);
    adc.delay_max = adc.delay_min + rng.range(0, 40);
    adc.gap_max   = rng.range(0, 3);
    adc.noise     = rng.range(0, 24);
    if (profile.adc_errors) begin
      adc.error_rate        = rng.range(0, 60);
      adc.retry             = rng.chance(800);
      adc.drop_rate         = rng.range(0, 12);
      adc.stray_rate        = rng.range(0, 6);
      adc.stray_any_channel = rng.chance(512);
      for (int c = 0; c < CHANNELS; c++) begin
        adc.gain_error[c]   = rng.between(0.96, 1.04);
        adc.offset_error[c] = rng.range(-300, 300);
      end
      for (int a = 0; a < AXES; a++) begin
        encoder[a].error_rate = rng.range(0, 20);
        encoder[a].noise      = rng.range(0, 30);
      end
    end
  endtask

  // Calibration that undoes the ADC's own errors
  task automatic write_calibration();
    for (int c = 0; c < CHANNELS; c++) begin
      apb_write(cal_reg(c), cal_word(adc.offset_error[c], int'(16384.0 / adc.gain_error[c])), 0);
    end
  endtask

  function automatic axis_cfg_t random_axis_cfg(int axis);
    axis_cfg_t cfg;
    cfg              = gains_for(axis, random_period);
    cfg.id_ref       = rng.range(-2000, 2000);
    cfg.iq_ref       = rng.range(-5000, 5000);
    cfg.ff_d         = rng.chance(256) ? rng.range(-500, 500) : 0;
    cfg.ff_q         = rng.chance(256) ? rng.range(-500, 500) : 0;
    cfg.ilimit       = rng.chance(200) ? rng.range(0, 8000) : 32767;
    cfg.vmax         = rng.chance(200) ? rng.range(2000, 18918) : 18918;
    cfg.oc_limit     = rng.chance(100) ? rng.range(3000, 12000) : 32767;
    cfg.advance      = rng.range(0, 512);
    cfg.angle_offset = (-encoder[axis].offset) & 16'hFFFF;
    return cfg;
  endfunction

  task automatic random_block_setup();
    int dead_time;
    int trigger_count;
    int window;
    random_period = rng.chance(700) ? rng.range(256, 640) : rng.range(641, 1024);
    dead_time     = rng.chance(100) ? 0 : rng.range(1, 60);
    trigger_count = rng.chance(300) ? random_period : rng.range(0, random_period);
    window        = rng.range(160, 2 * random_period - 128);
    set_timebase(random_period, dead_time, trigger_count, window);
    apb_write(TB_REG_BAD_LIMIT, 32'(rng.range(2, 15)), 0);
    apb_write(TB_REG_SUM_LIMIT, 32'(rng.range(1500, 131071)), 0);
    if (rng.chance(300)) begin
      int duty_min;
      duty_min = rng.range(0, 4000);
      set_duty(duty_min, 32768 - rng.range(0, 4000));
    end
    apb_write(TB_REG_IRQ_ENABLE, 32'(rng.below(32)), 0);
  endtask

  task automatic random_start();
    @(negedge clk);
    for (int a = 0; a < AXES; a++) begin
      plant_on[a]     = 1'b1;
      angle_manual[a] = 1'b0;
      encoder[a].offset = rng.chance(512) ? rng.below(65536) : 0;
      motor[a].set_electrical_speed(rng.between(-1.5, 1.5));
    end
    adc_on = 1'b1;
    refresh_currents();
    if (profile.motor_random) random_motors();
    random_adc_setup();
    random_block_setup();
    write_calibration();
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, random_axis_cfg(a));
    enable_axes(all_axes());
  endtask

  // ==========================================================================
  // Actions
  // ==========================================================================
  function automatic logic [11:0] random_address();
    case (rng.below(8))
      0:       return 12'(4 * rng.below(16));
      1:       return cal_reg(rng.below(CHANNELS));
      2, 3, 4: return axis_reg(rng.below(AXES), 12'(4 * rng.below(17)));
      5:       return 12'(rng.below(4096));
      6:       return axis_reg(rng.below(4), 12'(4 * rng.below(32)));
      default: return 12'(4 * rng.below(1024));
    endcase
  endfunction

  function automatic logic [31:0] random_word();
    case (rng.below(6))
      0:       return rng.next();
      1:       return 32'(rng.below(32));
      2:       return {16'(rng.below(65536)), 16'(rng.below(65536))};
      3:       return 32'h8000_0000;
      4:       return 32'(rng.below(1024));
      default: return {1'b0, 15'(rng.below(32768)), 1'b0, 15'(rng.below(32768))};
    endcase
  endfunction

  task automatic random_apb_traffic();
    logic [31:0] data;
    case (rng.below(6))
      0, 1: apb_read(random_address(), data);
      2: begin
        logic [11:0] addr;
        addr = random_address();
        // keep the time base and the enables mostly as they are
        if (addr != TB_REG_PERIOD && addr[6:0] != TB_REG_CTRL) begin
          apb_write(addr, random_word(), -1, rng.chance(900) ? 4'hF : 4'(rng.below(16)));
        end
      end
      3: begin
        logic [11:0] addr   [$];
        logic        write  [$];
        logic [31:0] word   [$];
        logic [ 3:0] strobe [$];
        repeat (rng.range(2, 6)) begin
          addr.push_back(rng.chance(512) ? axis_reg(rng.below(AXES), TB_REG_STATUS) :
                                           12'(4 * rng.below(16)));
          write.push_back(1'b0);
          word.push_back(32'h0);
          strobe.push_back(4'(rng.below(16)));
        end
        apb_back_to_back(addr, write, word, strobe);
      end
      4: apb_write(TB_REG_IRQ_STATUS, 32'(rng.below(32)), -1);
      default: apb_write(TB_REG_SAMPLE_STATUS, 32'(rng.below(4)), -1);
    endcase
  endtask

  task automatic random_config_change();
    int axis;
    axis = rng.below(AXES);
    case (rng.below(10))
      0: apb_write(axis_reg(axis, TB_REG_CTRL), {30'd0, rng.chance(300), 1'b1}, -1);
      1: apb_write(axis_reg(axis, TB_REG_LIMIT), limit_word(rng.range(0, 32767),
                                                             rng.range(1000, 32767)), -1);
      2: apb_write(axis_reg(axis, TB_REG_ANGLE_CFG),
                   angle_cfg_word(rng.below(65536), rng.range(0, 512)), -1);
      3: apb_write(axis_reg(axis, TB_REG_FF), pair_word(rng.range(-2000, 2000),
                                                        rng.range(-2000, 2000)), -1);
      4: apb_write(TB_REG_DUTY, {16'(rng.range(16384, 32768)), 16'(rng.range(0, 16384))}, -1);
      5: apb_write(TB_REG_SUM_LIMIT, 32'(rng.range(0, 131071)), -1);
      6: apb_write(TB_REG_BAD_LIMIT, 32'(rng.range(1, 15)), -1);
      7: apb_write(TB_REG_SAMPLE_WINDOW, 32'(rng.range(1, 2 * random_period - 100)), -1);
      8: apb_write(cal_reg(rng.below(CHANNELS)), cal_word(rng.range(-400, 400),
                                                         rng.range(15000, 18000)), -1);
      default: apb_write(axis_reg(axis, TB_REG_SHIFT), {3'd0, 5'(rng.range(0, 6)), 3'd0,
                                                        5'(rng.range(10, 15)), 3'd0,
                                                        5'(rng.range(0, 6)), 3'd0,
                                                        5'(rng.range(10, 15))}, -1);
    endcase
  endtask

  task automatic random_trip();
    int axis;
    axis = rng.below(AXES);
    case (rng.below(6))
      0: system_trip_pulse(rng.range(1, 4));
      1: apb_write(TB_REG_TRIP_CTRL, 32'(rng.below(1 << AXES)), -1);
      2: begin
        set_fault(axis, 1'b0, rng.between(0.5, 4.5));
        wait_cycles(rng.range(0, 6));
        set_fault(axis, 1'b1, rng.between(0.5, 4.5));
      end
      3: schedule_sample(cycle + 2, 3 * axis + rng.below(3), rng.chance(512) ? 32000 : -32000);
      4: apb_write(TB_REG_TRIP_CTRL, 32'(rng.below(1 << AXES) << TB_TRIP_CLEAR), -1);
      default: apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, -1);
    endcase
  endtask

  // Clears every trip and enables every axis again
  task automatic random_recover();
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), -1);
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_CTRL), 32'h1, -1);
  endtask

  task automatic random_reconfigure();
    stop_axes();
    random_block_setup();
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, random_axis_cfg(a));
    if (rng.chance(300)) random_motors();
    random_recover();
  endtask

  task automatic random_reset();
    if (rng.chance(300)) begin
      logic [31:0] data;
      logic        slverr;
      apply_reset_access(rng.range(1, 4), random_address(), rng.chance(512), random_word(), data,
                         slverr);
    end else begin
      apply_reset(rng.range(1, 4), rng.between(0.5, 9.5));
    end
    @(negedge clk);
    adc.flush();
    random_block_setup();
    write_calibration();
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, random_axis_cfg(a));
    enable_axes(all_axes());
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic random_run();
    longint end_cycle;
    max_cycles = longint'(profile.cycles) * 2 + 40_000;
    random_start();
    end_cycle = cycle + profile.cycles;
    while (cycle < end_cycle) begin
      int unsigned pick;
      wait_cycles(rng.range(1, profile.gap_max));
      pick = rng.below(1024);
      if (pick < profile.reset_rate) begin
        random_reset();
        continue;
      end
      pick = rng.below(1024);
      if (pick < profile.reconfig_rate) begin
        random_reconfigure();
        continue;
      end
      if (rng.chance(profile.reference_rate)) begin
        int axis;
        axis = rng.below(AXES);
        apb_write(axis_reg(axis, TB_REG_REF), pair_word(rng.range(-2000, 2000),
                                                        rng.range(-5000, 5000)), 0);
      end
      if (rng.chance(profile.config_rate)) random_config_change();
      if (rng.chance(profile.trip_rate)) random_trip();
      if (rng.chance(profile.apb_rate)) random_apb_traffic();
      if (rng.chance(80)) random_recover();
    end
    dump_compare();
  endtask

  task automatic test_random(string name);
    bit found;
    found   = 1'b1;
    profile = profile_default();
    case (name)
      "random_config": begin
        profile.reconfig_rate = 120;
        profile.config_rate   = 300;
      end
      "random_motor": begin
        profile.motor_random   = 1'b1;
        profile.reference_rate = 400;
      end
      "random_adc": begin
        profile.adc_errors = 1'b1;
      end
      "random_trips": begin
        profile.trip_rate = 300;
        profile.gap_max   = 400;
      end
      "random_apb": begin
        profile.apb_rate    = 1000;
        profile.config_rate = 300;
        profile.gap_max     = 60;
      end
      "random_reset": begin
        profile.reset_rate = 60;
        profile.apb_rate   = 300;
        profile.trip_rate  = 60;
      end
      default: found = 1'b0;
    endcase
    if (found) random_run();
  endtask

  initial begin
    wait (test_go);
    if (test_name.substr(0, 6) == "random_") begin
      test_found = 1'b1;
      test_random(test_name);
      test_finished = 1'b1;
    end
  end
