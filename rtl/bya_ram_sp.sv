// ============================================================================
// bya_ram_sp.sv : single-port RAM wrapper, one-cycle read
// ============================================================================

module bya_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 128;
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Platform macro
  if (DEPTH == MACRO_DEPTH && WIDTH == MACRO_WIDTH) begin : gen_macro
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

    // Flop array, for the small logs of the proofs
  end else if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : gen_no_macro
    $error("bya_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
