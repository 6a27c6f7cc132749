// ============================================================================
// bya_foc_capture.sv : ADC sample calibration, overcurrent and phase records
// ============================================================================

module bya_foc_capture
  import bya_foc_pkg::*;
#(
    parameter int unsigned AXES = AXES_DEFAULT
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  bya_foc_sample_t                         adc_sample_i,
    input  logic            [AXES-1:0]              reg_cap_running_q_i,
    input  bya_foc_cal_t    [AXES-1:0][ PHASES-1:0] reg_cap_cal_q_i,
    input  logic            [AXES-1:0][LIMIT_W-1:0] reg_cap_oc_limit_q_i,
    input  logic            [AXES-1:0]              seq_cap_window_q_i,
    input  logic            [AXES-1:0]              seq_cap_accept_q_i,
    input  logic            [AXES-1:0]              seq_cap_clear_d_i,
    output bya_foc_record_t [AXES-1:0]              cap_seq_record_q_o,
    output logic            [AXES-1:0]              cap_reg_overcurrent_q_o,
    output logic                                    cap_reg_stray_q_o,
    output logic                                    cap_reg_error_q_o
);

  localparam int unsigned DIFF_W = VALUE_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + GAIN_W;
  localparam int unsigned SHIFTED_W = PRODUCT_W - CAL_SHIFT;
  localparam int unsigned LOW_PRODUCT_W = VALUE_W + GAIN_W;
  localparam int unsigned COMPARE_W = VALUE_W + 1;

  localparam bya_foc_value_t VALUE_MAX = bya_foc_value_t'({1'b0, {(VALUE_W - 1) {1'b1}}});
  localparam bya_foc_value_t VALUE_MIN = bya_foc_value_t'({1'b1, {(VALUE_W - 1) {1'b0}}});

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [COMPARE_W-1:0] compare_t;

  // Sample class and position
  typedef struct packed {
    logic                   calibrate;
    logic                   window;
    logic                   error;
    logic                   stray;
    logic                   flagged;
    bya_foc_axis_idx_t      axis;
    logic [PHASE_IDX_W-1:0] phase;
  } tag_t;

  // ==========================================================================
  // Port classification
  // ==========================================================================
  logic                                port_known;
  bya_foc_axis_idx_t                   port_axis;
  logic              [PHASE_IDX_W-1:0] port_phase;
  logic                                port_running;
  logic                                port_window;
  bya_foc_cal_t                        port_cal;
  logic              [    LIMIT_W-1:0] port_oc_limit;
  tag_t                                port_tag;

  always_comb begin
    port_known    = 1'b0;
    port_axis     = '0;
    port_phase    = '0;
    port_running  = 1'b0;
    port_window   = 1'b0;
    port_cal      = '0;
    port_oc_limit = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        if (adc_sample_i.channel == CHANNEL_IDX_W'(PHASES * a + p)) begin
          port_known    = 1'b1;
          port_axis     = AXIS_IDX_W'(a);
          port_phase    = PHASE_IDX_W'(p);
          port_running  = reg_cap_running_q_i[a];
          port_window   = seq_cap_window_q_i[a];
          port_cal      = reg_cap_cal_q_i[a][p];
          port_oc_limit = reg_cap_oc_limit_q_i[a];
        end
      end
    end
  end

  // Window, stray or ignored
  always_comb begin
    port_tag           = '0;
    port_tag.calibrate = adc_sample_i.valid && port_known && port_running;
    port_tag.window    = port_tag.calibrate && port_window;
    port_tag.error     = adc_sample_i.error;
    port_tag.stray     = adc_sample_i.valid && (!port_known || (port_running && !port_window));
    port_tag.flagged   = port_tag.window && adc_sample_i.error;
    port_tag.axis      = port_axis;
    port_tag.phase     = port_phase;
  end

  // ==========================================================================
  // Stage 1: offset
  // ==========================================================================
  tag_t                         tag1_q;
  bya_foc_value_t               value1_q;
  bya_foc_value_t               offset1_q;
  logic           [ GAIN_W-1:0] gain1_q;
  logic           [LIMIT_W-1:0] oc_limit1_q;
  diff_t                        diff1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= '0;
    end else begin
      tag1_q <= port_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value1_q    <= '0;
      offset1_q   <= '0;
      gain1_q     <= '0;
      oc_limit1_q <= '0;
    end else if (port_tag.calibrate) begin
      value1_q    <= adc_sample_i.value;
      offset1_q   <= port_cal.offset;
      gain1_q     <= port_cal.gain;
      oc_limit1_q <= port_oc_limit;
    end
  end

  assign diff1 = DIFF_W'(value1_q) - DIFF_W'(offset1_q);

  // ==========================================================================
  // Stage 2: gain
  // ==========================================================================
  // The multiply takes the low 16 bits of the difference as unsigned, and
  // stage 3 takes GAIN << 16 off again for a negative difference, so the
  // stage holds a plain 16 x 16 multiply.
  tag_t                      tag2_q;
  diff_t                     diff2_q;
  logic  [       GAIN_W-1:0] gain2_q;
  logic  [      LIMIT_W-1:0] oc_limit2_q;
  logic  [LOW_PRODUCT_W-1:0] low_product2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag2_q <= '0;
    end else begin
      tag2_q <= tag1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff2_q     <= '0;
      gain2_q     <= '0;
      oc_limit2_q <= '0;
    end else if (tag1_q.calibrate) begin
      diff2_q     <= diff1;
      gain2_q     <= gain1_q;
      oc_limit2_q <= oc_limit1_q;
    end
  end

  assign low_product2 = unsigned'(diff2_q[VALUE_W-1:0]) * gain2_q;

  // ==========================================================================
  // Stage 3: sign, shift and saturate
  // ==========================================================================
  tag_t                               tag3_q;
  logic           [LOW_PRODUCT_W-1:0] low_product3_q;
  logic                               negative3_q;
  logic           [       GAIN_W-1:0] gain3_q;
  logic           [      LIMIT_W-1:0] oc_limit3_q;
  product_t                           correction3;
  product_t                           product3;
  logic           [    SHIFTED_W-1:0] shifted3;
  logic                               high3;
  logic                               low3;
  bya_foc_value_t                     cal3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag3_q <= '0;
    end else begin
      tag3_q <= tag2_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_product3_q <= '0;
      negative3_q    <= 1'b0;
      gain3_q        <= '0;
      oc_limit3_q    <= '0;
    end else if (tag2_q.calibrate) begin
      low_product3_q <= low_product2;
      negative3_q    <= unsigned'(diff2_q[DIFF_W-1]);
      gain3_q        <= gain2_q;
      oc_limit3_q    <= oc_limit2_q;
    end
  end

  assign correction3 = product_t'(negative3_q ? {1'b0, gain3_q, {VALUE_W{1'b0}}} : '0);
  assign product3 = product_t'({1'b0, low_product3_q}) - correction3;
  assign shifted3 = SHIFTED_W'(unsigned'(product3 >>> CAL_SHIFT));
  assign high3 = !shifted3[SHIFTED_W-1] && shifted3[SHIFTED_W-2:VALUE_W-1] != '0;
  assign low3 = shifted3[SHIFTED_W-1] && shifted3[SHIFTED_W-2:VALUE_W-1] != '1;

  always_comb begin
    if (high3) begin
      cal3 = VALUE_MAX;
    end else if (low3) begin
      cal3 = VALUE_MIN;
    end else begin
      cal3 = bya_foc_value_t'(shifted3[VALUE_W-1:0]);
    end
  end

  // ==========================================================================
  // Stage 4: overcurrent and records
  // ==========================================================================
  tag_t                         tag4_q;
  bya_foc_value_t               cal4_q;
  logic           [LIMIT_W-1:0] oc_limit4_q;
  compare_t                     cal4_wide;
  compare_t                     oc_limit4_wide;
  compare_t                     low_margin4;
  logic                         over4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag4_q <= '0;
    end else begin
      tag4_q <= tag3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal4_q      <= '0;
      oc_limit4_q <= '0;
    end else if (tag3_q.calibrate) begin
      cal4_q      <= cal3;
      oc_limit4_q <= oc_limit3_q;
    end
  end

  // Below the negative limit when cal + limit is negative, so both tests are one add deep
  assign cal4_wide      = COMPARE_W'(cal4_q);
  assign oc_limit4_wide = compare_t'({2'b00, oc_limit4_q});
  assign low_margin4    = cal4_wide + oc_limit4_wide;
  assign over4          = cal4_wide > oc_limit4_wide || low_margin4[COMPARE_W-1];

  logic [AXES-1:0] overcurrent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overcurrent_q <= '0;
    end else begin
      for (int unsigned a = 0; a < AXES; a++) begin
        overcurrent_q[a] <= tag4_q.calibrate && over4 && tag4_q.axis == AXIS_IDX_W'(a);
      end
    end
  end

  assign cap_reg_overcurrent_q_o = overcurrent_q;

  // Stray and error pulses leave a cycle ahead of the overcurrent flag so the
  // status bits are set at the same edge as the record write.
  assign cap_reg_stray_q_o = tag4_q.stray;
  assign cap_reg_error_q_o = tag4_q.flagged;

  // ==========================================================================
  // Phase records
  // ==========================================================================
  bya_foc_record_t [AXES-1:0] record_q;

  for (genvar a = 0; a < int'(AXES); a++) begin : g_record
    for (genvar p = 0; p < int'(PHASES); p++) begin : g_phase
      logic write;

      assign write = tag4_q.window && seq_cap_accept_q_i[a] && !seq_cap_clear_d_i[a] &&
          int'(tag4_q.axis) == a && int'(tag4_q.phase) == p;

      // Error flag clears its phase
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          record_q[a].recorded[p] <= 1'b0;
        end else if (seq_cap_clear_d_i[a]) begin
          record_q[a].recorded[p] <= 1'b0;
        end else if (write) begin
          record_q[a].recorded[p] <= !tag4_q.error;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          record_q[a].value[p] <= '0;
        end else if (write && !tag4_q.error) begin
          record_q[a].value[p] <= unsigned'(cal4_q);
        end
      end
    end
  end

  assign cap_seq_record_q_o = record_q;

endmodule
