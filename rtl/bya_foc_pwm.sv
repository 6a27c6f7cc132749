// ============================================================================
// bya_foc_pwm.sv : time base, trigger, compares and gates with dead time
// ============================================================================

module bya_foc_pwm
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  bya_foc_pwm_cfg_t                          reg_pwm_cfg_q_i,
    input  logic                                      reg_pwm_restart_d_i,
    input  logic             [   AXES-1:0]            reg_pwm_running_q_i,
    input  logic             [   AXES-1:0]            reg_pwm_tripped_q_i,
    input  bya_foc_commit_t                           seq_pwm_commit_d_i,
    output logic                                      pwm_seq_trigger_q_o,
    output logic             [COUNT_W-1:0]            pwm_reg_count_q_o,
    output logic                                      pwm_reg_down_q_o,
    output logic             [   AXES-1:0]            pwm_reg_started_q_o,
    output logic             [   AXES-1:0][GATES-1:0] gate_o
);

  localparam int unsigned ON_COUNT_W = DEAD_TIME_W + 1;
  localparam logic [ON_COUNT_W-1:0] ON_COUNT_MAX = '1;

  typedef logic [PHASES-1:0][COUNT_W-1:0] compare_set_t;

  // ==========================================================================
  // Time base
  // ==========================================================================
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               down_q;
  logic               down_d;
  logic               valley_q;
  logic               valley_d;
  logic               trigger_q;
  logic               trigger_d;
  logic               at_peak;
  logic               at_floor;

  assign at_peak  = count_q >= reg_pwm_cfg_q_i.period;
  assign at_floor = count_q <= COUNT_W'(1'b1);

  always_comb begin
    if (reg_pwm_restart_d_i) begin
      count_d = '0;
      down_d  = 1'b0;
    end else if (!down_q) begin
      if (at_peak) begin
        count_d = reg_pwm_cfg_q_i.period - 1'b1;
        down_d  = 1'b1;
      end else begin
        count_d = count_q + 1'b1;
        down_d  = 1'b0;
      end
    end else if (at_floor) begin
      count_d = '0;
      down_d  = 1'b0;
    end else begin
      count_d = count_q - 1'b1;
      down_d  = 1'b1;
    end
  end

  // Valley and trigger are decoded from the next count, so both come from flops
  assign valley_d  = reg_pwm_restart_d_i | (down_q & at_floor);
  assign trigger_d = !down_d && count_d == reg_pwm_cfg_q_i.trigger_count;

  // The first cycle after reset is a valley counting up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      down_q    <= 1'b0;
      valley_q  <= 1'b1;
      trigger_q <= 1'b0;
    end else begin
      count_q   <= count_d;
      down_q    <= down_d;
      valley_q  <= valley_d;
      trigger_q <= trigger_d;
    end
  end

  assign pwm_seq_trigger_q_o = trigger_q;
  assign pwm_reg_count_q_o   = count_q;
  assign pwm_reg_down_q_o    = down_q;

  // ==========================================================================
  // Shadow and active compares
  // ==========================================================================
  compare_set_t [AXES-1:0] shadow_q;
  compare_set_t [AXES-1:0] compare_q;
  logic         [AXES-1:0] pending_q;
  logic         [AXES-1:0] started_q;
  logic         [AXES-1:0] commit_hit;
  logic         [AXES-1:0] load;

  // Commit fields for other units
  wire                     unused_commit;
  assign unused_commit = ^{
    seq_pwm_commit_d_i.bad, seq_pwm_commit_d_i.limited, seq_pwm_commit_d_i.out_angle
  };

  for (genvar a = 0; a < int'(AXES); a++) begin : g_compare
    assign commit_hit[a] = seq_pwm_commit_d_i.commit && int'(seq_pwm_commit_d_i.axis) == a;
    assign load[a] = valley_q & pending_q[a];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[a] <= '0;
      end else if (commit_hit[a]) begin
        shadow_q[a] <= seq_pwm_commit_d_i.compare;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        compare_q[a] <= '0;
      end else if (load[a]) begin
        compare_q[a] <= shadow_q[a];
      end
    end

    // A commit in a valley cycle sets pending again and waits for the next valley
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[a] <= 1'b0;
      end else if (commit_hit[a]) begin
        pending_q[a] <= 1'b1;
      end else if (load[a] || !reg_pwm_running_q_i[a]) begin
        pending_q[a] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        started_q[a] <= 1'b0;
      end else if (!reg_pwm_running_q_i[a]) begin
        started_q[a] <= 1'b0;
      end else if (load[a]) begin
        started_q[a] <= 1'b1;
      end
    end
  end

  // STARTED falls with RUNNING, one cycle before its own flop clears
  assign pwm_reg_started_q_o = started_q & reg_pwm_running_q_i;

  // ==========================================================================
  // Gates with dead time
  // ==========================================================================
  logic [AXES-1:0]                            enable;
  logic [AXES-1:0][GATES-1:0]                 command;
  logic [AXES-1:0][GATES-1:0]                 gate_d;
  logic [AXES-1:0][GATES-1:0]                 gate_q;
  logic [AXES-1:0][GATES-1:0][ON_COUNT_W-1:0] on_count_q;

  assign enable = reg_pwm_running_q_i & started_q & ~reg_pwm_tripped_q_i;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis
    for (genvar p = 0; p < int'(PHASES); p++) begin : g_phase
      assign command[a][2*p]   = count_q < compare_q[a][p];
      assign command[a][2*p+1] = !command[a][2*p];
    end

    // The on-count holds the run of the command up to the previous cycle, so
    // a run longer than the dead time shows as a count of at least DEAD_TIME.
    // It restarts while the axis's gates are held off, so a gate enabled again
    // waits out the dead time with both gates of its phase off.
    for (genvar g = 0; g < int'(GATES); g++) begin : g_gate
      assign gate_d[a][g] = command[a][g] && enable[a] &&
          on_count_q[a][g] >= ON_COUNT_W'(reg_pwm_cfg_q_i.dead_time);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          on_count_q[a][g] <= '0;
        end else if (!command[a][g] || !enable[a]) begin
          on_count_q[a][g] <= '0;
        end else if (on_count_q[a][g] != ON_COUNT_MAX) begin
          on_count_q[a][g] <= on_count_q[a][g] + 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gate_q[a][g] <= 1'b0;
        end else begin
          gate_q[a][g] <= gate_d[a][g];
        end
      end
    end
  end

  assign gate_o = gate_q;

endmodule
