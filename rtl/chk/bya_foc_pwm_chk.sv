// ============================================================================
// bya_foc_pwm_chk.sv : assertions of the PWM unit
// ============================================================================

module bya_foc_pwm_chk
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input bya_foc_pwm_cfg_t                                        reg_pwm_cfg_q_i,
    input logic                                                    reg_pwm_restart_d_i,
    input logic             [   AXES-1:0]                          reg_pwm_running_q_i,
    input logic             [   AXES-1:0]                          reg_pwm_tripped_q_i,
    input bya_foc_commit_t                                         seq_pwm_commit_d_i,
    input logic                                                    pwm_seq_trigger_q_o,
    input logic             [COUNT_W-1:0]                          pwm_reg_count_q_o,
    input logic                                                    pwm_reg_down_q_o,
    input logic             [   AXES-1:0]                          pwm_reg_started_q_o,
    input logic             [   AXES-1:0][ GATES-1:0]              gate_o,
    input logic             [   AXES-1:0][PHASES-1:0][COUNT_W-1:0] compare_q
);

  localparam int unsigned RUN_W = DEAD_TIME_W + 2;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  typedef logic [PHASES-1:0][COUNT_W-1:0] compare_set_t;

  logic [COUNT_W-1:0] count;
  logic               down;
  logic [COUNT_W-1:0] period;
  logic               valley;

  assign count  = pwm_reg_count_q_o;
  assign down   = pwm_reg_down_q_o;
  assign period = reg_pwm_cfg_q_i.period;
  assign valley = count == '0;

  wire unused_commit;
  assign unused_commit = ^{
    seq_pwm_commit_d_i.bad, seq_pwm_commit_d_i.limited, seq_pwm_commit_d_i.out_angle
  };

  // ==========================================================================
  // Reference compares, STARTED and gates
  // ==========================================================================
  // Written from the rules of the time base and gates, not from the unit
  compare_set_t [AXES-1:0]                       shadow_ref_q;
  compare_set_t [AXES-1:0]                       active_ref_q;
  logic         [AXES-1:0]                       pending_ref_q;
  logic         [AXES-1:0]                       started_ref_q;
  logic         [AXES-1:0][GATES-1:0]            command;
  logic         [AXES-1:0][GATES-1:0][RUN_W-1:0] on_run;
  logic         [AXES-1:0][GATES-1:0][RUN_W-1:0] on_run_q;
  logic         [AXES-1:0][GATES-1:0]            gate_ref_q;
  logic         [AXES-1:0][GATES-1:0][RUN_W-1:0] off_run_q;
  logic         [AXES-1:0]                       enable;
  logic         [AXES-1:0]                       commit_hit;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_ref
    assign commit_hit[a] = seq_pwm_commit_d_i.commit && int'(seq_pwm_commit_d_i.axis) == a;
    assign enable[a] = reg_pwm_running_q_i[a] && started_ref_q[a] && !reg_pwm_tripped_q_i[a];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_ref_q[a]  <= '0;
        active_ref_q[a]  <= '0;
        pending_ref_q[a] <= 1'b0;
        started_ref_q[a] <= 1'b0;
      end else begin
        if (commit_hit[a]) begin
          shadow_ref_q[a] <= seq_pwm_commit_d_i.compare;
        end
        if (valley && pending_ref_q[a]) begin
          active_ref_q[a] <= shadow_ref_q[a];
        end
        if (commit_hit[a]) begin
          pending_ref_q[a] <= 1'b1;
        end else if (valley || !reg_pwm_running_q_i[a]) begin
          pending_ref_q[a] <= 1'b0;
        end
        if (!reg_pwm_running_q_i[a]) begin
          started_ref_q[a] <= 1'b0;
        end else if (valley && pending_ref_q[a]) begin
          started_ref_q[a] <= 1'b1;
        end
      end
    end

    for (genvar p = 0; p < int'(PHASES); p++) begin : g_phase
      assign command[a][2*p]   = count < active_ref_q[a][p];
      assign command[a][2*p+1] = !command[a][2*p];

      // Cycles each gate has been off up to the previous cycle
      for (genvar side = 0; side < 2; side++) begin : g_side
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            off_run_q[a][2*p+side] <= '0;
          end else if (gate_o[a][2*p+side]) begin
            off_run_q[a][2*p+side] <= '0;
          end else if (off_run_q[a][2*p+side] != RUN_MAX) begin
            off_run_q[a][2*p+side] <= off_run_q[a][2*p+side] + 1'b1;
          end
        end
      end
    end

    for (genvar g = 0; g < int'(GATES); g++) begin : g_gate
      assign on_run[a][g] = !command[a][g] || !enable[a] ? '0 :
          on_run_q[a][g] == RUN_MAX ? RUN_MAX : on_run_q[a][g] + 1'b1;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          on_run_q[a][g]   <= '0;
          gate_ref_q[a][g] <= 1'b0;
        end else begin
          on_run_q[a][g] <= on_run[a][g];
          gate_ref_q[a][g] <= command[a][g] && enable[a] &&
              on_run[a][g] > RUN_W'(reg_pwm_cfg_q_i.dead_time);
        end
      end
    end
  end

  // Cycles since the last trigger, for the trigger spacing
  logic [COUNT_W+1:0] since_trigger_q;
  logic               trigger_seen_q;
  logic [COUNT_W-1:0] trigger_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_count_q <= '0;
    end else begin
      trigger_count_q <= reg_pwm_cfg_q_i.trigger_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_trigger_q <= '0;
      trigger_seen_q  <= 1'b0;
    end else if (reg_pwm_restart_d_i || reg_pwm_cfg_q_i.trigger_count != trigger_count_q) begin
      since_trigger_q <= '0;
      trigger_seen_q  <= 1'b0;
    end else if (pwm_seq_trigger_q_o) begin
      since_trigger_q <= (COUNT_W + 2)'(1);
      trigger_seen_q  <= 1'b1;
    end else if (since_trigger_q != '1) begin
      since_trigger_q <= since_trigger_q + 1'b1;
    end
  end

  // ==========================================================================
  // Time base
  // ==========================================================================
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= period);

  a_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_pwm_restart_d_i |=> count == '0 && !down);

  a_count_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !reg_pwm_restart_d_i && !down && count < period |=>
      !down && count == $past(
      count
  ) + 1'b1);

  a_count_peak :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !reg_pwm_restart_d_i && !down && count == period |=> down && count == $past(
      period
  ) - 1'b1);

  a_count_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !reg_pwm_restart_d_i && down |=>
      count == $past(
      count
  ) - 1'b1 && down == ($past(
      count
  ) > COUNT_W'(1'b1)));

  a_valley_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valley |-> !down);

  // The trigger flop decodes the next count with the trigger count of its own
  // cycle, so the cycle after a change of TRIGGER_COUNT is left out.
  a_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
      reg_pwm_cfg_q_i.trigger_count
  ) |-> pwm_seq_trigger_q_o == (!down && count == reg_pwm_cfg_q_i.trigger_count));

  a_trigger_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwm_seq_trigger_q_o && trigger_seen_q && $stable(
      period
  ) |-> since_trigger_q == (COUNT_W + 2)'({period, 1'b0}));

  // ==========================================================================
  // Compares and STARTED
  // ==========================================================================
  // A reset between two edges clears the compares without a valley, so the
  // change is checked only from the second edge after reset
  logic [1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[0], 1'b1};
    end
  end

  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis
    a_compare_at_valley :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !settled_q[1]) $changed(
        compare_q[a]
    ) |-> $past(
        valley
    ));

    a_compare_ref :
    assert property (@(posedge clk_i) disable iff (!rst_ni) compare_q[a] == active_ref_q[a]);

    a_started_ref :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pwm_reg_started_q_o[a] == (started_ref_q[a] && reg_pwm_running_q_i[a]));

    a_gate_ref :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gate_o[a] == gate_ref_q[a]);

    a_gates_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reg_pwm_running_q_i[a] || reg_pwm_tripped_q_i[a] || !pwm_reg_started_q_o[a] |=>
        gate_o[a] == '0);

    // ========================================================================
    // Dead time
    // ========================================================================
    for (genvar p = 0; p < int'(PHASES); p++) begin : g_phase
      a_never_both_on :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(gate_o[a][2*p] && gate_o[a][2*p+1]));

      // Both gates of the phase are off for the dead time before a turn-on
      a_dead_time_high :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
          gate_o[a][2*p]
      ) |-> off_run_q[a][2*p+1] >= RUN_W'(reg_pwm_cfg_q_i.dead_time) &&
          off_run_q[a][2*p] >= RUN_W'(reg_pwm_cfg_q_i.dead_time));

      a_dead_time_low :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
          gate_o[a][2*p+1]
      ) |-> off_run_q[a][2*p] >= RUN_W'(reg_pwm_cfg_q_i.dead_time) &&
          off_run_q[a][2*p+1] >= RUN_W'(reg_pwm_cfg_q_i.dead_time));
    end

    c_commit_in_valley :
    cover property (@(posedge clk_i) disable iff (!rst_ni) valley && commit_hit[a]);

    c_gate_on :
    cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(gate_o[a][0]));
  end

  c_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reg_pwm_restart_d_i && count != '0);

endmodule

bind bya_foc_pwm bya_foc_pwm_chk #(
    .AXES(AXES)
) u_pwm_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .reg_pwm_cfg_q_i    (reg_pwm_cfg_q_i),
    .reg_pwm_restart_d_i(reg_pwm_restart_d_i),
    .reg_pwm_running_q_i(reg_pwm_running_q_i),
    .reg_pwm_tripped_q_i(reg_pwm_tripped_q_i),
    .seq_pwm_commit_d_i (seq_pwm_commit_d_i),
    .pwm_seq_trigger_q_o(pwm_seq_trigger_q_o),
    .pwm_reg_count_q_o  (pwm_reg_count_q_o),
    .pwm_reg_down_q_o   (pwm_reg_down_q_o),
    .pwm_reg_started_q_o(pwm_reg_started_q_o),
    .gate_o             (gate_o),
    .compare_q          (compare_q)
);
