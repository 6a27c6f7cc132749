// ============================================================================
// bya_foc_ref_selftest.sv : self-test of the current-loop reference model
// ============================================================================

`timescale 1ns / 1ps

module bya_foc_ref_selftest;
  import bya_foc_ref_pkg::*;
  import bya_foc_ideal_pkg::*;

  localparam int AXES          = 3;
  localparam int RANDOM_STEPS  = 5000;
  localparam int PERIOD_STEP   = 1000;
  localparam int PERIOD_SHORT  = 256;

  bya_foc_ref_model model;
  tb_in_t           in;
  int               errors;
  int               checks;

  // samples waiting for their port cycle, and the per-axis feed
  tb_sample_t       scheduled[longint];
  bit               feed_on[AXES_MAX];
  int               feed_value[TB_CHANNELS_MAX];
  longint           last_trigger;

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: cycle %0d: %s", model.cycle, what);
    end
  endfunction

  function automatic void check_value(longint actual, longint expected, string what);
    check(actual == expected, $sformatf("%s is %0d (0x%0h), expected %0d (0x%0h)", what, actual, actual,
                                        expected, expected));
  endfunction

  // ==========================================================================
  // Cycle driver
  // ==========================================================================
  function automatic void idle_inputs();
    in.sample      = '0;
    in.system_trip = 1'b0;
    in.psel        = 1'b0;
    in.penable     = 1'b0;
    in.pwrite      = 1'b0;
    in.paddr       = '0;
    in.pwdata      = '0;
    in.pstrb       = '0;
  endfunction

  function automatic void start_model(int unsigned axes);
    model = new(axes);
    idle_inputs();
    for (int a = 0; a < AXES_MAX; a++) begin
      in.angle_value[a] = '0;
      in.angle_error[a] = 1'b0;
      in.fault_n[a]     = 1'b1;
      feed_on[a]        = 1'b0;
    end
    for (int c = 0; c < TB_CHANNELS_MAX; c++) feed_value[c] = 0;
    scheduled.delete();
    last_trigger = -1;
  endfunction

  function automatic void schedule(longint port_cycle, int channel, int value, bit error = 1'b0);
    tb_sample_t sample;
    sample.valid   = 1'b1;
    sample.channel = channel;
    sample.value   = value;
    sample.error   = error;
    scheduled[port_cycle] = sample;
  endfunction

  // The feed presents each fed axis's three phases one per cycle, from the
  // cycle after the trigger, axis by axis.
  function automatic tb_out_t tick();
    tb_out_t out;
    if (scheduled.exists(model.cycle)) begin
      in.sample = scheduled[model.cycle];
      scheduled.delete(model.cycle);
    end
    out = model.eval(in);
    if (out.adc_trigger) begin
      int slot = 1;
      last_trigger = model.cycle;
      for (int a = 0; a < model.axes; a++) begin
        if (!feed_on[a]) continue;
        for (int p = 0; p < TB_PHASES; p++) begin
          schedule(model.cycle + slot, TB_PHASES * a + p, feed_value[TB_PHASES*a+p]);
          slot++;
        end
      end
    end
    model.clock(in);
    idle_inputs();
    return out;
  endfunction

  function automatic void run(longint cycles);
    repeat (cycles) void'(tick());
  endfunction

  function automatic void run_to(longint target);
    while (model.cycle < target) void'(tick());
  endfunction

  function automatic tb_out_t outputs_at(longint target);
    run_to(target);
    return model.eval(in);
  endfunction

  function automatic longint next_trigger();
    longint seen = last_trigger;
    while (last_trigger == seen) void'(tick());
    return last_trigger;
  endfunction

  // One APB access phase in the current cycle, returning PSLVERR.
  function automatic bit access(bit write, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata,
                                input bit [3:0] strb = 4'hF);
    tb_out_t out;
    in.psel    = 1'b1;
    in.penable = 1'b1;
    in.pwrite  = write;
    in.paddr   = addr;
    in.pwdata  = data;
    in.pstrb   = write ? strb : 4'h0;
    out        = tick();
    rdata      = out.prdata;
    if (write) check_value(out.prdata, 0, "PRDATA during a write");
    if (out.pslverr) check_value(out.prdata, 0, "PRDATA of a refused access");
    return out.pslverr;
  endfunction

  function automatic void write_ok(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    check(!access(1'b1, addr, data, rdata), $sformatf("write 0x%08h to 0x%03h accepted", data, addr));
  endfunction

  function automatic void write_refused(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] previous = model.read_reg(addr);
    bit [31:0] rdata;
    check(access(1'b1, addr, data, rdata, strb), $sformatf("write 0x%08h to 0x%03h refused", data, addr));
    if (addr != TB_REG_TIMEBASE)
      check_value(model.read_reg(addr), previous, $sformatf("register 0x%03h after a refused write", addr));
  endfunction

  function automatic bit [31:0] read_ok(bit [11:0] addr);
    bit [31:0] rdata;
    check(!access(1'b0, addr, 0, rdata), $sformatf("read of 0x%03h accepted", addr));
    return rdata;
  endfunction

  function automatic bit [11:0] axis_reg(int axis, bit [11:0] offset);
    return TB_AXIS_BASE + TB_AXIS_STRIDE * axis + offset;
  endfunction

  function automatic bit [31:0] status(int axis);
    return model.read_reg(axis_reg(axis, TB_REG_STATUS));
  endfunction

  // Waits for the in-flight steps to end so that locked registers can be
  // written.
  function automatic void disable_all();
    for (int a = 0; a < model.axes; a++) begin
      write_ok(axis_reg(a, TB_REG_CTRL), 0);
      feed_on[a] = 1'b0;
    end
    run(STEP_LATENCY + 1);
  endfunction

  function automatic void clear_trips();
    write_ok(TB_REG_TRIP_CTRL, ((1 << model.axes) - 1) << TB_TRIP_CLEAR);
    write_ok(TB_REG_FAULT_RECORD, TB_FAULT_CLEAR);
    write_ok(TB_REG_IRQ_STATUS, '1 >> (32 - TB_IRQ_W));
  endfunction

  // Enables an axis with its feed on and runs until its gates are allowed.
  function automatic void start_axis(int axis);
    write_ok(axis_reg(axis, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    feed_on[axis] = 1'b1;
    while (!model.started(axis)) void'(tick());
    run(2 * model.period);
  endfunction

  // ==========================================================================
  // Reset, time base and trigger
  // ==========================================================================
  function automatic void test_reset_and_trigger();
    tb_out_t   out;
    bit [31:0] rdata;
    start_model(AXES);

    // access in the first cycle after reset
    check(!access(1'b0, TB_REG_ID, 0, rdata), "ID read in cycle 0");
    check_value(rdata, 32'h464F_0103, "ID");
    check_value(read_ok(TB_REG_TIMEBASE), 1, "TIMEBASE in cycle 1");
    check_value(read_ok(TB_REG_PERIOD), TB_PERIOD_RESET, "PERIOD reset value");
    check_value(read_ok(TB_REG_DUTY), TB_DUTY_RESET, "DUTY reset value");
    check_value(read_ok(axis_reg(2, TB_REG_LIMIT)), TB_LIMIT_RESET, "LIMIT reset value");
    check_value(read_ok(TB_REG_CAL_BASE + 4 * 8), TB_CAL_RESET, "CAL[8] reset value");

    // first triggers at the reset PERIOD and TRIGGER_COUNT
    out = outputs_at(14374);
    check(!out.adc_trigger, "no trigger in cycle 14374");
    out = outputs_at(14375);
    check(out.adc_trigger, "trigger in cycle 14375");
    check_value(model.read_reg(TB_REG_TIMEBASE), 14375, "TIMEBASE at the peak");
    out = outputs_at(14376);
    check(!out.adc_trigger, "no trigger in cycle 14376");
    check_value(model.read_reg(TB_REG_TIMEBASE), 32'h0001_3826, "TIMEBASE after the peak, counting down");
    out = outputs_at(28750);
    check(!out.adc_trigger && model.timebase() == 0, "valley in cycle 28750");
    out = outputs_at(43125);
    check(out.adc_trigger, "second trigger in cycle 43125");
  endfunction

  // ==========================================================================
  // APB errors
  // ==========================================================================
  function automatic void test_pslverr();
    bit [31:0] rdata;
    longint    period_write;
    tb_out_t   out;
    start_model(AXES);

    // unmapped and misaligned
    check(access(1'b0, TB_REG_CAL_BASE + 4 * 9, 0, rdata), "read of CAL[9] with three axes refused");
    check_value(rdata, 0, "refused read data");
    check(access(1'b0, 12'h006, 0, rdata), "misaligned read refused");
    check(access(1'b0, axis_reg(0, 12'h044), 0, rdata), "read past BAD_COUNT refused");
    check(access(1'b0, axis_reg(3, TB_REG_CTRL), 0, rdata), "read of axis 3 refused");
    check(!access(1'b0, TB_REG_TRIP_CTRL, 0, rdata), "read of TRIP_CTRL accepted");
    check_value(rdata, 0, "TRIP_CTRL read");

    // read-only registers and partial strobes
    write_refused(TB_REG_ID, 0);
    write_refused(TB_REG_TIMEBASE, 0);
    write_refused(axis_reg(1, TB_REG_STATUS), 0);
    write_refused(axis_reg(1, TB_REG_STEP_COUNT), 0);
    write_refused(TB_REG_SUM_LIMIT, 100, 4'h3);

    // values out of range, as whole words
    write_refused(TB_REG_SUM_LIMIT, 32'h0002_0000);
    write_ok(TB_REG_SUM_LIMIT, 32'h0001_FFFF);
    write_refused(TB_REG_BAD_LIMIT, 0);
    write_refused(TB_REG_BAD_LIMIT, 16);
    write_ok(TB_REG_BAD_LIMIT, 15);
    write_refused(TB_REG_DUTY, {16'd100, 16'd101});
    write_refused(TB_REG_DUTY, {16'd32769, 16'd0});
    write_ok(TB_REG_DUTY, {16'd32768, 16'd32768});
    write_refused(TB_REG_DEAD_TIME, 1024);
    write_refused(TB_REG_TRIP_CTRL, 32'h0000_0008);
    write_refused(TB_REG_TRIP_CTRL, 32'h0000_0800);
    write_refused(TB_REG_FAULT_RECORD, 32'h8000_0001);
    write_refused(TB_REG_FAULT_RECORD, 32'h0000_0000);
    write_refused(TB_REG_IRQ_ENABLE, 32'h20);
    write_refused(TB_REG_SAMPLE_STATUS, 32'h4);
    write_refused(axis_reg(0, TB_REG_ANGLE_CFG), {6'd0, 10'd513, 16'd0});
    write_ok(axis_reg(0, TB_REG_ANGLE_CFG), {6'd0, 10'd512, 16'hFFFF});
    write_refused(axis_reg(0, TB_REG_SHIFT), 32'h0000_0020);
    write_refused(axis_reg(0, TB_REG_LIMIT), 32'h8000_0000);
    write_refused(axis_reg(0, TB_REG_OC_LIMIT), 32'h0000_8000);
    write_refused(axis_reg(0, TB_REG_CTRL), 32'h0000_0004);

    // PERIOD against TRIGGER_COUNT and the window bound
    write_refused(TB_REG_PERIOD, 255);
    write_refused(TB_REG_PERIOD, PERIOD_SHORT);
    write_refused(TB_REG_TRIGGER_COUNT, 14376);
    write_ok(TB_REG_TRIGGER_COUNT, 100);
    write_refused(TB_REG_PERIOD, PERIOD_SHORT);
    write_ok(TB_REG_SAMPLE_WINDOW, 300);
    write_refused(TB_REG_PERIOD, 32'h0001_0100);
    period_write = model.cycle;
    write_ok(TB_REG_PERIOD, PERIOD_SHORT);
    check_value(model.timebase(), 0, "counter in the cycle after a PERIOD write");
    out = outputs_at(period_write + 100);
    check(!out.adc_trigger, "no trigger before TRIGGER_COUNT");
    out = outputs_at(period_write + 101);
    check(out.adc_trigger, "trigger 101 cycles after the PERIOD write");
    out = outputs_at(period_write + 101 + 2 * PERIOD_SHORT);
    check(out.adc_trigger, "trigger one PWM period later");
    write_refused(TB_REG_SAMPLE_WINDOW, 385);
    write_ok(TB_REG_SAMPLE_WINDOW, 384);
    write_refused(TB_REG_SAMPLE_WINDOW, 0);

    // locked while an axis is enabled
    write_ok(axis_reg(2, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    write_refused(TB_REG_PERIOD, 300);
    write_refused(TB_REG_DEAD_TIME, 10);
    write_refused(TB_REG_TRIGGER_COUNT, 10);
    write_ok(TB_REG_SAMPLE_WINDOW, 300);
    write_ok(axis_reg(2, TB_REG_CTRL), 0);
    write_ok(TB_REG_DEAD_TIME, 10);

    // enable while tripped
    write_ok(TB_REG_TRIP_CTRL, 1 << (TB_TRIP_SOFT + 1));
    check(model.tripped(1), "software trip of axis 1");
    write_refused(axis_reg(1, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    write_ok(axis_reg(1, TB_REG_CTRL), 1 << TB_CTRL_UPDATE_LOCK);
    write_ok(TB_REG_TRIP_CTRL, 1 << (TB_TRIP_CLEAR + 1));
    write_ok(axis_reg(1, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);

    // one axis
    start_model(1);
    check_value(read_ok(TB_REG_ID), 32'h464F_0101, "ID with one axis");
    check(access(1'b0, TB_REG_CAL_BASE + 4 * 3, 0, rdata), "read of CAL[3] with one axis refused");
    check(access(1'b0, axis_reg(1, TB_REG_CTRL), 0, rdata), "read of axis 1 with one axis refused");
    write_refused(TB_REG_TRIP_CTRL, 32'h0000_0002);
    write_ok(TB_REG_TRIP_CTRL, 32'h0000_0100);
  endfunction

  // ==========================================================================
  // Samples, issue and two known steps
  // ==========================================================================
  // Axis 1 with P and ID_REF 0, IQ_REF 2000, unit proportional gains, no
  // integral gain and FF_D 1000. The expected readbacks were worked out from
  // the bit-level formulas outside the model.
  function automatic void test_known_steps();
    longint    trigger, issue_cycle;
    tb_out_t   out;
    start_model(AXES);
    write_ok(TB_REG_TRIGGER_COUNT, PERIOD_STEP);
    write_ok(TB_REG_SAMPLE_WINDOW, 400);
    write_ok(TB_REG_PERIOD, PERIOD_STEP);
    write_ok(axis_reg(1, TB_REG_REF), {16'd2000, 16'd0});
    write_ok(axis_reg(1, TB_REG_FF), {16'd0, 16'd1000});
    write_ok(axis_reg(1, TB_REG_GAIN_D), {16'd0, 16'd16384});
    write_ok(axis_reg(1, TB_REG_GAIN_Q), {16'd0, 16'd16384});
    write_ok(axis_reg(1, TB_REG_SHIFT), 32'h000E_000E);
    write_ok(axis_reg(1, TB_REG_ANGLE_CFG), {6'd0, 10'd384, 16'h0100});
    write_ok(TB_REG_IRQ_ENABLE, 1 << TB_IRQ_STEP_DONE);
    write_ok(axis_reg(1, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    in.angle_value[1] = 16'h4000;

    // start trigger, a sample in it is ignored
    trigger = next_trigger();
    check(model.running(1), "axis 1 running after its start trigger");
    schedule(trigger + 1, 3, 1000);
    schedule(trigger + 2, 4, -500);
    schedule(trigger + 3, 5, -500);
    run_to(trigger + 3 + CAPTURE_LATENCY + 1);
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 0, "SAMPLE_STATUS after window samples");

    // issue five cycles after the third sample, step_done 79 later
    issue_cycle = trigger + 3 + 5;
    run_to(issue_cycle);
    check(!status(1)[TB_STATUS_IN_FLIGHT], "not in flight in the issue cycle");
    run_to(issue_cycle + 1);
    check(status(1)[TB_STATUS_IN_FLIGHT], "in flight after the issue cycle");
    out = outputs_at(issue_cycle + COMMIT_OFFSET);
    check(!out.step_done[1], "no step_done in the commit cycle");
    check(status(1)[TB_STATUS_IN_FLIGHT], "in flight in the commit cycle");
    check_value(model.read_reg(axis_reg(1, TB_REG_COMPARE_AB)), 0, "COMPARE_AB before the commit");
    out = outputs_at(issue_cycle + STEP_LATENCY);
    check(out.step_done[1], "step_done 79 cycles after the issue");
    check(!out.irq, "irq_o one cycle after IRQ_STATUS");
    check(!status(1)[TB_STATUS_IN_FLIGHT], "not in flight after the commit cycle");
    check_value(model.read_reg(axis_reg(1, TB_REG_ID_IQ)), {16'hFC19, 16'hFFE7}, "ID_IQ (-999, -25)");
    check_value(model.read_reg(axis_reg(1, TB_REG_UD_UQ)), {16'd2999, 16'd1025}, "UD_UQ");
    check_value(model.read_reg(axis_reg(1, TB_REG_STEP_ANGLE)), 16640, "STEP_ANGLE");
    check_value(model.read_reg(axis_reg(1, TB_REG_COMPARE_AB)), {16'd581, 16'd418}, "COMPARE_AB");
    check_value(model.read_reg(axis_reg(1, TB_REG_COMPARE_C)), 531, "COMPARE_C");
    check_value(model.read_reg(axis_reg(1, TB_REG_STEP_COUNT)), 1, "STEP_COUNT");
    check_value(model.read_reg(TB_REG_IRQ_STATUS), 1 << TB_IRQ_STEP_DONE, "IRQ_STATUS");
    out = outputs_at(issue_cycle + STEP_LATENCY + 1);
    check(!out.step_done[1], "step_done lasts one cycle");
    check(out.irq, "irq_o after STEP_DONE");
    check_value(model.steps.size(), 1, "decided steps");
    check_value(model.steps[0].issue_cycle, issue_cycle, "recorded issue cycle");
    check_value(model.steps[0].done_cycle, issue_cycle + STEP_LATENCY, "recorded done cycle");

    // The trigger sits at the peak, so the valley load is PERIOD cycles
    // later. The compares were 0 up to the load, so the high-side commands
    // start in the cycle after the valley and their gates follow DEAD_TIME
    // (58) cycles later.
    out = outputs_at(trigger + PERIOD_STEP);
    check(!model.started(1), "not started in the valley cycle");
    out = outputs_at(trigger + PERIOD_STEP + 1);
    check(model.started(1), "started after the valley");
    check_value(out.gate[1], 0, "gates in the first started cycle");
    out = outputs_at(trigger + PERIOD_STEP + 1 + TB_DEAD_TIME_RESET);
    check_value(out.gate[1], 0, "high-side gates within the dead time");
    out = outputs_at(trigger + PERIOD_STEP + 2 + TB_DEAD_TIME_RESET);
    check_value(out.gate[1], 6'b010101, "high-side gates after the dead time");

    // stray sample in the next trigger cycle, then a step with advance
    in.angle_value[1] = 16'h4000 + 300;
    trigger = trigger + 2 * PERIOD_STEP;
    schedule(trigger, 3, 1000);
    schedule(trigger + 1, 3, 1000);
    schedule(trigger + 2, 4, -500);
    schedule(trigger + 3, 5, -500);
    out = outputs_at(trigger);
    check(out.adc_trigger, "second trigger one PWM period later");
    run_to(trigger + CAPTURE_LATENCY);
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 0, "SAMPLE_STATUS before the stray record");
    run_to(trigger + CAPTURE_LATENCY + 1);
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 1 << TB_SAMPLE_STRAY, "SAMPLE_STATUS.STRAY");
    check(model.read_reg(TB_REG_IRQ_STATUS)[TB_IRQ_STRAY], "IRQ_STATUS.STRAY");
    issue_cycle = trigger + 8;
    run_to(issue_cycle + STEP_LATENCY);
    check_value(model.read_reg(axis_reg(1, TB_REG_STEP_ANGLE)), 17390, "STEP_ANGLE with advance");
    check_value(model.read_reg(axis_reg(1, TB_REG_COMPARE_AB)), {16'd580, 16'd419}, "second COMPARE_AB");
    check_value(model.read_reg(axis_reg(1, TB_REG_COMPARE_C)), 540, "second COMPARE_C");
    check_value(model.read_reg(axis_reg(1, TB_REG_ID_IQ)), {16'hFC1A, 16'hFFCA}, "second ID_IQ (-998, -54)");

    // disable: RUNNING off next cycle, gates off one cycle later
    run_to(trigger + PERIOD_STEP + 5);
    check_value(model.eval(in).gate[1], 6'b010101, "gates before the disable");
    write_ok(axis_reg(1, TB_REG_CTRL), 0);
    check(!model.running(1) && !model.started(1), "stopped after the disable write");
    check_value(model.eval(in).gate[1], 6'b010101, "gates one cycle after the disable");
    void'(tick());
    check_value(model.eval(in).gate[1], 0, "gates two cycles after the disable");
  endfunction

  // ==========================================================================
  // Integrators, UPDATE_LOCK and a limited step
  // ==========================================================================
  // Axis 2 with the currents of the known steps and integral gains. Step 2
  // runs under UPDATE_LOCK, step 3 is limited by VMAX 1000 and keeps the
  // integrators, so step 4 repeats its voltages unlimited.
  function automatic void test_integrators();
    int      ud[4] = '{1025, 1025, 3026, 3026};
    int      uq[4] = '{3045, 3092, 3139, 3139};
    int      compare_a[4] = '{417, 416, 474, 387};
    int      compare_b[4] = '{582, 583, 525, 612};
    int      compare_c[4] = '{532, 533, 490, 456};
    bit      limited[4] = '{0, 0, 1, 0};
    longint  trigger, commit_cycle;
    start_model(AXES);
    write_ok(TB_REG_TRIGGER_COUNT, PERIOD_STEP);
    write_ok(TB_REG_SAMPLE_WINDOW, 400);
    write_ok(TB_REG_PERIOD, PERIOD_STEP);
    write_ok(axis_reg(2, TB_REG_REF), {16'd2000, 16'd0});
    write_ok(axis_reg(2, TB_REG_FF), {16'd0, 16'd1000});
    write_ok(axis_reg(2, TB_REG_GAIN_D), {16'd16384, 16'd16384});
    write_ok(axis_reg(2, TB_REG_GAIN_Q), {16'd16384, 16'd16384});
    write_ok(axis_reg(2, TB_REG_SHIFT), 32'h040E_040E);
    write_ok(axis_reg(2, TB_REG_ANGLE_CFG), 32'h0000_0100);
    write_ok(axis_reg(2, TB_REG_CTRL), (1 << TB_CTRL_ENABLE) | (1 << TB_CTRL_UPDATE_LOCK));
    in.angle_value[2] = 16'h4000;
    feed_value[6]     = 1000;
    feed_value[7]     = -500;
    feed_value[8]     = -500;
    feed_on[2]        = 1'b1;
    trigger = next_trigger();

    for (int k = 0; k < 4; k++) begin
      commit_cycle = trigger + 8 + COMMIT_OFFSET;
      if (k == 3) begin
        // a W1C write in the cycle that sets the bit leaves it set
        run_to(commit_cycle);
        check(model.read_reg(TB_REG_IRQ_STATUS)[TB_IRQ_STEP_DONE], "STEP_DONE still set from step 3");
        write_ok(TB_REG_IRQ_STATUS, 1 << TB_IRQ_STEP_DONE);
        check(model.read_reg(TB_REG_IRQ_STATUS)[TB_IRQ_STEP_DONE], "STEP_DONE set over a W1C in the commit cycle");
        write_ok(TB_REG_IRQ_STATUS, 1 << TB_IRQ_STEP_DONE);
        check(!model.read_reg(TB_REG_IRQ_STATUS)[TB_IRQ_STEP_DONE], "STEP_DONE cleared by W1C");
      end
      run_to(commit_cycle + 1);
      check_value(model.read_reg(axis_reg(2, TB_REG_UD_UQ)), {uq[k][15:0], ud[k][15:0]}, $sformatf("UD_UQ of step %0d", k + 1));
      check_value(model.read_reg(axis_reg(2, TB_REG_COMPARE_AB)), {compare_b[k][15:0], compare_a[k][15:0]},
                  $sformatf("COMPARE_AB of step %0d", k + 1));
      check_value(model.read_reg(axis_reg(2, TB_REG_COMPARE_C)), compare_c[k], $sformatf("COMPARE_C of step %0d", k + 1));
      check_value(model.read_reg(axis_reg(2, TB_REG_STEP_ANGLE)), (limited[k] << TB_STEP_LIMITED) | 16640,
                  $sformatf("STEP_ANGLE of step %0d", k + 1));
      check_value(model.read_reg(TB_REG_IRQ_STATUS)[TB_IRQ_LIMITED], k >= 2, $sformatf("IRQ_STATUS.LIMITED after step %0d", k + 1));
      case (k)
        0: write_ok(axis_reg(2, TB_REG_FF), {16'd0, 16'd3000});
        1: begin
          write_ok(axis_reg(2, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
          write_ok(axis_reg(2, TB_REG_LIMIT), {1'b0, 15'd1000, 1'b0, 15'd32767});
        end
        2: write_ok(axis_reg(2, TB_REG_LIMIT), TB_LIMIT_RESET);
        default: ;
      endcase
      trigger += 2 * PERIOD_STEP;
    end
    check_value(model.read_reg(axis_reg(2, TB_REG_STEP_COUNT)), 4, "STEP_COUNT after four steps");
  endfunction

  // ==========================================================================
  // Stale steps
  // ==========================================================================
  function automatic void test_stale();
    longint  trigger, issue_cycle;
    tb_out_t out;
    bit [31:0] rdata;
    start_model(AXES);
    write_ok(TB_REG_TRIGGER_COUNT, PERIOD_STEP);
    write_ok(TB_REG_SAMPLE_WINDOW, 400);
    write_ok(TB_REG_PERIOD, PERIOD_STEP);
    write_ok(axis_reg(0, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    feed_on[0] = 1'b1;

    // disabled and enabled again while in flight: dropped
    trigger     = next_trigger();
    issue_cycle = trigger + 8;
    run_to(issue_cycle + 12);
    write_ok(axis_reg(0, TB_REG_CTRL), 0);
    run(9);
    write_ok(axis_reg(0, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    out = outputs_at(issue_cycle + STEP_LATENCY);
    check(!out.step_done[0], "no step_done for a stale step");
    check_value(model.read_reg(axis_reg(0, TB_REG_STEP_COUNT)), 0, "STEP_COUNT after a stale step");
    check_value(model.steps.size(), 0, "stale step not recorded");

    // disabled in the commit cycle: still committed
    trigger     = next_trigger();
    issue_cycle = trigger + 8;
    check(model.running(0), "axis 0 started again");
    run_to(issue_cycle + COMMIT_OFFSET);
    write_ok(axis_reg(0, TB_REG_CTRL), 0);
    out = model.eval(in);
    check(out.step_done[0], "step_done after a disable in the commit cycle");
    check_value(model.read_reg(axis_reg(0, TB_REG_STEP_COUNT)), 1, "STEP_COUNT after a disable in the commit cycle");

    // a stale step holds the PERIOD lock up to its commit cycle
    write_ok(axis_reg(0, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);
    trigger     = next_trigger();
    issue_cycle = trigger + 8;
    run_to(issue_cycle + 12);
    write_ok(axis_reg(0, TB_REG_CTRL), 0);
    run_to(issue_cycle + COMMIT_OFFSET);
    check(status(0)[TB_STATUS_IN_FLIGHT], "stale step in flight in its commit cycle");
    check(access(1'b1, TB_REG_PERIOD, PERIOD_STEP, rdata), "PERIOD refused in the commit cycle of a stale step");
    check(!status(0)[TB_STATUS_IN_FLIGHT], "stale step gone after its commit cycle");
    check(!access(1'b1, TB_REG_PERIOD, PERIOD_STEP, rdata), "PERIOD accepted after the stale step");
    check_value(model.read_reg(axis_reg(0, TB_REG_STEP_COUNT)), 1, "STEP_COUNT after the second stale step");
  endfunction

  // ==========================================================================
  // Error-flagged samples
  // ==========================================================================
  // An error flag clears its phase's record, so the set completes only with
  // a later clean sample of that phase.
  function automatic void expect_issue(longint issue_cycle, string name);
    run_to(issue_cycle);
    check(!status(0)[TB_STATUS_IN_FLIGHT], {name, ": not issued early"});
    run_to(issue_cycle + 1);
    check(status(0)[TB_STATUS_IN_FLIGHT], {name, ": issued"});
  endfunction

  function automatic void test_sample_error();
    longint trigger;
    start_model(AXES);
    write_ok(TB_REG_TRIGGER_COUNT, PERIOD_STEP);
    write_ok(TB_REG_SAMPLE_WINDOW, 400);
    write_ok(TB_REG_PERIOD, PERIOD_STEP);
    write_ok(axis_reg(0, TB_REG_CTRL), 1 << TB_CTRL_ENABLE);

    // error before the clean samples of the other phases
    trigger = next_trigger();
    schedule(trigger + 1, 2, 7, 1'b1);
    schedule(trigger + 2, 0, 5);
    schedule(trigger + 3, 1, 6);
    schedule(trigger + 20, 2, 7);
    run_to(trigger + 1 + CAPTURE_LATENCY);
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 0, "SAMPLE_STATUS before the error record");
    run_to(trigger + 2 + CAPTURE_LATENCY);
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 1 << TB_SAMPLE_ERROR, "SAMPLE_STATUS.ERROR");
    expect_issue(trigger + 25, "set completed by a clean sample after an error");
    write_ok(TB_REG_SAMPLE_STATUS, 1 << TB_SAMPLE_ERROR);
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 0, "SAMPLE_STATUS after W1C");

    // error after a clean sample of the same phase
    trigger = next_trigger();
    schedule(trigger + 1, 0, 5);
    schedule(trigger + 2, 0, 5, 1'b1);
    schedule(trigger + 3, 1, 6);
    schedule(trigger + 4, 2, 7);
    schedule(trigger + 30, 0, 5);
    expect_issue(trigger + 35, "record cleared by a later error");
    check_value(model.steps.size(), 1, "steps before the second commit");
    run_to(trigger + 35 + STEP_LATENCY);
    check_value(model.steps.size(), 2, "steps after the second commit");
    check_value(model.steps[1].ia, 5, "phase a of the completed set");
  endfunction

  // ==========================================================================
  // Dead time
  // ==========================================================================
  // With DUTY_MIN = DUTY_MAX = 384 and PERIOD 256 every compare is 3, so
  // each high-side command lasts 5 cycles around the valley and each
  // low-side command the other 507.
  function automatic void measure_pulses(int axis, output int high_min, output int high_max,
                                         output int low_min, output int low_max, output int high_pulses);
    int      length[TB_GATES];
    tb_out_t out;
    high_min = 1 << 30;
    high_max = 0;
    low_min = 1 << 30;
    low_max = 0;
    high_pulses = 0;
    for (int g = 0; g < TB_GATES; g++) length[g] = -1;
    for (int n = 0; n < 6 * PERIOD_SHORT; n++) begin
      out = tick();
      for (int p = 0; p < TB_PHASES; p++) check(out.gate[axis][2*p+:2] != 2'b11, "both gates of a phase on");
      for (int g = 0; g < TB_GATES; g++) begin
        if (out.gate[axis][g]) begin
          if (length[g] >= 0) length[g]++;
        end else begin
          // a pulse counts only when its start was seen
          if (length[g] > 0) begin
            if (g % 2 == 0) begin
              high_pulses++;
              if (length[g] < high_min) high_min = length[g];
              if (length[g] > high_max) high_max = length[g];
            end else begin
              if (length[g] < low_min) low_min = length[g];
              if (length[g] > low_max) low_max = length[g];
            end
          end
          length[g] = 0;
        end
      end
    end
  endfunction

  function automatic void test_dead_time();
    int high_min, high_max, low_min, low_max, high_pulses;
    start_model(AXES);
    write_ok(TB_REG_TRIGGER_COUNT, 200);
    write_ok(TB_REG_SAMPLE_WINDOW, 300);
    write_ok(TB_REG_PERIOD, PERIOD_SHORT);
    write_ok(TB_REG_DUTY, {16'd384, 16'd384});
    write_ok(TB_REG_DEAD_TIME, 3);
    start_axis(0);
    check_value(model.read_reg(axis_reg(0, TB_REG_COMPARE_AB)), {16'd3, 16'd3}, "compares at duty 384");
    measure_pulses(0, high_min, high_max, low_min, low_max, high_pulses);
    check(high_pulses > 0, "high-side pulses at dead time 3");
    check_value(high_min, 2, "shortest high-side pulse at dead time 3");
    check_value(high_max, 2, "longest high-side pulse at dead time 3");
    check_value(low_min, 2 * PERIOD_SHORT - 5 - 3, "shortest low-side pulse at dead time 3");
    check_value(low_max, 2 * PERIOD_SHORT - 5 - 3, "longest low-side pulse at dead time 3");

    disable_all();
    write_ok(TB_REG_DEAD_TIME, 5);
    start_axis(0);
    measure_pulses(0, high_min, high_max, low_min, low_max, high_pulses);
    check_value(high_pulses, 0, "high-side pulses at dead time 5");
    check_value(low_min, 2 * PERIOD_SHORT - 5 - 5, "shortest low-side pulse at dead time 5");
    check_value(low_max, 2 * PERIOD_SHORT - 5 - 5, "longest low-side pulse at dead time 5");
  endfunction

  // ==========================================================================
  // Trips
  // ==========================================================================
  // With DUTY 0 every compare is 0, so a started axis keeps its three
  // low-side gates on and each gate-off cycle is seen directly.
  localparam bit [5:0] LOW_SIDES = 6'b101010;

  function automatic void expect_gate_off(int axis, longint cause_cycle, int tripped_latency, int gate_latency,
                                          string name);
    tb_out_t out;
    if (model.cycle < cause_cycle + tripped_latency) begin
      out = outputs_at(cause_cycle + tripped_latency - 1);
      check(!out.tripped[axis], {name, ": not tripped one cycle early"});
    end
    out = outputs_at(cause_cycle + tripped_latency);
    check(out.tripped[axis], {name, ": tripped_o on time"});
    out = outputs_at(cause_cycle + gate_latency - 1);
    check_value(out.gate[axis], LOW_SIDES, {name, ": gates one cycle before the bound"});
    out = outputs_at(cause_cycle + gate_latency);
    check_value(out.gate[axis], 0, {name, ": gates at the bound"});
  endfunction

  function automatic void restart(int axis);
    clear_trips();
    start_axis(axis);
    check_value(model.eval(in).gate[axis], LOW_SIDES, "low-side gates on after the restart");
  endfunction

  function automatic void test_trips();
    longint    cause_cycle, trigger, issue_cycle;
    bit [31:0] record;
    int        steps_before, bad_before;
    tb_out_t   out;
    start_model(AXES);
    write_ok(TB_REG_TRIGGER_COUNT, 200);
    write_ok(TB_REG_SAMPLE_WINDOW, 300);
    write_ok(TB_REG_PERIOD, PERIOD_SHORT);
    write_ok(TB_REG_DUTY, 0);
    write_ok(TB_REG_DEAD_TIME, 5);
    start_axis(0);
    check_value(model.eval(in).gate[0], LOW_SIDES, "low-side gates on");

    // system trip, recorded for axis 0 with every axis tripped
    cause_cycle = model.cycle;
    in.system_trip = 1'b1;
    void'(tick());
    check(model.read_reg(TB_REG_TRIP_STATUS)[TB_TRIP_SYSTEM], "TRIP_STATUS.SYSTEM registered");
    for (int a = 0; a < AXES; a++) check(model.tripped(a), "system trip trips every axis");
    record = model.read_reg(TB_REG_FAULT_RECORD);
    check_value(record, 32'h8000_0000 | (1 << (TB_FAULT_CAUSE + TB_CAUSE_SYSTEM)), "FAULT_RECORD of the system trip");
    check_value(model.read_reg(TB_REG_FAULT_STEP), model.read_reg(axis_reg(0, TB_REG_STEP_COUNT)), "FAULT_STEP");
    expect_gate_off(0, cause_cycle, 1, GATE_OFF_SYSTEM, "system trip");

    // a clear while the cause is present trips again
    write_ok(TB_REG_IRQ_STATUS, 1 << TB_IRQ_TRIP);
    in.system_trip = 1'b1;
    write_ok(TB_REG_TRIP_CTRL, 1 << TB_TRIP_CLEAR);
    check(model.tripped(0), "re-trip at a clear under system trip");
    check_value(model.trip_cause(0), 1 << TB_CAUSE_SYSTEM, "cause after the re-trip");
    check(model.read_reg(TB_REG_IRQ_STATUS)[TB_IRQ_TRIP], "IRQ_STATUS.TRIP at the re-trip");

    // software trip
    restart(0);
    cause_cycle = model.cycle;
    write_ok(TB_REG_TRIP_CTRL, 1 << TB_TRIP_SOFT);
    check_value(model.trip_cause(0), 1 << TB_CAUSE_SOFTWARE, "software cause");
    check(!model.tripped(1), "software trip of axis 0 only");
    expect_gate_off(0, cause_cycle, 1, GATE_OFF_SOFTWARE, "software trip");

    // gate-driver fault through the synchronizer, then a clear while low
    restart(0);
    cause_cycle = model.cycle;
    in.fault_n[0] = 1'b0;
    expect_gate_off(0, cause_cycle, 3, GATE_OFF_DRIVER, "driver fault");
    check_value(model.trip_cause(0), 1 << TB_CAUSE_DRIVER_FAULT, "driver fault cause");
    write_ok(TB_REG_TRIP_CTRL, 1 << TB_TRIP_CLEAR);
    check(model.tripped(0), "re-trip at a clear under a driver fault");
    in.fault_n[0] = 1'b1;
    run(1);
    write_ok(TB_REG_TRIP_CTRL, 1 << TB_TRIP_CLEAR);
    check(model.tripped(0), "synchronizer still holds the fault");
    write_ok(TB_REG_TRIP_CTRL, 1 << TB_TRIP_CLEAR);
    check(!model.tripped(0) && model.trip_cause(0) == 0, "clear after the fault has passed");

    // overcurrent, at the limit and one above it
    write_ok(axis_reg(0, TB_REG_OC_LIMIT), 1000);
    restart(0);
    schedule(model.cycle, 1, -1000);
    schedule(model.cycle + 1, 2, 1000);
    run(10);
    check(!model.tripped(0), "no trip at the overcurrent limit");
    cause_cycle = model.cycle;
    schedule(cause_cycle, 1, -1001);
    expect_gate_off(0, cause_cycle, 6, GATE_OFF_OVERCURRENT, "overcurrent");
    check_value(model.trip_cause(0), 1 << TB_CAUSE_OVERCURRENT, "overcurrent cause");
    write_ok(axis_reg(0, TB_REG_OC_LIMIT), 32'h7FFF);

    // three incomplete windows trip on the third
    restart(0);
    feed_on[0] = 1'b0;
    bad_before = model.read_reg(axis_reg(0, TB_REG_BAD_COUNT));
    write_ok(TB_REG_BAD_LIMIT, 3);
    for (int n = 1; n <= 3; n++) begin
      trigger = next_trigger();
      out = outputs_at(trigger + 300 + INCOMPLETE_EXTRA);
      check_value(model.bad_run(0), n - 1, "BAD_RUN before the timeout");
      if (n == 3) expect_gate_off(0, trigger + 300 + INCOMPLETE_EXTRA, 1, 2, "incomplete bad steps");
      else run(1);
      check_value(model.bad_run(0), n, "BAD_RUN after the timeout");
      check_value(model.read_reg(axis_reg(0, TB_REG_BAD_COUNT)), bad_before + n, "BAD_COUNT");
    end
    check_value(model.trip_cause(0), 1 << TB_CAUSE_BAD_INCOMPLETE, "incomplete cause");

    // angle error: one bad step at T+1 and no timeout after it
    restart(0);
    write_ok(TB_REG_SAMPLE_STATUS, 3);
    bad_before = model.read_reg(axis_reg(0, TB_REG_BAD_COUNT));
    trigger = next_trigger();
    in.angle_error[0] = 1'b1;
    trigger = next_trigger();
    in.angle_error[0] = 1'b0;
    run_to(trigger + 1);
    check_value(model.read_reg(axis_reg(0, TB_REG_BAD_COUNT)), bad_before, "BAD_COUNT in T+1");
    run_to(trigger + 2);
    check_value(model.read_reg(axis_reg(0, TB_REG_BAD_COUNT)), bad_before + 1, "BAD_COUNT after an angle error");
    run_to(trigger + 2 * PERIOD_SHORT - 1);
    check_value(model.read_reg(axis_reg(0, TB_REG_BAD_COUNT)), bad_before + 1, "no timeout after an angle error");
    check_value(model.read_reg(TB_REG_SAMPLE_STATUS), 0, "window samples of an angle-error window");

    // phase sum over SUM_LIMIT: bad at the commit cycle, no step_done
    feed_value[0] = 2000;
    feed_value[1] = 2000;
    steps_before = model.read_reg(axis_reg(0, TB_REG_STEP_COUNT));
    trigger = next_trigger();
    issue_cycle = trigger + 8;
    run_to(issue_cycle + COMMIT_OFFSET);
    check_value(model.read_reg(axis_reg(0, TB_REG_BAD_COUNT)), bad_before + 1, "BAD_COUNT before the commit cycle");
    out = outputs_at(issue_cycle + STEP_LATENCY);
    check(!out.step_done[0], "no step_done for a phase-sum error");
    check_value(model.read_reg(axis_reg(0, TB_REG_BAD_COUNT)), bad_before + 2, "BAD_COUNT after a phase-sum error");
    check_value(model.read_reg(axis_reg(0, TB_REG_STEP_COUNT)), steps_before, "STEP_COUNT after a phase-sum error");
    check(!model.steps[$].committed && model.steps[$].done_cycle == issue_cycle + COMMIT_OFFSET,
          "phase-sum step recorded as bad");
    feed_value[0] = 0;
    feed_value[1] = 0;
  endfunction

  // ==========================================================================
  // Random steps against the double-precision computation
  // ==========================================================================
  function automatic void test_random_steps();
    tb_axis_config_t settings;
    tb_step_result_t result;
    string           message;
    int              failures = 0;
    for (int n = 0; n < RANDOM_STEPS; n++) begin
      int ia, ib, ic;
      settings.ref_word       = $urandom;
      settings.ff_word        = $urandom;
      settings.gain_d_word    = $urandom & 32'h0FFF_0FFF;
      settings.gain_q_word    = $urandom & 32'h0FFF_0FFF;
      settings.shift_word     = $urandom & 32'h1F1F_1F1F;
      settings.limit_word     = $urandom & 32'h7FFF_7FFF;
      settings.angle_cfg_word = {6'd0, 10'($urandom_range(0, TB_ADVANCE_MAX)), 16'($urandom)};
      settings.duty_word      = {16'($urandom_range(16384, 32768)), 16'($urandom_range(0, 16384))};
      settings.sum_limit      = TB_SUM_LIMIT_RESET;
      ia = $signed(16'($urandom));
      ib = $signed(16'($urandom));
      ic = $signed(16'($urandom));
      if (n % 2 == 0) begin
        ia = ia / 2;
        ib = ib / 2;
        ic = -ia - ib;
      end
      result = compute_step(settings, ia, ib, ic, $urandom & 16'hFFFF, $signed(16'($urandom)),
                            $signed(32'($urandom)) % (longint'(32767) << 16), 0,
                            $urandom_range(TB_PERIOD_MIN, TB_PERIOD_MAX));
      message = check_step(result.step);
      if (message != "") begin
        failures++;
        if (failures <= 5) $display("ERROR: %s", message);
      end
    end
    checks++;
    if (failures != 0) errors++;
    $display("%0d random steps, %0d outside the tolerances", RANDOM_STEPS, failures);
  endfunction

  // Steps decided in the directed tests go through the same check.
  function automatic void check_model_steps();
    foreach (model.steps[i]) begin
      string message = check_step(model.steps[i]);
      check(message == "", message);
    end
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    errors = 0;
    checks = 0;
    test_reset_and_trigger();
    test_pslverr();
    test_known_steps();
    check_model_steps();
    test_integrators();
    check_model_steps();
    test_stale();
    test_sample_error();
    test_dead_time();
    check_model_steps();
    test_trips();
    check_model_steps();
    test_random_steps();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED: ref_selftest");
    else $display("TEST FAILED: ref_selftest");
    $finish;
  end

endmodule
