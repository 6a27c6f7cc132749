// ============================================================================
// bya_foc_tb_pkg.sv : register helpers of the controller testbench
// ============================================================================

package bya_foc_tb_pkg;
  import bya_apb_pkg::*;
  import bya_foc_ref_pkg::*;

  // ==========================================================================
  // Per-axis configuration
  // ==========================================================================
  typedef struct {
    int id_ref;
    int iq_ref;
    int ff_d;
    int ff_q;
    int kp_d;
    int ki_d;
    int kp_q;
    int ki_q;
    int kp_d_shift;
    int ki_d_shift;
    int kp_q_shift;
    int ki_q_shift;
    int ilimit;
    int vmax;
    int oc_limit;
    int angle_offset;
    int advance;
  } axis_cfg_t;

  function automatic axis_cfg_t axis_cfg_reset();
    axis_cfg_t cfg;
    cfg          = '{default: 0};
    cfg.ilimit   = int'(TB_LIMIT_RESET[14:0]);
    cfg.vmax     = int'(TB_LIMIT_RESET[30:16]);
    cfg.oc_limit = int'(TB_OC_LIMIT_RESET[14:0]);
    return cfg;
  endfunction

  // ==========================================================================
  // Addresses and words
  // ==========================================================================
  function automatic logic [11:0] axis_reg(int axis, logic [11:0] offset);
    return TB_AXIS_BASE + 12'(axis) * TB_AXIS_STRIDE + offset;
  endfunction

  function automatic logic [11:0] cal_reg(int channel);
    return TB_REG_CAL_BASE + 12'(4 * channel);
  endfunction

  function automatic logic [31:0] pair_word(int low, int high);
    return {16'(high), 16'(low)};
  endfunction

  function automatic logic [31:0] shift_word(axis_cfg_t cfg);
    return {3'd0, 5'(cfg.ki_q_shift), 3'd0, 5'(cfg.kp_q_shift), 3'd0, 5'(cfg.ki_d_shift), 3'd0,
            5'(cfg.kp_d_shift)};
  endfunction

  function automatic logic [31:0] limit_word(int ilimit, int vmax);
    return {1'b0, 15'(vmax), 1'b0, 15'(ilimit)};
  endfunction

  function automatic logic [31:0] angle_cfg_word(int offset, int advance);
    return {6'd0, 10'(advance), 16'(offset)};
  endfunction

  function automatic logic [31:0] cal_word(int offset, int gain);
    return {16'(gain), 16'(offset)};
  endfunction

  `include "bya_foc_apb_ops.svh"
endpackage
