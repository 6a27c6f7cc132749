// ============================================================================
// bya_foc_sync.sv : two-flop synchronizer for asynchronous inputs
// ============================================================================

module bya_foc_sync #(
    parameter int unsigned WIDTH       = 1,
    parameter logic        RESET_VALUE = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] async_i,
    output logic [WIDTH-1:0] sync_o
);

  // Only sync_out_q reads the first stage, which may go metastable. The
  // timing exception on async_i ends at sync_meta_q.
  logic [WIDTH-1:0] sync_meta_q;
  logic [WIDTH-1:0] sync_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_meta_q <= {WIDTH{RESET_VALUE}};
      sync_out_q  <= {WIDTH{RESET_VALUE}};
    end else begin
      sync_meta_q <= async_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_o = sync_out_q;

endmodule
