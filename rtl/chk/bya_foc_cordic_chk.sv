// ============================================================================
// bya_foc_cordic_chk.sv : assertions of the pipelined CORDIC
// ============================================================================

module bya_foc_cordic_chk
  import bya_foc_pkg::*;
#(
    parameter bit          VECTORING = 1'b0,
    parameter int unsigned TAG_W     = 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          in_valid_i,
    input logic        [      TAG_W-1:0] in_tag_i,
    input logic signed [CORDIC_IN_W-1:0] in_x_i,
    input logic signed [CORDIC_IN_W-1:0] in_y_i,
    input logic        [    ANGLE_W-1:0] in_angle_i,
    input logic                          out_valid_o,
    input logic        [      TAG_W-1:0] out_tag_o,
    input logic signed [CORDIC_IN_W-1:0] out_x_o,
    input logic signed [CORDIC_IN_W-1:0] out_y_o,
    input logic        [    ANGLE_W-1:0] out_angle_o
);

  // Above this magnitude the gain of 1.647 carries the iterations past the
  // 20-bit range. Every user stays below 1.77 of full scale.
  localparam longint RANGE = 79000;
  localparam longint RANGE_SQUARE = RANGE * RANGE;
  // Largest residue of y after the last vectoring iteration
  localparam logic signed [CORDIC_IN_W-1:0] VECTOR_RESIDUE = 4;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } line_t;

  line_t [CORDIC_LATENCY-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q[0] <= '{valid: in_valid_i, tag: in_tag_i};
      for (int unsigned d = 1; d < CORDIC_LATENCY; d++) begin
        line_q[d] <= line_q[d-1];
      end
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_in_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));

  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_tag_i, in_x_i, in_y_i}
  ));

  // The magnitude is written out in the property, because a net derived in
  // the checker was sampled one cycle late by Verilator
  a_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (longint'(in_x_i) * longint'(in_x_i) + longint'(in_y_i) * longint'(in_y_i)
      < RANGE_SQUARE));

  if (!VECTORING) begin : g_rotation_in
    a_in_angle_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(in_angle_i));
  end

  // ==========================================================================
  // Latency and tag
  // ==========================================================================
  a_out_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o == line_q[CORDIC_LATENCY-1].valid);

  a_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (out_tag_o == line_q[CORDIC_LATENCY-1].tag));

  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_tag_o, out_x_o, out_y_o, out_angle_o}
  ));

  // ==========================================================================
  // Results
  // ==========================================================================
  if (VECTORING) begin : g_vectoring_out
    a_magnitude_positive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> (out_x_o >= 0));

    a_y_residue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_y_o <= VECTOR_RESIDUE) && (out_y_o >= -VECTOR_RESIDUE));

    wire unused_angle;

    assign unused_angle = ^in_angle_i;

    c_left_half :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && (out_angle_o > 16'h4000) && (out_angle_o < 16'hC000));
  end else begin : g_rotation_out
    a_angle_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_angle_o == '0);
  end

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && line_q[CORDIC_LATENCY-2].valid);

endmodule

bind bya_foc_cordic bya_foc_cordic_chk #(
    .VECTORING(VECTORING),
    .TAG_W    (TAG_W)
) u_cordic_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_tag_i   (in_tag_i),
    .in_x_i     (in_x_i),
    .in_y_i     (in_y_i),
    .in_angle_i (in_angle_i),
    .out_valid_o(out_valid_o),
    .out_tag_o  (out_tag_o),
    .out_x_o    (out_x_o),
    .out_y_o    (out_y_o),
    .out_angle_o(out_angle_o)
);
