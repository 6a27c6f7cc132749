// ============================================================================
// bya_foc.sv : field-oriented current-loop controller
// ============================================================================

module bya_foc
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    output logic                                        adc_trigger_o,
    input  bya_foc_sample_t                             adc_sample_i,
    input  bya_foc_angle_t  [      AXES-1:0]            angle_i,
    output logic            [      AXES-1:0][GATES-1:0] gate_o,
    input  logic            [      AXES-1:0]            gate_fault_ni,
    input  logic                                        system_trip_i,
    output logic            [      AXES-1:0]            tripped_o,
    output logic            [      AXES-1:0]            step_done_o,
    output logic                                        irq_o,
    input  logic                                        apb_psel_i,
    input  logic                                        apb_penable_i,
    input  logic                                        apb_pwrite_i,
    input  logic            [APB_ADDR_W-1:0]            apb_paddr_i,
    input  logic            [APB_DATA_W-1:0]            apb_pwdata_i,
    input  logic            [APB_STRB_W-1:0]            apb_pstrb_i,
    input  logic            [           2:0]            apb_pprot_i,
    output logic            [APB_DATA_W-1:0]            apb_prdata_o,
    output logic                                        apb_pready_o,
    output logic                                        apb_pslverr_o
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  bya_foc_axis_cfg_t    [   AXES-1:0]                  reg_shadow_q;
  bya_foc_pwm_cfg_t                                    reg_pwm_cfg_q;
  logic                                                reg_pwm_restart_d;
  logic                 [   AXES-1:0]                  reg_running_q;
  logic                 [   AXES-1:0]                  reg_tripped_q;
  logic                 [   AXES-1:0]                  reg_start_d;

  bya_foc_cal_t         [   AXES-1:0][     PHASES-1:0] reg_cap_cal_q;
  logic                 [   AXES-1:0][    LIMIT_W-1:0] reg_cap_oc_limit_q;
  logic                 [   AXES-1:0][    ANGLE_W-1:0] reg_seq_angle_offset_q;
  logic                 [   AXES-1:0][   WINDOW_W-1:0] reg_seq_sample_window_q;
  logic                 [   AXES-1:0][SUM_LIMIT_W-1:0] reg_xfm_sum_limit_q;
  bya_foc_pi_cfg_t      [   AXES-1:0]                  reg_pi_d_cfg_q;
  bya_foc_pi_cfg_t      [   AXES-1:0]                  reg_pi_q_cfg_q;
  logic                 [   AXES-1:0][    LIMIT_W-1:0] reg_pi_ilimit_q;
  logic                 [   AXES-1:0][    LIMIT_W-1:0] reg_vlimit_vmax_q;
  logic                 [   AXES-1:0][  ADVANCE_W-1:0] reg_vlimit_advance_q;
  logic                 [   AXES-1:0][     DUTY_W-1:0] reg_mod_duty_min_q;
  logic                 [   AXES-1:0][     DUTY_W-1:0] reg_mod_duty_max_q;
  logic                 [COUNT_W-1:0]                  reg_mod_period_q;

  logic                 [   AXES-1:0]                  sync_reg_fault_n_q;

  bya_foc_record_t      [   AXES-1:0]                  cap_seq_record_q;
  logic                 [   AXES-1:0]                  cap_reg_overcurrent_q;
  logic                                                cap_reg_stray_q;
  logic                                                cap_reg_error_q;

  logic                 [   AXES-1:0]                  seq_cap_window_q;
  logic                 [   AXES-1:0]                  seq_cap_accept_q;
  logic                 [   AXES-1:0]                  seq_cap_clear_d;
  bya_foc_issue_t                                      seq_xfm_issue_q;
  bya_foc_angle_value_t [   AXES-1:0]                  seq_step_angle_q;
  bya_foc_value_t       [   AXES-1:0]                  seq_step_delta_q;
  bya_foc_commit_t                                     seq_commit_d;
  bya_foc_bad_t         [   AXES-1:0]                  seq_reg_bad_d;
  logic                 [   AXES-1:0]                  seq_reg_in_flight_q;

  bya_foc_current_t                                    xfm_pi_current_q;
  bya_foc_voltage_t                                    pi_vlimit_voltage_q;
  bya_foc_vector_t                                     vlimit_mod_vector_q;
  bya_foc_result_t                                     mod_seq_result_q;

  logic                                                pwm_seq_trigger_q;
  logic                 [COUNT_W-1:0]                  pwm_reg_count_q;
  logic                                                pwm_reg_down_q;
  logic                 [   AXES-1:0]                  pwm_reg_started_q;

  // APB protection is ignored
  wire                                                 unused_pprot;
  assign unused_pprot = ^apb_pprot_i;

  // ==========================================================================
  // Shadow fields per unit
  // ==========================================================================
  for (genvar a = 0; a < int'(AXES); a++) begin : g_shadow
    assign reg_cap_cal_q[a]           = reg_shadow_q[a].cal;
    assign reg_cap_oc_limit_q[a]      = reg_shadow_q[a].oc_limit;
    assign reg_seq_angle_offset_q[a]  = reg_shadow_q[a].angle_offset;
    assign reg_seq_sample_window_q[a] = reg_shadow_q[a].sample_window;
    assign reg_xfm_sum_limit_q[a]     = reg_shadow_q[a].sum_limit;
    assign reg_pi_d_cfg_q[a]          = reg_shadow_q[a].d;
    assign reg_pi_q_cfg_q[a]          = reg_shadow_q[a].q;
    assign reg_pi_ilimit_q[a]         = reg_shadow_q[a].ilimit;
    assign reg_vlimit_vmax_q[a]       = reg_shadow_q[a].vmax;
    assign reg_vlimit_advance_q[a]    = reg_shadow_q[a].advance;
    assign reg_mod_duty_min_q[a]      = reg_shadow_q[a].duty_min;
    assign reg_mod_duty_max_q[a]      = reg_shadow_q[a].duty_max;
  end

  // PERIOD is locked while a step is in flight, so the live value serves
  assign reg_mod_period_q = reg_pwm_cfg_q.period;

  // ==========================================================================
  // Gate-driver fault synchronizer
  // ==========================================================================
  bya_foc_sync #(
      .WIDTH      (AXES),
      .RESET_VALUE(1'b1)
  ) u_fault_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(gate_fault_ni),
      .sync_o (sync_reg_fault_n_q)
  );

  // ==========================================================================
  // Sample capture
  // ==========================================================================
  bya_foc_capture #(
      .AXES(AXES)
  ) u_capture (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .adc_sample_i           (adc_sample_i),
      .reg_cap_running_q_i    (reg_running_q),
      .reg_cap_cal_q_i        (reg_cap_cal_q),
      .reg_cap_oc_limit_q_i   (reg_cap_oc_limit_q),
      .seq_cap_window_q_i     (seq_cap_window_q),
      .seq_cap_accept_q_i     (seq_cap_accept_q),
      .seq_cap_clear_d_i      (seq_cap_clear_d),
      .cap_seq_record_q_o     (cap_seq_record_q),
      .cap_reg_overcurrent_q_o(cap_reg_overcurrent_q),
      .cap_reg_stray_q_o      (cap_reg_stray_q),
      .cap_reg_error_q_o      (cap_reg_error_q)
  );

  // ==========================================================================
  // Step sequencer
  // ==========================================================================
  bya_foc_seq #(
      .AXES(AXES)
  ) u_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .pwm_seq_trigger_q_i      (pwm_seq_trigger_q),
      .angle_i                  (angle_i),
      .reg_seq_running_q_i      (reg_running_q),
      .reg_seq_start_d_i        (reg_start_d),
      .reg_seq_angle_offset_q_i (reg_seq_angle_offset_q),
      .reg_seq_sample_window_q_i(reg_seq_sample_window_q),
      .cap_seq_record_q_i       (cap_seq_record_q),
      .mod_seq_result_q_i       (mod_seq_result_q),
      .seq_cap_window_q_o       (seq_cap_window_q),
      .seq_cap_accept_q_o       (seq_cap_accept_q),
      .seq_cap_clear_d_o        (seq_cap_clear_d),
      .seq_xfm_issue_q_o        (seq_xfm_issue_q),
      .seq_step_angle_q_o       (seq_step_angle_q),
      .seq_step_delta_q_o       (seq_step_delta_q),
      .seq_commit_d_o           (seq_commit_d),
      .seq_reg_bad_d_o          (seq_reg_bad_d),
      .seq_reg_in_flight_q_o    (seq_reg_in_flight_q)
  );

  // ==========================================================================
  // Step datapath
  // ==========================================================================
  bya_foc_transform #(
      .AXES(AXES)
  ) u_transform (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .seq_xfm_issue_q_i    (seq_xfm_issue_q),
      .seq_xfm_angle_q_i    (seq_step_angle_q),
      .reg_xfm_sum_limit_q_i(reg_xfm_sum_limit_q),
      .xfm_pi_current_q_o   (xfm_pi_current_q)
  );

  bya_foc_pi #(
      .AXES(AXES)
  ) u_pi (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .xfm_pi_current_q_i   (xfm_pi_current_q),
      .reg_pi_d_cfg_q_i     (reg_pi_d_cfg_q),
      .reg_pi_q_cfg_q_i     (reg_pi_q_cfg_q),
      .reg_pi_ilimit_q_i    (reg_pi_ilimit_q),
      .reg_pi_start_d_i     (reg_start_d),
      .seq_pi_commit_d_i    (seq_commit_d),
      .pi_vlimit_voltage_q_o(pi_vlimit_voltage_q)
  );

  bya_foc_vlimit #(
      .AXES(AXES)
  ) u_vlimit (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pi_vlimit_voltage_q_i (pi_vlimit_voltage_q),
      .seq_vlimit_angle_q_i  (seq_step_angle_q),
      .seq_vlimit_delta_q_i  (seq_step_delta_q),
      .reg_vlimit_vmax_q_i   (reg_vlimit_vmax_q),
      .reg_vlimit_advance_q_i(reg_vlimit_advance_q),
      .vlimit_mod_vector_q_o (vlimit_mod_vector_q)
  );

  bya_foc_modulator #(
      .AXES(AXES)
  ) u_modulator (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .vlimit_mod_vector_q_i(vlimit_mod_vector_q),
      .reg_mod_duty_min_q_i (reg_mod_duty_min_q),
      .reg_mod_duty_max_q_i (reg_mod_duty_max_q),
      .reg_mod_period_q_i   (reg_mod_period_q),
      .mod_seq_result_q_o   (mod_seq_result_q)
  );

  // ==========================================================================
  // PWM
  // ==========================================================================
  bya_foc_pwm #(
      .AXES(AXES)
  ) u_pwm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reg_pwm_cfg_q_i    (reg_pwm_cfg_q),
      .reg_pwm_restart_d_i(reg_pwm_restart_d),
      .reg_pwm_running_q_i(reg_running_q),
      .reg_pwm_tripped_q_i(reg_tripped_q),
      .seq_pwm_commit_d_i (seq_commit_d),
      .pwm_seq_trigger_q_o(pwm_seq_trigger_q),
      .pwm_reg_count_q_o  (pwm_reg_count_q),
      .pwm_reg_down_q_o   (pwm_reg_down_q),
      .pwm_reg_started_q_o(pwm_reg_started_q),
      .gate_o             (gate_o)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  bya_foc_regs #(
      .AXES(AXES)
  ) u_regs (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .apb_psel_i             (apb_psel_i),
      .apb_penable_i          (apb_penable_i),
      .apb_pwrite_i           (apb_pwrite_i),
      .apb_paddr_i            (apb_paddr_i),
      .apb_pwdata_i           (apb_pwdata_i),
      .apb_pstrb_i            (apb_pstrb_i),
      .apb_prdata_o           (apb_prdata_o),
      .apb_pready_o           (apb_pready_o),
      .apb_pslverr_o          (apb_pslverr_o),
      .system_trip_i          (system_trip_i),
      .sync_reg_fault_n_q_i   (sync_reg_fault_n_q),
      .cap_reg_overcurrent_q_i(cap_reg_overcurrent_q),
      .cap_reg_stray_q_i      (cap_reg_stray_q),
      .cap_reg_error_q_i      (cap_reg_error_q),
      .seq_reg_bad_d_i        (seq_reg_bad_d),
      .seq_reg_commit_d_i     (seq_commit_d),
      .seq_reg_in_flight_q_i  (seq_reg_in_flight_q),
      .xfm_reg_current_q_i    (xfm_pi_current_q),
      .pi_reg_voltage_q_i     (pi_vlimit_voltage_q),
      .pwm_reg_trigger_q_i    (pwm_seq_trigger_q),
      .pwm_reg_count_q_i      (pwm_reg_count_q),
      .pwm_reg_down_q_i       (pwm_reg_down_q),
      .pwm_reg_started_q_i    (pwm_reg_started_q),
      .reg_shadow_q_o         (reg_shadow_q),
      .reg_pwm_cfg_q_o        (reg_pwm_cfg_q),
      .reg_pwm_restart_d_o    (reg_pwm_restart_d),
      .reg_running_q_o        (reg_running_q),
      .reg_tripped_q_o        (reg_tripped_q),
      .reg_start_d_o          (reg_start_d),
      .step_done_o            (step_done_o),
      .irq_o                  (irq_o)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign adc_trigger_o = pwm_seq_trigger_q;
  assign tripped_o     = reg_tripped_q;

endmodule
