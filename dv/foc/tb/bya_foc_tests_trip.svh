// ============================================================================
// bya_foc_tests_trip.svh : trip causes, gate-off latency and trip clear
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Gate-off latency of every axis in the mask from the cause's cycle
  task automatic measure_gate_off(string name, int mask, longint from, int bound);
    longint last_on [AXES];
    longint worst;
    for (int a = 0; a < AXES; a++) last_on[a] = from - 1;
    while (cycle < from) @(negedge clk);
    while (cycle <= from + bound + 32) begin
      for (int a = 0; a < AXES; a++) if (gate[a] !== '0) last_on[a] = cycle;
      @(negedge clk);
    end
    worst = 0;
    for (int a = 0; a < AXES; a++) begin
      if (!mask[a]) continue;
      if (last_on[a] >= from + bound + 8) begin
        tb_error($sformatf("%s: axis %0d gates still on %0d cycles after the cause", name, a,
                           last_on[a] - from));
      end
      if (last_on[a] + 1 - from > worst) worst = last_on[a] + 1 - from;
    end
    measure(name, worst, bound);
  endtask

  // Closed loop with every axis's gates switching, and the cycle in the
  // middle of a PWM period after the steps
  task automatic running_with_gates(output longint quiet);
    longint trigger;
    closed_loop_start(256);
    for (int a = 0; a < AXES; a++) apb_write(axis_reg(a, TB_REG_OC_LIMIT), 32'd20000, 0);
    wait_triggers(6);
    wait_trigger(trigger);
    wait_until(trigger + 300);
    quiet = cycle;
  endtask

  function automatic logic [31:0] cause_bit(int cause);
    return 32'(1) << (TB_STATUS_CAUSE + cause);
  endfunction

  task automatic expect_tripped(int axis, int causes, string what);
    apb_expect(axis_reg(axis, TB_REG_STATUS),
               32'(1 << TB_STATUS_TRIPPED) | (32'(causes) << TB_STATUS_CAUSE), what,
               32'h007F_0007);
    apb_expect(axis_reg(axis, TB_REG_CTRL), 32'h0, {what, ", ENABLE cleared"}, 32'h1);
    check(tripped[axis] === 1'b1, $sformatf("%s: tripped_o[%0d] low", what, axis));
  endtask

  task automatic expect_running(int axis, string what);
    apb_expect(axis_reg(axis, TB_REG_STATUS), 32'(1 << TB_STATUS_RUNNING), what, 32'h007F_0003);
  endtask

  task automatic expect_fault_record(int axis, int causes, logic [31:0] step, string what);
    apb_expect(TB_REG_FAULT_RECORD, 32'h8000_0000 | (32'(causes) << TB_FAULT_CAUSE) | 32'(axis),
               what);
    apb_expect(TB_REG_FAULT_STEP, step, {what, ", FAULT_STEP"});
  endtask

  function automatic int other_axis();
    return (AXES > 1) ? 1 : 0;
  endfunction

  // ==========================================================================
  // Causes
  // ==========================================================================
  task automatic test_trip_overcurrent();
    longint      start;
    longint      at;
    logic [31:0] steps;
    int          axis;

    max_cycles = 60_000;
    axis = AXES - 1;
    running_with_gates(start);
    apb_read(axis_reg(axis, TB_REG_STEP_COUNT), steps, 0);
    at = cycle + 2;
    schedule_sample(at, 3 * axis + 1, 25000);
    measure_gate_off("trip_overcurrent_gate_off", 1 << axis, at, 8);
    expect_tripped(axis, 1 << TB_CAUSE_OVERCURRENT, "overcurrent");
    expect_fault_record(axis, 1 << TB_CAUSE_OVERCURRENT, steps, "overcurrent");
    apb_expect(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_TRIP), "TRIP", 32'(1 << TB_IRQ_TRIP));
    for (int a = 0; a < AXES; a++) if (a != axis) expect_running(a, "other axes");

    // negative side, a stray sample and an error-flagged one count too
    if (AXES > 1) begin
      apb_read(axis_reg(0, TB_REG_STEP_COUNT), steps, 0);
      at = cycle + 2;
      schedule_sample(at, 0, -25000, 1'b1);
      measure_gate_off("trip_overcurrent_flagged_gate_off", 1, at, 8);
      expect_tripped(0, 1 << TB_CAUSE_OVERCURRENT, "flagged overcurrent");
    end

    // the limit itself passes
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
    enable_axes(all_axes());
    wait_triggers(2);
    schedule_sample(cycle + 2, 3 * axis, 20000);
    schedule_sample(cycle + 3, 3 * axis + 2, -20000);
    wait_cycles(20);
    expect_running(axis, "at the limit");
  endtask

  task automatic test_trip_driver_fault();
    longint      start;
    longint      at;
    logic [31:0] steps;
    int          axis;

    max_cycles = 60_000;
    axis = other_axis();
    running_with_gates(start);
    apb_read(axis_reg(axis, TB_REG_STEP_COUNT), steps, 0);

    // a glitch between two edges is never sampled
    @(posedge clk);
    #1.5 gate_fault_n[axis] = 1'b0;
    #2.0 gate_fault_n[axis] = 1'b1;
    wait_cycles(8);
    expect_running(axis, "glitch between edges");

    // low at the edge ending cycle `at`
    @(negedge clk);
    at = cycle + 1;
    set_fault(axis, 1'b0, 2.5);
    measure_gate_off("trip_driver_fault_gate_off", 1 << axis, at, 4);
    expect_tripped(axis, 1 << TB_CAUSE_DRIVER_FAULT, "driver fault");
    expect_fault_record(axis, 1 << TB_CAUSE_DRIVER_FAULT, steps, "driver fault");
    set_fault(axis, 1'b1, 1.0);
    for (int a = 0; a < AXES; a++) if (a != axis) expect_running(a, "other axes");

    // a one-cycle pulse on a stopped axis trips it
    if (AXES > 1) begin
      set_ctrl(0, 1'b0);
      @(negedge clk);
      set_fault(0, 1'b0, 3.0);
      set_fault(0, 1'b1, 3.0);
      wait_cycles(6);
      expect_tripped(0, 1 << TB_CAUSE_DRIVER_FAULT, "pulse on a stopped axis");
    end
  endtask

  task automatic test_trip_system();
    longint      start;
    longint      at;
    logic [31:0] steps;
    logic [31:0] data;

    max_cycles = 60_000;
    running_with_gates(start);
    apb_read(axis_reg(0, TB_REG_STEP_COUNT), steps, 0);
    @(negedge clk);
    at = cycle + 1;
    fork
      system_trip_pulse(1);
      apb_read_at(at + 1, TB_REG_TRIP_STATUS, data);
    join_none
    measure_gate_off("trip_system_gate_off", all_axes(), at, 3);
    wait fork;
    check(data == (32'(1 << TB_TRIP_SYSTEM) | 32'(all_axes())), $sformatf(
          "TRIP_STATUS 0x%08x the cycle after the system trip", data));
    for (int a = 0; a < AXES; a++) expect_tripped(a, 1 << TB_CAUSE_SYSTEM, "system trip");
    expect_fault_record(0, 1 << TB_CAUSE_SYSTEM, steps, "system trip");
    apb_expect(TB_REG_TRIP_STATUS, 32'(all_axes()), "system trip low again");
  endtask

  task automatic test_trip_software();
    longint      start;
    longint      at;
    logic [31:0] steps;
    int          axis;

    max_cycles = 60_000;
    axis = other_axis();
    running_with_gates(start);
    apb_read(axis_reg(axis, TB_REG_STEP_COUNT), steps, 0);
    at = cycle + 3;
    fork
      apb_write_at(at, TB_REG_TRIP_CTRL, 32'(1 << (TB_TRIP_SOFT + axis)), 0);
    join_none
    measure_gate_off("trip_software_gate_off", 1 << axis, at, 3);
    wait fork;
    expect_tripped(axis, 1 << TB_CAUSE_SOFTWARE, "software trip");
    expect_fault_record(axis, 1 << TB_CAUSE_SOFTWARE, steps, "software trip");

    // several axes in one write: the record takes the lowest
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes()), 0);
    for (int a = 0; a < AXES; a++) expect_tripped(a, 1 << TB_CAUSE_SOFTWARE, "every axis");
    apb_read(axis_reg(0, TB_REG_STEP_COUNT), steps, 0);
    expect_fault_record(0, 1 << TB_CAUSE_SOFTWARE, steps, "lowest axis");
  endtask

  // ==========================================================================
  // Trip clear
  // ==========================================================================
  task automatic test_trip_clear_cause_gone();
    longint      start;
    logic [31:0] count;

    max_cycles = 60_000;
    running_with_gates(start);
    system_trip_pulse(2);
    wait_cycles(4);
    for (int a = 0; a < AXES; a++) expect_tripped(a, 1 << TB_CAUSE_SYSTEM, "system trip");
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_STATUS), 32'h0, "cleared", 32'h007F_0007);
      check(tripped[a] === 1'b0, $sformatf("tripped_o[%0d] after the clear", a));
    end

    // no restart without a new enable
    apb_read(axis_reg(0, TB_REG_STEP_COUNT), count, 0);
    wait_triggers(3);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_STATUS), 32'h0, "not restarted", 32'h0000_0007);
      check(gate[a] === '0, "gates on before a new enable");
    end
    apb_expect(axis_reg(0, TB_REG_STEP_COUNT), count, "no step after the clear");

    // interrupt and fault record clears
    apb_write(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_TRIP), 0);
    apb_expect(TB_REG_IRQ_STATUS, 32'h0, "TRIP cleared", 32'(1 << TB_IRQ_TRIP));
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
    apb_expect(TB_REG_FAULT_RECORD, 32'h0, "fault record cleared");
    apb_read(TB_REG_FAULT_STEP, count, 0);

    enable_axes(all_axes());
    wait_triggers(6);
    for (int a = 0; a < AXES; a++) begin
      apb_expect(axis_reg(a, TB_REG_STATUS), 32'h5, "running again", 32'h0000_0007);
    end
  endtask

  task automatic test_trip_clear_cause_present();
    longint start;

    max_cycles = 60_000;
    running_with_gates(start);

    // fault held low: the clear trips again with exactly the present cause
    set_fault(0, 1'b0);
    wait_cycles(6);
    system_trip_pulse(1);
    wait_cycles(4);
    expect_tripped(0, (1 << TB_CAUSE_DRIVER_FAULT) | (1 << TB_CAUSE_SYSTEM), "fault and system");
    apb_write(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
    apb_write(TB_REG_IRQ_STATUS, 32'h1F, 0);
    apb_write(TB_REG_TRIP_CTRL, 32'(1 << TB_TRIP_CLEAR), 0);
    expect_tripped(0, 1 << TB_CAUSE_DRIVER_FAULT, "clear under a fault");
    apb_expect(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_TRIP), "TRIP again", 32'(1 << TB_IRQ_TRIP));
    expect_fault_record(0, 1 << TB_CAUSE_DRIVER_FAULT, read_now(axis_reg(0, TB_REG_STEP_COUNT)),
                        "re-trip into an empty record");

    // gone after the synchronizer
    set_fault(0, 1'b1);
    wait_cycles(4);
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    for (int a = 0; a < AXES; a++) apb_expect(axis_reg(a, TB_REG_STATUS), 32'h0, "cleared",
                                              32'h007F_0003);

    // system trip held high through the clear
    @(posedge clk);
    system_trip <= 1'b1;
    wait_cycles(3);
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    wait_cycles(2);
    @(posedge clk);
    system_trip <= 1'b0;
    wait_cycles(2);
    for (int a = 0; a < AXES; a++) expect_tripped(a, 1 << TB_CAUSE_SYSTEM, "clear under system");

    // SOFT_TRIP and TRIP_CLEAR of one axis in one write: the trip wins
    apb_write(TB_REG_TRIP_CTRL, 32'(1 | (1 << TB_TRIP_CLEAR)), 0);
    expect_tripped(0, 1 << TB_CAUSE_SOFTWARE, "soft trip with its clear");
    if (AXES > 1) apb_expect(axis_reg(1, TB_REG_STATUS), 32'h2, "other axis kept", 32'h0000_0003);
    apb_write(TB_REG_TRIP_CTRL, 32'(all_axes() << TB_TRIP_CLEAR), 0);
    apb_write(TB_REG_TRIP_CTRL, 32'((all_axes() << TB_TRIP_CLEAR) | 1), 0);
    expect_tripped(0, 1 << TB_CAUSE_SOFTWARE, "soft trip of a clear axis with its clear");
  endtask

  // ==========================================================================
  // Events in one cycle
  // ==========================================================================
  task automatic test_events_in_one_cycle();
    longint      trigger;
    longint      issue;
    longint      at;
    logic [31:0] data;

    max_cycles = 40_000;
    open_loop_start(256, 256, 8, -1, 1'b0);
    write_axis_cfg(0, axis_cfg_reset());

    // a write clearing ENABLE in the start trigger cycle: no start
    set_ctrl(0, 1'b1);
    wait_trigger(trigger);
    wait_settled(trigger);
    set_ctrl(0, 1'b0);
    set_ctrl(0, 1'b1);
    trigger += 2 * 256;
    apb_write_at(trigger, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    apb_expect(axis_reg(0, TB_REG_STATUS), 32'h0, "start with a disable", 32'h0000_0001);

    // IRQ_STATUS cleared in the cycle a commit sets it: stays set
    set_ctrl(0, 1'b1);
    one_window(0, trigger);
    issue = trigger + ISSUE_AFTER_TRIGGER;
    apb_write(TB_REG_IRQ_STATUS, 32'h1F, 0);
    apb_write_at(issue + STEP_LATENCY - 1, TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_STEP_DONE), 0);
    apb_expect(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_STEP_DONE), "W1C with a commit",
               32'(1 << TB_IRQ_STEP_DONE));
    apb_write(TB_REG_IRQ_STATUS, 32'(1 << TB_IRQ_STEP_DONE), 0);
    apb_expect(TB_REG_IRQ_STATUS, 32'h0, "W1C alone", 32'(1 << TB_IRQ_STEP_DONE));

    // a stop in the valley cycle wins over the load, so the next run waits
    // for a commit of its own
    set_ctrl(0, 1'b0);
    set_ctrl(0, 1'b1);
    one_window(0, trigger);
    apb_write_at(trigger + 256, axis_reg(0, TB_REG_CTRL), 32'h0, 0);
    set_ctrl(0, 1'b1);
    repeat (2) begin
      wait_trigger(trigger);
      while (cycle < trigger + 2 * 256 - 8) begin
        check(gate[0] === '0, "gates on in a run without a commit");
        @(negedge clk);
      end
      apb_read(axis_reg(0, TB_REG_STATUS), data, 0);
      check(data[TB_STATUS_STARTED] == 1'b0, "started by the pending step of an earlier run");
    end
    set_ctrl(0, 1'b0);

    // FAULT_RECORD cleared in the cycle of a new trip: the new trip is kept
    apb_write(TB_REG_TRIP_CTRL, 32'h1, 0);
    apb_write(TB_REG_TRIP_CTRL, 32'(1 << TB_TRIP_CLEAR), 0);
    expect_fault_record(0, 1 << TB_CAUSE_SOFTWARE, read_now(axis_reg(0, TB_REG_STEP_COUNT)),
                        "first trip");
    @(negedge clk);
    at = cycle + 4;
    fork
      apb_write_at(at, TB_REG_FAULT_RECORD, TB_FAULT_CLEAR, 0);
      begin
        wait_until(at - 1);
        system_trip_pulse(1);
      end
    join
    expect_fault_record(0, 1 << TB_CAUSE_SYSTEM, read_now(axis_reg(0, TB_REG_STEP_COUNT)),
                        "clear with a trip");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  `BYA_FOC_TEST(trip_overcurrent)
  `BYA_FOC_TEST(trip_driver_fault)
  `BYA_FOC_TEST(trip_system)
  `BYA_FOC_TEST(trip_software)
  `BYA_FOC_TEST(trip_clear_cause_gone)
  `BYA_FOC_TEST(trip_clear_cause_present)
  `BYA_FOC_TEST(events_in_one_cycle)
