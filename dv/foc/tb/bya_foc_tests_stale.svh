// ============================================================================
// bya_foc_tests_stale.svh : stops and restarts during a step in flight
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  localparam int STALE_PERIOD = 256;
  localparam int STALE_WINDOW = 2 * STALE_PERIOD - TB_WINDOW_MARGIN;
  localparam int STALE_REGS   = 7;

  // Registers that a committed step changes
  function automatic logic [11:0] stale_reg(int index);
    case (index)
      0:       return axis_reg(0, TB_REG_ID_IQ);
      1:       return axis_reg(0, TB_REG_UD_UQ);
      2:       return axis_reg(0, TB_REG_STEP_ANGLE);
      3:       return axis_reg(0, TB_REG_COMPARE_AB);
      4:       return axis_reg(0, TB_REG_COMPARE_C);
      5:       return axis_reg(0, TB_REG_STEP_COUNT);
      default: return axis_reg(0, TB_REG_BAD_COUNT);
    endcase
  endfunction

  task automatic read_stale_regs(output logic [31:0] value[STALE_REGS]);
    for (int i = 0; i < STALE_REGS; i++) apb_read(stale_reg(i), value[i], 0);
  endtask

  task automatic expect_stale_regs(logic [31:0] value[STALE_REGS], string what);
    for (int i = 0; i < STALE_REGS; i++) apb_expect(stale_reg(i), value[i], what);
  endtask

  // Axis 0 integrates iq alone, so every committed step adds 1,000 to uq
  task automatic stale_start(int window, int trigger_count = -1);
    axis_cfg_t cfg;
    open_loop_start(STALE_PERIOD, window, 8, trigger_count, 1'b0);
    cfg        = axis_cfg_reset();
    cfg.iq_ref = 4000;
    cfg.ki_q   = 16384;
    write_axis_cfg(0, cfg);
    set_ctrl(0, 1'b1);
  endtask

  // Axis 0's phases in the last three cycles of its window
  task automatic late_window(int window, output longint trigger, output longint issue);
    wait_trigger(trigger);
    void'(send_phases(0, trigger + window - 2, 0, 0, 0));
    issue = trigger + window + 5;
  endtask

  // Axis 0's phases right after the trigger
  task automatic early_window(output longint trigger, output longint issue);
    one_window(0, trigger);
    issue = trigger + ISSUE_AFTER_TRIGGER;
  endtask

  task automatic late_steps(int count);
    longint trigger;
    longint issue;
    repeat (count) begin
      late_window(STALE_WINDOW, trigger, issue);
      wait_until(issue + STEP_LATENCY + 2);
    end
  endtask

  // No pulse, no counter and no register change from the dropped step
  task automatic expect_dropped(longint issue, longint done_before,
                                logic [31:0] saved[STALE_REGS], string what);
    wait_until(issue + STEP_LATENCY + 4);
    check(step_done_count[0] == done_before, $sformatf("%s: step_done for the stale step", what));
    expect_stale_regs(saved, what);
    apb_expect(TB_REG_IRQ_STATUS, 32'h0, what,
               32'((1 << TB_IRQ_STEP_DONE) | (1 << TB_IRQ_BAD_STEP) | (1 << TB_IRQ_LIMITED)));
  endtask

  // Start at the trigger after the dropped step, then a step from cleared
  // integrators
  task automatic expect_restart(longint issue, longint want_trigger, longint done_before,
                                int window, string what);
    longint      restart;
    longint      restart_issue;
    logic [31:0] data;

    wait_trigger(restart);
    check(restart == want_trigger, $sformatf("%s: restart trigger in cycle %0d, expected %0d",
                                             what, restart, want_trigger));
    check(restart > issue + COMMIT_OFFSET, $sformatf(
          "%s: restart trigger in cycle %0d before the commit cycle %0d", what, restart,
          issue + COMMIT_OFFSET));
    apb_read_at(restart + 2, axis_reg(0, TB_REG_STATUS), data);
    check(data[3:0] == 4'b0001, $sformatf("%s: STATUS 0x%08x after the restart", what, data));

    if (window == STALE_WINDOW) begin
      void'(send_phases(0, restart + window - 2, 0, 0, 0));
      restart_issue = restart + window + 5;
    end else begin
      void'(send_phases(0, restart + 4, 0, 0, 0));
      restart_issue = restart + 4 + ISSUE_AFTER_TRIGGER - 1;
    end
    wait_until(restart_issue + STEP_LATENCY + 2);
    check(step_done_count[0] == done_before + 1, $sformatf("%s: no step after the restart", what));
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 1000), {what, ": integrator cleared"});
  endtask

  // ==========================================================================
  // Disable and enable
  // ==========================================================================
  // The issue comes as late as the window bound allows, and the stop falls
  // in the issue cycle itself. The restart trigger is then the nearest one
  // to the commit cycle that the time base can give.
  task automatic test_restart_within_flight();
    longint      trigger;
    longint      issue;
    longint      done_before;
    logic [31:0] saved [STALE_REGS];
    logic [31:0] data;

    max_cycles = 40_000;
    stale_start(STALE_WINDOW);
    late_steps(2);
    apb_expect(axis_reg(0, TB_REG_UD_UQ), pair_word(0, 2000), "two steps");
    read_stale_regs(saved);
    apb_write(TB_REG_IRQ_STATUS, 32'h1F, 0);

    // stop in the issue cycle, enable again
    late_window(STALE_WINDOW, trigger, issue);
    done_before = step_done_count[0];
    apb_write_at(issue, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    apb_read_at(issue + 3, axis_reg(0, TB_REG_STATUS), data);
    check(data[3:0] == 4'b1000, $sformatf("STATUS 0x%08x after a stop in the issue cycle", data));
    apb_write_at(issue + 7, axis_reg(0, TB_REG_CTRL), 32'h1, 0);

    // enabled, still stopped, in the commit cycle
    apb_read_at(issue + COMMIT_OFFSET, axis_reg(0, TB_REG_STATUS), data);
    check(data[3:0] == 4'b1000, $sformatf("STATUS 0x%08x in the commit cycle", data));
    expect_dropped(issue, done_before, saved, "stop in the issue cycle");
    apb_expect(axis_reg(0, TB_REG_CTRL), 32'h1, "enabled after the commit cycle");

    expect_restart(issue, trigger + 2 * STALE_PERIOD, done_before, STALE_WINDOW, "late issue");
  endtask

  // ==========================================================================
  // Trip, trip clear and enable
  // ==========================================================================
  task automatic test_trip_clear_within_flight();
    longint      trigger;
    longint      issue;
    longint      done_before;
    logic [31:0] saved [STALE_REGS];
    logic [31:0] data;

    max_cycles = 40_000;
    stale_start(STALE_WINDOW);
    late_steps(2);
    read_stale_regs(saved);
    apb_write(TB_REG_IRQ_STATUS, 32'h1F, 0);
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);

    late_window(STALE_WINDOW, trigger, issue);
    done_before = step_done_count[0];
    apb_write_at(issue + 1, TB_REG_TRIP_CTRL, 32'(1 << TB_TRIP_SOFT), 0);
    apb_read_at(issue + 4, axis_reg(0, TB_REG_STATUS), data);
    check((data & 32'h007F_000F) == (32'(1 << (TB_STATUS_CAUSE + TB_CAUSE_SOFTWARE)) | 32'hA),
          $sformatf("STATUS 0x%08x after the trip", data));
    apb_write_at(issue + 8, TB_REG_TRIP_CTRL, 32'(1 << TB_TRIP_CLEAR), 0);
    apb_write_at(issue + 12, axis_reg(0, TB_REG_CTRL), 32'h1, 0);

    // cleared and enabled, still stopped, in the commit cycle
    apb_read_at(issue + COMMIT_OFFSET, axis_reg(0, TB_REG_STATUS), data);
    check((data & 32'h007F_000F) == 32'h8, $sformatf("STATUS 0x%08x in the commit cycle", data));
    expect_dropped(issue, done_before, saved, "trip and clear in flight");
    apb_expect(TB_REG_FAULT_RECORD,
               32'((1 << TB_FAULT_VALID) | (1 << (TB_FAULT_CAUSE + TB_CAUSE_SOFTWARE))),
               "fault record of the trip in flight");
    apb_expect(TB_REG_FAULT_STEP, saved[5], "STEP_COUNT of the trip cycle");

    expect_restart(issue, trigger + 2 * STALE_PERIOD, done_before, STALE_WINDOW, "trip clear");
  endtask

  // ==========================================================================
  // Time base writes during a stale step
  // ==========================================================================
  // With the trigger at count 32 of the up half, an accepted PERIOD or
  // TRIGGER_COUNT write here would bring a trigger, and with the enable a
  // restart, inside the flight. Both must be refused while the stale step
  // is in flight, although no axis is enabled or running.
  localparam int STALE_TRIGGER = 32;
  localparam int STALE_SHORT   = 64;

  task automatic test_timebase_write_within_flight();
    longint      trigger;
    longint      issue;
    longint      done_before;
    longint      triggers_before;
    longint      restart;
    logic [31:0] saved [STALE_REGS];
    logic [31:0] data;

    max_cycles = 40_000;
    stale_start(STALE_SHORT, STALE_TRIGGER);
    repeat (2) begin
      early_window(trigger, issue);
      wait_until(issue + STEP_LATENCY + 2);
    end
    read_stale_regs(saved);
    apb_write(TB_REG_IRQ_STATUS, 32'h1F, 0);

    // refused with every axis disabled, then enabled again
    early_window(trigger, issue);
    done_before = step_done_count[0];
    apb_write_at(issue, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    triggers_before = trigger_count;
    apb_write_at(issue + 3, TB_REG_PERIOD, 32'(STALE_PERIOD), 1);
    apb_write_at(issue + 7, TB_REG_TRIGGER_COUNT, 32'(STALE_TRIGGER + 40), 1);
    apb_expect(TB_REG_PERIOD, 32'(STALE_PERIOD), "PERIOD in flight");
    apb_expect(TB_REG_TRIGGER_COUNT, 32'(STALE_TRIGGER), "TRIGGER_COUNT in flight");
    apb_write(axis_reg(0, TB_REG_CTRL), 32'h1, 0);
    apb_read_at(issue + COMMIT_OFFSET, axis_reg(0, TB_REG_STATUS), data);
    check(data[3:0] == 4'b1000, $sformatf("STATUS 0x%08x in the commit cycle", data));
    check(trigger_count == triggers_before, "trigger during the stale step");
    expect_dropped(issue, done_before, saved, "time base writes in flight");
    expect_restart(issue, trigger + 2 * STALE_PERIOD, done_before, STALE_SHORT, "time base");

    // refused in the commit cycle, accepted in the cycles after it
    early_window(trigger, issue);
    apb_write_at(issue, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    apb_write_at(issue + COMMIT_OFFSET, TB_REG_PERIOD, 32'(STALE_PERIOD), 1);
    apb_write_at(issue + COMMIT_OFFSET + 3, TB_REG_PERIOD, 32'(STALE_PERIOD), 0);
    wait_trigger(restart);
    check(restart == issue + COMMIT_OFFSET + 4 + STALE_TRIGGER, $sformatf(
          "trigger in cycle %0d after the PERIOD write in cycle %0d", restart,
          issue + COMMIT_OFFSET + 3));
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `BYA_FOC_TEST(restart_within_flight)
  `BYA_FOC_TEST(trip_clear_within_flight)
  `BYA_FOC_TEST(timebase_write_within_flight)
