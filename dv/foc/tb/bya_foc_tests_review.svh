// ============================================================================
// bya_foc_tests_review.svh : the failing cases of the design review
// ============================================================================

  localparam real TWO_PI = 6.283185307179586;

  // Compares of a voltage vector of magnitude m (Q1.15) at an angle (16-bit
  // turn), in double precision
  function automatic void ideal_compares(real magnitude, real angle, int period, int duty_min,
                                         int duty_max, output real compare[3]);
    real alpha;
    real beta;
    real phase [3];
    real high;
    real low;
    alpha    = magnitude * $cos(angle * TWO_PI / 65536.0);
    beta     = magnitude * $sin(angle * TWO_PI / 65536.0);
    phase[0] = alpha;
    phase[1] = -0.5 * alpha + 0.8660254037844386 * beta;
    phase[2] = -0.5 * alpha - 0.8660254037844386 * beta;
    high     = phase[0];
    low      = phase[0];
    for (int p = 1; p < 3; p++) begin
      if (phase[p] > high) high = phase[p];
      if (phase[p] < low) low = phase[p];
    end
    for (int p = 0; p < 3; p++) begin
      real duty;
      duty = 16384.0 + phase[p] - (high + low) / 2.0;
      if (duty < duty_min) duty = duty_min;
      if (duty > duty_max) duty = duty_max;
      compare[p] = duty * period / 32768.0;
    end
  endfunction

  // ==========================================================================
  // FR-1: the window is bounded by the period
  // ==========================================================================
  task automatic test_fr1_window_bound();
    longint trigger;
    longint start;

    max_cycles = 60_000;
    apb_write(TB_REG_TRIGGER_COUNT, 32'd256, 0);
    apb_write(TB_REG_PERIOD, 32'd256, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd256, 0);
    apb_write(TB_REG_PERIOD, 32'd256, 0);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd600, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd480, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd385, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd384, 0);

    // running with gates, then the ADC stops: every window times out and
    // the axes trip after BAD_LIMIT of them
    closed_loop_start(256, -1, 0.5, 8, 384);
    wait_triggers(6);
    @(negedge clk);
    adc_on = 1'b0;
    adc.flush();
    wait_trigger(start);
    for (int k = 1; k <= TB_BAD_LIMIT_RESET; k++) wait_trigger(trigger);
    for (int a = 0; a < AXES; a++) begin
      expect_tripped(a, 1 << TB_CAUSE_BAD_INCOMPLETE, "ADC stopped");
      check(gate[a] === '0, "gates on with the ADC stopped");
    end
  endtask

  // ==========================================================================
  // FR-2: saturated PI outputs and large Clarke outputs do not wrap
  // ==========================================================================
  task automatic expect_compares_near(int axis, real magnitude, real angle, int period,
                                      string what);
    logic [31:0] compare_ab;
    logic [31:0] compare_c;
    real         want       [3];
    int          seen       [3];
    real         tolerance;
    apb_read(axis_reg(axis, TB_REG_COMPARE_AB), compare_ab, 0);
    apb_read(axis_reg(axis, TB_REG_COMPARE_C), compare_c, 0);
    seen[0] = int'(compare_ab[15:0]);
    seen[1] = int'(compare_ab[31:16]);
    seen[2] = int'(compare_c[15:0]);
    ideal_compares(magnitude, angle, period, 0, 32768, want);
    tolerance = 2.0 + 12.0 * period / 32768.0;
    for (int p = 0; p < 3; p++) begin
      check(seen[p] >= want[p] - tolerance && seen[p] <= want[p] + tolerance, $sformatf(
            "%s: axis %0d compare %0d is %0d, double precision gives %0.2f", what, axis, p,
            seen[p], want[p]));
    end
  endtask

  task automatic test_fr2_saturated_vector();
    axis_cfg_t   cfg;
    longint      trigger;
    logic [31:0] data;
    int          angles [3];

    max_cycles = 60_000;
    open_loop_start(256);

    // both PI outputs saturated
    cfg      = axis_cfg_reset();
    cfg.ff_d = 32767;
    cfg.ff_q = 32767;
    for (int a = 0; a < AXES; a++) begin
      write_axis_cfg(a, cfg);
      set_angle(a, 5000 * a);
    end
    enable_axes(all_axes());
    repeat (2) wait_trigger(trigger);
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_UD_UQ), 32'h7FFF_7FFF, "saturated PI outputs");
      apb_read(axis_reg(a, TB_REG_STEP_ANGLE), data, 0);
      check(data[TB_STEP_LIMITED] == 1'b1, $sformatf("axis %0d not limited at (32767, 32767)", a));
      expect_compares_near(a, real'(cfg.vmax), 5000.0 * a + 8192.0, 256,
                           "vector limited from (32767, 32767)");
    end
    apb_expect(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_LIMITED), "LIMITED", 32'(1 << TB_IRQ_LIMITED));

    // full-scale phase currents: Clarke gives 1.33, Park saturates
    apb_write(TB_REG_SUM_LIMIT, 32'h0001_FFFF, 0);
    for (int a = 0; a < AXES; a++) begin
      set_fixed_counts(3 * a, 32767);
      set_fixed_counts(3 * a + 1, -32767);
      set_fixed_counts(3 * a + 2, -32767);
    end
    angles = '{0, 16384, 8192};
    foreach (angles[k]) begin
      for (int a = 0; a < AXES; a++) set_angle(a, angles[k]);
      wait_trigger(trigger);
      wait_settled(trigger);
      for (int a = 0; a < AXES; a++) begin
        real alpha;
        real want_d;
        real want_q;
        int  id;
        int  iq;
        apb_read(axis_reg(a, TB_REG_ID_IQ), data, 0);
        id     = field16(data, 0);
        iq     = field16(data, 1);
        alpha  = real'((64'd131068 * 64'd21845) >> 16);
        want_d = alpha * $cos(angles[k] * TWO_PI / 65536.0);
        want_q = -alpha * $sin(angles[k] * TWO_PI / 65536.0);
        if (want_d > 32767.0) want_d = 32767.0;
        if (want_q < -32768.0) want_q = -32768.0;
        check(id >= want_d - 6.0 && id <= want_d + 6.0 && iq >= want_q - 6.0 && iq <= want_q + 6.0,
              $sformatf("axis %0d angle %0d: id %0d iq %0d, expected %0.1f %0.1f", a, angles[k],
                        id, iq, want_d, want_q));
      end
    end
  endtask

  // ==========================================================================
  // FR-3: a flagged angle never becomes the previous angle
  // ==========================================================================
  task automatic test_fr3_flagged_angle_advance();
    axis_cfg_t cfg;
    int        raws [$];

    max_cycles = 60_000;
    open_loop_start(256);
    cfg         = axis_cfg_reset();
    cfg.ff_q    = 6000;
    cfg.advance = 384;
    for (int a = 0; a < AXES; a++) begin
      write_axis_cfg(a, cfg);
      set_angle(a, 9800);
    end
    enable_axes(all_axes());
    raws = '{9800, 10000, -1, 10400, 10600};
    angle_sequence(raws, 0, 384);

    // an offset written while running moves the angle, not the advance
    for (int a = 0; a < AXES; a++) begin
      apb_write(axis_reg(a, TB_REG_ANGLE_CFG), angle_cfg_word(5000, 384), 0);
    end
    raws = '{10800, 11000};
    angle_sequence(raws, 5000, 384, 10600);
  endtask

  // ==========================================================================
  // FR-4: a stray sample before the trigger stays out of the window
  // ==========================================================================
  task automatic fresh_set_with_stray(longint stray_at, output longint trigger);
    logic [31:0] data;
    if (stray_at >= 0) schedule_sample(stray_at, 2, -3500);
    wait_trigger(trigger);
    void'(send_phases(0, trigger + 1, 1000, -500, -500));
    wait_settled(trigger);
    apb_read(axis_reg(0, TB_REG_ID_IQ), data, 0);
    check(field16(data, 0) >= 999 - 6 && field16(data, 0) <= 999 + 6 && field16(data, 1) >= -6 &&
              field16(data, 1) <= 6, $sformatf(
          "ID_IQ 0x%08x: the step did not take the fresh phase currents", data));
  endtask

  task automatic test_fr4_stray_before_trigger();
    longint trigger;
    max_cycles = 40_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    write_axis_cfg(0, axis_cfg_reset());
    set_ctrl(0, 1'b1);
    fresh_set_with_stray(-1, trigger);
    fresh_set_with_stray(trigger + 2 * 256 - 2, trigger);
    expect_sample_status(32'h1, "stray two cycles before the trigger");
    fresh_set_with_stray(trigger + 2 * 256, trigger);
    expect_sample_status(32'h1, "stray in the trigger cycle");
    fresh_set_with_stray(trigger + 2 * 256 - 1, trigger);
    expect_sample_status(32'h1, "stray one cycle before the trigger");
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd4, "four steps");
  endtask

  // ==========================================================================
  // FR-5: a command pulse shorter than the dead time vanishes
  // ==========================================================================
  task automatic test_fr5_dead_time_short_pulse();
    axis_cfg_t   cfg;
    logic [31:0] data;
    int          high_cycles;
    longint      trigger;

    max_cycles = 40_000;
    open_loop_start(256, 0, 100);
    set_duty(32600, 32600);
    cfg      = axis_cfg_reset();
    cfg.ff_q = 3000;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);
    enable_axes(all_axes());
    wait_triggers(3);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_COMPARE_AB), 32'h00FE_00FE, "compare 254");
      check_pulse_widths(a, 256, 100);
    end
    wait_trigger(trigger);
    high_cycles = 0;
    repeat (512) begin
      @(negedge clk);
      if (gate[0][0] === 1'b1) high_cycles++;
    end
    measure("fr5_high_side_cycles", high_cycles, 407, 1'b0);
  endtask

  // ==========================================================================
  // FR-6: error then clean, valley commit, clear and enable, trip latency
  // ==========================================================================
  task automatic test_fr6_error_then_clean();
    longint trigger;
    max_cycles = 40_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    enable_axes(all_axes());
    for (int k = 0; k < 3; k++) begin
      wait_trigger(trigger);
      for (int a = 0; a < AXES; a++) begin
        longint at;
        at = trigger + 1 + 5 * a;
        schedule_sample(at, 3 * a + k, 12000, 1'b1);
        schedule_sample(at + 1, 3 * a + (k + 1) % 3, 0);
        schedule_sample(at + 2, 3 * a + (k + 2) % 3, 0);
        schedule_sample(at + 3, 3 * a + k, 0);
      end
      wait_settled(trigger);
      for (int a = 0; a < AXES; a++) begin
        apb_expect(axis_reg(a, TB_REG_STEP_COUNT), 32'(k + 1), "committed after the error");
        apb_expect(axis_reg(a, TB_REG_BAD_COUNT), 32'h0, "no bad step");
        apb_expect(axis_reg(a, TB_REG_ID_IQ), 32'h0, "clean values only");
      end
      expect_sample_status(32'h2, "error flag");
    end
  endtask

  task automatic test_fr6_valley_commit();
    longint      trigger;
    longint      valley;
    logic [31:0] data;

    max_cycles = 40_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    write_axis_cfg(0, axis_cfg_reset());

    // step done in the valley cycle: loaded at that valley
    set_ctrl(0, 1'b1);
    wait_trigger(trigger);
    valley = trigger + 256;
    void'(send_phases(0, valley - 86, 0, 0, 0));
    apb_read_at(valley + 1, axis_reg(0, TB_REG_STATUS), data);
    check(last_done_cycle[0] == valley, $sformatf("step done %0d cycles after the valley",
                                                  last_done_cycle[0] - valley));
    check(data[TB_STATUS_STARTED] == 1'b1, "not started after a step done in the valley cycle");

    // committed in the valley cycle: waits for the next valley
    set_ctrl(0, 1'b0);
    set_ctrl(0, 1'b1);
    wait_trigger(trigger);
    valley = trigger + 256;
    void'(send_phases(0, valley - 85, 0, 0, 0));
    apb_read_at(valley + 3, axis_reg(0, TB_REG_STATUS), data);
    check(last_done_cycle[0] == valley + 1, $sformatf("step done %0d cycles after the valley",
                                                      last_done_cycle[0] - valley));
    check(data[TB_STATUS_STARTED] == 1'b0, "started by a commit in the valley cycle");
    while (cycle < valley + 2 * 256) begin
      check(gate[0] === '0, "gates on before the next valley");
      @(negedge clk);
    end
    apb_read_at(valley + 2 * 256 + 3, axis_reg(0, TB_REG_STATUS), data);
    check(data[TB_STATUS_STARTED] == 1'b1, "not started at the next valley");
  endtask

  task automatic test_fr6_clear_needs_enable();
    longint      start;
    logic [31:0] count;
    max_cycles = 60_000;
    running_with_gates(start);
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes()), 0);
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_read(axis_reg(0, TB_REG_STEP_COUNT), count, 0);
    repeat (4) begin
      wait_triggers(1);
      for (int a = 0; a < AXES; a++) begin
        apb_expect(axis_reg(a, TB_REG_STATUS), 32'h0, "cleared, not enabled", 32'h0000_000F);
        check(gate[a] === '0, "gates on without an enable");
      end
    end
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), count, "no step without an enable");
    enable_axes(all_axes());
    wait_triggers(4);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_STATUS), 32'h5, "enabled again",
                                              32'h0000_0007);
  endtask

  task automatic test_fr6_trip_latency();
    longint start;
    longint at;
    max_cycles = 60_000;
    running_with_gates(start);

    // software trip of one axis
    at = cycle + 3;
    fork
      apb_write_at(at, TB_REG_TRIP_CTRL, 32'h1, 0);
    join_none
    wait_until(at + 1);
    check(tripped[0] === 1'b1, "tripped_o not high the cycle after the software trip");
    measure_gate_off("fr6_software_gate_off", 1, at, 3);
    wait fork;

    // system trip of the others
    @(negedge clk);
    at = cycle + 1;
    fork
      system_trip_pulse(1);
    join_none
    wait_until(at + 1);
    check(tripped === '1, "tripped_o not high the cycle after the system trip");
    measure_gate_off("fr6_system_gate_off", all_axes(), at, 3);
    wait fork;
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `BYA_FOC_TEST(fr1_window_bound)
  `BYA_FOC_TEST(fr2_saturated_vector)
  `BYA_FOC_TEST(fr3_flagged_angle_advance)
  `BYA_FOC_TEST(fr4_stray_before_trigger)
  `BYA_FOC_TEST(fr5_dead_time_short_pulse)
  `BYA_FOC_TEST(fr6_error_then_clean)
  `BYA_FOC_TEST(fr6_valley_commit)
  `BYA_FOC_TEST(fr6_clear_needs_enable)
  `BYA_FOC_TEST(fr6_trip_latency)
