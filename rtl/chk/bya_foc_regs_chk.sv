// ============================================================================
// bya_foc_regs_chk.sv : assertions of the controller register block
// ============================================================================

module bya_foc_regs_chk
  import bya_foc_pkg::*;
#(
    parameter  int unsigned AXES       = AXES_DEFAULT,
    parameter  int unsigned AXIS_CFG_W = 1,
    localparam int unsigned CHANNELS   = PHASES * AXES
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     apb_psel_i,
    input logic                                                     apb_penable_i,
    input logic                                                     apb_pwrite_i,
    input logic              [   APB_ADDR_W-1:0]                    apb_paddr_i,
    input logic              [   APB_STRB_W-1:0]                    apb_pstrb_i,
    input logic              [   APB_DATA_W-1:0]                    apb_prdata_o,
    input logic                                                     apb_pready_o,
    input logic                                                     apb_pslverr_o,
    input logic                                                     system_trip_i,
    input logic              [         AXES-1:0]                    sync_reg_fault_n_q_i,
    input logic              [         AXES-1:0]                    cap_reg_overcurrent_q_i,
    input bya_foc_bad_t      [         AXES-1:0]                    seq_reg_bad_d_i,
    input bya_foc_commit_t                                          seq_reg_commit_d_i,
    input logic              [         AXES-1:0]                    seq_reg_in_flight_q_i,
    input logic                                                     pwm_reg_trigger_q_i,
    input bya_foc_axis_cfg_t [         AXES-1:0]                    reg_shadow_q_o,
    input bya_foc_pwm_cfg_t                                         reg_pwm_cfg_q_o,
    input logic                                                     reg_pwm_restart_d_o,
    input logic              [         AXES-1:0]                    reg_start_d_o,
    input logic              [         AXES-1:0]                    step_done_o,
    input logic                                                     irq_o,
    input logic                                                     write,
    input logic              [         AXES-1:0]                    ctrl_write,
    input logic                                                     trip_ctrl_write,
    input logic              [         AXES-1:0]                    soft_trip,
    input logic              [         AXES-1:0]                    trip_clear,
    input logic                                                     fault_clear,
    input logic              [         AXES-1:0]                    enable,
    input logic              [         AXES-1:0]                    running,
    input logic              [         AXES-1:0]                    tripped,
    input bya_foc_cause_t    [         AXES-1:0]                    cause,
    input logic              [         AXES-1:0][  BAD_LIMIT_W-1:0] bad_run,
    input logic              [         AXES-1:0][EVENT_COUNT_W-1:0] step_count,
    input logic              [         AXES-1:0][EVENT_COUNT_W-1:0] bad_count,
    input logic                                                     fault_valid,
    input bya_foc_axis_idx_t                                        fault_axis,
    input bya_foc_cause_t                                           fault_cause,
    input logic              [EVENT_COUNT_W-1:0]                    fault_step,
    input logic              [        IRQ_W-1:0]                    irq_status,
    input logic              [        IRQ_W-1:0]                    irq_enable_q,
    input logic              [     WINDOW_W-1:0]                    sample_window_q,
    input logic              [       DUTY_W-1:0]                    duty_min_q,
    input logic              [       DUTY_W-1:0]                    duty_max_q,
    input logic              [  SUM_LIMIT_W-1:0]                    sum_limit_q,
    input logic              [  BAD_LIMIT_W-1:0]                    bad_limit_q,
    input bya_foc_cal_t      [     CHANNELS-1:0]                    cal_q,
    input logic              [   AXIS_CFG_W-1:0]                    axis_cfg_q
);

  // Step results are checked by the testbench, not here
  wire unused_commit;
  assign unused_commit = ^{seq_reg_commit_d_i.bad, seq_reg_commit_d_i.out_angle,
                           seq_reg_commit_d_i.compare};

  logic access;
  logic config_lock;
  logic locked_reg;
  logic page_unmapped;

  assign access = apb_psel_i & apb_penable_i;
  assign config_lock = |enable || |running || |seq_reg_in_flight_q_i;
  assign locked_reg = apb_paddr_i == REG_PERIOD || apb_paddr_i == REG_DEAD_TIME ||
      apb_paddr_i == REG_TRIGGER_COUNT;

  // Past the last axis, past the last channel, and past BAD_COUNT in an axis
  assign page_unmapped = 32'(apb_paddr_i) >= 32'(REG_AXIS_BASE) + AXES * REG_AXIS_STRIDE ||
      (apb_paddr_i < REG_AXIS_BASE &&
       32'(apb_paddr_i) >= 32'(REG_CAL_BASE) + CHANNELS * REG_CAL_STRIDE) ||
      (apb_paddr_i >= REG_AXIS_BASE &&
       apb_paddr_i[$clog2(
      REG_AXIS_STRIDE
  )-1:0] > REG_BAD_COUNT[$clog2(
      REG_AXIS_STRIDE
  )-1:0]);

  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Steps and causes seen at the inputs
  // ==========================================================================
  logic           [AXES-1:0] commit_hit;
  logic           [AXES-1:0] bad_hit;
  logic           [AXES-1:0] bad_trip;
  bya_foc_cause_t [AXES-1:0] cause_now;
  logic           [AXES-1:0] trip_event;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      commit_hit[a] = seq_reg_commit_d_i.commit && seq_reg_commit_d_i.axis == AXIS_IDX_W'(a);
      bad_hit[a] = seq_reg_bad_d_i[a] != '0;
      bad_trip[a] = bad_hit[a] &&
          (bad_run[a] == '1 || bad_run[a] + 1'b1 >= reg_shadow_q_o[a].bad_limit);
      cause_now[a] = '0;
      cause_now[a][CAUSE_OVERCURRENT] = cap_reg_overcurrent_q_i[a];
      cause_now[a][CAUSE_DRIVER_FAULT] = !sync_reg_fault_n_q_i[a];
      cause_now[a][CAUSE_SYSTEM] = system_trip_i;
      cause_now[a][CAUSE_SOFTWARE] = soft_trip[a];
      cause_now[a][CAUSE_BAD_INCOMPLETE] = bad_trip[a] && seq_reg_bad_d_i[a].incomplete;
      cause_now[a][CAUSE_BAD_ANGLE] = bad_trip[a] && seq_reg_bad_d_i[a].angle;
      cause_now[a][CAUSE_BAD_SUM] = bad_trip[a] && seq_reg_bad_d_i[a].sum;
      trip_event[a] = cause_now[a] != '0 && (!tripped[a] || trip_clear[a]);
    end
  end

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // The sampled reset keeps the edge that releases reset out, where the
  // disable condition already sees the new reset level
  a_ready_always :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |-> apb_pready_o);

  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |-> access);

  a_read_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !access || apb_pwrite_i || apb_pslverr_o |-> apb_prdata_o == '0);

  a_unaligned_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_paddr_i[1:0] != 2'b00 |-> apb_pslverr_o);

  a_unmapped_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && page_unmapped |-> apb_pslverr_o);

  a_partial_write_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pwrite_i && apb_pstrb_i != '1 |-> apb_pslverr_o);

  a_locked_write_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pwrite_i && locked_reg && config_lock |-> apb_pslverr_o);

  a_error_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |-> !write && !reg_pwm_restart_d_o);

  a_error_keeps_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |=> $stable(
      reg_pwm_cfg_q_o
  ) && $stable(
      sample_window_q
  ) && $stable(
      duty_min_q
  ) && $stable(
      duty_max_q
  ) && $stable(
      sum_limit_q
  ) && $stable(
      bad_limit_q
  ) && $stable(
      cal_q
  ) && $stable(
      axis_cfg_q
  ) && $stable(
      irq_enable_q
  ));

  a_trip_ctrl_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_ctrl_write == (write && apb_paddr_i == REG_TRIP_CTRL));

  a_restart_on_period_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_pwm_restart_d_o == (write && apb_paddr_i == REG_PERIOD));

  a_time_base_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) config_lock |=> $stable(reg_pwm_cfg_q_o));

  // ==========================================================================
  // Axis state and trips
  // ==========================================================================
  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis
    a_ctrl_strobe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_write[a] == (write && 32'(apb_paddr_i) == 32'(REG_AXIS_BASE) + a * REG_AXIS_STRIDE + 32'(REG_CTRL)));

    a_system_trip :
    assert property (@(posedge clk_i) disable iff (!rst_ni) system_trip_i |=> tripped[a]);

    a_driver_fault_trip :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sync_reg_fault_n_q_i[a] |=> tripped[a]);

    a_overcurrent_trip :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_reg_overcurrent_q_i[a] |=> tripped[a]);

    a_software_trip :
    assert property (@(posedge clk_i) disable iff (!rst_ni) soft_trip[a] |=> tripped[a]);

    a_bad_limit_trip :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bad_trip[a] |=> tripped[a]);

    a_trip_stops_axis :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cause_now[a] != '0 |=> !enable[a] && !running[a]);

    a_trip_causes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cause_now[a] != '0 |=> (cause[a] & $past(
        cause_now[a]
    )) == $past(
        cause_now[a]
    ));

    a_trip_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trip_clear[a] |=> tripped[a] == ($past(
        cause_now[a]
    ) != '0) && cause[a] == $past(
        cause_now[a]
    ));

    a_tripped_has_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tripped[a] == (cause[a] != '0));

    a_tripped_stopped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tripped[a] |-> !running[a] && !enable[a]);

    a_running_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) running[a] |-> enable[a]);

    a_start_condition :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_start_d_o[a] |-> pwm_reg_trigger_q_i && enable[a] && !tripped[a] && !running[a]);

    a_running_from_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && running[a] && !$past(
        running[a]
    ) |-> $past(
        reg_start_d_o[a]
    ));

    // A step is decided only for a running axis, and only once
    a_decided_running :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_hit[a] || bad_hit[a] |-> running[a]);

    a_commit_or_bad :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_hit[a] && bad_hit[a]));

    // ========================================================================
    // Counters
    // ========================================================================
    a_step_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> step_count[a] == $past(
        step_count[a]
    ) + EVENT_COUNT_W'($past(
        commit_hit[a]
    )));

    a_bad_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> bad_count[a] == $past(
        bad_count[a]
    ) + EVENT_COUNT_W'($past(
        bad_hit[a]
    )));

    a_bad_run_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bad_hit[a] |=> bad_run[a] == ($past(
        bad_run[a]
    ) == '1 ? '1 : $past(
        bad_run[a]
    ) + 1'b1));

    a_bad_run_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_hit[a] |=> bad_run[a] == '0);

    a_step_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> step_done_o[a] == $past(
        commit_hit[a]
    ));

    // ========================================================================
    // Shadow
    // ========================================================================
    a_shadow_at_trigger :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pwm_reg_trigger_q_i |=> $stable(
        reg_shadow_q_o[a]
    ));

    a_shadow_at_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_start_d_o[a] |=> reg_shadow_q_o[a].sample_window == $past(
        sample_window_q
    ) && reg_shadow_q_o[a].bad_limit == $past(
        bad_limit_q
    ));
  end

  // ==========================================================================
  // Fault record
  // ==========================================================================
  a_fault_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_valid && !fault_clear |=> fault_valid && $stable(
      fault_axis
  ) && $stable(
      fault_cause
  ) && $stable(
      fault_step
  ));

  a_fault_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_event != '0 && (!fault_valid || fault_clear) |=> fault_valid && fault_cause != '0);

  a_fault_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_clear && trip_event == '0 |=> !fault_valid);

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  a_irq_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> irq_o == $past(
      |(irq_status & irq_enable_q)
  ));

  a_irq_step_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_reg_commit_d_i.commit |=> irq_status[IRQ_STEP_DONE]);

  a_irq_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_reg_commit_d_i.commit && seq_reg_commit_d_i.limited |=> irq_status[IRQ_LIMITED]);

  a_irq_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_event != '0 |=> irq_status[IRQ_TRIP]);

  a_irq_bad_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_hit != '0 |=> irq_status[IRQ_BAD_STEP]);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_retrip_at_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (trip_clear & tripped) != '0 && trip_event != '0);

  c_fault_clear_with_trip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fault_clear && trip_event != '0);

  c_two_axes_trip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(trip_event) > 1);

  c_locked_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pwrite_i && locked_reg && config_lock);

  c_bad_limit_trip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bad_trip != '0);

