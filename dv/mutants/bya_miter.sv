// ============================================================================
// bya_miter.sv : reset start and output compare of a miter
// ============================================================================

module bya_miter #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] gold_i,
    input logic [WIDTH-1:0] gate_i
);

  // The proof starts in reset. Registers without a reset hold the solver's
  // initial values in that cycle, so the outputs are compared from the next.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (!init_q) assert (gold_i == gate_i);
  end

endmodule
