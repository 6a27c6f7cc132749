// ============================================================================
// bya_voter_tests_cover.svh : tests for the voter's cover points
// ============================================================================

  // ==========================================================================
  // Usable counts and fail causes in every group
  // ==========================================================================
  // Channels are made unusable by CHAN_ENABLE, which does not count towards
  // persistence, so no channel latches out and the counts stay as set.
  // Frame f gives group g (g + f) mod 4 usable channels, without and then
  // with SINGLE_OK. The scoreboard checks every frame against the model.
  task automatic test_cover_usable_counts();
    bya_voter_sensor_t sensor;
    group_cfg_t   cfg;
    logic [31:0]       chan_enable;
    int unsigned       usable;

    sensor = sensor_default();
    for (int g = 0; g < GROUPS; g++) set_truth(g, 1000 * (g + 1));
    for (int c = 0; c < CHANNELS; c++) set_sensor(c, sensor);
    cfg         = GROUP_RESET;
    cfg.persist = 15;
    for (int g = 0; g < GROUPS; g++) set_group(g, cfg);
    set_ctrl(1'b1, 1'b1);

    for (int pass = 0; pass < 2; pass++) begin
      cfg.single_ok = pass[0];
      for (int g = 0; g < GROUPS; g++) set_group(g, cfg);
      for (int f = 0; f <= GROUP_CHANNELS; f++) begin
        chan_enable = '0;
        for (int g = 0; g < GROUPS; g++) begin
          usable = (g + f) % (GROUP_CHANNELS + 1);
          for (int c = 0; c < usable; c++) chan_enable[GROUP_CHANNELS*g+c] = 1'b1;
        end
        apb_write(REG_CHAN_ENABLE, chan_enable, 0);
        frame_sync_pulse();
        wait_frames(1);
      end
    end

    // Two usable channels apart by more than DEV_LIMIT
    apb_write(REG_CHAN_ENABLE, 32'((64'd1 << CHANNELS) - 1) & ~32'h4, 0);
    cfg.single_ok = 1'b0;
    set_group(0, cfg);
    sensor.offset = 5000;
    set_sensor(0, sensor);
    frame_sync_pulse();
    wait_frames(1);
    dump_compare();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `BYA_VOTER_TEST("cover_usable_counts", test_cover_usable_counts())
