// ============================================================================
// bya_foc_tests_directed.svh : directed tests of the control step
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Manual angles, currents from the ADC model at fixed values, gains zero so
  // that every step's voltage equals its feed-forward
  task automatic open_loop_start(int period = 256, int window = 0, int dead_time = 8,
                                 int trigger_count = -1, bit use_adc = 1'b1);
    if (window == 0) window = (2 * period - 128 < 256) ? 2 * period - 128 : 256;
    if (trigger_count < 0) trigger_count = period;
    set_timebase(period, dead_time, trigger_count, window);
    @(negedge clk);
    for (int a = 0; a < AXES; a++) begin
      plant_on[a]     = 1'b0;
      angle_manual[a] = 1'b1;
      manual_angle[a] = '0;
      manual_error[a] = 1'b0;
    end
    for (int c = 0; c < TB_CHANNELS_MAX; c++) fixed_current[c] = 0.0;
    adc_on = use_adc;
    refresh_currents();
  endtask

  function automatic void set_fixed_counts(int channel, int counts);
    fixed_current[channel] = real'(counts) / 32768.0;
    refresh_currents();
  endfunction

  function automatic int field16(logic [31:0] word, int high);
    return high ? int'(signed'(word[31:16])) : int'(signed'(word[15:0]));
  endfunction

  // Steps of a window are decided this many cycles after its trigger
  localparam int SETTLE = 220;

  task automatic wait_settled(longint trigger);
    wait_until(trigger + SETTLE);
  endtask

  function automatic int wrap16(longint value);
    return int'(value & 64'hFFFF);
  endfunction

  function automatic int signed16(longint value);
    return int'(signed'(16'(value)));
  endfunction

  task automatic expect_reset_values();
    ops.expect_reset_values();
  endtask

  // Pulse lengths of the gates of one axis over one PWM period, against the
  // active compares, which must not change in that period
  task automatic check_pulse_widths(int axis, int period, int dead_time);
    logic [31:0] compare_ab;
    logic [31:0] compare_c;
    int          compare   [3];
    int          high_on   [3];
    int          low_on    [3];
    longint      trigger;

    apb_read(axis_reg(axis, TB_REG_COMPARE_AB), compare_ab, 0);
    apb_read(axis_reg(axis, TB_REG_COMPARE_C), compare_c, 0);
    compare[0] = int'(compare_ab[15:0]);
    compare[1] = int'(compare_ab[31:16]);
    compare[2] = int'(compare_c[15:0]);
    wait_trigger(trigger);
    for (int p = 0; p < 3; p++) begin
      high_on[p] = 0;
      low_on[p]  = 0;
    end
    repeat (2 * period) begin
      @(negedge clk);
      for (int p = 0; p < 3; p++) begin
        if (gate[axis][2*p] === 1'b1) high_on[p]++;
        if (gate[axis][2*p+1] === 1'b1) low_on[p]++;
      end
    end
    for (int p = 0; p < 3; p++) begin
      int high_command;
      int low_command;
      int want_high;
      int want_low;
      high_command = (compare[p] == 0) ? 0 : 2 * compare[p] - 1;
      low_command  = 2 * period - high_command;
      want_high    = (high_command > dead_time) ? high_command - dead_time : 0;
      want_low     = (low_command > dead_time) ? low_command - dead_time : 0;
      // a command on for the whole period has no edge to delay
      if (high_command == 2 * period) want_high = high_command;
      if (low_command == 2 * period) want_low = low_command;
      check(high_on[p] == want_high && low_on[p] == want_low, $sformatf(
            "axis %0d phase %0d compare %0d dead time %0d: high %0d low %0d cycles, expected %0d and %0d",
            axis, p, compare[p], dead_time, high_on[p], low_on[p], want_high, want_low));
    end
  endtask

  // ==========================================================================
  // Smoke
  // ==========================================================================
  task automatic test_smoke();
    logic [31:0] data;
    max_cycles = 60_000;
    apb_expect(TB_REG_ID, TB_ID_BASE + 32'(AXES), "ID");
    closed_loop_start(256);
    for (int a = 0; a < AXES; a++) begin
      apb_write(axis_reg(a, TB_REG_REF), pair_word(0, 2000 + 500 * a), 0);
    end
    wait_triggers(30);
    for (int a = 0; a < AXES; a++) begin
      apb_read(axis_reg(a, TB_REG_STEP_COUNT), data, 0);
      check(data >= 25, $sformatf("axis %0d committed %0d steps in 30 periods", a, data));
      apb_expect(axis_reg(a, TB_REG_STATUS), 32'h5, "running and started", 32'h0000_0007);
    end
    dump_compare();
  endtask

  // ==========================================================================
  // Closed-loop steps
  // ==========================================================================
  // The motor's own current, not the block's, decides when the step settled:
  // within 5 % of the step for every period to the end.
  task automatic reference_step(bit q_axis, string name);
    localparam int STEP = 6554;
    longint written;
    longint settled  [AXES];
    longint trigger;
    longint worst;
    int     periods;

    max_cycles = 80_000;
    closed_loop_start(256);
    wait_triggers(8);
    written = cycle;
    for (int a = 0; a < AXES; a++) begin
      apb_write(axis_reg(a, TB_REG_REF), q_axis ? pair_word(0, STEP) : pair_word(STEP, 0), 0);
      settled[a] = -1;
    end
    periods = 50;
    repeat (periods) begin
      wait_trigger(trigger);
      for (int a = 0; a < AXES; a++) begin
        real current;
        current = 32768.0 * (q_axis ? motor[a].current_q : motor[a].current_d);
        if (current > 0.95 * STEP && current < 1.05 * STEP) begin
          if (settled[a] < 0) settled[a] = trigger;
        end else begin
          settled[a] = -1;
        end
      end
    end
    worst = 0;
    for (int a = 0; a < AXES; a++) begin
      if (settled[a] < 0) begin
        tb_error($sformatf("axis %0d did not settle: %s current %0.1f, reference %0d", a,
                           q_axis ? "q" : "d",
                           32768.0 * (q_axis ? motor[a].current_q : motor[a].current_d), STEP));
      end else if (settled[a] - written > worst) begin
        worst = settled[a] - written;
      end
    end
    measure(name, worst, 30 * 512);
  endtask

  task automatic test_iq_step();
    reference_step(1'b1, "iq_step_settle");
  endtask

  task automatic test_id_step();
    reference_step(1'b0, "id_step_settle");
  endtask

  // ==========================================================================
  // Voltage limit and integrators
  // ==========================================================================
  // With zero currents e equals REF, and KI = 16384 with no shift adds
  // REF / 4 to the integrator's voltage every committed unlimited step.
  task automatic test_vlimit_conditional_integration();
    axis_cfg_t   cfg;
    logic [31:0] data;
    longint      trigger;

    max_cycles = 60_000;
    open_loop_start(256);
    cfg        = axis_cfg_reset();
    cfg.iq_ref = 4000;
    cfg.ki_q   = 16384;
    cfg.vmax   = 5500;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);
    enable_axes(all_axes());

    // rises by 1000 a step until limited at 6000, then holds
    repeat (10) wait_trigger(trigger);
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_UD_UQ), pair_word(0, 6000), "held at the limit");
      apb_expect(axis_reg(a, TB_REG_STEP_ANGLE), 32'h0001_0000, "limited", 32'h0001_0000);
    end
    apb_expect(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_LIMITED), "LIMITED", 32'(1 << TB_IRQ_LIMITED));

    // no wind-up: the integrator held 5000
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_REF), pair_word(0, 0), 0);
    repeat (2) wait_trigger(trigger);
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_UD_UQ), pair_word(0, 5000), "integrator kept");
      apb_expect(axis_reg(a, TB_REG_STEP_ANGLE), 32'h0, "not limited", 32'h0001_0000);
    end

    // and falls again
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_REF), pair_word(0, -4000), 0);
    repeat (3) wait_trigger(trigger);
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) begin
      apb_read(axis_reg(a, TB_REG_UD_UQ), data, 0);
      check(field16(data, 1) < 5000 && field16(data, 1) >= 0, $sformatf(
            "axis %0d uq %0d after a negative reference", a, field16(data, 1)));
    end
  endtask

  // Integrator voltage after k steps, the step adding `increment`, clamped
  function automatic int clamped(int steps, int increment, int limit);
    longint value;
    value = longint'(steps) * increment;
    if (value > limit) value = limit;
    if (value < -limit) value = -limit;
    return int'(value);
  endfunction

  task automatic test_integrator_clamp();
    axis_cfg_t   cfg;
    logic [31:0] data;
    logic [31:0] count;
    longint      trigger;

    max_cycles = 60_000;
    open_loop_start(256);
    cfg            = axis_cfg_reset();
    cfg.id_ref     = 2000;
    cfg.iq_ref     = 4000;
    cfg.kp_d       = 8192;
    cfg.kp_d_shift = 13;
    cfg.ki_d       = 16384;
    cfg.ki_q       = 16384;
    cfg.ilimit     = 3500;
    cfg.vmax       = 32767;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);
    enable_axes(all_axes());

    // d: 2000 + 500 k, q: 1000 k, both clamped at 3500
    for (int k = 0; k < 10; k++) begin
      wait_trigger(trigger);
      wait_settled(trigger);
      for (int a = 0; a < AXES; a++) begin
        apb_read(axis_reg(a, TB_REG_STEP_COUNT), count, 0);
        apb_read(axis_reg(a, TB_REG_UD_UQ), data, 0);
        check(data == pair_word(2000 + clamped(int'(count), 500, 3500),
                                clamped(int'(count), 1000, 3500)),
              $sformatf("axis %0d after %0d steps: UD_UQ 0x%08x", a, count, data));
      end
    end

    // q falls to the negative clamp
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_REF), pair_word(2000, -4000), 0);
    repeat (10) wait_trigger(trigger);
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_UD_UQ), pair_word(5500, -3500), "negative clamp");
    end

    // ILIMIT 0 leaves the proportional term alone
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_LIMIT), limit_word(0, 32767), 0);
    repeat (2) wait_trigger(trigger);
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_UD_UQ), pair_word(2000, 0), "ILIMIT 0");
  endtask

  // ==========================================================================
  // Duty clamps
  // ==========================================================================
  // The voltage vector turns by `turn` each period so that every phase takes
  // the clamped position in turn.
  task automatic duty_clamp(bit at_max, int duty_limit, int magnitude, int vmax, int steps);
    axis_cfg_t   cfg;
    logic [31:0] compare_ab;
    logic [31:0] compare_c;
    longint      trigger;
    int          limit_count;

    cfg      = axis_cfg_reset();
    cfg.ff_q = magnitude;
    cfg.vmax = vmax;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);
    if (at_max) set_duty(0, duty_limit);
    else set_duty(duty_limit, 32768);
    limit_count = (duty_limit * 256) >>> 15;
    enable_axes(all_axes());
    wait_trigger(trigger);
    for (int k = 0; k < steps; k++) begin
      for (int a = 0; a < AXES; a++) set_angle(a, 7000 * k + 3000 * a);
      wait_trigger(trigger);
      wait_settled(trigger);
      for (int a = 0; a < AXES; a++) begin
        int compare [3];
        int extreme;
        apb_read(axis_reg(a, TB_REG_COMPARE_AB), compare_ab, 0);
        apb_read(axis_reg(a, TB_REG_COMPARE_C), compare_c, 0);
        compare[0] = int'(compare_ab[15:0]);
        compare[1] = int'(compare_ab[31:16]);
        compare[2] = int'(compare_c[15:0]);
        extreme    = compare[0];
        for (int p = 1; p < 3; p++) begin
          if (at_max ? compare[p] > extreme : compare[p] < extreme) extreme = compare[p];
        end
        check(extreme == limit_count, $sformatf(
              "axis %0d step %0d: compares %0d %0d %0d, clamped %s expected at %0d", a, k,
              compare[0], compare[1], compare[2], at_max ? "high" : "low", limit_count));
      end
    end
    stop_axes();
  endtask

  task automatic test_duty_clamp_min();
    max_cycles = 80_000;
    open_loop_start(256);
    duty_clamp(1'b0, 9000, 12000, 18918, 6);
    duty_clamp(1'b0, 0, 32767, 32767, 4);
    set_duty(16384, 16384);
    enable_axes(all_axes());
    wait_triggers(3);
    for (int a = 0; a < AXES; a++) check_pulse_widths(a, 256, 8);
  endtask

  task automatic test_duty_clamp_max();
    max_cycles = 80_000;
    open_loop_start(256);
    duty_clamp(1'b1, 24000, 12000, 18918, 6);
    duty_clamp(1'b1, 32768, 32767, 32767, 4);
    enable_axes(all_axes());
    wait_triggers(3);
    for (int a = 0; a < AXES; a++) check_pulse_widths(a, 256, 8);
  endtask

  // ==========================================================================
  // Angles
  // ==========================================================================
  // Expected STEP_ANGLE of a step from the raw angles of its trigger and of
  // the previous valid one (-1: none)
  function automatic int out_angle(int raw, int previous, int offset, int advance);
    longint delta;
    longint adv;
    delta = (previous < 0) ? 0 : signed16(raw - previous);
    adv   = (delta * advance) >>> 8;
    return wrap16(raw + offset + adv);
  endfunction

  // Runs one trigger per raw angle (-1: flagged) and checks each step's
  // STEP_ANGLE, or that a flagged one committed nothing
  task automatic angle_sequence(int raws[$], int offset, int advance, int previous = -1);
    longint      trigger;
    logic [31:0] count_before [AXES];
    logic [31:0] data;

    foreach (raws[k]) begin
      for (int a = 0; a < AXES; a++) begin
        set_angle(a, (raws[k] < 0) ? 40000 : raws[k], raws[k] < 0);
        apb_read(axis_reg(a, TB_REG_STEP_COUNT), count_before[a], 0);
      end
      wait_trigger(trigger);
      wait_settled(trigger);
      for (int a = 0; a < AXES; a++) begin
        apb_read(axis_reg(a, TB_REG_STEP_COUNT), data, 0);
        if (raws[k] < 0) begin
          check(data == count_before[a], $sformatf("axis %0d committed a flagged step", a));
        end else begin
          check(data == count_before[a] + 1, $sformatf("axis %0d step %0d not committed", a, k));
          apb_expect(axis_reg(a, TB_REG_STEP_ANGLE), 32'(out_angle(raws[k], previous, offset,
                                                                   advance)),
                     $sformatf("axis %0d step %0d raw %0d", a, k, raws[k]), 32'h0000_FFFF);
        end
      end
      previous = raws[k];
    end
  endtask

  task automatic test_angle_wrap_advance();
    axis_cfg_t cfg;
    int        raws    [$];
    longint    trigger;

    max_cycles = 120_000;
    open_loop_start(256);
    cfg              = axis_cfg_reset();
    cfg.ff_q         = 6000;
    cfg.angle_offset = 16'hF000;
    cfg.advance      = 384;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);
    for (int a = 0; a < AXES; a++) set_angle(a, 58000);
    enable_axes(all_axes());

    // forward through the wrap, then backward, then half-turn jumps
    raws = '{58000, 61000, 64000, 1464, 4464, 2000, 65000, 62536, 30000, 62768, 30000};
    angle_sequence(raws, cfg.angle_offset, cfg.advance);

    // full advance at a half-turn delta wraps the advance itself
    for (int a = 0; a < AXES; a++) begin
      apb_write(axis_reg(a, TB_REG_ANGLE_CFG), angle_cfg_word(0, 512), 0);
    end
    wait_trigger(trigger);
    wait_settled(trigger);
    raws = '{100, 32868, 100, 32867, 65535, 0};
    angle_sequence(raws, 0, 512, 30000);
  endtask

  task automatic test_angle_flag_between_valid();
    axis_cfg_t   cfg;
    int          raws [$];
    logic [31:0] data;
    longint      trigger;

    max_cycles = 120_000;
    open_loop_start(256);
    cfg              = axis_cfg_reset();
    cfg.ff_q         = 6000;
    cfg.angle_offset = 1234;
    cfg.advance      = 256;
    cfg.oc_limit     = 20000;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);
    for (int a = 0; a < AXES; a++) set_angle(a, 1000);
    enable_axes(all_axes());

    raws = '{1000, 1500, -1, 2500, 3000, -1, -1, 3500, 4100};
    angle_sequence(raws, cfg.angle_offset, cfg.advance);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_BAD_COUNT), 32'd3, "flagged angles");
      apb_expect(axis_reg(a, TB_REG_STATUS), 32'h5, "running, no bad run", 32'h0000_0F07);
    end

    // a flagged window still compares its samples with the limit
    for (int a = 0; a < AXES; a++) set_angle(a, 5000, 1'b1);
    @(negedge clk);
    set_fixed_counts(1, 25000);
    wait_trigger(trigger);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_STATUS),
               32'((1 << TB_STATUS_TRIPPED) | (1 << TB_STATUS_BAD_RUN) |
                   (1 << (TB_STATUS_CAUSE + TB_CAUSE_OVERCURRENT))),
               "overcurrent in a flagged window");
    for (int a = 1; a < AXES; a++) begin
      apb_read(axis_reg(a, TB_REG_STATUS), data, 0);
      check(data[TB_STATUS_TRIPPED] == 1'b0, $sformatf("axis %0d tripped", a));
    end
  endtask

  // ==========================================================================
  // Bad steps
  // ==========================================================================
  typedef enum int {
    WINDOW_GOOD,
    WINDOW_INCOMPLETE,
    WINDOW_ANGLE,
    WINDOW_SUM
  } window_kind_e;

  // One trigger with every enabled axis given a window of this kind, by
  // manual samples, and the wait past its timeout
  localparam int WINDOW_END = 256 + INCOMPLETE_EXTRA + 8;

  task automatic run_window(window_kind_e kind, output longint trigger);
    longint at;
    for (int a = 0; a < AXES; a++) set_angle(a, 1000 * a, kind == WINDOW_ANGLE);
    wait_trigger(trigger);
    at = trigger + 2;
    for (int a = 0; a < AXES; a++) begin
      case (kind)
        WINDOW_INCOMPLETE: begin
          schedule_sample(at, 3 * a, 10);
          schedule_sample(at + 1, 3 * a + 2, -10);
        end
        WINDOW_SUM: void'(send_phases(a, at, 1000, 1000, 1000));
        default:    void'(send_phases(a, at, 100, -40, -60));
      endcase
      at += 3;
    end
    wait_until(trigger + WINDOW_END);
  endtask

  task automatic expect_bad(int axis, int bad_count, int bad_run, bit is_tripped, int cause);
    logic [31:0] want;
    apb_expect(axis_reg(axis, TB_REG_BAD_COUNT), 32'(bad_count), $sformatf("axis %0d", axis));
    want = 32'(bad_run << TB_STATUS_BAD_RUN);
    if (is_tripped) want |= 32'((1 << TB_STATUS_TRIPPED) | (1 << (TB_STATUS_CAUSE + cause)));
    else want |= 32'(1 << TB_STATUS_RUNNING);
    apb_expect(axis_reg(axis, TB_REG_STATUS), want, $sformatf("axis %0d status", axis),
               32'h007F_0F03);
  endtask

  // BAD_LIMIT windows of one kind trip every axis with the matching cause
  task automatic bad_to_trip(window_kind_e kind, int cause);
    longint      trigger;
    logic [31:0] data;
    max_cycles = 60_000;
    open_loop_start(256, 0, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    enable_axes(all_axes());
    run_window(WINDOW_GOOD, trigger);
    for (int k = 1; k <= TB_BAD_LIMIT_RESET; k++) begin
      run_window(kind, trigger);
      for (int a = 0; a < AXES; a++) begin
        expect_bad(a, k, k, k == TB_BAD_LIMIT_RESET, cause);
      end
      apb_expect(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_BAD_STEP), "BAD_STEP",
                 32'(1 << TB_IRQ_BAD_STEP));
    end
    apb_expect(TB_REG_FAULT_RECORD, 32'h8000_0000 | 32'(1 << (TB_FAULT_CAUSE + cause)),
               "fault record of axis 0");
    apb_expect(TB_REG_FAULT_STEP, 32'd1, "one step before the trip");
    apb_read(TB_REG_TRIP_STATUS, data, 0);
    check(data[AXES-1:0] == AXES'((1 << AXES) - 1), "every axis tripped");
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_CTRL), 32'h0, "ENABLE cleared");
  endtask

  task automatic test_bad_incomplete();
    longint      trigger;
    logic [31:0] earlier;
    logic [31:0] later;
    bad_to_trip(WINDOW_INCOMPLETE, TB_CAUSE_BAD_INCOMPLETE);

    // the timeout falls at the end of T + SAMPLE_WINDOW + 5
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    set_ctrl(0, 1'b1);
    wait_trigger(trigger);
    schedule_sample(trigger + 3, 0, 5);
    apb_read_at(trigger + 256 + 5, axis_reg(0, TB_REG_BAD_COUNT), earlier);
    apb_read_at(trigger + 256 + 6 + 2, axis_reg(0, TB_REG_BAD_COUNT), later);
    check(earlier == 32'd3 && later == 32'd4, $sformatf(
          "BAD_COUNT %0d in T + SAMPLE_WINDOW + 5 and %0d after, expected 3 and 4", earlier, later));
  endtask

  task automatic test_bad_angle();
    bad_to_trip(WINDOW_ANGLE, TB_CAUSE_BAD_ANGLE);
  endtask

  task automatic test_bad_sum();
    longint trigger;
    bad_to_trip(WINDOW_SUM, TB_CAUSE_BAD_SUM);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_STEP_COUNT), 32'd1, "no commit");

    // a sum equal to the limit passes, one past it fails
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_write(TB_REG_SUM_LIMIT, 32'd3000, 0);
    enable_axes(all_axes());
    run_window(WINDOW_SUM, trigger);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_STEP_COUNT), 32'd2, "sum at the limit");
    wait_trigger(trigger);
    for (int a = 0; a < AXES; a++) void'(send_phases(a, trigger + 2 + 3 * a, -1001, -1001, -1001));
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) expect_bad(a, 4, 1, 1'b0, 0);
    apb_write(TB_REG_SUM_LIMIT, 32'h0001_FFFF, 0);
    apb_write(TB_REG_SUM_LIMIT, 32'h0002_0000, 1);
  endtask

  task automatic test_bad_limit_trip();
    longint       trigger;
    window_kind_e kinds   [$];

    max_cycles = 120_000;
    open_loop_start(256, 0, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    apb_write(TB_REG_BAD_LIMIT, 32'd5, 0);
    enable_axes(all_axes());

    // a commit clears the run, and the last cause names the trip
    kinds = '{WINDOW_INCOMPLETE, WINDOW_ANGLE, WINDOW_SUM, WINDOW_INCOMPLETE, WINDOW_GOOD,
              WINDOW_SUM, WINDOW_INCOMPLETE, WINDOW_ANGLE, WINDOW_SUM};
    foreach (kinds[k]) run_window(kinds[k], trigger);
    for (int a = 0; a < AXES; a++) expect_bad(a, 8, 4, 1'b0, 0);
    run_window(WINDOW_ANGLE, trigger);
    for (int a = 0; a < AXES; a++) expect_bad(a, 9, 5, 1'b1, TB_CAUSE_BAD_ANGLE);

    // BAD_LIMIT 1 trips at the first bad step
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
    apb_write(TB_REG_BAD_LIMIT, 32'd1, 0);
    enable_axes(all_axes());
    run_window(WINDOW_SUM, trigger);
    for (int a = 0; a < AXES; a++) expect_bad(a, 10, 1, 1'b1, TB_CAUSE_BAD_SUM);

    // BAD_LIMIT 15 trips at the fifteenth, where BAD_RUN saturates
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_write(TB_REG_BAD_LIMIT, 32'd15, 0);
    enable_axes(all_axes());
    repeat (14) run_window(WINDOW_INCOMPLETE, trigger);
    for (int a = 0; a < AXES; a++) expect_bad(a, 24, 14, 1'b0, 0);
    run_window(WINDOW_INCOMPLETE, trigger);
    for (int a = 0; a < AXES; a++) expect_bad(a, 25, 15, 1'b1, TB_CAUSE_BAD_INCOMPLETE);
    apb_write(TB_REG_BAD_LIMIT, 32'd0, 1);
    apb_write(TB_REG_BAD_LIMIT, 32'd16, 1);
  endtask

  // ==========================================================================
  // Sample classes
  // ==========================================================================
  task automatic expect_sample_status(logic [31:0] want, string what);
    apb_expect(TB_REG_SAMPLE_STATUS, want, what);
    apb_expect(TB_REG_IRQ_STATUS, want[TB_SAMPLE_STRAY] ? 32'(1 << TB_IRQ_STRAY) : 32'h0,
               {what, ", IRQ_STATUS.STRAY"}, 32'(1 << TB_IRQ_STRAY));
    apb_write(TB_REG_SAMPLE_STATUS, 32'h3, 0);
    apb_write(TB_REG_IRQ_STATUS, 32'h1F, 0);
    apb_expect(TB_REG_SAMPLE_STATUS, 32'h0, {what, ", cleared"});
  endtask

  task automatic test_stray_and_late_samples();
    longint      trigger;
    logic [31:0] earlier;
    logic [31:0] data;

    max_cycles = 60_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());

    // no axis running: ignored, but an unmapped channel is stray
    schedule_sample(cycle + 2, 0, 100);
    wait_cycles(10);
    expect_sample_status(32'h0, "sample of a stopped axis");
    schedule_sample(cycle + 2, 15, 100);
    wait_cycles(10);
    expect_sample_status(32'h1, "channel 15");
    schedule_sample(cycle + 2, CHANNELS, 100, 1'b1);
    wait_cycles(10);
    expect_sample_status(32'h1, "first channel past CHANNELS");

    enable_axes(1);

    // in the trigger cycle itself
    wait_trigger(trigger);
    schedule_sample(trigger + 2 * 256, 0, 7);
    void'(send_zero_sets(all_axes(), trigger + 1));
    wait_settled(trigger);
    expect_sample_status(32'h0, "window samples");
    wait_trigger(trigger);
    void'(send_zero_sets(all_axes(), trigger + 1));
    wait_settled(trigger);
    expect_sample_status(32'h1, "sample in the trigger cycle");

    // in the issue cycle (dropped quietly) and the cycle after it (stray)
    wait_trigger(trigger);
    void'(send_phases(0, trigger + 1, 0, 0, 0));
    schedule_sample(trigger + 3 + 5, 1, 3000);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_ID_IQ), 32'h0, "sample in the issue cycle not taken");
    expect_sample_status(32'h0, "sample in the issue cycle");
    wait_trigger(trigger);
    void'(send_phases(0, trigger + 1, 0, 0, 0));
    schedule_sample(trigger + 3 + 6, 1, 3000);
    wait_settled(trigger);
    expect_sample_status(32'h1, "sample after the issue cycle");

    // the last window cycle counts, the one after it is stray
    wait_trigger(trigger);
    schedule_sample(trigger + 1, 0, 0);
    schedule_sample(trigger + 2, 1, 0);
    schedule_sample(trigger + 256, 2, 0);
    apb_read(axis_reg(0, TB_REG_STEP_COUNT), earlier, 0);
    wait_until(trigger + 256 + 90);
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), earlier + 1, "sample in the last window cycle");
    expect_sample_status(32'h0, "sample in the last window cycle");
    wait_trigger(trigger);
    schedule_sample(trigger + 1, 0, 0);
    schedule_sample(trigger + 2, 1, 0);
    schedule_sample(trigger + 257, 2, 0);
    wait_until(trigger + 256 + 90);
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), earlier + 1, "sample past the window");
    expect_sample_status(32'h1, "sample past the window");

    // samples of the stopped axes are ignored while axis 0 runs
    wait_trigger(trigger);
    void'(send_zero_sets(all_axes(), trigger + 1));
    wait_settled(trigger);
    expect_sample_status(32'h0, "samples of disabled axes");
    apb_read(axis_reg(0, TB_REG_BAD_COUNT), data, 0);
    check(data == 32'd1, $sformatf("axis 0 BAD_COUNT %0d, expected one incomplete window", data));
  endtask

  task automatic test_error_then_clean_samples();
    longint      trigger;
    logic [31:0] data;

    max_cycles = 60_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    enable_axes(1);

    // error, then clean of the same phase: the set completes with the clean value
    wait_trigger(trigger);
    schedule_sample(trigger + 1, 0, 20000, 1'b1);
    schedule_sample(trigger + 2, 1, 0);
    schedule_sample(trigger + 3, 2, 0);
    schedule_sample(trigger + 9, 0, 0);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd1, "completed after an error");
    apb_expect(axis_reg(0, TB_REG_ID_IQ), 32'h0, "error value not used");
    expect_sample_status(32'h2, "error flag");

    // clean, then error: the phase is lost and the window times out
    wait_trigger(trigger);
    schedule_sample(trigger + 1, 0, 0);
    schedule_sample(trigger + 2, 0, 0, 1'b1);
    schedule_sample(trigger + 3, 1, 0);
    schedule_sample(trigger + 4, 2, 0);
    wait_until(trigger + 256 + 90);
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd1, "no commit");
    apb_expect(axis_reg(0, TB_REG_BAD_COUNT), 32'd1, "incomplete");
    expect_sample_status(32'h2, "error flag");

    // the error of a complete set arriving before the record
    wait_trigger(trigger);
    schedule_sample(trigger + 1, 0, 0);
    schedule_sample(trigger + 2, 1, 0);
    schedule_sample(trigger + 3, 2, 0);
    schedule_sample(trigger + 4, 2, 0, 1'b1);
    schedule_sample(trigger + 5, 2, 0);
    wait_settled(trigger);
    apb_read(axis_reg(0, TB_REG_STEP_COUNT), data, 0);
    check(data == 32'd2, $sformatf("STEP_COUNT %0d after a late error and a retry", data));
  endtask

  // ==========================================================================
  // Disable and enable around a step in flight
  // ==========================================================================
  // Samples alone from T + 1: the third in T + 3, issue in T + 8, commit
  // cycle T + 86, step_done in T + 87.
  localparam int ISSUE_AFTER_TRIGGER = 8;

  task automatic one_window(int axis, output longint trigger);
    wait_trigger(trigger);
    void'(send_phases(axis, trigger + 1, 0, 0, 0));
  endtask

  task automatic test_disable_enable_mid_step();
    axis_cfg_t   cfg;
    longint      trigger;
    longint      issue;
    longint      earlier;
    logic [31:0] data;

    max_cycles = 60_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    cfg      = axis_cfg_reset();
    cfg.ff_q = 3000;
    write_axis_cfg(0, cfg);
    set_ctrl(0, 1'b1);
    one_window(0, trigger);
    wait_settled(trigger);

    // disable seen first in the commit cycle: dropped
    one_window(0, trigger);
    issue  = trigger + ISSUE_AFTER_TRIGGER;
    earlier = step_done_count[0];
    apb_write_at(issue + STEP_LATENCY - 2, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    wait_until(issue + STEP_LATENCY + 4);
    check(step_done_count[0] == earlier, "step committed after a disable before its commit cycle");
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd1, "dropped step");

    // disable seen first after the commit cycle: committed
    set_ctrl(0, 1'b1);
    one_window(0, trigger);
    wait_settled(trigger);
    one_window(0, trigger);
    issue  = trigger + ISSUE_AFTER_TRIGGER;
    apb_write_at(issue + STEP_LATENCY - 1, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    wait_until(issue + STEP_LATENCY);
    check(step_done[0] === 1'b1, $sformatf("no step done in cycle %0d", issue + STEP_LATENCY));
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd3, "step of the commit cycle");

    // disable and enable in flight: dropped, then a fresh start
    set_ctrl(0, 1'b1);
    one_window(0, trigger);
    issue  = trigger + ISSUE_AFTER_TRIGGER;
    earlier = step_done_count[0];
    apb_write_at(issue + 10, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    apb_write_at(issue + 20, axis_reg(0, TB_REG_CTRL), 32'h1, 0);
    apb_read(axis_reg(0, TB_REG_STATUS), data, 0);
    check(data[TB_STATUS_RUNNING] == 1'b0, "running before the next trigger");
    wait_until(issue + STEP_LATENCY + 4);
    check(step_done_count[0] == earlier, "stale step committed");
    one_window(0, trigger);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd4, "restarted");
  endtask

  task automatic test_reenable_stale_step();
    axis_cfg_t   cfg;
    longint      trigger;
    longint      issue;
    logic [31:0] data;

    max_cycles = 60_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    cfg        = axis_cfg_reset();
    cfg.iq_ref = 4000;
    cfg.ki_q   = 16384;
    write_axis_cfg(0, cfg);
    set_ctrl(0, 1'b1);
    repeat (3) begin
      one_window(0, trigger);
      wait_settled(trigger);
    end
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 3000), "three steps");

    // the step in flight is dropped although the axis is enabled at its commit
    one_window(0, trigger);
    issue = trigger + ISSUE_AFTER_TRIGGER;
    apb_read_at(issue + 3, axis_reg(0, TB_REG_STATUS), data);
    check(data[TB_STATUS_IN_FLIGHT] == 1'b1, "IN_FLIGHT after the issue");
    apb_write_at(issue + 40, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    apb_write_at(issue + 44, axis_reg(0, TB_REG_CTRL), 32'h1, 0);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), 32'd3, "stale step dropped");
    apb_expect(axis_reg(0, TB_REG_STATUS), 32'h0, "stopped until the next trigger", 32'h0000_000F);

    // restart: integrators cleared, gates off until the first commit is loaded
    one_window(0, trigger);
    apb_read_at(trigger + 4, axis_reg(0, TB_REG_STATUS), data);
    check(data[2:0] == 3'b001, $sformatf("STATUS 0x%08x after the restart", data));
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 1000), "integrator cleared at the start");
    check(gate[0] === '0, "gates on before the valley");
  endtask

  // ==========================================================================
  // Update lock
  // ==========================================================================
  task automatic expect_uq(int want, string what);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_UD_UQ), pair_word(0, want), what);
  endtask

  task automatic test_update_lock();
    axis_cfg_t cfg;
    longint    trigger;

    max_cycles = 60_000;
    open_loop_start(256);
    cfg      = axis_cfg_reset();
    cfg.ff_q = 1000;
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, cfg);

    // a start loads the shadow whatever the lock holds
    for (int a = 0; a < AXES; a++) set_ctrl(a, 1'b1, 1'b1);
    wait_trigger(trigger);
    wait_settled(trigger);
    expect_uq(1000, "start under the lock");

    // held while locked
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_FF), pair_word(0, 2000), 0);
    repeat (2) wait_trigger(trigger);
    wait_settled(trigger);
    expect_uq(1000, "locked");

    // taken at the first trigger without the lock
    for (int a = 0; a < AXES; a++) set_ctrl(a, 1'b1, 1'b0);
    wait_trigger(trigger);
    wait_settled(trigger);
    expect_uq(2000, "unlocked");

    // a write in the trigger cycle waits for the next trigger
    trigger += 2 * 256;
    apb_write_at(trigger, axis_reg(0, TB_REG_FF), pair_word(0, 3000), 0);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 2000), "write in the trigger cycle");
    wait_trigger(trigger);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 3000), "next trigger");

    // the lock set in the trigger cycle holds that trigger's shadow
    apb_write(axis_reg(0, TB_REG_FF), pair_word(0, 4000), 0);
    trigger += 2 * 256;
    apb_write_at(trigger, axis_reg(0, TB_REG_CTRL), 32'h3, 0);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 4000), "lock in the trigger cycle");
    apb_write(axis_reg(0, TB_REG_FF), pair_word(0, 5000), 0);
    wait_trigger(trigger);
    wait_settled(trigger);
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 4000), "lock after the trigger");
  endtask

  // ==========================================================================
  // Time base
  // ==========================================================================
  task automatic period_run(int period, int periods, int trigger_count);
    longint      first;
    longint      trigger;
    logic [31:0] data;
    int          want;

    closed_loop_start(period, -1, 0.5, 8, 0, trigger_count);
    wait_trigger(first);
    apb_read_at(first + 5, TB_REG_TIMEBASE, data);
    want = trigger_count + 5;
    if (want > period) want = (2 * period - want) | (1 << TB_TIMEBASE_DOWN);
    check(data == 32'(want), $sformatf("TIMEBASE 0x%08x five cycles after the trigger", data));
    repeat (periods) begin
      wait_trigger(trigger);
      check(trigger == first + 2 * period, $sformatf(
            "trigger %0d cycles after the last one, period %0d", trigger - first, period));
      first = trigger;
    end
    wait_settled(trigger);
    for (int a = 0; a < AXES; a++) begin
      apb_read(axis_reg(a, TB_REG_STEP_COUNT), data, 0);
      check(data >= periods, $sformatf("axis %0d committed %0d steps", a, data));
      apb_read(axis_reg(a, TB_REG_COMPARE_AB), data, 0);
      check(data[15:0] <= period && data[31:16] <= period, "compare above PERIOD");
    end
  endtask

  task automatic test_period_256();
    max_cycles = 40_000;
    period_run(256, 20, 256);
  endtask

  task automatic test_period_65535();
    // an early trigger count puts the first trigger soon after the restart,
    // so that one whole period fits the simulator's time limit
    max_cycles = 160_000;
    period_run(65535, 1, 256);
  endtask

  task automatic dead_time_run(int period, int dead_time, int magnitude);
    axis_cfg_t cfg;
    max_cycles = 80_000;
    open_loop_start(period, 0, dead_time);
    cfg      = axis_cfg_reset();
    cfg.ff_q = magnitude;
    for (int a = 0; a < AXES; a++) begin
      write_axis_cfg(a, cfg);
      set_angle(a, 9000 + 20000 * a);
    end
    enable_axes(all_axes());
    wait_triggers(3);
    for (int a = 0; a < AXES; a++) check_pulse_widths(a, period, dead_time);
  endtask

  task automatic test_dead_time_0();
    dead_time_run(256, 0, 9000);
  endtask

  task automatic test_dead_time_1023();
    dead_time_run(1024, 1023, 15000);
  endtask

  task automatic trigger_count_run(int trigger_count);
    longint      trigger;
    logic [31:0] data;
    int          want;

    max_cycles = 60_000;
    closed_loop_start(256);
    stop_axes();
    apb_write(TB_REG_TRIGGER_COUNT, 32'(trigger_count), 0);
    enable_axes(all_axes());
    repeat (3) begin
      wait_trigger(trigger);
      apb_read_at(trigger + 4, TB_REG_TIMEBASE, data);
      want = trigger_count + 4;
      if (want > 256) want = 32'(512 - want) | (1 << TB_TIMEBASE_DOWN);
      check(data == 32'(want), $sformatf("TIMEBASE 0x%08x four cycles after the trigger", data));
    end
    wait_triggers(8);
    for (int a = 0; a < AXES; a++) begin
      apb_read(axis_reg(a, TB_REG_STEP_COUNT), data, 0);
      check(data >= 9, $sformatf("axis %0d committed %0d steps", a, data));
    end
  endtask

  task automatic test_trigger_count_0();
    trigger_count_run(0);
  endtask

  task automatic test_trigger_count_period();
    trigger_count_run(256);
  endtask

  // ==========================================================================
  // Window bound
  // ==========================================================================
  task automatic test_sample_window_bound();
    longint trigger;
    longint done;
    max_cycles = 40_000;
    open_loop_start(256, 384, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    apb_expect(TB_REG_SAMPLE_WINDOW, 32'd384, "window at the bound");
    apb_write(TB_REG_PERIOD, 32'd300, 0);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd472, 0);
    apb_write(TB_REG_PERIOD, 32'd299, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd384, 0);
    apb_write(TB_REG_PERIOD, 32'd256, 0);
    enable_axes(all_axes());

    // the last axis's set completes in the window's last cycle
    wait_trigger(trigger);
    for (int a = 0; a < AXES; a++) void'(send_phases(a, trigger + 384 - 3 * AXES + 1 + 3 * a, 0, 0, 0));
    wait_step_done(AXES - 1, 480, done);
    check(done == trigger + 384 + 84, $sformatf("step done %0d cycles after the trigger",
                                                done - trigger));
    check(done < trigger + 512, "step past the next trigger");
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_STEP_COUNT), 32'd1, "last cycle");
  endtask

  task automatic test_sample_window_past_bound();
    longint trigger;
    max_cycles = 40_000;
    open_loop_start(256, 384, 8, -1, 1'b0);
    for (int a = 0; a < AXES; a++) write_axis_cfg(a, axis_cfg_reset());
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd385, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd65535, 1);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd0, 1);
    apb_expect(TB_REG_SAMPLE_WINDOW, 32'd384, "refused writes");
    apb_write(TB_REG_PERIOD, 32'd255, 1);
    apb_write(TB_REG_PERIOD, 32'd300, 0);
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd472, 0);
    apb_write(TB_REG_PERIOD, 32'd256, 1);
    apb_write(TB_REG_PERIOD, 32'd299, 1);
    apb_expect(TB_REG_PERIOD, 32'd300, "refused PERIOD writes");
    apb_write(TB_REG_SAMPLE_WINDOW, 32'd384, 0);
    apb_write(TB_REG_PERIOD, 32'd256, 0);
    enable_axes(all_axes());

    // a set whose last sample is one cycle late is incomplete
    wait_trigger(trigger);
    for (int a = 0; a < AXES; a++) void'(send_phases(a, trigger + 384 - 3 * AXES + 2 + 3 * a, 0, 0, 0));
    wait_until(trigger + 384 + 90);
    apb_expect(axis_reg(AXES - 1, TB_REG_STEP_COUNT), 32'd0, "late sample");
    apb_expect(axis_reg(AXES - 1, TB_REG_BAD_COUNT), 32'd1, "incomplete");
    expect_sample_status(32'h1, "sample past the window");
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic scramble_registers();
    apb_write(TB_REG_IRQ_ENABLE, 32'h1F, 0);
    apb_write(TB_REG_DUTY, {16'd30000, 16'd100}, 0);
    apb_write(TB_REG_SUM_LIMIT, 32'd777, 0);
    apb_write(TB_REG_BAD_LIMIT, 32'd9, 0);
    for (int c = 0; c < CHANNELS; c++) apb_write(cal_reg(c), cal_word(-5 * c, 16000 + c), 0);
    for (int a = 0; a < AXES; a++) begin
      apb_write(axis_reg(a, TB_REG_REF), 32'h1234_5678, 0);
      apb_write(axis_reg(a, TB_REG_LIMIT), limit_word(100, 200), 0);
      apb_write(axis_reg(a, TB_REG_OC_LIMIT), 32'd30000, 0);
      apb_write(axis_reg(a, TB_REG_ANGLE_CFG), angle_cfg_word(77, 3), 0);
    end
  endtask

  task automatic test_reset_alone();
    logic [31:0] data;
    max_cycles = 40_000;
    apb_write(TB_REG_PERIOD, 32'd20000, 0);
    apb_write(TB_REG_DEAD_TIME, 32'd7, 0);
    scramble_registers();
    wait_cycles(50);
    apply_reset(3);
    expect_reset_values();
    apb_read(TB_REG_TIMEBASE, data, 0);
    check(data == 32'(longint'(apb_driver.last_cycle) - cycle0), $sformatf(
          "TIMEBASE 0x%08x in cycle %0d after reset", data, longint'(apb_driver.last_cycle) - cycle0));
    apply_reset(1, 6.5);
    expect_reset_values();
  endtask

  task automatic test_reset_mid_step();
    longint      trigger;
    longint      earlier;
    max_cycles = 60_000;
    closed_loop_start(256);
    apb_write(TB_REG_IRQ_ENABLE, 32'h1F, 0);
    wait_triggers(6);
    @(negedge clk);
    adc_on = 1'b0;
    wait_trigger(trigger);
    last_done_cycle[0] = -1;
    void'(send_zero_sets(all_axes(), trigger + 1));
    wait_until(trigger + 3 * AXES + 40);
    apb_read(axis_reg(0, TB_REG_STATUS), earlier, 0);
    check(earlier[TB_STATUS_IN_FLIGHT] == 1'b1, "no step in flight");
    earlier = step_done_count[0];
    apply_reset(2);
    wait_cycles(STEP_LATENCY + 20);
    check(step_done_count[0] == earlier, "step done after a reset in mid-step");
    expect_reset_values();

    // runs again from reset values
    closed_loop_start(256);
    wait_triggers(6);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_STATUS), 32'h5, "after reset",
                                              32'h0000_0007);
  endtask

  task automatic test_reset_mid_pulse();
    max_cycles = 60_000;
    closed_loop_start(256);
    wait_triggers(6);
    for (int i = 0; i < 4; i++) begin
      // wait for a gate to be on, then reset between the edges
      do @(negedge clk); while (gate === '0);
      wait_cycles(rng.below(20));
      apply_reset(1 + i % 2, 1.0 + 2.2 * i);
      check(gate === '0, "gates on after a reset");
      plant_reset();
      closed_loop_start(256);
      wait_triggers(4);
    end
  endtask

  task automatic test_apb_first_cycle_after_reset();
    logic [31:0] data;
    logic        slverr;
    max_cycles = 20_000;

    apply_reset_access(2, TB_REG_ID, 1'b0, '0, data, slverr);
    check(data == TB_ID_BASE + 32'(AXES) && slverr == 1'b0, $sformatf(
          "ID read 0x%08x PSLVERR %b in the first cycle", data, slverr));
    apply_reset_access(3, TB_REG_IRQ_ENABLE, 1'b1, 32'h15, data, slverr);
    check(slverr == 1'b0, "write in the first cycle refused");
    apb_expect(TB_REG_IRQ_ENABLE, 32'h15, "written in the first cycle");
    apply_reset_access(2, TB_REG_TIMEBASE, 1'b0, '0, data, slverr);
    check(data == 32'h0, $sformatf("TIMEBASE 0x%08x in the first cycle", data));

    // a PERIOD write in the first cycle restarts the time base at once
    apply_reset_access(2, TB_REG_PERIOD, 1'b1, 32'd14375, data, slverr);
    check(slverr == 1'b0, "PERIOD write refused in the first cycle");
    apb_read_at(cycle + 3, TB_REG_TIMEBASE, data);
    check(data == 32'(longint'(apb_driver.last_cycle) - cycle0 - 1), $sformatf(
          "TIMEBASE 0x%08x in cycle %0d after a PERIOD write in the first cycle", data,
          longint'(apb_driver.last_cycle) - cycle0));
    apply_reset_access(2, TB_REG_SAMPLE_WINDOW, 1'b1, 32'd0, data, slverr);
    check(slverr == 1'b1, "out-of-range write accepted in the first cycle");
    apply_reset_access(2, 12'hFFC, 1'b0, '0, data, slverr);
    check(slverr == 1'b1 && data == 32'h0, "unmapped read in the first cycle");
  endtask

  task automatic test_sample_first_cycle_after_reset();
    max_cycles = 20_000;

    // a mapped channel is ignored, since no axis runs
    @(posedge clk);
    #3 rst_n = 1'b0;
    @(negedge clk);
    schedule_sample(cycle + 1, 0, 30000);
    schedule_sample(cycle + 2, 1, 30000);
    @(posedge clk);
    @(posedge clk);
    rst_n <= #1 1'b1;
    wait_cycles(10);
    expect_sample_status(32'h0, "sample in the first cycle");

    // an unmapped channel is stray
    @(posedge clk);
    #3 rst_n = 1'b0;
    @(negedge clk);
    schedule_sample(cycle + 1, 15, 1);
    @(posedge clk);
    rst_n <= #1 1'b1;
    wait_cycles(10);
    expect_sample_status(32'h1, "unmapped channel in the first cycle");

    // samples in reset are ignored
    @(posedge clk);
    #3 rst_n = 1'b0;
    @(negedge clk);
    schedule_sample(cycle + 1, 15, 1);
    schedule_sample(cycle + 2, 14, 1);
    repeat (4) @(posedge clk);
    rst_n <= #1 1'b1;
    wait_cycles(10);
    expect_sample_status(32'h0, "samples in reset");
  endtask

  // ==========================================================================
  // APB errors
  // ==========================================================================
  task automatic expect_refused(logic [11:0] addr, logic [31:0] data, string what,
                                logic [3:0] strobe = 4'hF);
    ops.expect_refused(addr, data, what, strobe);
  endtask

  task automatic test_apb_errors();
    logic [31:0] data;
    logic [11:0] unmapped  [$];
    logic [11:0] read_only [$];
    logic [ 3:0] strobes   [$];
    max_cycles = 60_000;

    // unmapped addresses, reads and writes
    unmapped = '{12'h002, 12'h041, 12'h0FC, 12'hFFC, 12'h07C, cal_reg(CHANNELS),
                 axis_reg(0, 12'h044), axis_reg(0, 12'h07C), axis_reg(AXES, TB_REG_CTRL),
                 axis_reg(0, 12'h001)};
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1);
      check(data == 32'h0, $sformatf("unmapped read 0x%03x returned 0x%08x", unmapped[i], data));
      expect_refused(unmapped[i], 32'h1, "unmapped");
    end

    // read-only registers
    read_only = '{TB_REG_ID, TB_REG_TRIP_STATUS, TB_REG_FAULT_STEP, TB_REG_TIMEBASE,
                  axis_reg(0, TB_REG_STATUS), axis_reg(0, TB_REG_ID_IQ), axis_reg(0, TB_REG_UD_UQ),
                  axis_reg(0, TB_REG_STEP_ANGLE), axis_reg(0, TB_REG_COMPARE_AB),
                  axis_reg(0, TB_REG_COMPARE_C), axis_reg(0, TB_REG_STEP_COUNT),
                  axis_reg(AXES - 1, TB_REG_BAD_COUNT)};
    foreach (read_only[i]) expect_refused(read_only[i], 32'h0, "read-only");

    // partial strobes, on every kind of writable register
    strobes = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
    foreach (strobes[i]) begin
      logic [3:0] strobe;
      strobe = strobes[i];
      expect_refused(TB_REG_IRQ_ENABLE, 32'h1, "strobe", strobe);
      expect_refused(axis_reg(0, TB_REG_REF), 32'h0101_0101, "strobe", strobe);
      expect_refused(TB_REG_TRIP_CTRL, 32'h1, "strobe", strobe);
      expect_refused(TB_REG_IRQ_STATUS, 32'h1, "strobe", strobe);
      expect_refused(TB_REG_PERIOD, 32'd300, "strobe", strobe);
    end

    // values out of range
    expect_refused(TB_REG_PERIOD, 32'd255, "PERIOD below 256");
    expect_refused(TB_REG_PERIOD, 32'h0001_0100, "PERIOD bit 16");
    expect_refused(TB_REG_PERIOD, 32'd14374, "PERIOD below TRIGGER_COUNT");
    expect_refused(TB_REG_DEAD_TIME, 32'd1024, "DEAD_TIME");
    expect_refused(TB_REG_TRIGGER_COUNT, 32'd14376, "TRIGGER_COUNT above PERIOD");
    expect_refused(TB_REG_TRIGGER_COUNT, 32'h8000_0000, "TRIGGER_COUNT bit 31");
    expect_refused(TB_REG_SAMPLE_WINDOW, 32'd0, "SAMPLE_WINDOW 0");
    expect_refused(TB_REG_SAMPLE_WINDOW, 32'd28623, "SAMPLE_WINDOW past the bound");
    expect_refused(TB_REG_DUTY, {16'd32769, 16'd0}, "DUTY_MAX");
    expect_refused(TB_REG_DUTY, {16'd100, 16'd101}, "DUTY_MIN above DUTY_MAX");
    expect_refused(TB_REG_DUTY, {16'd32768, 16'd32769}, "DUTY_MIN");
    expect_refused(TB_REG_SUM_LIMIT, 32'h0002_0000, "SUM_LIMIT");
    expect_refused(TB_REG_BAD_LIMIT, 32'd0, "BAD_LIMIT 0");
    expect_refused(TB_REG_BAD_LIMIT, 32'd16, "BAD_LIMIT 16");
    expect_refused(TB_REG_TRIP_CTRL, 32'(1 << AXES), "SOFT_TRIP past AXES");
    expect_refused(TB_REG_TRIP_CTRL, 32'(1 << (TB_TRIP_CLEAR + AXES)), "TRIP_CLEAR past AXES");
    expect_refused(TB_REG_TRIP_CTRL, 32'h0001_0000, "TRIP_CTRL bit 16");
    expect_refused(TB_REG_FAULT_RECORD, 32'h0, "FAULT_RECORD 0");
    expect_refused(TB_REG_FAULT_RECORD, 32'h8000_0001, "FAULT_RECORD with other bits");
    expect_refused(TB_REG_IRQ_STATUS, 32'h20, "IRQ_STATUS bit 5");
    expect_refused(TB_REG_IRQ_ENABLE, 32'h20, "IRQ_ENABLE bit 5");
    expect_refused(TB_REG_SAMPLE_STATUS, 32'h4, "SAMPLE_STATUS bit 2");
    expect_refused(cal_reg(CHANNELS - 1), 32'h0, "CAL strobe", 4'h3);
    expect_refused(axis_reg(0, TB_REG_CTRL), 32'h4, "CTRL bit 2");
    expect_refused(axis_reg(0, TB_REG_SHIFT), 32'h0000_0020, "SHIFT bit 5");
    expect_refused(axis_reg(0, TB_REG_SHIFT), 32'h2000_0000, "SHIFT bit 29");
    expect_refused(axis_reg(0, TB_REG_LIMIT), 32'h0000_8000, "LIMIT bit 15");
    expect_refused(axis_reg(0, TB_REG_LIMIT), 32'h8000_0000, "LIMIT bit 31");
    expect_refused(axis_reg(0, TB_REG_OC_LIMIT), 32'h0000_8000, "OC_LIMIT bit 15");
    expect_refused(axis_reg(0, TB_REG_ANGLE_CFG), angle_cfg_word(0, 513), "ADVANCE 513");
    expect_refused(axis_reg(0, TB_REG_ANGLE_CFG), 32'h0400_0000, "ANGLE_CFG bit 26");

    // legal edges of the same fields
    apb_write(TB_REG_DUTY, {16'd32768, 16'd32768}, 0);
    apb_write(axis_reg(0, TB_REG_ANGLE_CFG), angle_cfg_word(16'hFFFF, 512), 0);
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
    apb_write(TB_REG_TRIP_CTRL, 32'h0, 0);
    apb_write(axis_reg(0, TB_REG_SHIFT), 32'h1F1F_1F1F, 0);
    apb_expect(TB_REG_TRIP_CTRL, 32'h0, "write-only reads zero");

    // ENABLE while tripped
    apb_write(TB_REG_TRIP_CTRL, 32'h1, 0);
    expect_refused(axis_reg(0, TB_REG_CTRL), 32'h1, "ENABLE while tripped");
    expect_refused(axis_reg(0, TB_REG_CTRL), 32'h3, "ENABLE and lock while tripped");
    apb_write(axis_reg(0, TB_REG_CTRL), 32'h2, 0);
    apb_write(TB_REG_TRIP_CTRL, 32'h100, 0);

    // time base registers while an axis is enabled, running or in flight
    open_loop_start(256, 256, 8, -1, 1'b0);
    write_axis_cfg(AXES - 1, axis_cfg_reset());
    set_ctrl(AXES - 1, 1'b1);
    expect_refused(TB_REG_PERIOD, 32'd300, "PERIOD while enabled");
    expect_refused(TB_REG_DEAD_TIME, 32'd9, "DEAD_TIME while enabled");
    expect_refused(TB_REG_TRIGGER_COUNT, 32'd100, "TRIGGER_COUNT while enabled");
    wait_triggers(1);
    one_window_axis_disable_in_flight();
  endtask

  // Running, then disabled with a step in flight: still refused until the
  // step is decided
  task automatic one_window_axis_disable_in_flight();
    longint trigger;
    longint issue;
    wait_trigger(trigger);
    void'(send_phases(AXES - 1, trigger + 1, 0, 0, 0));
    issue = trigger + ISSUE_AFTER_TRIGGER;
    apb_write_at(issue + 2, axis_reg(AXES - 1, TB_REG_CTRL), 32'h0, 0);
    apb_write_at(issue + 10, TB_REG_DEAD_TIME, 32'd9, 1);
    apb_write_at(issue + STEP_LATENCY - 2, TB_REG_DEAD_TIME, 32'd9, 1);
    apb_write_at(issue + STEP_LATENCY + 1, TB_REG_DEAD_TIME, 32'd9, 0);
    apb_expect(TB_REG_DEAD_TIME, 32'd9, "DEAD_TIME after the step");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `BYA_FOC_TEST(smoke)
  `BYA_FOC_TEST(iq_step)
  `BYA_FOC_TEST(id_step)
  `BYA_FOC_TEST(vlimit_conditional_integration)
  `BYA_FOC_TEST(integrator_clamp)
  `BYA_FOC_TEST(duty_clamp_min)
  `BYA_FOC_TEST(duty_clamp_max)
  `BYA_FOC_TEST(angle_wrap_advance)
  `BYA_FOC_TEST(angle_flag_between_valid)
  `BYA_FOC_TEST(bad_incomplete)
  `BYA_FOC_TEST(bad_angle)
  `BYA_FOC_TEST(bad_sum)
  `BYA_FOC_TEST(bad_limit_trip)
  `BYA_FOC_TEST(stray_and_late_samples)
  `BYA_FOC_TEST(error_then_clean_samples)
  `BYA_FOC_TEST(disable_enable_mid_step)
  `BYA_FOC_TEST(reenable_stale_step)
  `BYA_FOC_TEST(update_lock)
  `BYA_FOC_TEST(period_256)
  `BYA_FOC_TEST(period_65535)
  `BYA_FOC_TEST(dead_time_0)
  `BYA_FOC_TEST(dead_time_1023)
  `BYA_FOC_TEST(trigger_count_0)
  `BYA_FOC_TEST(trigger_count_period)
  `BYA_FOC_TEST(sample_window_bound)
  `BYA_FOC_TEST(sample_window_past_bound)
  `BYA_FOC_TEST(reset_alone)
  `BYA_FOC_TEST(reset_mid_step)
  `BYA_FOC_TEST(reset_mid_pulse)
  `BYA_FOC_TEST(apb_first_cycle_after_reset)
  `BYA_FOC_TEST(sample_first_cycle_after_reset)
  `BYA_FOC_TEST(apb_errors)
