// ============================================================================
// bya_foc_seq_chk.sv : assertions of the step sequencer
// ============================================================================

module bya_foc_seq_chk
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          pwm_seq_trigger_q_i,
    input bya_foc_angle_t       [AXES-1:0]               angle_i,
    input logic                 [AXES-1:0]               reg_seq_running_q_i,
    input logic                 [AXES-1:0]               reg_seq_start_d_i,
    input logic                 [AXES-1:0][ ANGLE_W-1:0] reg_seq_angle_offset_q_i,
    input logic                 [AXES-1:0][WINDOW_W-1:0] reg_seq_sample_window_q_i,
    input bya_foc_record_t      [AXES-1:0]               cap_seq_record_q_i,
    input bya_foc_result_t                               mod_seq_result_q_i,
    input logic                 [AXES-1:0]               seq_cap_window_q_o,
    input logic                 [AXES-1:0]               seq_cap_accept_q_o,
    input logic                 [AXES-1:0]               seq_cap_clear_d_o,
    input bya_foc_issue_t                                seq_xfm_issue_q_o,
    input bya_foc_angle_value_t [AXES-1:0]               seq_step_angle_q_o,
    input bya_foc_value_t       [AXES-1:0]               seq_step_delta_q_o,
    input bya_foc_commit_t                               seq_commit_d_o,
    input bya_foc_bad_t         [AXES-1:0]               seq_reg_bad_d_o,
    input logic                 [AXES-1:0]               seq_reg_in_flight_q_o
);

  localparam int unsigned SINCE_W = WINDOW_W + 2;
  localparam int unsigned AGE_W = $clog2(STEP_LATENCY + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  typedef logic [SINCE_W-1:0] since_t;

  logic [AXES-1:0] running;
  logic [AXES-1:0] arm;

  assign running = reg_seq_running_q_i;
  assign arm     = {AXES{pwm_seq_trigger_q_i}} & (running | reg_seq_start_d_i);

  // ==========================================================================
  // Reference windows, issue and flight
  // ==========================================================================
  // Written from the window, issue and commit rules, with a cycle count since
  // the trigger in place of the unit's window counter and tail.
  since_t               [AXES-1:0]            since_q;
  logic                 [AXES-1:0]            armed_q;
  logic                 [AXES-1:0]            issued_q;
  logic                 [AXES-1:0]            stopped_q;
  logic                 [AXES-1:0]            flag_q;
  bya_foc_angle_value_t [AXES-1:0]            raw_q;
  bya_foc_angle_value_t [AXES-1:0]            previous_q;
  logic                 [AXES-1:0]            previous_valid_q;
  bya_foc_angle_value_t [AXES-1:0]            step_angle_q;
  bya_foc_angle_value_t [AXES-1:0]            step_delta_q;
  logic                 [AXES-1:0]            waiting_q;
  logic                 [AXES-1:0]            flight_q;
  logic                 [AXES-1:0][AGE_W-1:0] age_q;
  logic                 [AXES-1:0]            stale_q;
  logic                 [AXES-1:0]            ready;
  logic                 [AXES-1:0]            grant;
  logic                 [AXES-1:0]            window_last;
  logic                 [AXES-1:0]            timeout;
  logic                 [AXES-1:0]            angle_bad;
  logic                 [AXES-1:0]            result_due;
  logic                 [AXES-1:0]            result_hit;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_ref
    since_t window_size;

    assign window_size = SINCE_W'(reg_seq_sample_window_q_i[a]);
    assign ready[a] = running[a] && waiting_q[a] && &cap_seq_record_q_i[a].recorded &&
        !flight_q[a] && !arm[a];
    assign window_last[a] = since_q[a] == window_size + SINCE_W'(CAPTURE_LATENCY + 1);
    assign timeout[a] = !arm[a] && window_last[a] && waiting_q[a] && !ready[a] && running[a];
    assign angle_bad[a] = since_q[a] == SINCE_W'(1'b1) && flag_q[a] && running[a];
    assign result_due[a] = flight_q[a] && age_q[a] == AGE_W'(STEP_LATENCY - 1);
    assign result_hit[a] = mod_seq_result_q_i.valid && int'(mod_seq_result_q_i.axis) == a;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_q[a]   <= '0;
        armed_q[a]   <= 1'b0;
        issued_q[a]  <= 1'b0;
        stopped_q[a] <= 1'b0;
        flag_q[a]    <= 1'b0;
        raw_q[a]     <= '0;
        waiting_q[a] <= 1'b0;
      end else if (arm[a]) begin
        since_q[a]   <= SINCE_W'(1'b1);
        armed_q[a]   <= 1'b1;
        issued_q[a]  <= 1'b0;
        stopped_q[a] <= 1'b0;
        flag_q[a]    <= angle_i[a].error;
        raw_q[a]     <= angle_i[a].value;
        waiting_q[a] <= 1'b1;
      end else begin
        if (since_q[a] != SINCE_MAX && armed_q[a]) begin
          since_q[a] <= since_q[a] + 1'b1;
        end
        if (grant[a]) begin
          issued_q[a] <= 1'b1;
        end
        if (!running[a]) begin
          stopped_q[a] <= 1'b1;
        end
        if (grant[a] || !running[a] || timeout[a] || angle_bad[a]) begin
          waiting_q[a] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        previous_q[a]       <= '0;
        previous_valid_q[a] <= 1'b0;
        step_angle_q[a]     <= '0;
        step_delta_q[a]     <= '0;
      end else if (arm[a] && reg_seq_start_d_i[a]) begin
        previous_valid_q[a] <= 1'b0;
      end else if (since_q[a] == SINCE_W'(1'b1) && armed_q[a]) begin
        step_angle_q[a]     <= raw_q[a] + reg_seq_angle_offset_q_i[a];
        step_delta_q[a]     <= previous_valid_q[a] ? raw_q[a] - previous_q[a] : '0;
        previous_q[a]       <= raw_q[a];
        previous_valid_q[a] <= !flag_q[a];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[a] <= 1'b0;
        age_q[a]    <= '0;
        stale_q[a]  <= 1'b0;
      end else if (grant[a]) begin
        flight_q[a] <= 1'b1;
        age_q[a]    <= AGE_W'(1'b1);
        stale_q[a]  <= 1'b0;
      end else if (flight_q[a]) begin
        flight_q[a] <= !result_due[a];
        age_q[a]    <= age_q[a] + 1'b1;
        stale_q[a]  <= stale_q[a] || !running[a];
      end
    end
  end

  assign grant = ready & ~(ready - 1'b1);

  // Expected issue register, from the granted axis's records
  bya_foc_issue_t issue_ref;
  bya_foc_issue_t issue_ref_q;

  always_comb begin
    issue_ref = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (grant[a]) begin
        issue_ref.valid = 1'b1;
        issue_ref.axis  = AXIS_IDX_W'(a);
        issue_ref.ia    = bya_foc_value_t'(cap_seq_record_q_i[a].value[0]);
        issue_ref.ib    = bya_foc_value_t'(cap_seq_record_q_i[a].value[1]);
        issue_ref.ic    = bya_foc_value_t'(cap_seq_record_q_i[a].value[2]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ref_q <= '0;
    end else begin
      issue_ref_q <= issue_ref;
    end
  end

  // ==========================================================================
  // Windows and records
  // ==========================================================================
  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis
    logic open;
    logic in_window;
    logic in_tail;

    assign open = armed_q[a] && !issued_q[a] && !stopped_q[a] && since_q[a] != '0;
    assign in_window = since_q[a] <= SINCE_W'(reg_seq_sample_window_q_i[a]);
    assign in_tail = since_q[a] <= SINCE_W'(reg_seq_sample_window_q_i[a]) +
        SINCE_W'(CAPTURE_LATENCY);

    a_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cap_window_q_o[a] == (open && in_window));

    a_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cap_accept_q_o[a] == (open && in_tail));

    a_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cap_clear_d_o[a] == (arm[a] || grant[a] || !running[a]));

    // ========================================================================
    // Angles
    // ========================================================================
    a_step_angle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_step_angle_q_o[a] == step_angle_q[a]);

    a_step_delta :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_step_delta_q_o[a] == bya_foc_value_t'(step_delta_q[a]));

    // ========================================================================
    // Issue and flight
    // ========================================================================
    a_one_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_xfm_issue_q_o.valid && int'(seq_xfm_issue_q_o.axis) == a |->
        !$past(
        seq_reg_in_flight_q_o[a]
    ));

    a_issue_needs_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_xfm_issue_q_o.valid && int'(seq_xfm_issue_q_o.axis) == a |->
        $past(
        &cap_seq_record_q_i[a].recorded && running[a]
    ));

    a_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_reg_in_flight_q_o[a] == flight_q[a]);

    // Every issue gets its result exactly STEP_LATENCY - 1 cycles later
    a_result_due :
    assert property (@(posedge clk_i) disable iff (!rst_ni) result_hit[a] == result_due[a]);

    a_stale_never_commits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_hit[a] && (stale_q[a] || !running[a]) |->
        !seq_commit_d_o.commit && !seq_commit_d_o.bad);

    a_live_decided :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_hit[a] && !stale_q[a] && running[a] |->
        seq_commit_d_o.commit != seq_commit_d_o.bad &&
        seq_commit_d_o.bad == mod_seq_result_q_i.sum_bad);

    // ========================================================================
    // Bad steps
    // ========================================================================
    a_bad_incomplete :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_reg_bad_d_o[a].incomplete == ((arm[a] && waiting_q[a]) || timeout[a]));

    a_bad_angle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_reg_bad_d_o[a].angle == angle_bad[a]);

    a_bad_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_reg_bad_d_o[a].sum == (result_hit[a] && seq_commit_d_o.bad));

    c_issue_at_window_end :
    cover property (@(posedge clk_i) disable iff (!rst_ni) grant[a] && window_last[a]);

    c_timeout :
    cover property (@(posedge clk_i) disable iff (!rst_ni) timeout[a]);

    c_stale_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) result_hit[a] && stale_q[a]);
  end

  // ==========================================================================
  // Issue order and commit
  // ==========================================================================
  a_issue_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_xfm_issue_q_o.valid == issue_ref_q.valid &&
      (!seq_xfm_issue_q_o.valid || seq_xfm_issue_q_o.axis == issue_ref_q.axis));

  a_issue_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_xfm_issue_q_o.valid |->
      seq_xfm_issue_q_o.ia == issue_ref_q.ia && seq_xfm_issue_q_o.ib == issue_ref_q.ib &&
      seq_xfm_issue_q_o.ic == issue_ref_q.ic);

  a_commit_or_bad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(seq_commit_d_o.commit && seq_commit_d_o.bad));

  a_commit_needs_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_commit_d_o.commit || seq_commit_d_o.bad |-> mod_seq_result_q_i.valid);

  a_commit_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_commit_d_o.commit |->
      seq_commit_d_o.axis == mod_seq_result_q_i.axis &&
      seq_commit_d_o.limited == mod_seq_result_q_i.limited &&
      seq_commit_d_o.out_angle == mod_seq_result_q_i.out_angle &&
      seq_commit_d_o.compare == mod_seq_result_q_i.compare);

