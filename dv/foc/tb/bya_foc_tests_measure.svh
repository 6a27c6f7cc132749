// ============================================================================
// bya_foc_tests_measure.svh : latency and step time measurements
// ============================================================================

  // A set whose last sample is presented alone in cycle t is ready in t + 5
  localparam int READY_AFTER_LAST = CAPTURE_LATENCY + 1;

  localparam int LATENCY_TARGET = 100;

  // ==========================================================================
  // One axis, nothing ahead of it
  // ==========================================================================
  task automatic test_measure_latency_one_axis();
    longint trigger;
    longint last     [AXES];
    longint worst;
    longint best;

    max_cycles = 60_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    enable_axes(all_axes());
    worst = 0;
    best  = 1 << 30;
    for (int k = 0; k < 4 * AXES; k++) begin
      int     first;
      longint at;
      first = k % AXES;
      for (int a = 0; a < AXES; a++) set_angle(a, 4000 * k + 1000 * a);
      wait_trigger(trigger);

      // the measured axis first, the others well after its issue
      at          = trigger + 1 + 7 * (k / AXES);
      last[first] = send_phases(first, at, 50, -20, -30);
      at          = last[first] + 20;
      for (int a = 0; a < AXES; a++) begin
        if (a == first) continue;
        last[a] = send_phases(a, at, 50, -20, -30);
        at      = last[a] + 20;
      end
      wait_settled(trigger);
      for (int a = 0; a < AXES; a++) begin
        longint latency;
        latency = last_done_cycle[a] - (last[a] + READY_AFTER_LAST);
        if (latency > worst) worst = latency;
        if (latency < best) best = latency;
      end
    end
    $display("MEASURE latency_one_axis_min axes=%0d value=%0d", AXES, best);
    measure("latency_one_axis", worst, LATENCY_TARGET);
  endtask

  // ==========================================================================
  // Every axis at once
  // ==========================================================================
  // One sample a cycle cannot make two axes ready in one cycle, so the third
  // phases of every axis come in consecutive cycles, in both orders, and the
  // latency runs from the first ready cycle to the last step done.
  task automatic test_measure_latency_all_axes();
    longint trigger;
    longint worst;

    max_cycles = 60_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    enable_axes(all_axes());
    worst = 0;
    for (int k = 0; k < 6; k++) begin
      longint at;
      longint third;
      longint latest;
      for (int a = 0; a < AXES; a++) set_angle(a, 9000 * k + 500 * a);
      wait_trigger(trigger);
      at = trigger + 1 + 3 * k;
      for (int a = 0; a < AXES; a++) begin
        schedule_sample(at, 3 * a, 40);
        schedule_sample(at + 1, 3 * a + 1, -10);
        at += 2;
      end
      third = at;
      for (int i = 0; i < AXES; i++) begin
        int a;
        a = (k % 2 == 0) ? i : AXES - 1 - i;
        schedule_sample(at, 3 * a + 2, -30);
        at++;
      end
      wait_settled(trigger);
      latest = 0;
      for (int a = 0; a < AXES; a++) if (last_done_cycle[a] > latest) latest = last_done_cycle[a];
      if (latest - (third + READY_AFTER_LAST) > worst) worst = latest - (third + READY_AFTER_LAST);
    end
    measure("latency_all_axes", worst, LATENCY_TARGET + AXES - 1);
  endtask

  // ==========================================================================
  // Step time within one PWM period
  // ==========================================================================
  task automatic test_measure_step_time();
    longint trigger;
    longint worst;
    longint adc_worst;

    max_cycles = 80_000;

    // the ADC model, from quick to slow conversions
    closed_loop_start(256, -1, 0.5, 8, 256);
    adc.delay_max = 120;
    adc.gap_max   = 8;
    adc_worst     = 0;
    wait_triggers(2);
    repeat (16) begin
      wait_trigger(trigger);
      wait_until(trigger + 2 * 256 - 2);
      for (int a = 0; a < AXES; a++) begin
        if (last_done_cycle[a] > trigger && last_done_cycle[a] - trigger > adc_worst) begin
          adc_worst = last_done_cycle[a] - trigger;
        end
      end
    end
    $display("MEASURE step_time_adc axes=%0d value=%0d", AXES, adc_worst);

    // every set completing in the window's last cycles
    @(negedge clk);
    adc_on = 1'b0;
    adc.flush();
    worst = adc_worst;
    for (int k = 0; k < 2; k++) begin
      longint at;
      wait_trigger(trigger);
      at = trigger + 256 - 3 * AXES + 1;
      for (int a = 0; a < AXES; a++) begin
        int axis;
        axis = (k == 0) ? a : AXES - 1 - a;
        void'(send_phases(axis, at, 0, 0, 0));
        at += 3;
      end
      wait_until(trigger + 2 * 256 - 1);
      for (int a = 0; a < AXES; a++) begin
        if (last_done_cycle[a] < trigger) tb_error($sformatf("axis %0d has no step", a));
        else if (last_done_cycle[a] - trigger > worst) worst = last_done_cycle[a] - trigger;
      end
    end
    measure("step_time", worst, 2 * 256 - 1);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `BYA_FOC_TEST(measure_latency_one_axis)
  `BYA_FOC_TEST(measure_latency_all_axes)
  `BYA_FOC_TEST(measure_step_time)
