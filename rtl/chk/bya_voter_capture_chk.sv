// ============================================================================
// bya_voter_capture_chk.sv : assertions of the sample capture
// ============================================================================

module bya_voter_capture_chk
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input bya_voter_sample_t [  CHANNELS-1:0] sensor_sample_i,
    input logic              [PRESCALE_W-1:0] reg_cap_prescale_q_i,
    input bya_voter_chan_t   [  CHANNELS-1:0] cap_seq_chan_d_o,
    input bya_sample_t       [  CHANNELS-1:0] cap_reg_sample_q_o,
    input logic              [PRESCALE_W-1:0] prescale_count_q,
    input logic                               age_tick
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic                           past_valid_q;
  bya_voter_chan_t [CHANNELS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      for (int c = 0; c < int'(CHANNELS); c++) begin
        held_q[c] <= '{error: 1'b0, age: AGE_MAX, value: '0};
      end
    end else begin
      past_valid_q <= 1'b1;
      held_q       <= cap_seq_chan_d_o;
    end
  end

  // ==========================================================================
  // Prescaler
  // ==========================================================================
  a_tick_at_prescale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    age_tick == (prescale_count_q >= reg_cap_prescale_q_i));

  // Gated by the checker's own first flop, because a reset released at a
  // clock edge can reach the design's flops and the sampled reset apart
  a_count_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && age_tick |=> prescale_count_q == '0);

  a_count_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && !age_tick |=> prescale_count_q == $past(
      prescale_count_q
  ) + 1'b1);

  // ==========================================================================
  // Channels
  // ==========================================================================
  for (genvar c = 0; c < int'(CHANNELS); c++) begin : g_chan
    a_sample_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sensor_sample_i[c].valid |->
        cap_seq_chan_d_o[c].value == sensor_sample_i[c].value &&
        cap_seq_chan_d_o[c].error == sensor_sample_i[c].error && cap_seq_chan_d_o[c].age == '0);

    a_sample_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sensor_sample_i[c].valid |->
        cap_seq_chan_d_o[c].value == held_q[c].value &&
        cap_seq_chan_d_o[c].error == held_q[c].error);

    a_sample_register :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_reg_sample_q_o[c] == held_q[c].value);

    a_age_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sensor_sample_i[c].valid && age_tick && held_q[c].age != AGE_MAX |->
        cap_seq_chan_d_o[c].age == held_q[c].age + 1'b1);

    a_age_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sensor_sample_i[c].valid && (!age_tick || held_q[c].age == AGE_MAX) |->
        cap_seq_chan_d_o[c].age == held_q[c].age);

    a_never_sampled_after_reset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !past_valid_q && !sensor_sample_i[c].valid |-> cap_seq_chan_d_o[c].age == AGE_MAX);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_sample_on_age_tick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) age_tick && sensor_sample_i[0].valid);

  c_age_saturated_after_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    age_tick && held_q[0].age == AGE_MAX - 1'b1 && !sensor_sample_i[0].valid);

endmodule

bind bya_voter_capture bya_voter_capture_chk #(
    .GROUPS(GROUPS)
) u_capture_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .sensor_sample_i     (sensor_sample_i),
    .reg_cap_prescale_q_i(reg_cap_prescale_q_i),
    .cap_seq_chan_d_o    (cap_seq_chan_d_o),
    .cap_reg_sample_q_o  (cap_reg_sample_q_o),
    .prescale_count_q    (prescale_count_q),
    .age_tick            (age_tick)
);
