// ============================================================================
// bya_store_fifo_fwd.sv : two-stage store-to-load forwarding lookup
// ============================================================================

module bya_store_fifo_fwd
  import bya_pkg::*;
#(
    parameter  int unsigned DEPTH  = STORE_FIFO_DEPTH,
    localparam int unsigned WORD_W = ADDR_W - 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          lookup_i,
    input  logic [WORD_W-1:0]             lookup_word_i,
    input  logic                          cancel_i,
    input  logic [ DEPTH-1:0][WORD_W-1:0] entry_word_i,
    input  logic [ DEPTH-1:0][DATA_W-1:0] entry_data_i,
    input  logic [ DEPTH-1:0][STRB_W-1:0] entry_live_i,
    output logic [STRB_W-1:0]             fwd_mask_q_o,
    output logic [DATA_W-1:0]             fwd_data_q_o
);

  // ==========================================================================
  // Stage 1: word compare
  // ==========================================================================
  logic s1_valid_q;
  logic [STRB_W-1:0][DEPTH-1:0] hit_s1_d, hit_s1_q;

  for (genvar i = 0; i < DEPTH; i++) begin : g_compare
    logic same_word;
    assign same_word = entry_word_i[i] == lookup_word_i;
    for (genvar b = 0; b < STRB_W; b++) begin : g_byte
      assign hit_s1_d[b][i] = same_word && entry_live_i[i][b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= lookup_i && !cancel_i;
    end
  end

  // Captured every cycle, so the late lookup strobe only sets the valid
  always_ff @(posedge clk_i) begin
    hit_s1_q <= hit_s1_d;
  end

  // ==========================================================================
  // Stage 2: byte select
  // ==========================================================================
  // At most one live entry holds a given byte of a word, so the pick is a
  // plain AND-OR with no priority.
  logic [STRB_W-1:0] mask_s2;
  logic [DATA_W-1:0] data_s2;

  always_comb begin
    data_s2 = '0;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      mask_s2[b] = |hit_s1_q[b];
      for (int unsigned i = 0; i < DEPTH; i++) begin
        data_s2[8*b+:8] |= entry_data_i[i][8*b+:8] & {8{hit_s1_q[b][i]}};
      end
    end
  end


  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      fwd_mask_q_o <= mask_s2;
      fwd_data_q_o <= data_s2;
    end
  end

endmodule
