// ============================================================================
// bya_store_fifo_drain.sv : confirmed store drain on AXI write channels
// ============================================================================

module bya_store_fifo_drain
  import bya_pkg::*;
#(
    localparam int unsigned WORD_W = ADDR_W - 2,
    localparam int unsigned WOUT_W = $clog2(WRITE_OUTSTANDING + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              active_i,
    input  logic              safe_state_i,
    input  logic              issue_valid_i,
    input  logic [WORD_W-1:0] issue_word_i,
    input  logic [DATA_W-1:0] issue_data_i,
    input  logic [STRB_W-1:0] issue_strb_i,
    input  logic [WORD_W-1:0] head_word_i,
    output logic              issue_o,
    output logic              free_o,
    output logic              werr_q_o,
    output logic [ADDR_W-1:0] werr_addr_q_o,

    output logic              axi_awvalid_o,
    input  logic              axi_awready_i,
    output logic [ADDR_W-1:0] axi_awaddr_o,
    output logic [       2:0] axi_awprot_o,
    output logic [       7:0] axi_awlen_o,
    output logic [       2:0] axi_awsize_o,
    output logic [       1:0] axi_awburst_o,
    output logic              axi_wvalid_o,
    input  logic              axi_wready_i,
    output logic [DATA_W-1:0] axi_wdata_o,
    output logic [STRB_W-1:0] axi_wstrb_o,
    output logic              axi_wlast_o,
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,
    input  logic [       1:0] axi_bresp_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_WORD = 3'd2;

  // ==========================================================================
  // Issue
  // ==========================================================================
  // AW and W are loaded together and then leave independently, so either
  // ready may lag the other.
  logic [WOUT_W-1:0] outstanding_q;
  logic aw_valid_q, w_valid_q;
  logic [WORD_W-1:0] aw_word_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic aw_free, w_free;
  logic b_ready_q;

  assign aw_free = !aw_valid_q || axi_awready_i;
  assign w_free = !w_valid_q || axi_wready_i;
  assign issue_o = issue_valid_i && aw_free && w_free && active_i && !safe_state_i &&
                   (outstanding_q < WOUT_W'(WRITE_OUTSTANDING));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (issue_o) aw_valid_q <= 1'b1;
      else if (axi_awready_i) aw_valid_q <= 1'b0;
      if (issue_o) w_valid_q <= 1'b1;
      else if (axi_wready_i) w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_o) begin
      aw_word_q <= issue_word_i;
      w_data_q  <= issue_data_i;
      w_strb_q  <= issue_strb_i;
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  assign free_o = axi_bvalid_i && b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q     <= 1'b0;
      outstanding_q <= '0;
      werr_q_o      <= 1'b0;
      werr_addr_q_o <= '0;
    end else begin
      b_ready_q     <= active_i;
      outstanding_q <= outstanding_q + WOUT_W'(issue_o) - WOUT_W'(free_o);
      werr_q_o      <= free_o && (axi_bresp_i != RESP_OKAY);
      if (free_o && (axi_bresp_i != RESP_OKAY)) werr_addr_q_o <= {head_word_i, 2'b00};
    end
  end

  // ==========================================================================
  // AXI outputs
  // ==========================================================================
  assign axi_awvalid_o = aw_valid_q;
  assign axi_awaddr_o  = {aw_word_q, 2'b00};
  assign axi_awprot_o  = 3'b000;
  assign axi_awlen_o   = 8'd0;
  assign axi_awsize_o  = SIZE_WORD;
  assign axi_awburst_o = BURST_INCR;
  assign axi_wvalid_o  = w_valid_q;
  assign axi_wdata_o   = w_data_q;
  assign axi_wstrb_o   = w_strb_q;
  assign axi_wlast_o   = 1'b1;
  assign axi_bready_o  = b_ready_q;

endmodule
