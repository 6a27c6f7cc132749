// ============================================================================
// bya_foc_pi_chk.sv : assertions of the current controllers
// ============================================================================

module bya_foc_pi_chk
  import bya_foc_pkg::*;
#(
    parameter  int unsigned AXES   = AXES_DEFAULT,
    localparam int unsigned FRAMES = 2
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input bya_foc_current_t                                        xfm_pi_current_q_i,
    input logic             [  AXES-1:0][LIMIT_W-1:0]              reg_pi_ilimit_q_i,
    input logic             [  AXES-1:0]                           reg_pi_start_d_i,
    input bya_foc_commit_t                                         seq_pi_commit_d_i,
    input bya_foc_voltage_t                                        pi_vlimit_voltage_q_o,
    input logic signed      [  AXES-1:0][ FRAMES-1:0][INTEG_W-1:0] integ_q_i,
    input logic signed      [  AXES-1:0][ FRAMES-1:0][INTEG_W-1:0] pending_q_i,
    input logic                                                    new_valid_q_i,
    input logic signed      [FRAMES-1:0][INTEG_W-1:0]              new_integ_q_i
);

  localparam int unsigned NEW_DEPTH = PI_LATENCY - 1;

  typedef logic signed [INTEG_W-1:0] integ_t;

  localparam integ_t INTEG_MAX = integ_t'({LIMIT_W{1'b1}}) <<< INTEG_FRAC_W;

  typedef struct packed {
    logic               valid;
    bya_foc_axis_idx_t  axis;
    logic               sum_bad;
    logic [LIMIT_W-1:0] ilimit;
  } line_t;

  bya_foc_current_t                              current;
  line_t                                         current_line;

  line_t            [PI_LATENCY-1:0]             line_q;
  logic             [      AXES-1:0]             start_q;
  logic             [      AXES-1:0]             commit_q;
  integ_t           [      AXES-1:0][FRAMES-1:0] integ_before_q;
  integ_t           [      AXES-1:0][FRAMES-1:0] pending_before_q;

  assign current = xfm_pi_current_q_i;

  always_comb begin
    current_line = '{
        valid: current.valid,
        axis: current.axis,
        sum_bad: current.sum_bad,
        ilimit: '0
    };
    for (int unsigned a = 0; a < AXES; a++) begin
      if (current.axis == bya_foc_axis_idx_t'(a)) current_line.ilimit = reg_pi_ilimit_q_i[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q           <= '0;
      start_q          <= '0;
      commit_q         <= '0;
      integ_before_q   <= '0;
      pending_before_q <= '0;
    end else begin
      line_q[0] <= current_line;
      for (int unsigned d = 1; d < PI_LATENCY; d++) begin
        line_q[d] <= line_q[d-1];
      end
      start_q <= reg_pi_start_d_i;
      for (int unsigned a = 0; a < AXES; a++) begin
        commit_q[a] <= seq_pi_commit_d_i.commit && !seq_pi_commit_d_i.limited
            && (seq_pi_commit_d_i.axis == bya_foc_axis_idx_t'(a));
      end
      integ_before_q   <= integ_q_i;
      pending_before_q <= pending_q_i;
    end
  end

  // ==========================================================================
  // Timing
  // ==========================================================================
  a_current_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(xfm_pi_current_q_i.valid));

  a_voltage_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pi_vlimit_voltage_q_o.valid));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pi_vlimit_voltage_q_o.valid == line_q[PI_LATENCY-1].valid);

  a_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pi_vlimit_voltage_q_o.valid |-> (pi_vlimit_voltage_q_o.axis == line_q[PI_LATENCY-1].axis)
      && (pi_vlimit_voltage_q_o.sum_bad == line_q[PI_LATENCY-1].sum_bad));

  a_voltage_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pi_vlimit_voltage_q_o.valid |-> !$isunknown(
      pi_vlimit_voltage_q_o
  ));

  a_new_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_valid_q_i == line_q[NEW_DEPTH-1].valid);

  a_commit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {seq_pi_commit_d_i.commit, reg_pi_start_d_i}
  ));

  // ==========================================================================
  // Integrators
  // ==========================================================================
  for (genvar k = 0; k < FRAMES; k++) begin : g_frame
    a_new_clamped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_valid_q_i |->
        (signed'(new_integ_q_i[k]) <= (integ_t'(line_q[NEW_DEPTH-1].ilimit) <<< INTEG_FRAC_W))
        && (signed'(new_integ_q_i[k]) >= -(integ_t'(line_q[NEW_DEPTH-1].ilimit) <<< INTEG_FRAC_W)));

    c_new_clamped :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      new_valid_q_i && (signed'(new_integ_q_i[k]) == (integ_t'(line_q[NEW_DEPTH-1].ilimit) <<< INTEG_FRAC_W))
        && (line_q[NEW_DEPTH-1].ilimit != '0));
  end

  for (genvar a = 0; a < AXES; a++) begin : g_axis
    for (genvar k = 0; k < FRAMES; k++) begin : g_axis_frame
      a_integ_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (signed'(integ_q_i[a][k]) <= INTEG_MAX) && (signed'(integ_q_i[a][k]) >= -INTEG_MAX));

      a_integ_start :
      assert property (@(posedge clk_i) disable iff (!rst_ni) start_q[a] |-> (integ_q_i[a][k] == '0));

      a_integ_commit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_q[a] && !start_q[a] |-> (signed'(integ_q_i[a][k]) == pending_before_q[a][k]));

      a_integ_hold :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !commit_q[a] && !start_q[a] |-> (signed'(integ_q_i[a][k]) == integ_before_q[a][k]));
    end
  end

  wire unused_inputs;

  assign unused_inputs = ^{current.id, current.iq, seq_pi_commit_d_i.bad,
                           seq_pi_commit_d_i.out_angle, seq_pi_commit_d_i.compare};

  c_limited_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    seq_pi_commit_d_i.commit && seq_pi_commit_d_i.limited);

endmodule

bind bya_foc_pi bya_foc_pi_chk #(
    .AXES(AXES)
) u_pi_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .xfm_pi_current_q_i   (xfm_pi_current_q_i),
    .reg_pi_ilimit_q_i    (reg_pi_ilimit_q_i),
    .reg_pi_start_d_i     (reg_pi_start_d_i),
    .seq_pi_commit_d_i    (seq_pi_commit_d_i),
    .pi_vlimit_voltage_q_o(pi_vlimit_voltage_q_o),
    .integ_q_i            (integ_q),
    .pending_q_i          (pending_q),
    .new_valid_q_i        (valid_s5_q),
    .new_integ_q_i        (integ_new_s5_q)
);
