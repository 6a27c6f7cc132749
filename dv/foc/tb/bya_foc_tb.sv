// ============================================================================
// bya_foc_tb.sv : testbench of the current-loop controller
// ============================================================================

`timescale 1ns / 1ps

`ifndef BYA_FOC_AXES
`define BYA_FOC_AXES 3
`endif

module bya_foc_tb;
  import bya_foc_pkg::bya_foc_sample_t;
  import bya_foc_pkg::bya_foc_angle_t;
  import bya_apb_pkg::*;
  import bya_foc_ref_pkg::*;
  import bya_foc_ideal_pkg::*;
  import bya_foc_plant_pkg::*;
  import bya_foc_tb_pkg::*;

  parameter int unsigned AXES = `BYA_FOC_AXES;
  localparam int unsigned CHANNELS = 3 * AXES;

  // Motor models take one Euler step per this many cycles
  localparam int MOTOR_STEP = 4;

  // The scoreboard stops the test at this many mismatches, unless
  // +MISMATCH_LIMIT= asks for more while a failure is looked into
  int mismatch_limit = 20;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  longint        cycle = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  tb_sample_t                     sample_drive = '0;
  bya_foc_sample_t                adc_sample;
  logic            [15:0]         angle_value  [AXES];
  logic                           angle_error  [AXES];
  bya_foc_angle_t  [AXES-1:0]     angle;
  logic            [AXES-1:0][5:0] gate;
  logic            [AXES-1:0]     gate_fault_n = '1;
  logic                           system_trip = 1'b0;
  logic            [AXES-1:0]     tripped;
  logic            [AXES-1:0]     step_done;
  logic                           adc_trigger;
  logic                           irq;

  bya_apb_if apb (.clk_i(clk));

  assign apb.cycle  = 64'(cycle);
  assign adc_sample = bya_foc_sample_t'(sample_drive);

  for (genvar a = 0; a < AXES; a++) begin : g_angle
    assign angle[a] = bya_foc_angle_t'({angle_value[a], angle_error[a]});
  end

`ifdef BYA_NETLIST
  bya_foc u_dut (
`else
  bya_foc #(
      .AXES(AXES)
  ) u_dut (
`endif
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_trigger_o(adc_trigger),
      .adc_sample_i (adc_sample),
      .angle_i      (angle),
      .gate_o       (gate),
      .gate_fault_ni(gate_fault_n),
      .system_trip_i(system_trip),
      .tripped_o    (tripped),
      .step_done_o  (step_done),
      .irq_o        (irq),
      .apb_psel_i   (apb.psel),
      .apb_penable_i(apb.penable),
      .apb_pwrite_i (apb.pwrite),
      .apb_paddr_i  (apb.paddr),
      .apb_pwdata_i (apb.pwdata),
      .apb_pstrb_i  (apb.pstrb),
      .apb_pprot_i  (apb.pprot),
      .apb_prdata_o (apb.prdata),
      .apb_pready_o (apb.pready),
      .apb_pslverr_o(apb.pslverr)
  );

  // ==========================================================================
  // Port rules
  // ==========================================================================
  logic [AXES-1:0] overcurrent_event = '0;

  bya_foc_port_checker #(
      .AXES(AXES)
  ) u_port_checker (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_trigger_i(adc_trigger),
      .gate_i       (gate),
      .gate_fault_ni(gate_fault_n),
      .system_trip_i(system_trip),
      .overcurrent_i(overcurrent_event),
      .apb_psel_i   (apb.psel),
      .apb_penable_i(apb.penable),
      .apb_pwrite_i (apb.pwrite),
      .apb_paddr_i  (apb.paddr),
      .apb_pwdata_i (apb.pwdata),
      .apb_pslverr_i(apb.pslverr)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  string             test_name;
  int unsigned       seed;
  bya_foc_rng        rng;
  bya_foc_ref_model  model;
  bya_apb_driver     apb_driver;
  bya_foc_apb_ops    ops;
  int                tb_errors;
  bit                test_done;
  longint            max_cycles = 200_000;

  function automatic void tb_error(string text);
    if (tb_errors < 30) $display("ERROR: tb: %s (cycle %0d)", text, cycle);
    tb_errors++;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) tb_error(text);
  endfunction

  // ==========================================================================
  // Plant
  // ==========================================================================
  bya_foc_motor    motor          [AXES];
  bya_foc_inverter inverter       [AXES];
  bya_foc_encoder  encoder        [AXES];
  bya_foc_adc      adc;
  bit              plant_on       [AXES];
  bit              adc_on;
  bit              angle_manual   [AXES];
  logic [15:0]     manual_angle   [AXES];
  logic            manual_error   [AXES];
  real             fixed_current  [TB_CHANNELS_MAX];
  real             phase_now      [AXES][3];
  int              motor_phase;
  tb_sample_t      sample_script  [longint];

  function automatic void refresh_currents();
    for (int a = 0; a < AXES; a++) begin
      for (int p = 0; p < 3; p++) begin
        phase_now[a][p] = plant_on[a] ? motor[a].phase_current(p) : fixed_current[3*a+p];
      end
    end
  endfunction

  // Inputs for the cycle starting at this edge
  always @(posedge clk) begin
    longint starting;
    starting = cycle + 1;
    cycle <= starting;

    if (sample_script.exists(starting)) begin
      sample_drive <= sample_script[starting];
      sample_script.delete(starting);
    end else if (adc_on && adc != null) begin
      sample_drive <= adc.next(starting);
    end else begin
      sample_drive <= '0;
    end

    for (int a = 0; a < AXES; a++) begin
      if (angle_manual[a] || encoder[a] == null) begin
        angle_value[a] <= manual_angle[a];
        angle_error[a] <= manual_error[a];
      end else begin
        angle_value[a] <= 16'(encoder[a].value_now);
        angle_error[a] <= encoder[a].error_now;
      end
    end
  end

  // Plant step with the gates of this cycle
  function automatic void plant_cycle();
    real current_all[TB_CHANNELS_MAX];

    for (int a = 0; a < AXES; a++) begin
      if (plant_on[a]) inverter[a].accumulate(gate[a], phase_now[a]);
    end
    motor_phase++;
    if (motor_phase >= MOTOR_STEP) begin
      motor_phase = 0;
      for (int a = 0; a < AXES; a++) begin
        if (plant_on[a]) begin
          motor[a].integrate(inverter[a].pole_average(0), inverter[a].pole_average(1),
                             inverter[a].pole_average(2), real'(MOTOR_STEP));
          inverter[a].clear();
        end
      end
      refresh_currents();
    end

    if (adc_trigger === 1'b1 && adc_on && adc != null) begin
      for (int c = 0; c < TB_CHANNELS_MAX; c++) current_all[c] = 0.0;
      for (int a = 0; a < AXES; a++) begin
        for (int p = 0; p < 3; p++) current_all[3*a+p] = phase_now[a][p];
      end
      adc.trigger(current_all, cycle);
    end

    for (int a = 0; a < AXES; a++) begin
      if (encoder[a] != null) encoder[a].sample(motor[a].angle_counts());
    end
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Every output is compared in the middle of every cycle with the model's
  // eval() for that cycle's inputs, then the model takes the clock edge.
  bit                model_live;
  int                sb_errors;
  longint            sb_cycles;
  longint            sb_reset_cycles;
  longint            sb_reads;
  longint            sb_writes;
  longint            sb_slverr;
  longint            steps_decided;
  longint            steps_committed;
  longint            ideal_checked;
  longint            step_done_count  [AXES];
  longint            last_done_cycle  [AXES];
  longint            trigger_count;
  tb_step_t          step_log         [$];
  logic       [63:0] digest = 64'hCBF2_9CE4_8422_2325;
  logic      [255:0] last_outputs = '0;

  function automatic void sb_error(string port, string want, string seen);
    if (sb_errors < mismatch_limit) begin
      $display("ERROR: scoreboard: cycle %0d (model cycle %0d) port %s expected %s seen %s", cycle,
               model.cycle, port, want, seen);
    end
    sb_errors++;
  endfunction

  function automatic void compare_bit(string port, logic seen, logic want);
    if (seen !== want) sb_error(port, $sformatf("%b", want), $sformatf("%b", seen));
  endfunction

  function automatic void digest_add(logic [63:0] value);
    for (int b = 0; b < 8; b++) begin
      digest ^= 64'(value[8*b+:8]);
      digest *= 64'h0000_0100_0000_01B3;
    end
  endfunction

  function automatic tb_in_t collect_inputs();
    tb_in_t in;
    in.sample = sample_drive;
    for (int a = 0; a < AXES_MAX; a++) begin
      if (a < AXES) begin
        in.angle_value[a] = angle_value[a];
        in.angle_error[a] = angle_error[a];
        in.fault_n[a]     = gate_fault_n[a];
      end else begin
        in.angle_value[a] = '0;
        in.angle_error[a] = 1'b0;
        in.fault_n[a]     = 1'b1;
      end
    end
    in.system_trip = system_trip;
    in.psel        = apb.psel;
    in.penable     = apb.penable;
    in.pwrite      = apb.pwrite;
    in.paddr       = apb.paddr;
    in.pwdata      = apb.pwdata;
    in.pstrb       = apb.pstrb;
    return in;
  endfunction

  function automatic void compare_outputs(tb_in_t in, tb_out_t want);
    bit access;
    access = in.psel === 1'b1 && in.penable === 1'b1;

    compare_bit("adc_trigger_o", adc_trigger, want.adc_trigger);
    for (int a = 0; a < AXES; a++) begin
      if (gate[a] !== want.gate[a]) begin
        sb_error($sformatf("gate_o[%0d]", a), $sformatf("%b", want.gate[a]),
                 $sformatf("%b", gate[a]));
      end
      compare_bit($sformatf("tripped_o[%0d]", a), tripped[a], want.tripped[a]);
      compare_bit($sformatf("step_done_o[%0d]", a), step_done[a], want.step_done[a]);
    end
    compare_bit("irq_o", irq, want.irq);
    compare_bit("apb_pready_o", apb.pready, want.pready);
    if (access) begin
      compare_bit("apb_pslverr_o", apb.pslverr, want.pslverr);
      if (in.pwrite === 1'b1) begin
        if (apb.prdata !== 32'h0) sb_error("apb_prdata_o in a write", "00000000",
                                           $sformatf("%h", apb.prdata));
      end else if (apb.prdata !== want.prdata) begin
        sb_error($sformatf("apb_prdata_o reading 0x%03x", in.paddr), $sformatf("%h", want.prdata),
                 $sformatf("%h", apb.prdata));
      end
    end
  endfunction

  function automatic void digest_outputs(tb_in_t in);
    logic [255:0] now;
    bit           access;
    access = in.psel === 1'b1 && in.penable === 1'b1;
    now    = '0;
    now[0] = adc_trigger;
    now[1] = irq;
    now[2] = apb.pready;
    now[3] = access ? apb.pslverr : 1'b0;
    for (int a = 0; a < AXES; a++) begin
      now[8+6*a+:6] = gate[a];
      now[40+a]     = tripped[a];
      now[48+a]     = step_done[a];
    end
    now[64+:32] = (access && in.pwrite !== 1'b1) ? apb.prdata : 32'h0;
    if (now !== last_outputs) begin
      digest_add(64'(cycle));
      digest_add(now[63:0]);
      digest_add(now[127:64]);
      last_outputs = now;
    end
  endfunction

  // ==========================================================================
  // Overcurrent events for the gate-off bound
  // ==========================================================================
  // The shadow of each axis is approximated by the registers as they were at
  // the last trigger without UPDATE_LOCK. An event is flagged only where both
  // the live registers and that copy put the sample beyond the limit, so a
  // write between triggers never gives a false bound failure.
  logic [31:0] oc_copy_cal   [TB_CHANNELS_MAX];
  int          oc_copy_limit [AXES];
  bit          oc_copy_valid [AXES];

  function automatic bit beyond_limit(logic [15:0] raw, logic [31:0] cal_word, int limit);
    longint d;
    longint p;
    longint cal;
    d   = longint'(signed'(raw)) - longint'(signed'(cal_word[15:0]));
    p   = d * longint'(cal_word[31:16]);
    cal = p >>> 14;
    if (cal > 32767) cal = 32767;
    if (cal < -32768) cal = -32768;
    return cal > limit || cal < -limit;
  endfunction

  function automatic void overcurrent_cycle();
    logic [AXES-1:0] events;
    events = '0;
    if (sample_drive.valid === 1'b1 && int'(sample_drive.channel) < CHANNELS) begin
      int a;
      int c;
      c = int'(sample_drive.channel);
      a = c / 3;
      if (model.running(a) && oc_copy_valid[a] &&
          beyond_limit(sample_drive.value, model.read_reg(cal_reg(c)),
                       int'(model.read_reg(axis_reg(a, TB_REG_OC_LIMIT)) & 32'h7FFF)) &&
          beyond_limit(sample_drive.value, oc_copy_cal[c], oc_copy_limit[a])) begin
        events[a] = 1'b1;
      end
    end
    overcurrent_event = events;

    if (adc_trigger === 1'b1) begin
      for (int a = 0; a < AXES; a++) begin
        logic [31:0] ctrl;
        ctrl             = model.read_reg(axis_reg(a, TB_REG_CTRL));
        oc_copy_valid[a] = ctrl[TB_CTRL_UPDATE_LOCK] == 1'b0;
        oc_copy_limit[a] = int'(model.read_reg(axis_reg(a, TB_REG_OC_LIMIT)) & 32'h7FFF);
        for (int p = 0; p < 3; p++) oc_copy_cal[3*a+p] = model.read_reg(cal_reg(3 * a + p));
      end
    end
  endfunction

  // ==========================================================================
  // Steps decided by the model
  // ==========================================================================
  function automatic void take_steps();
    while (model.steps.size() != 0) begin
      tb_step_t step;
      string    problem;
      step = model.steps.pop_front();
      steps_decided++;
      if (step.committed) steps_committed++;
      problem = check_step(step);
      ideal_checked++;
      if (problem != "") begin
        tb_error($sformatf("axis %0d step issued in model cycle %0d against double precision: %s",
                           step.axis, step.issue_cycle, problem));
      end
      step_log.push_back(step);
      if (step_log.size() > 256) void'(step_log.pop_front());
    end
  endfunction

  // +TRACE_FROM= and +TRACE_TO= print every cycle in between
  longint trace_from = -1;
  longint trace_to = -1;

  function automatic void trace_cycle(tb_out_t want);
    string line;
    line = $sformatf("TRACE %0d count %0d trigger %b", cycle, model.timebase(), adc_trigger);
    for (int a = 0; a < AXES; a++) begin
      line = {line, $sformatf(" | %0d: gate %b/%b run %b start %b trip %b done %b", a, gate[a],
                              want.gate[a], model.running(a), model.started(a), model.tripped(a),
                              step_done[a])};
    end
    $display("%s", line);
  endfunction

  function automatic void scoreboard_cycle();
    tb_in_t  in;
    tb_out_t want;

    in   = collect_inputs();
    want = model.eval(in);
    if (cycle >= trace_from && cycle <= trace_to) trace_cycle(want);
    sb_cycles++;
    compare_outputs(in, want);
    digest_outputs(in);

    if (in.psel === 1'b1 && in.penable === 1'b1) begin
      if (in.pwrite === 1'b1) sb_writes++;
      else sb_reads++;
      if (apb.pslverr === 1'b1) sb_slverr++;
    end
    if (adc_trigger === 1'b1) trigger_count++;
    for (int a = 0; a < AXES; a++) begin
      if (step_done[a] === 1'b1) begin
        step_done_count[a]++;
        last_done_cycle[a] = cycle;
      end
    end

    overcurrent_cycle();
    model.clock(in);
    take_steps();
  endfunction

  // First cycle after the last reset, in testbench cycles
  longint cycle0;

  function automatic void reset_cycle(bit in_first_cycle = 1'b0);
    cycle0 = in_first_cycle ? cycle : cycle + 1;
    model.reset();
    model_live = 1'b1;
    sb_reset_cycles++;
    overcurrent_event = '0;
    for (int a = 0; a < AXES; a++) oc_copy_valid[a] = 1'b0;
    if (gate !== '0) sb_error("gate_o in reset", "0", $sformatf("%h", gate));
    if (tripped !== '0) sb_error("tripped_o in reset", "0", $sformatf("%h", tripped));
    if (step_done !== '0) sb_error("step_done_o in reset", "0", $sformatf("%h", step_done));
    compare_bit("adc_trigger_o in reset", adc_trigger, 1'b0);
    compare_bit("irq_o in reset", irq, 1'b0);
  endfunction

  // A reset pulse that falls and rises between two falling clock edges is
  // caught here, so the model is reset with the block.
  bit reset_pulse;

  always @(negedge rst_n) reset_pulse = 1'b1;

  always @(negedge clk) begin
    if (model != null && !test_done) begin
      if (rst_n !== 1'b1) begin
        reset_cycle();
        reset_pulse = 1'b0;
      end else begin
        if (reset_pulse) begin
          reset_cycle(1'b1);
          reset_pulse = 1'b0;
        end
        if (model_live) scoreboard_cycle();
      end
      plant_cycle();
      if (sb_errors >= mismatch_limit) begin
        $display("ERROR: scoreboard: stopping after %0d mismatches", sb_errors);
        finish_test();
      end
    end
  end

  // Reset clears the gates at once, not only at the next edge
  always @(negedge rst_n) begin
    #0.5;
    if (rst_n === 1'b0 && gate !== '0) tb_error($sformatf("gates %h just after reset", gate));
  end

  // ==========================================================================
  // APB access
  // ==========================================================================
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, int expect_error = -1,
                           logic [3:0] strobe = 4'hF);
    ops.write(addr, data, expect_error, strobe);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input int expect_error = -1);
    ops.read(addr, data, expect_error);
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] want, string what = "",
                            logic [31:0] mask = 32'hFFFF_FFFF);
    ops.expect_value(addr, want, what, mask);
  endtask

  function automatic logic [31:0] read_now(logic [11:0] addr);
    return model.read_reg(addr);
  endfunction

  task automatic apb_write_at(longint at, logic [11:0] addr, logic [31:0] data,
                              int expect_error = -1);
    ops.write_at(at, addr, data, expect_error);
  endtask

  task automatic apb_read_at(longint at, logic [11:0] addr, output logic [31:0] data);
    ops.read_at(at, addr, data);
  endtask

  // Transfers with no idle cycle between them and random protection bits
  task automatic apb_back_to_back(logic [11:0] addr[$], logic write[$], logic [31:0] data[$],
                                  logic [3:0] strobe[$]);
    @(posedge clk);
    foreach (addr[i]) begin
      apb.psel    <= 1'b1;
      apb.penable <= 1'b0;
      apb.pwrite  <= write[i];
      apb.paddr   <= addr[i];
      apb.pwdata  <= data[i];
      apb.pstrb   <= strobe[i];
      apb.pprot   <= 3'(rng.below(8));
      @(posedge clk);
      apb.penable <= 1'b1;
      @(posedge clk);
    end
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    apb.pprot   <= '0;
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  task automatic set_timebase(int period, int dead_time, int trigger_count, int window);
    ops.set_timebase(period, dead_time, trigger_count, window);
  endtask

  task automatic write_axis_cfg(int axis, axis_cfg_t cfg);
    ops.write_axis_cfg(axis, cfg);
  endtask

  task automatic set_ctrl(int axis, bit enable, bit lock = 1'b0, int expect_error = 0);
    apb_write(axis_reg(axis, TB_REG_CTRL), {30'd0, lock, enable}, expect_error);
  endtask

  task automatic set_duty(int duty_min, int duty_max);
    apb_write(TB_REG_DUTY, {16'(duty_max), 16'(duty_min)}, 0);
  endtask

  task automatic enable_axes(int mask);
    for (int a = 0; a < AXES; a++) if (mask[a]) set_ctrl(a, 1'b1);
  endtask

  // Disables every axis and lets a step in flight finish
  task automatic stop_axes();
    for (int a = 0; a < AXES; a++) set_ctrl(a, 1'b0);
    wait_cycles(STEP_LATENCY + 4);
  endtask

  function automatic int all_axes();
    return (1 << AXES) - 1;
  endfunction

  // ==========================================================================
  // Plant set-up
  // ==========================================================================
  // PI gains for a closed-loop time constant of about three PWM periods,
  // with the integral zero on the motor's electrical pole.
  function automatic axis_cfg_t gains_for(int axis, int period);
    axis_cfg_t cfg;
    real       step_cycles;
    real       kp_d;
    real       kp_q;
    real       ki;
    cfg         = axis_cfg_reset();
    step_cycles = 2.0 * period;
    kp_d        = motor[axis].inductance_d / (3.0 * step_cycles);
    kp_q        = motor[axis].inductance_q / (3.0 * step_cycles);
    ki          = motor[axis].resistance / 3.0;
    cfg.kp_d_shift = 13;
    cfg.kp_q_shift = 13;
    while (kp_d * (2.0 ** cfg.kp_d_shift) > 65535.0 && cfg.kp_d_shift > 0) cfg.kp_d_shift--;
    while (kp_q * (2.0 ** cfg.kp_q_shift) > 65535.0 && cfg.kp_q_shift > 0) cfg.kp_q_shift--;
    cfg.kp_d       = int'(kp_d * (2.0 ** cfg.kp_d_shift));
    cfg.kp_q       = int'(kp_q * (2.0 ** cfg.kp_q_shift));
    cfg.ki_d       = int'(ki * 65536.0);
    cfg.ki_q       = cfg.ki_d;
    if (cfg.ki_d > 65535) cfg.ki_d = 65535;
    if (cfg.ki_q > 65535) cfg.ki_q = 65535;
    return cfg;
  endfunction

  task automatic plant_reset();
    @(negedge clk);
    plant_build();
  endtask

  function automatic void plant_build();
    for (int a = 0; a < AXES; a++) begin
      motor[a]    = new();
      inverter[a] = new();
      encoder[a]  = new(seed ^ (32'h0000_E000 + 32'(a)));
      motor[a].flux = 1000.0;
      plant_on[a]  = 1'b0;
      angle_manual[a] = 1'b0;
    end
    adc = new(CHANNELS, seed ^ 32'h0000_ADC0);
    adc_on = 1'b0;
    for (int c = 0; c < TB_CHANNELS_MAX; c++) fixed_current[c] = 0.0;
    refresh_currents();
  endfunction

  // Closed loop on every axis in the mask at a PWM period, motors turning
  task automatic closed_loop_start(int period = 256, int mask = -1, real speed = 0.5,
                                   int dead_time = 8, int window = 0, int trigger_count = -1);
    if (mask < 0) mask = all_axes();
    if (window == 0) window = (2 * period - 128 < 256) ? 2 * period - 128 : 256;
    if (trigger_count < 0) trigger_count = period;
    set_timebase(period, dead_time, trigger_count, window);
    @(negedge clk);
    for (int a = 0; a < AXES; a++) begin
      if (mask[a]) begin
        plant_on[a] = 1'b1;
        motor[a].set_electrical_speed(speed * (1.0 + 0.25 * a));
      end
    end
    adc_on = 1'b1;
    refresh_currents();
    for (int a = 0; a < AXES; a++) if (mask[a]) write_axis_cfg(a, gains_for(a, period));
    enable_axes(mask);
  endtask

  // Manual angle per axis, in effect from the next cycle
  task automatic set_angle(int axis, int value, bit error = 1'b0);
    @(negedge clk);
    angle_manual[axis] = 1'b1;
    manual_angle[axis] = 16'(value);
    manual_error[axis] = error;
  endtask

  // ==========================================================================
  // Samples
  // ==========================================================================
  task automatic schedule_sample(longint at, int channel, int value, bit error = 1'b0);
    tb_sample_t sample;
    if (at <= cycle) tb_error($sformatf("sample for cycle %0d scheduled too late", at));
    if (sample_script.exists(at)) tb_error($sformatf("two samples scheduled in cycle %0d", at));
    sample.valid          = 1'b1;
    sample.channel        = 4'(channel);
    sample.value          = 16'(value);
    sample.error          = error;
    sample_script[at]     = sample;
  endtask

  // Three phases of one axis in consecutive cycles from `at`; returns the
  // cycle of the last one
  function automatic longint send_phases(int axis, longint at, int ia, int ib, int ic);
    tb_sample_t sample;
    int         value [3];
    value = '{ia, ib, ic};
    for (int p = 0; p < 3; p++) begin
      sample.valid   = 1'b1;
      sample.channel = 4'(3 * axis + p);
      sample.value   = 16'(value[p]);
      sample.error   = 1'b0;
      if (sample_script.exists(at + p)) tb_error($sformatf("two samples in cycle %0d", at + p));
      sample_script[at+p] = sample;
    end
    return at + 2;
  endfunction

  // Zero currents of every axis in the mask, back to back from `at`
  function automatic longint send_zero_sets(int mask, longint at);
    longint last;
    last = at;
    for (int a = 0; a < AXES; a++) begin
      if (mask[a]) begin
        last = send_phases(a, at, 0, 0, 0);
        at   = last + 1;
      end
    end
    return last;
  endfunction

  // ==========================================================================
  // Waits
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  // Cycle of the next trigger, seen in the middle of it
  task automatic wait_trigger(output longint at);
    do @(negedge clk); while (adc_trigger !== 1'b1);
    at = cycle;
  endtask

  task automatic wait_triggers(int count);
    longint unused;
    repeat (count) wait_trigger(unused);
  endtask

  task automatic wait_step_done(int axis, int limit, output longint at);
    at = -1;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (step_done[axis] === 1'b1) begin
        at = cycle;
        return;
      end
    end
    tb_error($sformatf("no step done on axis %0d within %0d cycles", axis, limit));
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Asserted a little after a rising edge. Released a nanosecond after a
  // rising edge, as the flop of a reset synchronizer would release it, so
  // that no process sees the release at the edge itself.
  task automatic apply_reset(int hold = 2, real delay = 3.0);
    @(posedge clk);
    #(delay) rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    rst_n <= #1 1'b1;
    @(negedge clk);
  endtask

  // The access phase of this access falls in the first cycle after reset
  task automatic apply_reset_access(int hold, logic [11:0] addr, logic write, logic [31:0] data,
                                    output logic [31:0] rdata, output logic slverr);
    @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (hold - 1) @(posedge clk);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= write;
    apb.paddr   <= addr;
    apb.pwdata  <= data;
    apb.pstrb   <= 4'hF;
    @(posedge clk);
    rst_n       <= #1 1'b1;
    apb.penable <= 1'b1;
    @(negedge clk);
    rdata = apb.prdata;
    slverr = apb.pslverr;
    @(posedge clk);
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
  endtask

  // ==========================================================================
  // Trip inputs
  // ==========================================================================
  task automatic system_trip_pulse(int length = 1);
    @(posedge clk);
    system_trip <= 1'b1;
    repeat (length) @(posedge clk);
    system_trip <= 1'b0;
  endtask

  // Moved between the edges, as an asynchronous input may be
  task automatic set_fault(int axis, bit value, real delay = 2.0);
    @(posedge clk);
    #(delay) gate_fault_n[axis] = value;
  endtask

  // ==========================================================================
  // Measurements
  // ==========================================================================
  function automatic void measure(string name, longint value, longint target, bit at_most = 1'b1);
    bit ok;
    ok = at_most ? value <= target : value == target;
    $display("MEASURE %s axes=%0d value=%0d target%s%0d %s", name, AXES, value,
             at_most ? "<=" : "==", target, ok ? "PASS" : "FAIL");
    if (!ok) tb_error($sformatf("%s is %0d, target %0d", name, value, target));
  endfunction

  // Cycles from `from` to the first cycle after which every gate of the axis
  // stays off for `quiet` cycles, so a dead-time gap is not taken for the trip
  task automatic gates_off_after(int axis, longint from, int limit, output longint latency,
                                 input int quiet = 24);
    longint last_on;
    last_on = from - 1;
    while (cycle < from) @(negedge clk);
    while (cycle <= from + limit + quiet) begin
      if (gate[axis] !== '0) last_on = cycle;
      @(negedge clk);
    end
    latency = last_on + 1 - from;
    if (last_on >= from + limit) latency = -1;
  endtask

  // ==========================================================================
  // Register dump
  // ==========================================================================
  task automatic dump_compare();
    logic [31:0] data;
    int          errors_before;
    errors_before = sb_errors;
    for (int r = 0; r <= 'h03C; r += 4) apb_read(12'(r), data);
    for (int c = 0; c < CHANNELS; c++) apb_read(cal_reg(c), data);
    for (int a = 0; a < AXES; a++) begin
      for (int r = 0; r <= 'h040; r += 4) apb_read(axis_reg(a, 12'(r)), data);
    end
    $display("DUMP %0d mismatches (cycle %0d)", sb_errors - errors_before, cycle);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Each test runs in a process of its own, which keeps the simulator's
  // generated code in pieces of a size the compiler handles quickly.
  bit test_go;
  bit test_found;
  bit test_finished;

  `define BYA_FOC_TEST(NAME) \
    initial begin \
      wait (test_go); \
      if (test_name == `"NAME`") begin \
        test_found = 1'b1; \
        test_``NAME(); \
        test_finished = 1'b1; \
      end \
    end

  `include "bya_foc_tests_directed.svh"
  `include "bya_foc_tests_trip.svh"
  `include "bya_foc_tests_review.svh"
  `include "bya_foc_tests_measure.svh"
  `include "bya_foc_tests_random.svh"
  `include "bya_foc_tests_stale.svh"

  function automatic int total_errors();
    return tb_errors + sb_errors + apb_driver.error_count + ops.errors + u_port_checker.errors;
  endfunction

  task automatic finish_test();
    if (test_done) return;
    test_done = 1'b1;
    if (sb_cycles == 0) tb_error("the scoreboard compared no cycle");
    $display("SCOREBOARD cycles=%0d reset_cycles=%0d reads=%0d writes=%0d slverr=%0d triggers=%0d steps=%0d committed=%0d ideal=%0d mismatches=%0d",
             sb_cycles, sb_reset_cycles, sb_reads, sb_writes, sb_slverr, trigger_count,
             steps_decided, steps_committed, ideal_checked, sb_errors);
    $display("PORTS turn_ons=%0d bounds=%0d errors=%0d", u_port_checker.turn_ons,
             u_port_checker.deadlines_met, u_port_checker.errors);
    $display("DIGEST %016x", digest);
    if (total_errors() == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle >= max_cycles && !test_done) begin
      tb_error($sformatf("watchdog at %0d cycles", max_cycles));
      finish_test();
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("MISMATCH_LIMIT=%d", mismatch_limit));
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    void'($urandom(seed));
    rng        = new(seed);
    model      = new(AXES);
    apb_driver = new(apb);
    ops        = new(apb_driver, AXES);
    apb_driver.idle();
    for (int a = 0; a < AXES; a++) begin
      manual_angle[a] = '0;
      manual_error[a] = 1'b0;
      angle_value[a]  = '0;
      angle_error[a]  = 1'b0;
    end
    plant_build();

    repeat (3) @(posedge clk);
    rst_n <= #1 1'b1;
    @(negedge clk);

    test_go = 1'b1;
    #1;
    if (!test_found) tb_error($sformatf("no test named %s", test_name));
    else wait (test_finished);

    // Let a step in flight finish under the scoreboard
    wait_cycles(STEP_LATENCY + 8);
    finish_test();
  end

endmodule
