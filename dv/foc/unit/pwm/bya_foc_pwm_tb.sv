// ============================================================================
// bya_foc_pwm_tb.sv : unit testbench of the controller's PWM
// ============================================================================

module bya_foc_pwm_tb;
  import bya_foc_pkg::*;

  localparam int AXES = 3;
  localparam int CYCLES = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                      clk = 1'b0;
  logic                                      rst_n;
  bya_foc_pwm_cfg_t                          cfg;
  logic                                      restart;
  logic             [   AXES-1:0]            running;
  logic             [   AXES-1:0]            tripped;
  bya_foc_commit_t                           commit;
  logic                                      trigger;
  logic             [COUNT_W-1:0]            count;
  logic                                      down;
  logic             [   AXES-1:0]            started;
  logic             [   AXES-1:0][GATES-1:0] gate;

  bya_foc_pwm #(
      .AXES(AXES)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .reg_pwm_cfg_q_i    (cfg),
      .reg_pwm_restart_d_i(restart),
      .reg_pwm_running_q_i(running),
      .reg_pwm_tripped_q_i(tripped),
      .seq_pwm_commit_d_i (commit),
      .pwm_seq_trigger_q_o(trigger),
      .pwm_reg_count_q_o  (count),
      .pwm_reg_down_q_o   (down),
      .pwm_reg_started_q_o(started),
      .gate_o             (gate)
  );

  always #5 clk = !clk;

  // ==========================================================================
  // Behavioural model
  // ==========================================================================
  int m_count;
  bit m_down;
  int m_shadow        [AXES] [PHASES];
  int m_active        [AXES] [PHASES];
  bit m_pending       [AXES];
  bit m_started       [AXES];
  int m_run           [AXES] [ GATES];
  bit m_gate          [AXES] [ GATES];

  int errors = 0;
  int gate_pulses = 0;
  int vanished = 0;
  int loads = 0;
  int triggers = 0;

  function automatic bit model_command(int a, int g);
    bit high = m_count < m_active[a][g/2];
    return (g % 2 == 0) ? high : !high;
  endfunction

  function automatic void model_reset();
    m_count = 0;
    m_down  = 0;
    foreach (m_shadow[a, p]) begin
      m_shadow[a][p] = 0;
      m_active[a][p] = 0;
    end
    foreach (m_pending[a]) begin
      m_pending[a] = 0;
      m_started[a] = 0;
    end
    foreach (m_run[a, g]) begin
      m_run[a][g]  = 0;
      m_gate[a][g] = 0;
    end
  endfunction

  // One clock edge, from the inputs and state of the ending cycle
  function automatic void model_step();
    bit next_gate[AXES][GATES];
    bit valley = m_count == 0;
    for (int a = 0; a < AXES; a++) begin
      bit enable = running[a] && m_started[a] && !tripped[a];
      for (int g = 0; g < GATES; g++) begin
        bit command = model_command(a, g);
        m_run[a][g] = command && enable ? ((m_run[a][g] >= 2047) ? 2047 : m_run[a][g] + 1) : 0;
        next_gate[a][g] = command && m_run[a][g] > int'(cfg.dead_time) && enable;
      end
    end
    m_gate = next_gate;
    for (int a = 0; a < AXES; a++) begin
      bit hit = commit.commit && int'(commit.axis) == a;
      if (valley && m_pending[a]) begin
        for (int p = 0; p < PHASES; p++) m_active[a][p] = m_shadow[a][p];
        loads++;
      end
      if (!running[a]) m_started[a] = 0;
      else if (valley && m_pending[a]) m_started[a] = 1;
      if (hit) begin
        for (int p = 0; p < PHASES; p++) m_shadow[a][p] = int'(commit.compare[p]);
        m_pending[a] = 1;
      end else if (valley || !running[a]) begin
        m_pending[a] = 0;
      end
    end
    if (restart) begin
      m_count = 0;
      m_down  = 0;
    end else if (!m_down && m_count == int'(cfg.period)) begin
      m_count = m_count - 1;
      m_down  = 1;
    end else if (!m_down) begin
      m_count = m_count + 1;
    end else begin
      m_count = m_count - 1;
      m_down  = m_count != 0;
    end
  endfunction

  // The trigger flop decodes the next count with the trigger count of its own
  // cycle, so a TRIGGER_COUNT write shows on the trigger one cycle late. That
  // one cycle is not compared and is counted instead.
  int trigger_skipped = 0;

  task automatic check_outputs(longint cycle, bit trigger_count_changed);
    bit want_trigger = !m_down && m_count == int'(cfg.trigger_count);
    if (trigger_count_changed && trigger != want_trigger) begin
      trigger_skipped++;
      want_trigger = trigger;
    end
    if (int'(count) != m_count || down != m_down || trigger != want_trigger) begin
      $display("cycle %0d: time base %0d/%0d trigger %0d, expected %0d/%0d trigger %0d", cycle,
               count, down, trigger, m_count, m_down, want_trigger);
      errors++;
    end
    for (int a = 0; a < AXES; a++) begin
      if (started[a] != (m_started[a] && running[a])) begin
        $display("cycle %0d: axis %0d STARTED %0d, expected %0d", cycle, a, started[a],
                 m_started[a] && running[a]);
        errors++;
      end
      for (int g = 0; g < GATES; g++) begin
        if (gate[a][g] != m_gate[a][g]) begin
          $display("cycle %0d: axis %0d gate %0d is %0d, expected %0d", cycle, a, g, gate[a][g],
                   m_gate[a][g]);
          errors++;
        end
      end
    end
    if (trigger) triggers++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Software-like sequence: the time base is set while every axis is idle,
  // then axes run, commit, trip and stop at random.
  int idle_left;
  int commit_gap[AXES];
  bit period_written;
  int period_next;
  int trigger_next;

  task automatic drive(int seed_cycle);
    bit any_running = |running;
    restart = 1'b0;
    commit  = '0;
    if (period_written) begin
      cfg.period = COUNT_W'(period_next);
      cfg.trigger_count = COUNT_W'(trigger_next);
      period_written = 1'b0;
      return;
    end
    if (!any_running && idle_left > 0) begin
      idle_left--;
      if ($urandom_range(0, 499) == 0) begin
        period_next = $urandom_range(256, 700);
        trigger_next = $urandom_range(0, period_next);
        period_written = 1'b1;
        restart = 1'b1;
      end else if ($urandom_range(0, 999) == 0) begin
        cfg.trigger_count = COUNT_W'($urandom_range(0, int'(cfg.period)));
      end else if ($urandom_range(0, 999) == 0) begin
        cfg.dead_time = DEAD_TIME_W
            '($urandom_range(0, 3) == 0 ? $urandom_range(0, 1023) : $urandom_range(0, 40));
      end
      return;
    end
    for (int a = 0; a < AXES; a++) begin
      if (!running[a] && !tripped[a] && $urandom_range(0, 299) == 0) begin
        running[a] = 1'b1;
      end else if (tripped[a] && $urandom_range(0, 999) == 0) begin
        tripped[a] = 1'b0;
      end else if (running[a] && $urandom_range(0, 19999) == 0) begin
        running[a] = 1'b0;
        tripped[a] = 1'b1;
      end else if (running[a] && $urandom_range(0, 19999) == 0) begin
        running[a] = 1'b0;
      end
    end
    for (int a = 0; a < AXES; a++) begin
      if (commit_gap[a] > 0) commit_gap[a]--;
      if (running[a] && commit_gap[a] == 0 && !commit.commit) begin
        commit.commit = 1'b1;
        commit.axis   = AXIS_IDX_W'(a);
        for (int p = 0; p < PHASES; p++) begin
          case ($urandom_range(
              0, 5
          ))
            0: commit.compare[p] = '0;
            1: commit.compare[p] = cfg.period;
            2: commit.compare[p] = COUNT_W'($urandom_range(0, int'(cfg.dead_time) + 2));
            default: commit.compare[p] = COUNT_W'($urandom_range(0, int'(cfg.period)));
          endcase
        end
        commit_gap[a] = $urandom_range(1, 3) == 1 ? $urandom_range(1, 4) :
            $urandom_range(100, 2 * int'(cfg.period));
      end
    end
    if (!(|running) && $urandom_range(0, 3) == 0) idle_left = $urandom_range(100, 3000);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    string name;
    int    seed;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n             = 1'b0;
    cfg.period        = PERIOD_MIN;
    cfg.dead_time     = 10'd8;
    cfg.trigger_count = PERIOD_MIN;
    restart           = 1'b0;
    running           = '0;
    tripped           = '0;
    commit            = '0;
    idle_left         = 200;
    period_written    = 1'b0;
    foreach (commit_gap[a]) commit_gap[a] = 0;
    model_reset();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (longint cycle = 0; cycle < CYCLES; cycle++) begin
      logic [COUNT_W-1:0] trigger_count_before;
      trigger_count_before = cfg.trigger_count;
      drive(int'(cycle));
      #1 check_outputs(cycle, cfg.trigger_count != trigger_count_before);
      @(posedge clk);
      model_step();
      for (int a = 0; a < AXES; a++) begin
        for (int g = 0; g < GATES; g++) begin
          if (m_gate[a][g] && !gate[a][g]) gate_pulses++;
        end
      end
      #1;
      if (errors > 20) break;
    end

    $display("%0d triggers, %0d valley loads, %0d gate turn-ons, %0d late triggers not compared",
             triggers, loads, gate_pulses, trigger_skipped);
    if (errors == 0 && loads > 100 && gate_pulses > 100) begin
      $display("TEST PASSED: %s", name);
    end else begin
      $display("TEST FAILED: %s", name);
    end
    $finish;
  end

endmodule
