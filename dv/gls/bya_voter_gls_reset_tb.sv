// ============================================================================
// bya_voter_gls_reset_tb.sv : voter control outputs known after reset, from X
// ============================================================================

`timescale 1ns / 1ps

module bya_voter_gls_reset_tb;
  import bya_voter_pkg::*;

  localparam int unsigned GROUPS = GROUPS_DEFAULT;
  localparam int unsigned CHANNELS = GROUP_CHANNELS * GROUPS;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ==========================================================================
  // Idle inputs
  // ==========================================================================
  bya_voter_sample_t [CHANNELS-1:0] sensor_sample;
  bya_voter_result_t [GROUPS-1:0] result;

  logic frame_done;
  logic fail;
  logic irq;
  logic apb_pready;
  logic apb_pslverr;

  assign sensor_sample = '0;

  bya_voter u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sensor_sample_i(sensor_sample),
      .frame_sync_i   (1'b0),
      .result_o       (result),
      .frame_done_o   (frame_done),
      .fail_o         (fail),
      .irq_o          (irq),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pprot_i    ('0),
      .apb_prdata_o   (),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  // The result flags count as controls, since the pitch loop acts on them
  int unsigned errors = 0;

  function automatic void check_known(string phase);
    logic [GROUPS*9-1:0] flags;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      flags[9*g+:9] = {
        result[g].disagree, result[g].usable, result[g].fail, result[g].degraded, result[g].valid
      };
    end
    if ($isunknown({frame_done, fail, irq, apb_pready, apb_pslverr, flags})) begin
      errors++;
      if (errors <= 10) begin
        $display("%0t: unknown control output %s: frame_done %b fail %b irq %b apb %b%b flags %b",
                 $time, phase, frame_done, fail, irq, apb_pready, apb_pslverr, flags);
      end
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n = 1'bx;
    repeat (2) @(posedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 check_known("in reset");
    @(negedge clk) rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1 check_known($sformatf("%0d cycles after reset", cycle + 1));
    end
    if (errors == 0) begin
      $display("TEST PASSED: voter_gls_reset");
    end else begin
      $error("TEST FAILED: voter_gls_reset, %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
