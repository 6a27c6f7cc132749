// ============================================================================
// bya_foc_capture_chk.sv : assertions of the sample capture
// ============================================================================

module bya_foc_capture_chk
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input bya_foc_sample_t                         adc_sample_i,
    input logic            [AXES-1:0]              reg_cap_running_q_i,
    input bya_foc_cal_t    [AXES-1:0][ PHASES-1:0] reg_cap_cal_q_i,
    input logic            [AXES-1:0][LIMIT_W-1:0] reg_cap_oc_limit_q_i,
    input logic            [AXES-1:0]              seq_cap_window_q_i,
    input logic            [AXES-1:0]              seq_cap_accept_q_i,
    input logic            [AXES-1:0]              seq_cap_clear_d_i,
    input bya_foc_record_t [AXES-1:0]              cap_seq_record_q_o,
    input logic            [AXES-1:0]              cap_reg_overcurrent_q_o,
    input logic                                    cap_reg_stray_q_o,
    input logic                                    cap_reg_error_q_o
);

  localparam int unsigned CHANNELS = PHASES * AXES;
  localparam int unsigned DEPTH = CAPTURE_LATENCY + 1;

  // Expected outcome of one port sample, computed in its port cycle
  typedef struct packed {
    logic                   window;
    logic                   stray;
    logic                   flagged;
    logic                   over;
    logic                   error;
    bya_foc_axis_idx_t      axis;
    logic [PHASE_IDX_W-1:0] phase;
    bya_foc_value_t         cal;
  } expect_t;

  // ==========================================================================
  // Reference calibration
  // ==========================================================================
  function automatic bya_foc_value_t calibrate(bya_foc_value_t value, bya_foc_cal_t cal);
    longint diff;
    longint shifted;
    diff    = longint'(value) - longint'(cal.offset);
    shifted = (diff * longint'(cal.gain)) >>> CAL_SHIFT;
    if (shifted > 32767) begin
      shifted = 32767;
    end else if (shifted < -32768) begin
      shifted = -32768;
    end
    return bya_foc_value_t'(shifted);
  endfunction

  expect_t port_expect;

  always_comb begin
    int unsigned channel;
    int unsigned axis;
    int unsigned phase;
    longint      cal;
    longint      limit;
    channel     = 32'(adc_sample_i.channel);
    axis        = channel / PHASES;
    phase       = channel % PHASES;
    port_expect = '0;
    cal         = 0;
    limit       = 0;
    if (adc_sample_i.valid && channel >= CHANNELS) begin
      port_expect.stray = 1'b1;
    end else if (adc_sample_i.valid && reg_cap_running_q_i[axis]) begin
      cal                 = longint'(calibrate(adc_sample_i.value, reg_cap_cal_q_i[axis][phase]));
      limit               = longint'(reg_cap_oc_limit_q_i[axis]);
      port_expect.window  = seq_cap_window_q_i[axis];
      port_expect.stray   = !seq_cap_window_q_i[axis];
      port_expect.flagged = seq_cap_window_q_i[axis] && adc_sample_i.error;
      port_expect.over    = cal > limit || cal < -limit;
      port_expect.error   = adc_sample_i.error;
      port_expect.axis    = AXIS_IDX_W'(axis);
      port_expect.phase   = PHASE_IDX_W'(phase);
      port_expect.cal     = bya_foc_value_t'(cal);
    end
  end

  // Stage k holds the sample of port cycle t in cycle t + k
  expect_t [DEPTH:1] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[1] <= port_expect;
      for (int unsigned k = 2; k <= DEPTH; k++) begin
        expect_q[k] <= expect_q[k-1];
      end
    end
  end

  expect_t            recording;
  logic    [AXES-1:0] write_axis;

  assign recording = expect_q[CAPTURE_LATENCY];

  wire unused_recording_over;
  assign unused_recording_over = recording.over;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_write
    assign write_axis[a] = recording.window && int'(recording.axis) == a &&
        seq_cap_accept_q_i[a] && !seq_cap_clear_d_i[a];
  end

  // ==========================================================================
  // Status pulses and overcurrent
  // ==========================================================================
  a_stray_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_stray_q_o == recording.stray);

  a_error_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_error_q_o == recording.flagged);

  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis
    a_overcurrent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_reg_overcurrent_q_o[a] ==
        (expect_q[DEPTH].over && int'(expect_q[DEPTH].axis) == a));

    // ========================================================================
    // Records
    // ========================================================================
    a_record_only_accepted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_axis[a] && !seq_cap_clear_d_i[a] |=> $stable(
        cap_seq_record_q_o[a]
    ));

    a_write_needs_accept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seq_cap_accept_q_i[a] && !seq_cap_clear_d_i[a] |=> $stable(
        cap_seq_record_q_o[a]
    ));

    a_clear_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_cap_clear_d_i[a] |=> cap_seq_record_q_o[a].recorded == '0);

    for (genvar p = 0; p < int'(PHASES); p++) begin : g_phase
      a_record_clean :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_axis[a] && int'(recording.phase) == p && !recording.error |=>
          cap_seq_record_q_o[a].recorded[p] &&
          cap_seq_record_q_o[a].value[p] == $past(
          unsigned'(recording.cal)
      ));

      a_record_flagged :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_axis[a] && int'(recording.phase) == p && recording.error |=>
          !cap_seq_record_q_o[a].recorded[p]);
    end

    c_clean_after_flagged :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_axis[a] && recording.error ##[1:8] write_axis[a] && !recording.error);

    c_overcurrent :
    cover property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_overcurrent_q_o[a]);
  end

  c_stray_unknown_channel :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    adc_sample_i.valid && 32'(adc_sample_i.channel) >= CHANNELS);

endmodule

bind bya_foc_capture bya_foc_capture_chk #(
    .AXES(AXES)
) u_capture_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .adc_sample_i           (adc_sample_i),
    .reg_cap_running_q_i    (reg_cap_running_q_i),
    .reg_cap_cal_q_i        (reg_cap_cal_q_i),
    .reg_cap_oc_limit_q_i   (reg_cap_oc_limit_q_i),
    .seq_cap_window_q_i     (seq_cap_window_q_i),
    .seq_cap_accept_q_i     (seq_cap_accept_q_i),
    .seq_cap_clear_d_i      (seq_cap_clear_d_i),
    .cap_seq_record_q_o     (cap_seq_record_q_o),
    .cap_reg_overcurrent_q_o(cap_reg_overcurrent_q_o),
    .cap_reg_stray_q_o      (cap_reg_stray_q_o),
    .cap_reg_error_q_o      (cap_reg_error_q_o)
);
