// ============================================================================
// bya_voter_capture.sv : sample capture and age counters
// ============================================================================

module bya_voter_capture
  import bya_voter_pkg::*;
#(
    parameter  int unsigned GROUPS   = GROUPS_DEFAULT,
    localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  bya_voter_sample_t [  CHANNELS-1:0] sensor_sample_i,
    input  logic              [PRESCALE_W-1:0] reg_cap_prescale_q_i,
    output bya_voter_chan_t   [  CHANNELS-1:0] cap_seq_chan_d_o,
    output bya_sample_t       [  CHANNELS-1:0] cap_reg_sample_q_o
);

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ==========================================================================
  // Age prescaler
  // ==========================================================================
  logic [PRESCALE_W-1:0] prescale_count_q;
  logic                  age_tick;

  assign age_tick = prescale_count_q >= reg_cap_prescale_q_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
    end else if (age_tick) begin
      prescale_count_q <= '0;
    end else begin
      prescale_count_q <= prescale_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Channel registers
  // ==========================================================================
  bya_voter_chan_t [CHANNELS-1:0] chan_q;
  bya_voter_chan_t [CHANNELS-1:0] chan_d;
  logic            [CHANNELS-1:0] age_step;
  logic            [CHANNELS-1:0] age_load;

  for (genvar c = 0; c < int'(CHANNELS); c++) begin : g_chan
    assign age_step[c] = age_tick && chan_q[c].age != AGE_MAX;
    assign age_load[c] = sensor_sample_i[c].valid | age_step[c];

    always_comb begin
      chan_d[c] = chan_q[c];
      if (sensor_sample_i[c].valid) begin
        chan_d[c].value = sensor_sample_i[c].value;
        chan_d[c].error = sensor_sample_i[c].error;
        chan_d[c].age   = '0;
      end else if (age_step[c]) begin
        chan_d[c].age = chan_q[c].age + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chan_q[c].value <= '0;
        chan_q[c].error <= 1'b0;
      end else if (sensor_sample_i[c].valid) begin
        chan_q[c].value <= chan_d[c].value;
        chan_q[c].error <= chan_d[c].error;
      end
    end

    // Channels start as never sampled
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chan_q[c].age <= AGE_MAX;
      end else if (age_load[c]) begin
        chan_q[c].age <= chan_d[c].age;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      cap_reg_sample_q_o[c] = chan_q[c].value;
    end
  end

  assign cap_seq_chan_d_o = chan_d;

endmodule
