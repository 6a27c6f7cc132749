// ============================================================================
// bya_voter_tests_random.svh : random tests of the sensor voter
// ============================================================================

  // ==========================================================================
  // Profiles
  // ==========================================================================
  // Rates are per 1024 draws.
  typedef struct {
    int unsigned cycles;
    int unsigned fault_rate;
    int unsigned drift_rate;
    int unsigned slow_rate;
    int unsigned apb_gap;
    int unsigned write_rate;
    int unsigned illegal_rate;
    int unsigned ctrl_rate;
    int unsigned reset_rate;
    int unsigned dump_every;
    int unsigned record_rate;
    int unsigned burst_rate;
    bit          external;
    bit          switch_source;
  } random_profile_t;

  function automatic random_profile_t profile_default();
    random_profile_t p;
    p.cycles        = 20_000;
    p.fault_rate    = 300;
    p.drift_rate    = 150;
    p.slow_rate     = 100;
    p.apb_gap       = 8;
    p.write_rate    = 350;
    p.illegal_rate  = 60;
    p.ctrl_rate     = 10;
    p.reset_rate    = 0;
    p.dump_every    = 6_000;
    p.record_rate   = 0;
    p.burst_rate    = 60;
    p.external      = 1'b1;
    p.switch_source = 1'b0;
    return p;
  endfunction

  random_profile_t profile;

  // ==========================================================================
  // Random configuration
  // ==========================================================================
  function automatic int unsigned pick_limit();
    case (rng.below(8))
      0:       return 0;
      1:       return 1 + rng.below(4);
      2:       return 8 + rng.below(24);
      3:       return 64;
      4:       return 100 + rng.below(400);
      5:       return rng.below(1 << 24);
      default: return 16 + rng.below(100);
    endcase
  endfunction

  function automatic group_cfg_t random_gcfg(int truth);
    group_cfg_t cfg;
    int              span;
    cfg             = GROUP_RESET;
    cfg.persist     = PERSIST_W'(1 + rng.below(15));
    cfg.drift_shift = SHIFT_W'(rng.chance(800) ? rng.below(7) : rng.below(16));
    cfg.single_ok   = rng.chance(512);
    cfg.dev_limit   = LIMIT_W'(pick_limit());
    case (rng.below(5))
      0:       cfg.timeout = AGE_W'(rng.below(4));
      1:       cfg.timeout = AGE_W'(65_535);
      default: cfg.timeout = AGE_W'(5 + rng.below(200));
    endcase
    span = 1 + int'(rng.below(3000));
    case (rng.below(6))
      0: begin
        cfg.range_min = SAMPLE_W'(clamp_sample(longint'(truth) - span));
        cfg.range_max = SAMPLE_W'(clamp_sample(longint'(truth) + span));
      end
      1: begin
        cfg.range_min = SAMPLE_W'(clamp_sample(longint'(truth) + span));
        cfg.range_max = SAMPLE_W'(clamp_sample(longint'(truth) - span));
      end
      2: begin
        cfg.range_min = SAMPLE_W'(rng.range(SAMPLE_MIN, SAMPLE_MAX));
        cfg.range_max = SAMPLE_W'(rng.range(SAMPLE_MIN, SAMPLE_MAX));
      end
      default: ;
    endcase
    cfg.drift_warn  = LIMIT_W'(rng.chance(900) ? rng.below(80) : rng.below(1 << 24));
    cfg.drift_limit = LIMIT_W'(rng.chance(900) ? 8 + rng.below(300) : rng.below(1 << 24));
    return cfg;
  endfunction

  function automatic int random_truth();
    case (rng.below(6))
      0:       return SAMPLE_MAX - int'(rng.below(200));
      1:       return SAMPLE_MIN + int'(rng.below(200));
      2:       return rng.range(SAMPLE_MIN, SAMPLE_MAX);
      default: return rng.range(-100_000, 100_000);
    endcase
  endfunction

  function automatic bya_voter_sensor_t random_sensor(int unsigned dev_limit);
    bya_voter_sensor_t s;
    int unsigned       noise_cap;
    s         = sensor_default();
    noise_cap = (dev_limit > 2000) ? 2000 : dev_limit;
    s.period  = rng.chance(800) ? 1 : 1 + int'(rng.below(6));
    s.phase   = int'(rng.below(8));
    s.noise   = int'(rng.below(noise_cap / 2 + 2));
    if (rng.chance(profile.drift_rate)) begin
      s.slope = int'(100 + rng.below(4000));
      if (rng.chance(512)) s.slope = -s.slope;
    end
    if (rng.chance(profile.slow_rate)) s.period = rng.chance(100) ? 0 : int'(100 + rng.below(5000));
    if (rng.chance(profile.fault_rate)) begin
      case (rng.below(7))
        0: s.offset = rng.range(-int'(3 * dev_limit + 10), int'(3 * dev_limit + 10));
        1: s.noise = int'(rng.below(4 * noise_cap + 8));
        2: begin
          s.stuck       = 1'b1;
          s.stuck_value = rng.chance(512) ? rng.range(SAMPLE_MIN, SAMPLE_MAX) : rng.range(-50, 50);
        end
        3: s.dropout_rate = int'(rng.below(1025));
        4: s.error_rate = int'(rng.below(1025));
        5: begin
          s.stuck       = 1'b1;
          s.stuck_value = rng.chance(512) ? SAMPLE_MAX : SAMPLE_MIN;
        end
        default: s.offset = rng.range(-1_000_000, 1_000_000);
      endcase
    end
    return s;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================
  int          group_truth [GROUPS_MAX];
  int unsigned group_limit [GROUPS_MAX];

  task automatic random_sensors();
    for (int g = 0; g < GROUPS; g++) begin
      group_truth[g] = random_truth();
      set_truth(g, group_truth[g], rng.chance(300) ? rng.range(-3000, 3000) : 0);
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        set_sensor(g * GROUP_CHANNELS + c, random_sensor(group_limit[g]));
      end
    end
  endtask

  task automatic random_time_base();
    bit external;
    external = profile.switch_source ? rng.chance(512) : profile.external;
    set_prescale(rng.chance(900) ? rng.below(40) : rng.below(1 << 16));
    set_frame_period(31 + rng.below(rng.chance(800) ? 60 : 400));
    if (external) begin
      set_sync_generator(rng.chance(200) ? 1 : GROUPS + DONE_DELAY + rng.below(60), rng.below(20),
                         rng.below(40));
    end else if (rng.chance(512)) begin
      set_sync_generator(0, 0, rng.below(20));
    end
    set_ctrl(1'b1, external);
  endtask

  task automatic random_setup();
    logic [31:0] chan_enable;
    logic [31:0] group_enable;

    for (int g = 0; g < GROUPS; g++) begin
      group_cfg_t cfg;
      group_truth[g] = random_truth();
      cfg            = random_gcfg(group_truth[g]);
      group_limit[g] = cfg.dev_limit;
      set_group(g, cfg);
    end
    chan_enable  = model.channel_mask();
    group_enable = model.group_mask();
    for (int c = 0; c < CHANNELS; c++) if (rng.chance(60)) chan_enable[c] = 1'b0;
    for (int g = 0; g < GROUPS; g++) if (rng.chance(60)) group_enable[g] = 1'b0;
    set_enables(chan_enable, group_enable);
    apb_write(REG_IRQ_ENABLE, rng.below(32));
    random_sensors();
    random_time_base();
  endtask

  // ==========================================================================
  // APB traffic
  // ==========================================================================
  function automatic logic [11:0] random_mapped_address();
    case (rng.below(5))
      0:       return 12'(4 * rng.below(17));
      1:       return group_reg(rng.below(GROUPS), 12'(4 * rng.below(7)));
      2:       return result_reg(rng.below(GROUPS), 12'(4 * rng.below(2)));
      default: return chan_reg(rng.below(CHANNELS), 12'(4 * rng.below(4)));
    endcase
  endfunction

  function automatic logic [11:0] random_address();
    if (rng.chance(40)) return 12'(rng.below(4096));
    return random_mapped_address();
  endfunction

  function automatic logic [31:0] random_group_value(logic [11:0] offset, int unsigned group);
    if (rng.chance(profile.illegal_rate)) return rng.next();
    case (offset)
      REG_GROUP_CFG:   return 32'(1 + rng.below(15)) | 32'(rng.below(16) << 4) | 32'(rng.below(2) << 8);
      REG_DEV_LIMIT:   return 32'(pick_limit());
      REG_TIMEOUT:     return 32'(rng.chance(800) ? rng.below(300) : rng.below(1 << 16));
      REG_RANGE_MIN:   return 32'(clamp_sample(longint'(group_truth[group]) - rng.below(5000)));
      REG_RANGE_MAX:   return 32'(clamp_sample(longint'(group_truth[group]) + rng.below(5000)));
      REG_DRIFT_WARN:  return 32'(rng.below(100));
      default:         return 32'(8 + rng.below(400));
    endcase
  endfunction

  task automatic random_access();
    logic [31:0] data;
    int unsigned roll;
    int unsigned group;
    logic [11:0] offset;
    roll = rng.below(1024);

    // Fault record and channel clears in quick turns
    if (rng.chance(profile.record_rate)) begin
      if (rng.chance(512)) apb_write(REG_FAULT_RECORD, FAULT_CLEAR);
      else apb_write(REG_CHAN_CLEAR, model.latched_word());
      return;
    end

    // Back-to-back transfers
    if (rng.chance(profile.burst_rate)) begin
      logic [11:0] addr   [$];
      logic        write  [$];
      logic [31:0] value  [$];
      logic [ 3:0] strobe [$];
      repeat (2 + rng.below(4)) begin
        bit is_write;
        is_write = rng.chance(300);
        if (is_write && rng.chance(600)) begin
          addr.push_back(rng.chance(512) ? REG_IRQ_STATUS : chan_reg(rng.below(CHANNELS),
                                                                     REG_CHAN_STATUS));
          value.push_back(32'(rng.below(128)));
        end else begin
          addr.push_back(random_address());
          value.push_back(rng.next());
        end
        write.push_back(is_write);
        strobe.push_back(is_write && rng.chance(900) ? 4'hF : 4'(rng.below(16)));
      end
      apb_back_to_back(addr, write, value, strobe);
      return;
    end

    // Reads everywhere
    if (roll >= profile.write_rate) begin
      apb_read(random_address(), data);
      return;
    end

    roll = rng.below(100);
    if (roll < 15) begin
      apb_write(REG_IRQ_STATUS, rng.chance(profile.illegal_rate) ? rng.next() : 32'(rng.below(32)));
    end else if (roll < 27) begin
      apb_write(chan_reg(rng.below(CHANNELS), REG_CHAN_STATUS),
                rng.chance(profile.illegal_rate) ? rng.next() : 32'(rng.below(128)));
    end else if (roll < 35) begin
      apb_write(REG_FAULT_RECORD, rng.chance(profile.illegal_rate) ? rng.next() : FAULT_CLEAR);
    end else if (roll < 47) begin
      data = model.latched_word();
      if (rng.chance(300)) data = rng.next() & model.channel_mask();
      if (rng.chance(profile.illegal_rate)) data = rng.next();
      apb_write(REG_CHAN_CLEAR, data);
    end else if (roll < 67) begin
      group  = rng.below(GROUPS);
      offset = 12'(4 * rng.below(7));
      apb_write(group_reg(group, offset), random_group_value(offset, group));
    end else if (roll < 73) begin
      data = model.channel_mask();
      if (rng.chance(300)) data &= rng.next();
      if (rng.chance(profile.illegal_rate)) data = rng.next();
      apb_write(REG_CHAN_ENABLE, data);
    end else if (roll < 77) begin
      data = model.group_mask();
      if (rng.chance(300)) data &= rng.next();
      if (rng.chance(profile.illegal_rate)) data = rng.next();
      apb_write(REG_GROUP_ENABLE, data);
    end else if (roll < 81) begin
      apb_write(REG_IRQ_ENABLE, rng.chance(profile.illegal_rate) ? rng.next() : 32'(rng.below(32)));
    end else if (roll < 85) begin
      apb_write(REG_FRAME_PERIOD, rng.chance(profile.illegal_rate) ? rng.below(40) :
                31 + rng.below(100));
    end else if (roll < 88) begin
      apb_write(REG_PRESCALE, rng.chance(profile.illegal_rate) ? rng.next() : rng.below(50));
    end else if (roll < 92) begin
      apb_write_strobe(random_mapped_address(), rng.next(), 4'(rng.below(15)));
    end else if (roll < 95) begin
      apb_write(random_address(), rng.next());
    end else begin
      apb_write(random_mapped_address(), rng.next());
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task automatic random_run();
    longint unsigned end_cycle;
    longint unsigned next_dump;

    max_cycles = cycle + profile.cycles + 20_000;
    end_cycle  = cycle + profile.cycles;
    next_dump  = cycle + profile.dump_every;
    random_setup();

    while (cycle < end_cycle) begin
      wait_cycles(rng.below(profile.apb_gap + 1));
      random_access();

      // Sensor changes
      if (rng.chance(20)) begin
        int unsigned channel;
        channel = rng.below(CHANNELS);
        set_sensor(channel, random_sensor(group_limit[channel / GROUP_CHANNELS]));
        if (rng.chance(512)) sensors.restart_ramp(channel);
      end
      if (rng.chance(5)) begin
        int unsigned group;
        group = rng.below(GROUPS);
        set_truth(group, rng.chance(512) ? random_truth() : group_truth[group], rng.range(-2000, 2000));
      end

      // Block control
      if (rng.chance(profile.ctrl_rate)) begin
        if (rng.chance(200)) set_ctrl(1'b0, rng.chance(512));
        else random_time_base();
      end

      // Reset, often in a frame
      if (rng.chance(profile.reset_rate)) begin
        for (int wait_count = 0; wait_count < 200 && !model.busy(); wait_count++) @(posedge clk);
        wait_cycles(rng.below(GROUPS + DONE_DELAY));
        if (rng.chance(512)) apply_reset(1 + rng.below(3));
        else apply_reset_access(2 + rng.below(2), random_address(), rng.chance(512), rng.next());
        random_setup();
      end

      if (cycle >= next_dump) begin
        dump_compare();
        next_dump = cycle + profile.dump_every;
      end
    end
    set_sync_generator(0);
    wait_idle();
    dump_compare();
  endtask

  // ==========================================================================
  // Profiles by test name
  // ==========================================================================
  function automatic bit random_profile(string name);
    profile = profile_default();
    case (name)
      "random_vote": ;
      "random_drift": begin
        profile.drift_rate = 700;
        profile.fault_rate = 100;
      end
      "random_stale": begin
        profile.slow_rate  = 500;
        profile.fault_rate = 200;
      end
      "random_apb": begin
        profile.apb_gap       = 2;
        profile.write_rate    = 600;
        profile.illegal_rate  = 200;
        profile.ctrl_rate     = 40;
        profile.switch_source = 1'b1;
      end
      "random_internal": begin
        profile.external = 1'b0;
      end
      "random_sources": begin
        profile.switch_source = 1'b1;
        profile.ctrl_rate     = 60;
      end
      "random_reset": begin
        profile.reset_rate    = 8;
        profile.switch_source = 1'b1;
      end
      "random_faults": begin
        profile.fault_rate  = 700;
        profile.record_rate = 250;
      end
      "random_long": begin
        profile.cycles        = 80_000;
        profile.switch_source = 1'b1;
        profile.reset_rate    = 1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  `BYA_VOTER_TEST_IF(random_profile(test_name), random_run())