endmodule

bind bya_foc_seq bya_foc_seq_chk #(
    .AXES(AXES)
) u_seq_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .pwm_seq_trigger_q_i      (pwm_seq_trigger_q_i),
    .angle_i                  (angle_i),
    .reg_seq_running_q_i      (reg_seq_running_q_i),
    .reg_seq_start_d_i        (reg_seq_start_d_i),
    .reg_seq_angle_offset_q_i (reg_seq_angle_offset_q_i),
    .reg_seq_sample_window_q_i(reg_seq_sample_window_q_i),
    .cap_seq_record_q_i       (cap_seq_record_q_i),
    .mod_seq_result_q_i       (mod_seq_result_q_i),
    .seq_cap_window_q_o       (seq_cap_window_q_o),
    .seq_cap_accept_q_o       (seq_cap_accept_q_o),
    .seq_cap_clear_d_o        (seq_cap_clear_d_o),
    .seq_xfm_issue_q_o        (seq_xfm_issue_q_o),
    .seq_step_angle_q_o       (seq_step_angle_q_o),
    .seq_step_delta_q_o       (seq_step_delta_q_o),
    .seq_commit_d_o           (seq_commit_d_o),
    .seq_reg_bad_d_o          (seq_reg_bad_d_o),
    .seq_reg_in_flight_q_o    (seq_reg_in_flight_q_o)
);
