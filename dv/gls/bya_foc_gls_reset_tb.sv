// ============================================================================
// bya_foc_gls_reset_tb.sv : controller control outputs known after reset
// ============================================================================

`timescale 1ns / 1ps

module bya_foc_gls_reset_tb;
  import bya_foc_pkg::*;

  localparam int unsigned AXES = AXES_DEFAULT;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ==========================================================================
  // Idle inputs
  // ==========================================================================
  bya_foc_sample_t                       adc_sample;
  bya_foc_angle_t  [AXES-1:0]            angle;
  logic            [AXES-1:0][GATES-1:0] gate;
  logic            [AXES-1:0]            tripped;
  logic            [AXES-1:0]            step_done;

  logic                                  adc_trigger;
  logic                                  irq;
  logic                                  apb_pready;
  logic                                  apb_pslverr;

  assign adc_sample = '0;
  assign angle      = '0;

  bya_foc u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_trigger_o(adc_trigger),
      .adc_sample_i (adc_sample),
      .angle_i      (angle),
      .gate_o       (gate),
      .gate_fault_ni({AXES{1'b1}}),
      .system_trip_i(1'b0),
      .tripped_o    (tripped),
      .step_done_o  (step_done),
      .irq_o        (irq),
      .apb_psel_i   (1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i (1'b0),
      .apb_paddr_i  ('0),
      .apb_pwdata_i ('0),
      .apb_pstrb_i  ('0),
      .apb_pprot_i  ('0),
      .apb_prdata_o (),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  // No axis is enabled out of reset, so every gate must also stay off
  int unsigned unknown_cycles = 0;
  int unsigned gate_on_cycles = 0;

  function automatic void check_outputs(string phase);
    if ($isunknown({adc_trigger, gate, tripped, step_done, irq, apb_pready, apb_pslverr})) begin
      unknown_cycles++;
      if (unknown_cycles <= 10) begin
        $display(
            "%0t: unknown control output %s: trigger %b gates %b tripped %b done %b irq %b apb %b%b",
            $time, phase, adc_trigger, gate, tripped, step_done, irq, apb_pready, apb_pslverr);
      end
    end else if (gate != '0) begin
      gate_on_cycles++;
      if (gate_on_cycles <= 10) begin
        $display("%0t: gate on %s with no axis enabled: gates %b", $time, phase, gate);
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
    #1 check_outputs("at reset");
    repeat (RESET_CYCLES) @(posedge clk);
    #1 check_outputs("in reset");
    @(negedge clk) rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #1 check_outputs($sformatf("%0d cycles after reset", cycle + 1));
    end
    if (unknown_cycles == 0 && gate_on_cycles == 0) begin
      $display("TEST PASSED: foc_gls_reset");
    end else begin
      $error(
          "TEST FAILED: foc_gls_reset, %0d cycles with an unknown control output, %0d with a gate on",
          unknown_cycles, gate_on_cycles);
    end
    $finish;
  end

endmodule