endmodule

bind bya_foc_regs bya_foc_regs_chk #(
    .AXES      (AXES),
    .AXIS_CFG_W($bits(axis_cfg_q))
) u_regs_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .apb_psel_i             (apb_psel_i),
    .apb_penable_i          (apb_penable_i),
    .apb_pwrite_i           (apb_pwrite_i),
    .apb_paddr_i            (apb_paddr_i),
    .apb_pstrb_i            (apb_pstrb_i),
    .apb_prdata_o           (apb_prdata_o),
    .apb_pready_o           (apb_pready_o),
    .apb_pslverr_o          (apb_pslverr_o),
    .system_trip_i          (system_trip_i),
    .sync_reg_fault_n_q_i   (sync_reg_fault_n_q_i),
    .cap_reg_overcurrent_q_i(cap_reg_overcurrent_q_i),
    .seq_reg_bad_d_i        (seq_reg_bad_d_i),
    .seq_reg_commit_d_i     (seq_reg_commit_d_i),
    .seq_reg_in_flight_q_i  (seq_reg_in_flight_q_i),
    .pwm_reg_trigger_q_i    (pwm_reg_trigger_q_i),
    .reg_shadow_q_o         (reg_shadow_q_o),
    .reg_pwm_cfg_q_o        (reg_pwm_cfg_q_o),
    .reg_pwm_restart_d_o    (reg_pwm_restart_d_o),
    .reg_start_d_o          (reg_start_d_o),
    .step_done_o            (step_done_o),
    .irq_o                  (irq_o),
    .write                  (write),
    .ctrl_write             (ctrl_write),
    .trip_ctrl_write        (trip_ctrl_write),
    .soft_trip              (soft_trip),
    .trip_clear             (trip_clear),
    .fault_clear            (fault_clear),
    .enable                 (enable),
    .running                (running),
    .tripped                (tripped),
    .cause                  (cause),
    .bad_run                (bad_run),
    .step_count             (step_count),
    .bad_count              (bad_count),
    .fault_valid            (fault_valid),
    .fault_axis             (fault_axis),
    .fault_cause            (fault_cause),
    .fault_step             (fault_step),
    .irq_status             (irq_status),
    .irq_enable_q           (irq_enable_q),
    .sample_window_q        (sample_window_q),
    .duty_min_q             (duty_min_q),
    .duty_max_q             (duty_max_q),
    .sum_limit_q            (sum_limit_q),
    .bad_limit_q            (bad_limit_q),
    .cal_q                  (cal_q),
    .axis_cfg_q             ({axis_cfg_q})
);
