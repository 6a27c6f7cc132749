// ============================================================================
// fakeram_256x128.sv : simulation model of the 256 x 128 RAM macro
// ============================================================================

// Synthesis takes this macro from its Liberty and LEF views, so only the
// simulation lists read this file.
module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  localparam int unsigned Depth = 256;

  logic [127:0] mem_q[Depth];

  // Write, or read with the data out after the edge
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
