// ============================================================================
// bya_miter.sv : reset start and output compare of a miter
// ============================================================================

module bya_miter #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] gold_i,
    input  logic [WIDTH-1:0] gate_i,
    output logic             check_o
);

  // The proof starts in reset, and the first cycle's register values are the
  // solver's initial values, so nothing is compared in that cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  assign check_o = !init_q;

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (check_o) assert (gold_i == gate_i);
  end

endmodule
