// ============================================================================
// bya_stagger_prop_chk.sv : proven stagger line properties as SVA
// ============================================================================

module bya_stagger_prop_chk
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = STAGGER_DEPTH
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic         [DELAY_W-1:0] cfg_delay_i,
    input bya_core_in_t               stg_pri_bundle_d_i,
    input logic                       rcv_stg_preload_i,
    input logic                       sync_stg_preload_i,
    input logic                       rcv_stg_chk_halt_i,
    input bya_core_in_t               stg_pri_core_in_q_o,
    input bya_core_in_t               stg_chk_core_in_q_o
);

  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam bya_core_in_t HALT_ENTRY = '{halt: 1'b1, default: '0};

  // ==========================================================================
  // Reference: primary history and cycles since reset or preload
  // ==========================================================================
  bya_core_in_t               bundle_q;
  bya_core_in_t               history_q [DEPTH];
  logic         [ FILL_W-1:0] fill_q;
  logic                       first_q;
  logic                       force_q;
  logic                       known_q;
  logic                       preload_q;
  logic         [DELAY_W-1:0] delay_q;

  always_ff @(posedge clk_i) begin
    bundle_q     <= stg_pri_bundle_d_i;
    history_q[0] <= stg_pri_core_in_q_o;
    for (int unsigned k = 1; k < DEPTH; k++) history_q[k] <= history_q[k-1];
  end

  // A change of D without a preload around it leaves the line undefined
  // until the next preload, so the checks pause until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      first_q <= 1'b1;
      force_q <= 1'b0;
      known_q <= 1'b1;
      preload_q <= 1'b0;
      delay_q <= cfg_delay_i;
    end else begin
      first_q   <= 1'b0;
      force_q   <= rcv_stg_chk_halt_i;
      preload_q <= rcv_stg_preload_i || sync_stg_preload_i;
      delay_q   <= cfg_delay_i;
      if (rcv_stg_preload_i || sync_stg_preload_i) begin
        fill_q  <= '0;
        known_q <= 1'b1;
      end else begin
        if (fill_q != FILL_W'(DEPTH)) fill_q <= fill_q + 1'b1;
        if (cfg_delay_i != delay_q && !preload_q) known_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Expected checker bundle
  // ==========================================================================
  logic         in_range;
  logic         filled;
  bya_core_in_t expected;
  bya_core_in_t chk_rest;
  bya_core_in_t expected_rest;

  always_comb begin
    in_range = cfg_delay_i >= DELAY_W'(DELAY_MIN) && 32'(cfg_delay_i) <= DEPTH;
    filled   = 32'(fill_q) >= 32'(cfg_delay_i);
    expected = HALT_ENTRY;
    if (in_range && filled) expected = history_q[cfg_delay_i-1];
    chk_rest = stg_chk_core_in_q_o;
    chk_rest.halt = 1'b0;
    expected_rest = expected;
    expected_rest.halt = 1'b0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_pri_reset_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_q |-> stg_pri_core_in_q_o == '0);

  a_pri_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !first_q |-> stg_pri_core_in_q_o == bundle_q);

  a_chk_delayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_range && known_q && cfg_delay_i == delay_q |-> chk_rest == expected_rest);

  // The first and last cycle of a forced halt are left open
  a_chk_halt_delayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_range && known_q && cfg_delay_i == delay_q && !rcv_stg_chk_halt_i && !force_q
                   |-> stg_chk_core_in_q_o.halt == expected.halt);

  a_chk_halt_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rcv_stg_chk_halt_i && force_q |-> stg_chk_core_in_q_o.halt);

endmodule

bind bya_stagger bya_stagger_prop_chk #(
    .DEPTH(DEPTH)
) u_stagger_prop_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_delay_i        (cfg_delay_i),
    .stg_pri_bundle_d_i (stg_pri_bundle_d_i),
    .rcv_stg_preload_i  (rcv_stg_preload_i),
    .sync_stg_preload_i (sync_stg_preload_i),
    .rcv_stg_chk_halt_i (rcv_stg_chk_halt_i),
    .stg_pri_core_in_q_o(stg_pri_core_in_q_o),
    .stg_chk_core_in_q_o(stg_chk_core_in_q_o)
);
