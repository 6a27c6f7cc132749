// ============================================================================
// bya_voter_tests_header.svh : register map lines for the C header check
// ============================================================================

  // ==========================================================================
  // Lines
  // ==========================================================================
  // Each line is a C statement that make test-voter-header compiles against
  // sw/bya_voter_regs.h.
  function automatic void header_value(string name, longint unsigned value);
    $display("HEADER_CHECK(BYA_VOTER_%s, 0x%08xu)", name, value);
  endfunction

  function automatic void header_field(string name, int unsigned lsb, int unsigned width);
    header_value({name, "_SHIFT"}, lsb);
    header_value({name, "_MASK"}, ((64'd1 << width) - 1) << lsb);
  endfunction

  function automatic void header_resets(string names[$], longint unsigned value);
    foreach (names[i]) header_value({names[i], "_RESET"}, value);
  endfunction

  // ==========================================================================
  // Map of the testbench
  // ==========================================================================
  task automatic test_header_map();
    int unsigned last_group;
    int unsigned last_channel;
    last_group   = GROUPS - 1;
    last_channel = CHANNELS - 1;

    // Block registers
    header_value("ID_OFFSET", REG_ID);
    header_value("VERSION_OFFSET", REG_VERSION);
    header_value("CONFIG_OFFSET", REG_CONFIG);
    header_value("CTRL_OFFSET", REG_CTRL);
    header_value("STATUS_OFFSET", REG_STATUS);
    header_value("FRAME_PERIOD_OFFSET", REG_FRAME_PERIOD);
    header_value("PRESCALE_OFFSET", REG_PRESCALE);
    header_value("CHAN_ENABLE_OFFSET", REG_CHAN_ENABLE);
    header_value("GROUP_ENABLE_OFFSET", REG_GROUP_ENABLE);
    header_value("CHAN_CLEAR_OFFSET", REG_CHAN_CLEAR);
    header_value("LATCHED_OFFSET", REG_LATCHED);
    header_value("FRAME_COUNT_OFFSET", REG_FRAME_COUNT);
    header_value("OVERRUN_COUNT_OFFSET", REG_OVERRUN_COUNT);
    header_value("FAULT_RECORD_OFFSET", REG_FAULT_RECORD);
    header_value("FAULT_FRAME_OFFSET", REG_FAULT_FRAME);
    header_value("IRQ_STATUS_OFFSET", REG_IRQ_STATUS);
    header_value("IRQ_ENABLE_OFFSET", REG_IRQ_ENABLE);

    // Group, result and channel registers
    header_value("GROUP_BASE", REG_GROUP_BASE);
    header_value("GROUP_STRIDE", REG_GROUP_STRIDE);
    header_value("GROUP_CFG_OFFSET", REG_GROUP_CFG);
    header_value("DEV_LIMIT_OFFSET", REG_DEV_LIMIT);
    header_value("TIMEOUT_OFFSET", REG_TIMEOUT);
    header_value("RANGE_MIN_OFFSET", REG_RANGE_MIN);
    header_value("RANGE_MAX_OFFSET", REG_RANGE_MAX);
    header_value("DRIFT_WARN_OFFSET", REG_DRIFT_WARN);
    header_value("DRIFT_LIMIT_OFFSET", REG_DRIFT_LIMIT);
    header_value("RESULT_BASE", REG_RESULT_BASE);
    header_value("RESULT_STRIDE", REG_RESULT_STRIDE);
    header_value("RESULT_VALUE_OFFSET", REG_RESULT_VALUE);
    header_value("RESULT_STATUS_OFFSET", REG_RESULT_STATUS);
    header_value("CHAN_BASE", REG_CHAN_BASE);
    header_value("CHAN_STRIDE", REG_CHAN_STRIDE);
    header_value("CHAN_STATUS_OFFSET", REG_CHAN_STATUS);
    header_value("DRIFT_LO_OFFSET", REG_DRIFT_LO);
    header_value("DRIFT_HI_OFFSET", REG_DRIFT_HI);
    header_value("CHAN_SAMPLE_OFFSET", REG_CHAN_SAMPLE);
    header_value($sformatf("GROUP_REG(%0du, BYA_VOTER_DRIFT_LIMIT_OFFSET)", last_group),
                 group_reg(last_group, REG_DRIFT_LIMIT));
    header_value($sformatf("RESULT_REG(%0du, BYA_VOTER_RESULT_STATUS_OFFSET)", last_group),
                 result_reg(last_group, REG_RESULT_STATUS));
    header_value($sformatf("CHAN_REG(%0du, BYA_VOTER_CHAN_SAMPLE_OFFSET)", last_channel),
                 chan_reg(last_channel, REG_CHAN_SAMPLE));
    header_value($sformatf("CHANNEL(%0du, 2u)", last_group), GROUP_CHANNELS * last_group + 2);

    // Fixed values
    header_value("ID_VALUE", VOTER_ID);
    header_value("VERSION_VALUE", VOTER_VERSION);
    header_value("ID_RESET", VOTER_ID);
    header_value("VERSION_RESET", VOTER_VERSION);
    header_value("GROUPS_MAX", GROUPS_MAX);
    header_value("GROUP_CHANNELS", GROUP_CHANNELS);

    // Block register fields
    header_field("CONFIG_GROUPS", CONFIG_GROUPS_LSB, 4);
    header_field("CONFIG_CHANNELS", CONFIG_CHANNELS_LSB, 5);
    header_field("CTRL_ENABLE", CTRL_ENABLE, 1);
    header_field("CTRL_TICK_SRC", CTRL_TICK_SRC, 1);
    header_field("STATUS_BUSY", STATUS_BUSY, 1);
    header_field("STATUS_FAIL", STATUS_FAIL, 1);
    header_field("FRAME_PERIOD", 0, PERIOD_W);
    header_value("FRAME_PERIOD_MIN", PERIOD_REG_MIN);
    header_value("FRAME_PERIOD_MAX", PERIOD_REG_MAX);
    header_field("PRESCALE", 0, PRESCALE_W);
    header_field("FAULT_RECORD_CHANNEL", FAULT_CHANNEL_LSB, CHANNEL_IDX_W);
    header_field("FAULT_RECORD_PERSIST", FAULT_CAUSE_PERSIST, 1);
    header_field("FAULT_RECORD_DRIFT", FAULT_CAUSE_DRIFT, 1);
    header_field("FAULT_RECORD_VALID", FAULT_VALID, 1);
    header_field("IRQ_FRAME_DONE", IRQ_FRAME_DONE, 1);
    header_field("IRQ_LATCH_OUT", IRQ_LATCH_OUT, 1);
    header_field("IRQ_DRIFT_WARN", IRQ_DRIFT_WARN, 1);
    header_field("IRQ_GROUP_FAIL", IRQ_GROUP_FAIL, 1);
    header_field("IRQ_OVERRUN", IRQ_OVERRUN, 1);
    header_value("IRQ_ALL_MASK", (64'd1 << IRQ_W) - 1);

    // Group register fields
    header_field("GROUP_CFG_PERSIST", GCFG_PERSIST_LSB, PERSIST_W);
    header_value("GROUP_CFG_PERSIST_MIN", 1);
    header_value("GROUP_CFG_PERSIST_MAX", (1 << PERSIST_W) - 1);
    header_field("GROUP_CFG_DRIFT_SHIFT", GCFG_SHIFT_LSB, SHIFT_W);
    header_field("GROUP_CFG_SINGLE_OK", GCFG_SINGLE_OK, 1);
    header_value("LIMIT_MASK", (64'd1 << LIMIT_W) - 1);
    header_value("TIMEOUT_MASK", (64'd1 << AGE_W) - 1);

    // Result and channel register fields
    header_field("RESULT_STATUS_VALID", RSTAT_VALID, 1);
    header_field("RESULT_STATUS_DEGRADED", RSTAT_DEGRADED, 1);
    header_field("RESULT_STATUS_FAIL", RSTAT_FAIL, 1);
    header_field("RESULT_STATUS_USABLE", RSTAT_USABLE_LSB, GROUP_CHANNELS);
    header_field("RESULT_STATUS_DISAGREE", RSTAT_DISAGREE_LSB, GROUP_CHANNELS);
    header_field("CHAN_STATUS_ERROR", CSTAT_ERROR, 1);
    header_field("CHAN_STATUS_STALE", CSTAT_STALE, 1);
    header_field("CHAN_STATUS_RANGE", CSTAT_RANGE, 1);
    header_field("CHAN_STATUS_DISABLED", CSTAT_DISABLED, 1);
    header_field("CHAN_STATUS_LATCHED_OUT", CSTAT_LATCHED_OUT, 1);
    header_field("CHAN_STATUS_DISAGREE", CSTAT_DISAGREE, 1);
    header_field("CHAN_STATUS_DRIFT_WARN", CSTAT_DRIFT_WARN, 1);
    header_field("CHAN_STATUS_LATCHED", CSTAT_LATCHED, 1);
    header_field("CHAN_STATUS_CAUSE_PERSIST", CSTAT_CAUSE_PERSIST, 1);
    header_field("CHAN_STATUS_CAUSE_DRIFT", CSTAT_CAUSE_DRIFT, 1);
    header_field("CHAN_STATUS_PERSIST_COUNT", CSTAT_PERSIST_LSB, PERSIST_W);
    header_value("CHAN_STATUS_STICKY_MASK", (64'd1 << CSTAT_STICKY_W) - 1);
    header_value("DRIFT_FRAC_BITS", DRIFT_FRAC_W);

    // Reset values
    header_value("FRAME_PERIOD_RESET", FRAME_PERIOD_RESET);
    header_value("PRESCALE_RESET", PRESCALE_RESET);
    header_value($sformatf("CHAN_ENABLE_RESET(%0du)", CHANNELS), (64'd1 << CHANNELS) - 1);
    header_value($sformatf("GROUP_ENABLE_RESET(%0du)", GROUPS), (64'd1 << GROUPS) - 1);
    header_value("GROUP_CFG_RESET", GROUP_CFG_RESET);
    header_value("DEV_LIMIT_RESET", DEV_LIMIT_RESET);
    header_value("TIMEOUT_RESET", TIMEOUT_RESET);
    header_value("RANGE_MIN_RESET", RANGE_MIN_RESET);
    header_value("RANGE_MAX_RESET", RANGE_MAX_RESET);
    header_value("DRIFT_WARN_RESET", DRIFT_WARN_RESET);
    header_value("DRIFT_LIMIT_RESET", DRIFT_LIMIT_RESET);
    header_resets('{"CTRL", "STATUS", "CHAN_CLEAR", "LATCHED", "FRAME_COUNT", "OVERRUN_COUNT",
                    "FAULT_RECORD", "FAULT_FRAME", "IRQ_STATUS", "IRQ_ENABLE", "RESULT_VALUE",
                    "RESULT_STATUS", "CHAN_STATUS", "DRIFT_LO", "DRIFT_HI", "CHAN_SAMPLE"}, 0);

    // The same words from the block after reset
    expect_reset_values();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `BYA_VOTER_TEST("header_map", test_header_map())
