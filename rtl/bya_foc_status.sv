// ============================================================================
// bya_foc_status.sv : axis state, trips, counters, step results and interrupts
// ============================================================================

module bya_foc_status
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic system_trip_i,
    input logic [AXES-1:0] sync_reg_fault_n_q_i,
    input logic [AXES-1:0] cap_reg_overcurrent_q_i,
    input logic cap_reg_stray_q_i,
    input logic cap_reg_error_q_i,
    input bya_foc_bad_t [AXES-1:0] seq_reg_bad_d_i,
    input bya_foc_commit_t seq_reg_commit_d_i,
    input bya_foc_current_t xfm_reg_current_q_i,
    input bya_foc_voltage_t pi_reg_voltage_q_i,
    input logic pwm_reg_trigger_q_i,
    input logic [AXES-1:0] reg_stat_ctrl_write_d_i,
    input logic reg_stat_enable_d_i,
    input logic [AXES-1:0] reg_stat_soft_trip_d_i,
    input logic [AXES-1:0] reg_stat_trip_clear_d_i,
    input logic reg_stat_fault_clear_d_i,
    input logic [AXES-1:0][BAD_LIMIT_W-1:0] reg_stat_bad_limit_q_i,
    input logic [IRQ_W-1:0] reg_stat_irq_clear_d_i,
    input logic [IRQ_W-1:0] reg_stat_irq_enable_q_i,
    input logic reg_stat_stray_clear_d_i,
    input logic reg_stat_error_clear_d_i,
    output logic [AXES-1:0] stat_reg_enable_q_o,
    output logic [AXES-1:0] stat_reg_running_q_o,
    output logic [AXES-1:0] stat_reg_tripped_q_o,
    output logic [AXES-1:0] stat_reg_start_d_o,
    output bya_foc_cause_t [AXES-1:0] stat_reg_cause_q_o,
    output logic [AXES-1:0][BAD_LIMIT_W-1:0] stat_reg_bad_run_q_o,
    output logic [AXES-1:0][EVENT_COUNT_W-1:0] stat_reg_step_count_q_o,
    output logic [AXES-1:0][EVENT_COUNT_W-1:0] stat_reg_bad_count_q_o,
    output logic stat_reg_fault_valid_q_o,
    output bya_foc_axis_idx_t stat_reg_fault_axis_q_o,
    output bya_foc_cause_t stat_reg_fault_cause_q_o,
    output logic [EVENT_COUNT_W-1:0] stat_reg_fault_step_q_o,
    output bya_foc_value_t [AXES-1:0] stat_reg_id_q_o,
    output bya_foc_value_t [AXES-1:0] stat_reg_iq_q_o,
    output bya_foc_value_t [AXES-1:0] stat_reg_ud_q_o,
    output bya_foc_value_t [AXES-1:0] stat_reg_uq_q_o,
    output logic [AXES-1:0] stat_reg_limited_q_o,
    output bya_foc_angle_value_t [AXES-1:0] stat_reg_out_angle_q_o,
    output logic [AXES-1:0][PHASES-1:0][COUNT_W-1:0] stat_reg_compare_q_o,
    output logic [IRQ_W-1:0] stat_reg_irq_status_q_o,
    output logic stat_reg_stray_q_o,
    output logic stat_reg_error_q_o,
    output logic stat_reg_system_trip_q_o,
    output logic [AXES-1:0] step_done_o,
    output logic irq_o
);

  typedef logic [BAD_LIMIT_W-1:0] bad_run_t;
  typedef logic [EVENT_COUNT_W-1:0] count_t;
  typedef logic [PHASES-1:0][COUNT_W-1:0] compare_t;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                 [ AXES-1:0] enable_q;
  logic                 [ AXES-1:0] running_q;
  logic                 [ AXES-1:0] tripped_q;
  bya_foc_cause_t       [ AXES-1:0] cause_q;
  bad_run_t             [ AXES-1:0] bad_run_q;
  count_t               [ AXES-1:0] step_count_q;
  count_t               [ AXES-1:0] bad_count_q;
  logic                 [ AXES-1:0] step_done_q;

  logic                             fault_valid_q;
  bya_foc_axis_idx_t                fault_axis_q;
  bya_foc_cause_t                   fault_cause_q;
  count_t                           fault_step_q;

  bya_foc_value_t       [ AXES-1:0] pending_id_q;
  bya_foc_value_t       [ AXES-1:0] pending_iq_q;
  bya_foc_value_t       [ AXES-1:0] pending_ud_q;
  bya_foc_value_t       [ AXES-1:0] pending_uq_q;
  bya_foc_value_t       [ AXES-1:0] id_q;
  bya_foc_value_t       [ AXES-1:0] iq_q;
  bya_foc_value_t       [ AXES-1:0] ud_q;
  bya_foc_value_t       [ AXES-1:0] uq_q;
  logic                 [ AXES-1:0] limited_q;
  bya_foc_angle_value_t [ AXES-1:0] out_angle_q;
  compare_t             [ AXES-1:0] compare_q;

  logic                 [IRQ_W-1:0] irq_status_q;
  logic                             irq_q;
  logic                             stray_q;
  logic                             error_q;
  logic                             system_trip_q;

  // Unused fields of the shared step types
  wire                              unused_fields;
  assign unused_fields = ^{xfm_reg_current_q_i.sum_bad, pi_reg_voltage_q_i.sum_bad,
                           seq_reg_commit_d_i.bad};

  // ==========================================================================
  // Steps decided in this cycle
  // ==========================================================================
  logic     [AXES-1:0] commit_hit;
  logic     [AXES-1:0] bad_hit;
  logic     [AXES-1:0] bad_trip;
  bad_run_t [AXES-1:0] bad_run_next;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      commit_hit[a]   = seq_reg_commit_d_i.commit && seq_reg_commit_d_i.axis == AXIS_IDX_W'(a);
      bad_hit[a]      = |seq_reg_bad_d_i[a];
      bad_run_next[a] = bad_run_q[a] == '1 ? bad_run_q[a] : bad_run_q[a] + 1'b1;
      bad_trip[a]     = bad_hit[a] && bad_run_next[a] >= reg_stat_bad_limit_q_i[a];
    end
  end

  // ==========================================================================
  // Trip causes
  // ==========================================================================
  bya_foc_cause_t [AXES-1:0] cause_set;
  logic           [AXES-1:0] trip_set;
  logic           [AXES-1:0] trip_event;
  logic           [AXES-1:0] disable_write;
  logic           [AXES-1:0] start;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      cause_set[a] = '0;
      cause_set[a][CAUSE_OVERCURRENT] = cap_reg_overcurrent_q_i[a];
      cause_set[a][CAUSE_DRIVER_FAULT] = !sync_reg_fault_n_q_i[a];
      cause_set[a][CAUSE_SYSTEM] = system_trip_i;
      cause_set[a][CAUSE_SOFTWARE] = reg_stat_soft_trip_d_i[a];
      cause_set[a][CAUSE_BAD_INCOMPLETE] = bad_trip[a] & seq_reg_bad_d_i[a].incomplete;
      cause_set[a][CAUSE_BAD_ANGLE] = bad_trip[a] & seq_reg_bad_d_i[a].angle;
      cause_set[a][CAUSE_BAD_SUM] = bad_trip[a] & seq_reg_bad_d_i[a].sum;

      trip_set[a] = |cause_set[a];
      trip_event[a] = trip_set[a] && (!tripped_q[a] || reg_stat_trip_clear_d_i[a]);
      disable_write[a] = reg_stat_ctrl_write_d_i[a] && !reg_stat_enable_d_i;
    end
  end

  // A write that clears ENABLE in the trigger cycle also holds off the start,
  // so no axis is left running with ENABLE low. Bad-step trips are left out
  // of the start term to avoid a combinational loop through the sequencer.
  // They come only from a running axis, which cannot start.
  logic [AXES-1:0] trip_external;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      trip_external[a] = cause_set[a][CAUSE_OVERCURRENT] || cause_set[a][CAUSE_DRIVER_FAULT] ||
          cause_set[a][CAUSE_SYSTEM] || cause_set[a][CAUSE_SOFTWARE];
    end
  end

  assign start = {AXES{pwm_reg_trigger_q_i}} & enable_q & ~tripped_q & ~running_q &
      ~trip_external & ~disable_write;

  // ==========================================================================
  // Axis state
  // ==========================================================================
  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q[a] <= 1'b0;
      end else if (trip_set[a] || reg_stat_ctrl_write_d_i[a]) begin
        enable_q[a] <= !trip_set[a] && reg_stat_enable_d_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        running_q[a] <= 1'b0;
      end else if (start[a] || trip_set[a] || disable_write[a]) begin
        running_q[a] <= start[a];
      end
    end

    // A clear while a cause is present trips the axis again with exactly
    // the causes of this cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tripped_q[a] <= 1'b0;
        cause_q[a]   <= '0;
      end else if (trip_set[a] || reg_stat_trip_clear_d_i[a]) begin
        tripped_q[a] <= trip_set[a] || !reg_stat_trip_clear_d_i[a];
        cause_q[a]   <= reg_stat_trip_clear_d_i[a] ? cause_set[a] : cause_q[a] | cause_set[a];
      end
    end

    // Consecutive bad steps
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bad_run_q[a] <= '0;
      end else if (start[a] || bad_hit[a] || commit_hit[a]) begin
        bad_run_q[a] <= bad_hit[a] && !start[a] ? bad_run_next[a] : '0;
      end
    end

    // Step counters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_count_q[a] <= '0;
      end else if (commit_hit[a]) begin
        step_count_q[a] <= step_count_q[a] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bad_count_q[a] <= '0;
      end else if (bad_hit[a]) begin
        bad_count_q[a] <= bad_count_q[a] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_done_q <= '0;
    end else begin
      step_done_q <= commit_hit;
    end
  end

  // ==========================================================================
  // Fault record
  // ==========================================================================
  // The lowest tripping axis is recorded with its causes and the step count
  // it shows in the trip cycle.
  logic              record;
  bya_foc_axis_idx_t record_axis;
  bya_foc_cause_t    record_cause;
  count_t            record_step;

  assign record = |trip_event && (!fault_valid_q || reg_stat_fault_clear_d_i);

  always_comb begin
    record_axis  = '0;
    record_cause = cause_set[0];
    record_step  = step_count_q[0];
    for (int a = int'(AXES) - 1; a >= 0; a--) begin
      if (trip_event[a]) begin
        record_axis  = AXIS_IDX_W'(unsigned'(a));
        record_cause = cause_set[a];
        record_step  = step_count_q[a];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_axis_q  <= '0;
      fault_cause_q <= '0;
      fault_step_q  <= '0;
    end else if (record) begin
      fault_valid_q <= 1'b1;
      fault_axis_q  <= record_axis;
      fault_cause_q <= record_cause;
      fault_step_q  <= record_step;
    end else if (reg_stat_fault_clear_d_i) begin
      fault_valid_q <= 1'b0;
      fault_axis_q  <= '0;
      fault_cause_q <= '0;
      fault_step_q  <= '0;
    end
  end

  // ==========================================================================
  // Step results
  // ==========================================================================
  // The transform and PI results of a step wait per axis until the step
  // commits. Only one step of an axis is in flight, so no later step
  // overwrites them first.
  logic [AXES-1:0] current_hit;
  logic [AXES-1:0] voltage_hit;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      current_hit[a] = xfm_reg_current_q_i.valid && xfm_reg_current_q_i.axis == AXIS_IDX_W'(a);
      voltage_hit[a] = pi_reg_voltage_q_i.valid && pi_reg_voltage_q_i.axis == AXIS_IDX_W'(a);
    end
  end

  for (genvar a = 0; a < int'(AXES); a++) begin : g_result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_id_q[a] <= '0;
        pending_iq_q[a] <= '0;
      end else if (current_hit[a]) begin
        pending_id_q[a] <= xfm_reg_current_q_i.id;
        pending_iq_q[a] <= xfm_reg_current_q_i.iq;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_ud_q[a] <= '0;
        pending_uq_q[a] <= '0;
      end else if (voltage_hit[a]) begin
        pending_ud_q[a] <= pi_reg_voltage_q_i.ud;
        pending_uq_q[a] <= pi_reg_voltage_q_i.uq;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_q[a]        <= '0;
        iq_q[a]        <= '0;
        ud_q[a]        <= '0;
        uq_q[a]        <= '0;
        limited_q[a]   <= 1'b0;
        out_angle_q[a] <= '0;
        compare_q[a]   <= '0;
      end else if (commit_hit[a]) begin
        id_q[a]        <= pending_id_q[a];
        iq_q[a]        <= pending_iq_q[a];
        ud_q[a]        <= pending_ud_q[a];
        uq_q[a]        <= pending_uq_q[a];
        limited_q[a]   <= seq_reg_commit_d_i.limited;
        out_angle_q[a] <= seq_reg_commit_d_i.out_angle;
        compare_q[a]   <= seq_reg_commit_d_i.compare;
      end
    end
  end

  // ==========================================================================
  // Sample status
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else if (cap_reg_stray_q_i || reg_stat_stray_clear_d_i) begin
      stray_q <= cap_reg_stray_q_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (cap_reg_error_q_i || reg_stat_error_clear_d_i) begin
      error_q <= cap_reg_error_q_i;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_set                = '0;
    irq_set[IRQ_STEP_DONE] = seq_reg_commit_d_i.commit;
    irq_set[IRQ_TRIP]      = |trip_event;
    irq_set[IRQ_BAD_STEP]  = |bad_hit;
    irq_set[IRQ_LIMITED]   = seq_reg_commit_d_i.commit & seq_reg_commit_d_i.limited;
    irq_set[IRQ_STRAY]     = cap_reg_stray_q_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (reg_stat_irq_clear_d_i != '0 || irq_set != '0) begin
      irq_status_q <= (irq_status_q & ~reg_stat_irq_clear_d_i) | irq_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & reg_stat_irq_enable_q_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      system_trip_q <= 1'b0;
    end else begin
      system_trip_q <= system_trip_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign stat_reg_enable_q_o      = enable_q;
  assign stat_reg_running_q_o     = running_q;
  assign stat_reg_tripped_q_o     = tripped_q;
  assign stat_reg_start_d_o       = start;
  assign stat_reg_cause_q_o       = cause_q;
  assign stat_reg_bad_run_q_o     = bad_run_q;
  assign stat_reg_step_count_q_o  = step_count_q;
  assign stat_reg_bad_count_q_o   = bad_count_q;
  assign stat_reg_fault_valid_q_o = fault_valid_q;
  assign stat_reg_fault_axis_q_o  = fault_axis_q;
  assign stat_reg_fault_cause_q_o = fault_cause_q;
  assign stat_reg_fault_step_q_o  = fault_step_q;
  assign stat_reg_id_q_o          = id_q;
  assign stat_reg_iq_q_o          = iq_q;
  assign stat_reg_ud_q_o          = ud_q;
  assign stat_reg_uq_q_o          = uq_q;
  assign stat_reg_limited_q_o     = limited_q;
  assign stat_reg_out_angle_q_o   = out_angle_q;
  assign stat_reg_compare_q_o     = compare_q;
  assign stat_reg_irq_status_q_o  = irq_status_q;
  assign stat_reg_stray_q_o       = stray_q;
  assign stat_reg_error_q_o       = error_q;
  assign stat_reg_system_trip_q_o = system_trip_q;
  assign step_done_o              = step_done_q;
  assign irq_o                    = irq_q;

endmodule
