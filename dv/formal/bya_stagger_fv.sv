// ============================================================================
// bya_stagger_fv.sv : proof harness for the stagger line
// ============================================================================

module bya_stagger_fv
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned DELAY = 2
) (
    input logic         clk_i,
    input bya_core_in_t stg_pri_bundle_d_i,
    input logic         rcv_stg_preload_i,
    input logic         sync_stg_preload_i,
    input logic         rcv_stg_chk_halt_i
);

  localparam int unsigned FILL_W = $clog2(DELAY + 1);
  localparam bya_core_in_t HALT_ENTRY = '{halt: 1'b1, default: '0};

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  bya_core_in_t stg_pri_core_in_q_o;
  bya_core_in_t stg_chk_core_in_q_o;

  bya_stagger #(
      .DEPTH(DEPTH)
  ) u_stagger (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_delay_i        (DELAY_W'(DELAY)),
      .stg_pri_bundle_d_i (stg_pri_bundle_d_i),
      .rcv_stg_preload_i  (rcv_stg_preload_i),
      .sync_stg_preload_i (sync_stg_preload_i),
      .rcv_stg_chk_halt_i (rcv_stg_chk_halt_i),
      .stg_pri_core_in_q_o(stg_pri_core_in_q_o),
      .stg_chk_core_in_q_o(stg_chk_core_in_q_o)
  );

  // ==========================================================================
  // Reference: primary history and cycles since reset or preload
  // ==========================================================================
  bya_core_in_t              bundle_q;
  bya_core_in_t              history_q[DELAY];
  logic         [FILL_W-1:0] fill_q;
  logic                      first_q;
  logic                      force_q;

  always_ff @(posedge clk_i) begin
    bundle_q     <= stg_pri_bundle_d_i;
    history_q[0] <= stg_pri_core_in_q_o;
    for (int k = 1; k < DELAY; k++) history_q[k] <= history_q[k-1];
    force_q <= rcv_stg_chk_halt_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q  <= '0;
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
      if (rcv_stg_preload_i || sync_stg_preload_i) fill_q <= '0;
      else if (fill_q != FILL_W'(DELAY)) fill_q <= fill_q + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  bya_core_in_t expected;
  bya_core_in_t chk_rest;
  bya_core_in_t expected_rest;

  always_comb begin
    expected = (fill_q == FILL_W'(DELAY)) ? history_q[DELAY-1] : HALT_ENTRY;
    chk_rest = stg_chk_core_in_q_o;
    chk_rest.halt = 1'b0;
    expected_rest = expected;
    expected_rest.halt = 1'b0;
  end

  // The first and last cycle of a forced halt are left open by the specification
  always_comb begin
    if (rst_ni) begin
      assert (!first_q || stg_pri_core_in_q_o == '0);
      assert (first_q || stg_pri_core_in_q_o == bundle_q);
      assert (chk_rest == expected_rest);
      assert (rcv_stg_chk_halt_i || force_q || stg_chk_core_in_q_o.halt == expected.halt);
      assert (!(rcv_stg_chk_halt_i && force_q) || stg_chk_core_in_q_o.halt);
    end
  end

endmodule
