// ============================================================================
// bya_foc_seq.sv : sample windows, angle capture, step issue and commit
// ============================================================================

module bya_foc_seq
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          pwm_seq_trigger_q_i,
    input  bya_foc_angle_t       [AXES-1:0]               angle_i,
    input  logic                 [AXES-1:0]               reg_seq_running_q_i,
    input  logic                 [AXES-1:0]               reg_seq_start_d_i,
    input  logic                 [AXES-1:0][ ANGLE_W-1:0] reg_seq_angle_offset_q_i,
    input  logic                 [AXES-1:0][WINDOW_W-1:0] reg_seq_sample_window_q_i,
    input  bya_foc_record_t      [AXES-1:0]               cap_seq_record_q_i,
    input  bya_foc_result_t                               mod_seq_result_q_i,
    output logic                 [AXES-1:0]               seq_cap_window_q_o,
    output logic                 [AXES-1:0]               seq_cap_accept_q_o,
    output logic                 [AXES-1:0]               seq_cap_clear_d_o,
    output bya_foc_issue_t                                seq_xfm_issue_q_o,
    output bya_foc_angle_value_t [AXES-1:0]               seq_step_angle_q_o,
    output bya_foc_value_t       [AXES-1:0]               seq_step_delta_q_o,
    output bya_foc_commit_t                               seq_commit_d_o,
    output bya_foc_bad_t         [AXES-1:0]               seq_reg_bad_d_o,
    output logic                 [AXES-1:0]               seq_reg_in_flight_q_o
);

  logic [AXES-1:0] running;
  logic [AXES-1:0] arm;
  logic [AXES-1:0] rearm;
  logic [AXES-1:0] ready;
  logic [AXES-1:0] grant;
  logic [AXES-1:0] result_hit;

  assign running = reg_seq_running_q_i;

  // Axes armed by a trigger
  assign arm = {AXES{pwm_seq_trigger_q_i}} & (running | reg_seq_start_d_i);

  // Issue and bad steps see only the trigger of a running axis. The start
  // input depends on this cycle's trips, which depend on the bad steps, so
  // using it there would close a combinational loop through the registers.
  assign rearm = {AXES{pwm_seq_trigger_q_i}} & running;

  // ==========================================================================
  // Angle capture
  // ==========================================================================
  logic                 [AXES-1:0] capture_q;
  bya_foc_angle_value_t [AXES-1:0] raw_q;
  logic                 [AXES-1:0] raw_error_q;
  bya_foc_angle_value_t [AXES-1:0] previous_q;
  logic                 [AXES-1:0] previous_valid_q;
  bya_foc_angle_value_t [AXES-1:0] step_angle_q;
  bya_foc_value_t       [AXES-1:0] step_delta_q;
  logic                 [AXES-1:0] angle_bad;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_angle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_q[a] <= 1'b0;
      end else begin
        capture_q[a] <= arm[a];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_q[a]       <= '0;
        raw_error_q[a] <= 1'b0;
      end else if (arm[a]) begin
        raw_q[a]       <= angle_i[a].value;
        raw_error_q[a] <= angle_i[a].error;
      end
    end

    // Step angle and delta form in the cycle after the trigger, when the
    // offset shadow loaded by that trigger is visible.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_angle_q[a] <= '0;
        step_delta_q[a] <= '0;
        previous_q[a]   <= '0;
      end else if (capture_q[a]) begin
        step_angle_q[a] <= raw_q[a] + reg_seq_angle_offset_q_i[a];
        step_delta_q[a] <= bya_foc_value_t'(previous_valid_q[a] ? raw_q[a] - previous_q[a] : '0);
        previous_q[a]   <= raw_q[a];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        previous_valid_q[a] <= 1'b0;
      end else if (arm[a] && reg_seq_start_d_i[a]) begin
        previous_valid_q[a] <= 1'b0;
      end else if (capture_q[a]) begin
        previous_valid_q[a] <= !raw_error_q[a];
      end
    end

    assign angle_bad[a] = capture_q[a] && raw_error_q[a] && running[a];
  end

  assign seq_step_angle_q_o = step_angle_q;
  assign seq_step_delta_q_o = step_delta_q;

  // ==========================================================================
  // Sample windows
  // ==========================================================================
  logic [AXES-1:0]                  window_q;
  logic [AXES-1:0][   WINDOW_W-1:0] count_q;
  logic [AXES-1:0][WINDOW_TAIL-1:0] tail_q;
  logic [AXES-1:0]                  accept_q;
  logic [AXES-1:0]                  waiting_q;
  logic [AXES-1:0]                  window_end;
  logic [AXES-1:0]                  tail_end;
  logic [AXES-1:0]                  timeout;
  logic [AXES-1:0]                  overrun;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_window
    // The count is 1 in the cycle after the trigger, and the sample window
    // shadow is compared only from that cycle on.
    assign window_end[a] = window_q[a] && count_q[a] == reg_seq_sample_window_q_i[a];
    assign tail_end[a]   = tail_q[a][WINDOW_TAIL-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[a] <= '0;
      end else if (arm[a]) begin
        count_q[a] <= WINDOW_W'(1'b1);
      end else if (window_q[a]) begin
        count_q[a] <= count_q[a] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q[a] <= 1'b0;
      end else if (arm[a]) begin
        window_q[a] <= 1'b1;
      end else if (window_end[a] || grant[a] || !running[a]) begin
        window_q[a] <= 1'b0;
      end
    end

    // Record tail after the window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q[a] <= '0;
      end else if (arm[a]) begin
        tail_q[a] <= '0;
      end else if (window_end[a] || tail_q[a] != '0) begin
        tail_q[a] <= {tail_q[a][WINDOW_TAIL-2:0], window_end[a]};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accept_q[a] <= 1'b0;
      end else if (arm[a]) begin
        accept_q[a] <= 1'b1;
      end else if (tail_q[a][WINDOW_TAIL-2] || grant[a] || !running[a]) begin
        accept_q[a] <= 1'b0;
      end
    end

    // Waiting for a complete set. An axis that is ready when the tail ends
    // keeps waiting until it wins the issue.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q[a] <= 1'b0;
      end else if (arm[a]) begin
        waiting_q[a] <= 1'b1;
      end else if (grant[a] || angle_bad[a] || timeout[a] || !running[a]) begin
        waiting_q[a] <= 1'b0;
      end
    end

    assign timeout[a] = tail_end[a] && waiting_q[a] && !ready[a] && running[a];

    // Window still open at a trigger
    assign overrun[a] = rearm[a] && waiting_q[a];
  end

  assign seq_cap_window_q_o = window_q;
  assign seq_cap_accept_q_o = accept_q;
  assign seq_cap_clear_d_o  = arm | grant | ~running;

  // ==========================================================================
  // Ready and issue
  // ==========================================================================
  logic [AXES-1:0] in_flight_q;
  bya_foc_issue_t issue_d;
  bya_foc_issue_t issue_q;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_ready
    assign ready[a] = running[a] && waiting_q[a] && &cap_seq_record_q_i[a].recorded &&
        !in_flight_q[a] && !rearm[a];
  end

  // Lowest ready axis wins
  assign grant = ready & ~(ready - 1'b1);

  always_comb begin
    issue_d = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (grant[a]) begin
        issue_d.valid = 1'b1;
        issue_d.axis  = AXIS_IDX_W'(a);
        issue_d.ia    = bya_foc_value_t'(cap_seq_record_q_i[a].value[0]);
        issue_d.ib    = bya_foc_value_t'(cap_seq_record_q_i[a].value[1]);
        issue_d.ic    = bya_foc_value_t'(cap_seq_record_q_i[a].value[2]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q.valid <= 1'b0;
    end else begin
      issue_q.valid <= issue_d.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q.axis <= '0;
      issue_q.ia   <= '0;
      issue_q.ib   <= '0;
      issue_q.ic   <= '0;
    end else if (issue_d.valid) begin
      issue_q.axis <= issue_d.axis;
      issue_q.ia   <= issue_d.ia;
      issue_q.ib   <= issue_d.ib;
      issue_q.ic   <= issue_d.ic;
    end
  end

  assign seq_xfm_issue_q_o = issue_q;

  // ==========================================================================
  // Steps in flight
  // ==========================================================================
  logic [AXES-1:0] stale_q;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_flight
    assign result_hit[a] = mod_seq_result_q_i.valid && int'(mod_seq_result_q_i.axis) == a;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_flight_q[a] <= 1'b0;
      end else if (grant[a]) begin
        in_flight_q[a] <= 1'b1;
      end else if (result_hit[a]) begin
        in_flight_q[a] <= 1'b0;
      end
    end

    // Stop during the flight
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stale_q[a] <= 1'b0;
      end else if (grant[a]) begin
        stale_q[a] <= 1'b0;
      end else if (in_flight_q[a] && !running[a]) begin
        stale_q[a] <= 1'b1;
      end
    end
  end

  assign seq_reg_in_flight_q_o = in_flight_q;

  // ==========================================================================
  // Commit decision
  // ==========================================================================
  logic result_stale;
  logic result_live;

  assign result_stale = |(result_hit & (stale_q | ~running));
  assign result_live  = mod_seq_result_q_i.valid && !result_stale;

  always_comb begin
    seq_commit_d_o           = '0;
    seq_commit_d_o.commit    = result_live && !mod_seq_result_q_i.sum_bad;
    seq_commit_d_o.bad       = result_live && mod_seq_result_q_i.sum_bad;
    seq_commit_d_o.axis      = mod_seq_result_q_i.axis;
    seq_commit_d_o.limited   = mod_seq_result_q_i.limited;
    seq_commit_d_o.out_angle = mod_seq_result_q_i.out_angle;
    seq_commit_d_o.compare   = mod_seq_result_q_i.compare;
  end

  // ==========================================================================
  // Bad steps
  // ==========================================================================
  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      seq_reg_bad_d_o[a].incomplete = timeout[a] || overrun[a];
      seq_reg_bad_d_o[a].angle      = angle_bad[a];
      seq_reg_bad_d_o[a].sum        = seq_commit_d_o.bad && result_hit[a];
    end
  end

endmodule
