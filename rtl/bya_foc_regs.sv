// ============================================================================
// bya_foc_regs.sv : APB register file and step configuration shadows
// ============================================================================

module bya_foc_regs
  import bya_foc_pkg::*;
#(
    parameter  int unsigned AXES     = AXES_DEFAULT,
    localparam int unsigned CHANNELS = PHASES * AXES
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               apb_psel_i,
    input  logic                               apb_penable_i,
    input  logic                               apb_pwrite_i,
    input  logic              [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic              [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic              [APB_STRB_W-1:0] apb_pstrb_i,
    output logic              [APB_DATA_W-1:0] apb_prdata_o,
    output logic                               apb_pready_o,
    output logic                               apb_pslverr_o,
    input  logic                               system_trip_i,
    input  logic              [      AXES-1:0] sync_reg_fault_n_q_i,
    input  logic              [      AXES-1:0] cap_reg_overcurrent_q_i,
    input  logic                               cap_reg_stray_q_i,
    input  logic                               cap_reg_error_q_i,
    input  bya_foc_bad_t      [      AXES-1:0] seq_reg_bad_d_i,
    input  bya_foc_commit_t                    seq_reg_commit_d_i,
    input  logic              [      AXES-1:0] seq_reg_in_flight_q_i,
    input  bya_foc_current_t                   xfm_reg_current_q_i,
    input  bya_foc_voltage_t                   pi_reg_voltage_q_i,
    input  logic                               pwm_reg_trigger_q_i,
    input  logic              [   COUNT_W-1:0] pwm_reg_count_q_i,
    input  logic                               pwm_reg_down_q_i,
    input  logic              [      AXES-1:0] pwm_reg_started_q_i,
    output bya_foc_axis_cfg_t [      AXES-1:0] reg_shadow_q_o,
    output bya_foc_pwm_cfg_t                   reg_pwm_cfg_q_o,
    output logic                               reg_pwm_restart_d_o,
    output logic              [      AXES-1:0] reg_running_q_o,
    output logic              [      AXES-1:0] reg_tripped_q_o,
    output logic              [      AXES-1:0] reg_start_d_o,
    output logic              [      AXES-1:0] step_done_o,
    output logic                               irq_o
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // ==========================================================================
  // Address fields
  // ==========================================================================
  // Read tables are padded to the whole index range, so a decoded index never
  // selects outside them. Entries past AXES or CHANNELS read zero.
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned PAGE_LSB = $clog2(REG_AXIS_BASE);
  localparam int unsigned AXIS_SLOT_LSB = $clog2(REG_AXIS_STRIDE);
  localparam int unsigned BLOCK_REG_W = PAGE_LSB - WORD_LSB;
  localparam int unsigned AXIS_REG_W = AXIS_SLOT_LSB - WORD_LSB;
  localparam int unsigned AXIS_SLOT_W = APB_ADDR_W - AXIS_SLOT_LSB;
  localparam int unsigned AXIS_SLOTS = 2 ** AXIS_IDX_W;
  localparam int unsigned CHAN_SLOTS = 2 ** CHANNEL_IDX_W;

  typedef logic [BLOCK_REG_W-1:0] block_reg_t;
  typedef logic [AXIS_REG_W-1:0] axis_reg_t;
  typedef logic [AXIS_SLOT_W-1:0] axis_slot_t;

  localparam block_reg_t CAL_FIRST = REG_CAL_BASE[PAGE_LSB-1:WORD_LSB];
  localparam axis_slot_t AXIS_FIRST = REG_AXIS_BASE[APB_ADDR_W-1:AXIS_SLOT_LSB];

  // Fields in the upper half word (DUTY_MAX, IQ, VMAX, ADVANCE) and the
  // byte lanes of SHIFT
  localparam int unsigned HALF_LSB = 16;
  localparam int unsigned BYTE_W = 8;

  // Legal values
  localparam word_t AXES_MASK = word_t'((64'd1 << AXES) - 1);
  localparam word_t TRIP_CTRL_MASK = (AXES_MASK << TRIP_SOFT_LSB) | (AXES_MASK << TRIP_CLEAR_LSB);
  localparam word_t IRQ_MASK = word_t'((64'd1 << IRQ_W) - 1);
  localparam word_t SAMPLE_MASK = word_t'((1 << SAMPLE_STRAY) | (1 << SAMPLE_ERROR));
  localparam word_t CTRL_MASK = word_t'((1 << CTRL_ENABLE) | (1 << CTRL_UPDATE_LOCK));
  localparam word_t FAULT_CLEAR = word_t'(64'd1 << FAULT_VALID);
  localparam word_t SHIFT_LANE_MASK = word_t'((1 << SHIFT_W) - 1);
  localparam word_t SHIFT_MASK = SHIFT_LANE_MASK | (SHIFT_LANE_MASK << BYTE_W) |
      (SHIFT_LANE_MASK << (2 * BYTE_W)) | (SHIFT_LANE_MASK << (3 * BYTE_W));
  localparam word_t LIMIT_FIELD_MASK = word_t'((1 << LIMIT_W) - 1);
  localparam word_t LIMIT_MASK = LIMIT_FIELD_MASK | (LIMIT_FIELD_MASK << HALF_LSB);

  localparam word_t ID_VALUE = word_t'({FOC_ID, FOC_VERSION, 8'(AXES)});

  // ==========================================================================
  // Register types
  // ==========================================================================
  // Per-axis configuration as software writes it
  typedef struct packed {
    logic                 update_lock;
    bya_foc_pi_cfg_t      d;
    bya_foc_pi_cfg_t      q;
    logic [LIMIT_W-1:0]   ilimit;
    logic [LIMIT_W-1:0]   vmax;
    logic [LIMIT_W-1:0]   oc_limit;
    bya_foc_angle_value_t angle_offset;
    logic [ADVANCE_W-1:0] advance;
  } axis_cfg_reg_t;

  localparam axis_cfg_reg_t AXIS_CFG_RESET = '{
      update_lock: 1'b0,
      d: '0,
      q: '0,
      ilimit: ILIMIT_RESET,
      vmax: VMAX_RESET,
      oc_limit: OC_LIMIT_RESET,
      angle_offset: '0,
      advance: '0
  };

  localparam bya_foc_cal_t CAL_RESET = '{gain: CAL_GAIN_RESET, offset: '0};

  // ==========================================================================
  // State
  // ==========================================================================
  bya_foc_pwm_cfg_t                                                         pwm_cfg_q;
  logic                 [     WINDOW_W-1:0]                                 sample_window_q;
  logic                 [       DUTY_W-1:0]                                 duty_min_q;
  logic                 [       DUTY_W-1:0]                                 duty_max_q;
  logic                 [  SUM_LIMIT_W-1:0]                                 sum_limit_q;
  logic                 [  BAD_LIMIT_W-1:0]                                 bad_limit_q;
  bya_foc_cal_t         [     CHANNELS-1:0]                                 cal_q;
  axis_cfg_reg_t        [         AXES-1:0]                                 axis_cfg_q;
  bya_foc_axis_cfg_t    [         AXES-1:0]                                 shadow_q;

  logic                 [        IRQ_W-1:0]                                 irq_enable_q;

  // Axis state, trips and step results
  logic                 [         AXES-1:0]                                 enable;
  logic                 [         AXES-1:0]                                 running;
  logic                 [         AXES-1:0]                                 tripped;
  logic                 [         AXES-1:0]                                 start;
  bya_foc_cause_t       [         AXES-1:0]                                 cause;
  logic                 [         AXES-1:0][  BAD_LIMIT_W-1:0]              bad_run;
  logic                 [         AXES-1:0][EVENT_COUNT_W-1:0]              step_count;
  logic                 [         AXES-1:0][EVENT_COUNT_W-1:0]              bad_count;
  logic                                                                     fault_valid;
  bya_foc_axis_idx_t                                                        fault_axis;
  bya_foc_cause_t                                                           fault_cause;
  logic                 [EVENT_COUNT_W-1:0]                                 fault_step;
  bya_foc_value_t       [         AXES-1:0]                                 result_id;
  bya_foc_value_t       [         AXES-1:0]                                 result_iq;
  bya_foc_value_t       [         AXES-1:0]                                 result_ud;
  bya_foc_value_t       [         AXES-1:0]                                 result_uq;
  logic                 [         AXES-1:0]                                 result_limited;
  bya_foc_angle_value_t [         AXES-1:0]                                 result_angle;
  logic                 [         AXES-1:0][       PHASES-1:0][COUNT_W-1:0] result_compare;
  logic                 [        IRQ_W-1:0]                                 irq_status;
  logic                                                                     sample_stray;
  logic                                                                     sample_error;
  logic                                                                     system_trip_q;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                                                                     access;
  logic                                                                     aligned;
  logic                                                                     block_page;
  logic                                                                     block_hit;
  logic                                                                     cal_hit;
  logic                                                                     axis_hit;
  block_reg_t                                                               block_reg;
  logic                 [CHANNEL_IDX_W-1:0]                                 cal_sel;
  axis_slot_t                                                               axis_slot;
  logic                 [   AXIS_IDX_W-1:0]                                 axis_sel;
  axis_reg_t                                                                axis_reg;
  word_t                                                                    wdata;

  assign access = apb_psel_i & apb_penable_i;
  assign aligned = apb_paddr_i[WORD_LSB-1:0] == '0;
  assign wdata = apb_pwdata_i;

  assign block_reg = apb_paddr_i[PAGE_LSB-1:WORD_LSB];
  assign axis_slot = apb_paddr_i[APB_ADDR_W-1:AXIS_SLOT_LSB];
  assign axis_reg = apb_paddr_i[AXIS_SLOT_LSB-1:WORD_LSB];
  assign cal_sel = CHANNEL_IDX_W'(block_reg - CAL_FIRST);
  assign axis_sel = AXIS_IDX_W'(axis_slot - AXIS_FIRST);

  assign block_page = apb_paddr_i[APB_ADDR_W-1:PAGE_LSB] == '0;
  assign block_hit = aligned && block_page && block_reg < CAL_FIRST;
  assign cal_hit    = aligned && block_page && block_reg >= CAL_FIRST &&
      32'(block_reg - CAL_FIRST) < CHANNELS;
  assign axis_hit = aligned && axis_slot >= AXIS_FIRST && 32'(axis_slot - AXIS_FIRST) < AXES;

  // ==========================================================================
  // Live values seen by software
  // ==========================================================================
  logic config_lock;

  assign config_lock = |enable || |running || |seq_reg_in_flight_q_i;

  function automatic logic window_fits(logic [WINDOW_W-1:0] window, logic [COUNT_W-1:0] period);
    return {1'b0, window} + (WINDOW_W + 1)'(WINDOW_MARGIN) <= {period, 1'b0};
  endfunction

  logic period_legal;

  assign period_legal = wdata[APB_DATA_W-1:COUNT_W] == '0 && wdata[COUNT_W-1:0] >= PERIOD_MIN &&
      wdata[COUNT_W-1:0] >= pwm_cfg_q.trigger_count &&
      window_fits(
      sample_window_q, wdata[COUNT_W-1:0]
  ) && !config_lock;

  // ==========================================================================
  // Block registers
  // ==========================================================================
  word_t block_word;
  logic  block_writable;
  logic  block_legal;

  always_comb begin
    block_word     = '0;
    block_writable = 1'b0;
    block_legal    = 1'b0;
    case (block_reg)
      REG_ID[PAGE_LSB-1:WORD_LSB]:         block_word = ID_VALUE;
      REG_PERIOD[PAGE_LSB-1:WORD_LSB]: begin
        block_word     = word_t'(pwm_cfg_q.period);
        block_writable = 1'b1;
        block_legal    = period_legal;
      end
      REG_DEAD_TIME[PAGE_LSB-1:WORD_LSB]: begin
        block_word     = word_t'(pwm_cfg_q.dead_time);
        block_writable = 1'b1;
        block_legal    = wdata[APB_DATA_W-1:DEAD_TIME_W] == '0 && !config_lock;
      end
      REG_TRIGGER_COUNT[PAGE_LSB-1:WORD_LSB]: begin
        block_word = word_t'(pwm_cfg_q.trigger_count);
        block_writable = 1'b1;
        block_legal    = wdata[APB_DATA_W-1:COUNT_W] == '0 &&
            wdata[COUNT_W-1:0] <= pwm_cfg_q.period && !config_lock;
      end
      REG_SAMPLE_WINDOW[PAGE_LSB-1:WORD_LSB]: begin
        block_word = word_t'(sample_window_q);
        block_writable = 1'b1;
        block_legal    = wdata[APB_DATA_W-1:WINDOW_W] == '0 && wdata[WINDOW_W-1:0] != '0 &&
            window_fits(wdata[WINDOW_W-1:0], pwm_cfg_q.period);
      end
      REG_DUTY[PAGE_LSB-1:WORD_LSB]: begin
        block_word = {duty_max_q, duty_min_q};
        block_writable = 1'b1;
        block_legal    = wdata[DUTY_W-1:0] <= DUTY_ONE && wdata[HALF_LSB+:DUTY_W] <= DUTY_ONE &&
            wdata[DUTY_W-1:0] <= wdata[HALF_LSB+:DUTY_W];
      end
      REG_SUM_LIMIT[PAGE_LSB-1:WORD_LSB]: begin
        block_word     = word_t'(sum_limit_q);
        block_writable = 1'b1;
        block_legal    = wdata[APB_DATA_W-1:SUM_LIMIT_W] == '0;
      end
      REG_BAD_LIMIT[PAGE_LSB-1:WORD_LSB]: begin
        block_word     = word_t'(bad_limit_q);
        block_writable = 1'b1;
        block_legal    = wdata[APB_DATA_W-1:BAD_LIMIT_W] == '0 && wdata[BAD_LIMIT_W-1:0] != '0;
      end
      REG_TRIP_CTRL[PAGE_LSB-1:WORD_LSB]: begin
        block_writable = 1'b1;
        block_legal    = (wdata & ~TRIP_CTRL_MASK) == '0;
      end
      REG_TRIP_STATUS[PAGE_LSB-1:WORD_LSB]: begin
        block_word[TRIP_STATUS_TRIPPED_LSB+:AXES] = tripped;
        block_word[TRIP_STATUS_RUNNING_LSB+:AXES] = running;
        block_word[TRIP_STATUS_SYSTEM]            = system_trip_q;
      end
      REG_FAULT_RECORD[PAGE_LSB-1:WORD_LSB]: begin
        block_word[FAULT_AXIS_LSB+:AXIS_IDX_W]    = fault_axis;
        block_word[FAULT_CAUSE_LSB+:TRIP_CAUSE_W] = fault_cause;
        block_word[FAULT_VALID]                   = fault_valid;
        block_writable                            = 1'b1;
        block_legal                               = wdata == FAULT_CLEAR;
      end
      REG_FAULT_STEP[PAGE_LSB-1:WORD_LSB]: block_word = fault_step;
      REG_IRQ_STATUS[PAGE_LSB-1:WORD_LSB]: begin
        block_word     = word_t'(irq_status);
        block_writable = 1'b1;
        block_legal    = (wdata & ~IRQ_MASK) == '0;
      end
      REG_IRQ_ENABLE[PAGE_LSB-1:WORD_LSB]: begin
        block_word     = word_t'(irq_enable_q);
        block_writable = 1'b1;
        block_legal    = (wdata & ~IRQ_MASK) == '0;
      end
      REG_SAMPLE_STATUS[PAGE_LSB-1:WORD_LSB]: begin
        block_word[SAMPLE_STRAY] = sample_stray;
        block_word[SAMPLE_ERROR] = sample_error;
        block_writable           = 1'b1;
        block_legal              = (wdata & ~SAMPLE_MASK) == '0;
      end
      REG_TIMEBASE[PAGE_LSB-1:WORD_LSB]: begin
        block_word[COUNT_W-1:0]   = pwm_reg_count_q_i;
        block_word[TIMEBASE_DOWN] = pwm_reg_down_q_i;
      end
      default:                             ;
    endcase
  end

  // Calibration words
  word_t [CHAN_SLOTS-1:0] cal_words;

  always_comb begin
    cal_words = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      cal_words[c] = cal_q[c];
    end
  end

  // ==========================================================================
  // Axis registers
  // ==========================================================================
  word_t [AXIS_SLOTS-1:0][2**AXIS_REG_W-1:0] axis_words;

  always_comb begin
    axis_words = '0;
    for (int unsigned a = 0; a < AXES; a++) begin
      axis_words[a][REG_CTRL[AXIS_SLOT_LSB-1:WORD_LSB]][CTRL_ENABLE] = enable[a];
      axis_words[a][REG_CTRL[AXIS_SLOT_LSB-1:WORD_LSB]][CTRL_UPDATE_LOCK] =
          axis_cfg_q[a].update_lock;

      axis_words[a][REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB]][STATUS_RUNNING] = running[a];
      axis_words[a][REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB]][STATUS_TRIPPED] = tripped[a];
      axis_words[a][REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB]][STATUS_STARTED] = pwm_reg_started_q_i[a];
      axis_words[a][REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB]][STATUS_IN_FLIGHT] =
          seq_reg_in_flight_q_i[a];
      axis_words[a][REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB]][STATUS_BAD_RUN_LSB+:BAD_LIMIT_W] =
          bad_run[a];
      axis_words[a][REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB]][STATUS_CAUSE_LSB+:TRIP_CAUSE_W] = cause[a];

      axis_words[a][REG_REF[AXIS_SLOT_LSB-1:WORD_LSB]] = {
        axis_cfg_q[a].q.ref_value, axis_cfg_q[a].d.ref_value
      };
      axis_words[a][REG_FF[AXIS_SLOT_LSB-1:WORD_LSB]] = {
        axis_cfg_q[a].q.feed_forward, axis_cfg_q[a].d.feed_forward
      };
      axis_words[a][REG_GAIN_D[AXIS_SLOT_LSB-1:WORD_LSB]] = {
        axis_cfg_q[a].d.ki, axis_cfg_q[a].d.kp
      };
      axis_words[a][REG_GAIN_Q[AXIS_SLOT_LSB-1:WORD_LSB]] = {
        axis_cfg_q[a].q.ki, axis_cfg_q[a].q.kp
      };
      axis_words[a][REG_SHIFT[AXIS_SLOT_LSB-1:WORD_LSB]][0+:SHIFT_W] = axis_cfg_q[a].d.kp_shift;
      axis_words[a][REG_SHIFT[AXIS_SLOT_LSB-1:WORD_LSB]][BYTE_W+:SHIFT_W] =
          axis_cfg_q[a].d.ki_shift;
      axis_words[a][REG_SHIFT[AXIS_SLOT_LSB-1:WORD_LSB]][2*BYTE_W+:SHIFT_W] =
          axis_cfg_q[a].q.kp_shift;
      axis_words[a][REG_SHIFT[AXIS_SLOT_LSB-1:WORD_LSB]][3*BYTE_W+:SHIFT_W] =
          axis_cfg_q[a].q.ki_shift;
      axis_words[a][REG_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]][0+:LIMIT_W] = axis_cfg_q[a].ilimit;
      axis_words[a][REG_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]][HALF_LSB+:LIMIT_W] = axis_cfg_q[a].vmax;
      axis_words[a][REG_OC_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]] = word_t'(axis_cfg_q[a].oc_limit);
      axis_words[a][REG_ANGLE_CFG[AXIS_SLOT_LSB-1:WORD_LSB]][0+:ANGLE_W] =
          axis_cfg_q[a].angle_offset;
      axis_words[a][REG_ANGLE_CFG[AXIS_SLOT_LSB-1:WORD_LSB]][HALF_LSB+:ADVANCE_W] =
          axis_cfg_q[a].advance;

      axis_words[a][REG_ID_IQ[AXIS_SLOT_LSB-1:WORD_LSB]] = {result_iq[a], result_id[a]};
      axis_words[a][REG_UD_UQ[AXIS_SLOT_LSB-1:WORD_LSB]] = {result_uq[a], result_ud[a]};
      axis_words[a][REG_STEP_ANGLE[AXIS_SLOT_LSB-1:WORD_LSB]][0+:ANGLE_W] = result_angle[a];
      axis_words[a][REG_STEP_ANGLE[AXIS_SLOT_LSB-1:WORD_LSB]][STEP_ANGLE_LIMITED] =
          result_limited[a];
      axis_words[a][REG_COMPARE_AB[AXIS_SLOT_LSB-1:WORD_LSB]] = {
        result_compare[a][1], result_compare[a][0]
      };
      axis_words[a][REG_COMPARE_C[AXIS_SLOT_LSB-1:WORD_LSB]] = word_t'(result_compare[a][2]);
      axis_words[a][REG_STEP_COUNT[AXIS_SLOT_LSB-1:WORD_LSB]] = step_count[a];
      axis_words[a][REG_BAD_COUNT[AXIS_SLOT_LSB-1:WORD_LSB]] = bad_count[a];
    end
  end

  logic tripped_sel;
  logic axis_mapped;
  logic axis_writable;
  logic axis_legal;

  always_comb begin
    tripped_sel = 1'b0;
    for (int unsigned a = 0; a < AXES; a++) begin
      if (axis_sel == AXIS_IDX_W'(a)) begin
        tripped_sel = tripped[a];
      end
    end
  end

  always_comb begin
    axis_mapped   = 1'b1;
    axis_writable = 1'b1;
    axis_legal    = 1'b1;
    case (axis_reg)
      REG_CTRL[AXIS_SLOT_LSB-1:WORD_LSB]:
      axis_legal = (wdata & ~CTRL_MASK) == '0 && !(wdata[CTRL_ENABLE] && tripped_sel);
      REG_REF[AXIS_SLOT_LSB-1:WORD_LSB], REG_FF[AXIS_SLOT_LSB-1:WORD_LSB],
      REG_GAIN_D[AXIS_SLOT_LSB-1:WORD_LSB], REG_GAIN_Q[AXIS_SLOT_LSB-1:WORD_LSB]:
      axis_legal = 1'b1;
      REG_SHIFT[AXIS_SLOT_LSB-1:WORD_LSB]: axis_legal = (wdata & ~SHIFT_MASK) == '0;
      REG_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]: axis_legal = (wdata & ~LIMIT_MASK) == '0;
      REG_OC_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]: axis_legal = (wdata & ~LIMIT_FIELD_MASK) == '0;
      REG_ANGLE_CFG[AXIS_SLOT_LSB-1:WORD_LSB]:
      axis_legal = wdata[APB_DATA_W-1:HALF_LSB+ADVANCE_W] == '0 &&
          32'(wdata[HALF_LSB+:ADVANCE_W]) <= ADVANCE_MAX;
      REG_STATUS[AXIS_SLOT_LSB-1:WORD_LSB], REG_ID_IQ[AXIS_SLOT_LSB-1:WORD_LSB],
      REG_UD_UQ[AXIS_SLOT_LSB-1:WORD_LSB], REG_STEP_ANGLE[AXIS_SLOT_LSB-1:WORD_LSB],
      REG_COMPARE_AB[AXIS_SLOT_LSB-1:WORD_LSB], REG_COMPARE_C[AXIS_SLOT_LSB-1:WORD_LSB],
      REG_STEP_COUNT[AXIS_SLOT_LSB-1:WORD_LSB], REG_BAD_COUNT[AXIS_SLOT_LSB-1:WORD_LSB]:
      axis_writable = 1'b0;
      default: axis_mapped = 1'b0;
    endcase
  end

  // ==========================================================================
  // Access check and read data
  // ==========================================================================
  logic  mapped;
  logic  writable;
  logic  legal;
  logic  error;
  word_t rdata;

  always_comb begin
    mapped   = 1'b0;
    writable = 1'b0;
    legal    = 1'b0;
    if (block_hit) begin
      mapped   = 1'b1;
      writable = block_writable;
      legal    = block_legal;
    end else if (cal_hit) begin
      mapped   = 1'b1;
      writable = 1'b1;
      legal    = 1'b1;
    end else if (axis_hit) begin
      mapped   = axis_mapped;
      writable = axis_writable;
      legal    = axis_legal;
    end
  end

  assign error = !mapped || (apb_pwrite_i && (!writable || !legal || apb_pstrb_i != '1));

  // Every unmapped entry of the read tables is zero, so a refused read
  // returns zero without the error on this path.
  always_comb begin
    rdata = '0;
    if (block_hit) begin
      rdata = block_word;
    end
    if (cal_hit) begin
      rdata = rdata | cal_words[cal_sel];
    end
    if (axis_hit) begin
      rdata = rdata | axis_words[axis_sel][axis_reg];
    end
  end

  // A transfer during reset is not accepted
  assign apb_pready_o  = rst_ni;
  assign apb_pslverr_o = access & error;
  assign apb_prdata_o  = access && !apb_pwrite_i ? rdata : '0;

  // ==========================================================================
  // Write strobes
  // ==========================================================================
  logic                write;
  logic                block_write;
  logic                period_write;
  logic                dead_time_write;
  logic                trigger_write;
  logic                window_write;
  logic                duty_write;
  logic                sum_limit_write;
  logic                bad_limit_write;
  logic                trip_ctrl_write;
  logic                fault_clear;
  logic                irq_status_write;
  logic                irq_enable_write;
  logic                sample_status_write;
  logic [CHANNELS-1:0] cal_write;
  logic [    AXES-1:0] axis_write;
  logic [    AXES-1:0] ctrl_write;
  logic [    AXES-1:0] soft_trip;
  logic [    AXES-1:0] trip_clear;

  assign write = access & apb_pwrite_i & ~error;
  assign block_write = write & block_hit;

  assign dead_time_write = block_write && block_reg == REG_DEAD_TIME[PAGE_LSB-1:WORD_LSB];
  assign trigger_write = block_write && block_reg == REG_TRIGGER_COUNT[PAGE_LSB-1:WORD_LSB];
  assign window_write = block_write && block_reg == REG_SAMPLE_WINDOW[PAGE_LSB-1:WORD_LSB];
  assign duty_write = block_write && block_reg == REG_DUTY[PAGE_LSB-1:WORD_LSB];
  assign sum_limit_write = block_write && block_reg == REG_SUM_LIMIT[PAGE_LSB-1:WORD_LSB];
  assign bad_limit_write = block_write && block_reg == REG_BAD_LIMIT[PAGE_LSB-1:WORD_LSB];
  assign fault_clear = block_write && block_reg == REG_FAULT_RECORD[PAGE_LSB-1:WORD_LSB];
  assign irq_status_write = block_write && block_reg == REG_IRQ_STATUS[PAGE_LSB-1:WORD_LSB];
  assign irq_enable_write = block_write && block_reg == REG_IRQ_ENABLE[PAGE_LSB-1:WORD_LSB];
  assign sample_status_write = block_write && block_reg == REG_SAMPLE_STATUS[PAGE_LSB-1:WORD_LSB];

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      cal_write[c] = write && cal_hit && cal_sel == CHANNEL_IDX_W'(c);
    end
    for (int unsigned a = 0; a < AXES; a++) begin
      axis_write[a] = write && axis_hit && axis_sel == AXIS_IDX_W'(a);
    end
  end

  // CTRL and TRIP_CTRL feed the start pulse, which the sequencer uses in the
  // same cycle, and PERIOD restarts the time base, whose trigger flop is set
  // from the new count. Their strobes are decoded with their own legal values,
  // apart from the shared error term, to keep these paths short. They equal
  // the strobes the shared decode would give.
  logic full_write;

  assign full_write = access && apb_pwrite_i && apb_pstrb_i == '1;
  assign period_write = full_write && block_hit && block_reg == REG_PERIOD[PAGE_LSB-1:WORD_LSB] &&
      period_legal;
  assign trip_ctrl_write = full_write && block_hit &&
      block_reg == REG_TRIP_CTRL[PAGE_LSB-1:WORD_LSB] && (wdata & ~TRIP_CTRL_MASK) == '0;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      ctrl_write[a] = full_write && axis_hit && axis_sel == AXIS_IDX_W'(a) &&
          axis_reg == REG_CTRL[AXIS_SLOT_LSB-1:WORD_LSB] && (wdata & ~CTRL_MASK) == '0 &&
          !(wdata[CTRL_ENABLE] && tripped[a]);
      soft_trip[a] = trip_ctrl_write && wdata[TRIP_SOFT_LSB+a];
      trip_clear[a] = trip_ctrl_write && wdata[TRIP_CLEAR_LSB+a];
    end
  end

  // ==========================================================================
  // Time base configuration
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_cfg_q.period <= PERIOD_RESET;
    end else if (period_write) begin
      pwm_cfg_q.period <= wdata[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_cfg_q.dead_time <= DEAD_TIME_RESET;
    end else if (dead_time_write) begin
      pwm_cfg_q.dead_time <= wdata[DEAD_TIME_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwm_cfg_q.trigger_count <= TRIGGER_COUNT_RESET;
    end else if (trigger_write) begin
      pwm_cfg_q.trigger_count <= wdata[COUNT_W-1:0];
    end
  end

  // ==========================================================================
  // Block step configuration
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_window_q <= SAMPLE_WINDOW_RESET;
    end else if (window_write) begin
      sample_window_q <= wdata[WINDOW_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_min_q <= DUTY_MIN_RESET;
      duty_max_q <= DUTY_MAX_RESET;
    end else if (duty_write) begin
      duty_min_q <= wdata[DUTY_W-1:0];
      duty_max_q <= wdata[HALF_LSB+:DUTY_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_limit_q <= SUM_LIMIT_RESET;
    end else if (sum_limit_write) begin
      sum_limit_q <= wdata[SUM_LIMIT_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_limit_q <= BAD_LIMIT_RESET;
    end else if (bad_limit_write) begin
      bad_limit_q <= wdata[BAD_LIMIT_W-1:0];
    end
  end

  for (genvar c = 0; c < int'(CHANNELS); c++) begin : g_cal
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cal_q[c] <= CAL_RESET;
      end else if (cal_write[c]) begin
        cal_q[c] <= wdata;
      end
    end
  end

  // ==========================================================================
  // Axis configuration
  // ==========================================================================
  for (genvar a = 0; a < int'(AXES); a++) begin : g_axis_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        axis_cfg_q[a] <= AXIS_CFG_RESET;
      end else if (axis_write[a]) begin
        case (axis_reg)
          REG_CTRL[AXIS_SLOT_LSB-1:WORD_LSB]: axis_cfg_q[a].update_lock <= wdata[CTRL_UPDATE_LOCK];
          REG_REF[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].d.ref_value <= signed'(wdata[VALUE_W-1:0]);
            axis_cfg_q[a].q.ref_value <= signed'(wdata[HALF_LSB+:VALUE_W]);
          end
          REG_FF[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].d.feed_forward <= signed'(wdata[VALUE_W-1:0]);
            axis_cfg_q[a].q.feed_forward <= signed'(wdata[HALF_LSB+:VALUE_W]);
          end
          REG_GAIN_D[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].d.kp <= wdata[GAIN_W-1:0];
            axis_cfg_q[a].d.ki <= wdata[HALF_LSB+:GAIN_W];
          end
          REG_GAIN_Q[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].q.kp <= wdata[GAIN_W-1:0];
            axis_cfg_q[a].q.ki <= wdata[HALF_LSB+:GAIN_W];
          end
          REG_SHIFT[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].d.kp_shift <= wdata[0+:SHIFT_W];
            axis_cfg_q[a].d.ki_shift <= wdata[BYTE_W+:SHIFT_W];
            axis_cfg_q[a].q.kp_shift <= wdata[2*BYTE_W+:SHIFT_W];
            axis_cfg_q[a].q.ki_shift <= wdata[3*BYTE_W+:SHIFT_W];
          end
          REG_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].ilimit <= wdata[0+:LIMIT_W];
            axis_cfg_q[a].vmax   <= wdata[HALF_LSB+:LIMIT_W];
          end
          REG_OC_LIMIT[AXIS_SLOT_LSB-1:WORD_LSB]: axis_cfg_q[a].oc_limit <= wdata[LIMIT_W-1:0];
          REG_ANGLE_CFG[AXIS_SLOT_LSB-1:WORD_LSB]: begin
            axis_cfg_q[a].angle_offset <= wdata[0+:ANGLE_W];
            axis_cfg_q[a].advance      <= wdata[HALF_LSB+:ADVANCE_W];
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Step shadows
  // ==========================================================================
  // A start trigger loads the shadow even under UPDATE_LOCK
  bya_foc_axis_cfg_t [AXES-1:0]                  live_cfg;
  logic              [AXES-1:0]                  shadow_load;
  logic              [AXES-1:0][BAD_LIMIT_W-1:0] bad_limit_shadow;

  always_comb begin
    for (int unsigned a = 0; a < AXES; a++) begin
      for (int unsigned p = 0; p < PHASES; p++) begin
        live_cfg[a].cal[p] = cal_q[PHASES*a+p];
      end
      live_cfg[a].d = axis_cfg_q[a].d;
      live_cfg[a].q = axis_cfg_q[a].q;
      live_cfg[a].ilimit = axis_cfg_q[a].ilimit;
      live_cfg[a].vmax = axis_cfg_q[a].vmax;
      live_cfg[a].oc_limit = axis_cfg_q[a].oc_limit;
      live_cfg[a].angle_offset = axis_cfg_q[a].angle_offset;
      live_cfg[a].advance = axis_cfg_q[a].advance;
      live_cfg[a].sample_window = sample_window_q;
      live_cfg[a].duty_min = duty_min_q;
      live_cfg[a].duty_max = duty_max_q;
      live_cfg[a].sum_limit = sum_limit_q;
      live_cfg[a].bad_limit = bad_limit_q;

      shadow_load[a] = pwm_reg_trigger_q_i &&
          (start[a] || (running[a] && !axis_cfg_q[a].update_lock));
      bad_limit_shadow[a] = shadow_q[a].bad_limit;
    end
  end

  for (genvar a = 0; a < int'(AXES); a++) begin : g_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q[a] <= '0;
      end else if (shadow_load[a]) begin
        shadow_q[a] <= live_cfg[a];
      end
    end
  end

  // ==========================================================================
  // Interrupt enable
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= wdata[IRQ_W-1:0];
    end
  end

  // ==========================================================================
  // Axis state, trips, step results and interrupts
  // ==========================================================================
  logic [IRQ_W-1:0] irq_clear;
  logic             stray_clear;
  logic             error_clear;

  assign irq_clear   = irq_status_write ? wdata[IRQ_W-1:0] : '0;
  assign stray_clear = sample_status_write && wdata[SAMPLE_STRAY];
  assign error_clear = sample_status_write && wdata[SAMPLE_ERROR];

  bya_foc_status #(
      .AXES(AXES)
  ) u_status (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .system_trip_i           (system_trip_i),
      .sync_reg_fault_n_q_i    (sync_reg_fault_n_q_i),
      .cap_reg_overcurrent_q_i (cap_reg_overcurrent_q_i),
      .cap_reg_stray_q_i       (cap_reg_stray_q_i),
      .cap_reg_error_q_i       (cap_reg_error_q_i),
      .seq_reg_bad_d_i         (seq_reg_bad_d_i),
      .seq_reg_commit_d_i      (seq_reg_commit_d_i),
      .xfm_reg_current_q_i     (xfm_reg_current_q_i),
      .pi_reg_voltage_q_i      (pi_reg_voltage_q_i),
      .pwm_reg_trigger_q_i     (pwm_reg_trigger_q_i),
      .reg_stat_ctrl_write_d_i (ctrl_write),
      .reg_stat_enable_d_i     (wdata[CTRL_ENABLE]),
      .reg_stat_soft_trip_d_i  (soft_trip),
      .reg_stat_trip_clear_d_i (trip_clear),
      .reg_stat_fault_clear_d_i(fault_clear),
      .reg_stat_bad_limit_q_i  (bad_limit_shadow),
      .reg_stat_irq_clear_d_i  (irq_clear),
      .reg_stat_irq_enable_q_i (irq_enable_q),
      .reg_stat_stray_clear_d_i(stray_clear),
      .reg_stat_error_clear_d_i(error_clear),
      .stat_reg_enable_q_o     (enable),
      .stat_reg_running_q_o    (running),
      .stat_reg_tripped_q_o    (tripped),
      .stat_reg_start_d_o      (start),
      .stat_reg_cause_q_o      (cause),
      .stat_reg_bad_run_q_o    (bad_run),
      .stat_reg_step_count_q_o (step_count),
      .stat_reg_bad_count_q_o  (bad_count),
      .stat_reg_fault_valid_q_o(fault_valid),
      .stat_reg_fault_axis_q_o (fault_axis),
      .stat_reg_fault_cause_q_o(fault_cause),
      .stat_reg_fault_step_q_o (fault_step),
      .stat_reg_id_q_o         (result_id),
      .stat_reg_iq_q_o         (result_iq),
      .stat_reg_ud_q_o         (result_ud),
      .stat_reg_uq_q_o         (result_uq),
      .stat_reg_limited_q_o    (result_limited),
      .stat_reg_out_angle_q_o  (result_angle),
      .stat_reg_compare_q_o    (result_compare),
      .stat_reg_irq_status_q_o (irq_status),
      .stat_reg_stray_q_o      (sample_stray),
      .stat_reg_error_q_o      (sample_error),
      .stat_reg_system_trip_q_o(system_trip_q),
      .step_done_o             (step_done_o),
      .irq_o                   (irq_o)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign reg_shadow_q_o      = shadow_q;
  assign reg_pwm_cfg_q_o     = pwm_cfg_q;
  assign reg_pwm_restart_d_o = period_write;
  assign reg_running_q_o     = running;
  assign reg_tripped_q_o     = tripped;
  assign reg_start_d_o       = start;

endmodule
