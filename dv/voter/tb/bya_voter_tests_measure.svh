// ============================================================================
// bya_voter_tests_measure.svh : latency and frame period measurements
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic longint closest_done_spacing();
    longint spacing;
    spacing = -1;
    for (int i = 1; i < port_done_cycles.size(); i++) begin
      longint gap;
      gap = longint'(port_done_cycles[i] - port_done_cycles[i-1]);
      if (spacing < 0 || gap < spacing) spacing = gap;
    end
    return spacing;
  endfunction

  function automatic bit all_done_spacings(longint expected);
    for (int i = 1; i < port_done_cycles.size(); i++) begin
      if (longint'(port_done_cycles[i] - port_done_cycles[i-1]) != expected) return 1'b0;
    end
    return port_done_cycles.size() > 1;
  endfunction

  // ==========================================================================
  // Latency from the tick to frame done
  // ==========================================================================
  task automatic test_measure_latency();
    longint latency;
    longint worst;
    longint best;
    bya_voter_sensor_t sensor;

    sensor       = sensor_default();
    sensor.noise = 8;
    for (int c = 0; c < CHANNELS; c++) set_sensor(c, sensor);
    set_ctrl(1'b1, 1'b1);
    worst = 0;
    best  = -1;

    // Frame sync pulses at idle, several spacings
    for (int trial = 0; trial < 8; trial++) begin
      wait_idle();
      wait_cycles(trial);
      frame_sync_pulse();
      wait_frames(1);
      latency = longint'(port_done_cycle - port_sync_cycle);
      if (latency > worst) worst = latency;
      if (best < 0 || latency < best) best = latency;
    end
    measure("latency_external_min", best, GROUPS + DONE_DELAY);
    measure("latency_external_max", worst, GROUPS + DONE_DELAY);
    if (GROUPS == LATENCY_TARGET_GROUPS) measure_limit("latency_target", worst, LATENCY_TARGET);
  endtask

  // ==========================================================================
  // Closest spacing of accepted ticks
  // ==========================================================================
  task automatic test_measure_period();
    logic [63:0] enabled_from;
    longint      first_done;

    // Frame sync high in every cycle
    set_ctrl(1'b1, 1'b1);
    port_done_cycles.delete();
    set_sync_generator(1);
    wait_frames(10);
    set_sync_generator(0);
    measure("period_external_min", closest_done_spacing(), GROUPS + DONE_DELAY + 1);
    check(all_done_spacings(GROUPS + DONE_DELAY + 1), "external frame spacing not constant");
    wait_idle();

    // Internal timer at its shortest period
    set_ctrl(1'b0, 1'b0);
    set_frame_period(PERIOD_REG_MIN);
    wait_cycles(GROUPS + DONE_DELAY + 2);
    port_done_cycles.delete();
    set_ctrl(1'b1, 1'b0);
    enabled_from = apb_driver.last_cycle + 1;
    wait_frames(10);
    first_done = longint'(port_done_cycles[0] - enabled_from);
    measure("period_internal_31", closest_done_spacing(), PERIOD_REG_MIN + 1);
    check(all_done_spacings(PERIOD_REG_MIN + 1), "internal frame spacing not constant");
    measure("latency_internal_first", first_done, PERIOD_REG_MIN + GROUPS + DONE_DELAY);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `BYA_VOTER_TEST("measure_latency", test_measure_latency())
  `BYA_VOTER_TEST("measure_period",  test_measure_period())
