// ============================================================================
// bya_gls_reset_tb.sv : control outputs known after reset, from X
// ============================================================================

`timescale 1ns / 1ps

module bya_gls_reset_tb;
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ==========================================================================
  // Idle inputs
  // ==========================================================================
  bya_commit_beat_t pri_commit;
  bya_fetch_req_t   pri_fetch_req;
  bya_data_req_t    pri_data_req;
  bya_core_in_t     pri_core_in;
  bya_restore_t     pri_restore;
  bya_commit_beat_t chk_commit;
  bya_fetch_req_t   chk_fetch_req;
  bya_data_req_t    chk_data_req;
  bya_core_in_t     chk_core_in;
  bya_restore_t     chk_restore;

  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic axi_arvalid;
  logic axi_rready;
  logic apb_pready;
  logic apb_pslverr;
  logic safe_state;

  assign pri_commit    = '0;
  assign pri_fetch_req = '0;
  assign pri_data_req  = '0;
  assign chk_commit    = '0;
  assign chk_fetch_req = '0;
  assign chk_data_req  = '0;

  bya_dcls u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pri_commit_i   (pri_commit),
      .pri_fetch_req_i(pri_fetch_req),
      .pri_data_req_i (pri_data_req),
      .pri_core_in_o  (pri_core_in),
      .pri_restore_o  (pri_restore),
      .chk_commit_i   (chk_commit),
      .chk_fetch_req_i(chk_fetch_req),
      .chk_data_req_i (chk_data_req),
      .chk_core_in_o  (chk_core_in),
      .chk_restore_o  (chk_restore),
      .irq_i          ('0),
      .axi_awvalid_o  (axi_awvalid),
      .axi_awready_i  (1'b0),
      .axi_awaddr_o   (),
      .axi_awprot_o   (),
      .axi_awlen_o    (),
      .axi_awsize_o   (),
      .axi_awburst_o  (),
      .axi_wvalid_o   (axi_wvalid),
      .axi_wready_i   (1'b0),
      .axi_wdata_o    (),
      .axi_wstrb_o    (),
      .axi_wlast_o    (),
      .axi_bvalid_i   (1'b0),
      .axi_bready_o   (axi_bready),
      .axi_bresp_i    ('0),
      .axi_arvalid_o  (axi_arvalid),
      .axi_arready_i  (1'b0),
      .axi_araddr_o   (),
      .axi_arprot_o   (),
      .axi_arlen_o    (),
      .axi_arsize_o   (),
      .axi_arburst_o  (),
      .axi_rvalid_i   (1'b0),
      .axi_rready_o   (axi_rready),
      .axi_rdata_i    ('0),
      .axi_rresp_i    ('0),
      .axi_rlast_i    (1'b0),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pprot_i    ('0),
      .apb_prdata_o   (),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .safe_state_o   (safe_state)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors = 0;

  function automatic void check_known(string phase);
    logic [63:0] controls;
    controls = {
      pri_core_in.halt,
      pri_core_in.fetch_ready,
      pri_core_in.fetch_rsp_valid,
      pri_core_in.data_ready,
      pri_core_in.data_rsp_valid,
      pri_core_in.irq,
      pri_restore.active,
      chk_core_in.halt,
      chk_core_in.fetch_ready,
      chk_core_in.fetch_rsp_valid,
      chk_core_in.data_ready,
      chk_core_in.data_rsp_valid,
      chk_core_in.irq,
      chk_restore.active,
      axi_awvalid,
      axi_wvalid,
      axi_bready,
      axi_arvalid,
      axi_rready,
      apb_pready,
      apb_pslverr,
      safe_state
    };
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 10) begin
        $display("%0t: unknown control output %s: pri %b/%b chk %b/%b axi %b%b%b%b%b apb %b%b safe %b",
                 $time, phase, {pri_core_in.halt, pri_core_in.fetch_ready,
                                pri_core_in.fetch_rsp_valid, pri_core_in.data_ready,
                                pri_core_in.data_rsp_valid, pri_core_in.irq},
                 pri_restore.active, {chk_core_in.halt, chk_core_in.fetch_ready,
                                      chk_core_in.fetch_rsp_valid, chk_core_in.data_ready,
                                      chk_core_in.data_rsp_valid, chk_core_in.irq},
                 chk_restore.active, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid,
                 axi_rready, apb_pready, apb_pslverr, safe_state);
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
      $display("TEST PASSED: gls_reset");
    end else begin
      $error("TEST FAILED: gls_reset, %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
