// ============================================================================
// bya_stagger_chk.sv : assertions of the stagger line
// ============================================================================

module bya_stagger_chk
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

  localparam int unsigned AGE_W = $clog2(DEPTH + 1);

  logic                     preload;
  logic                     past_valid_q;
  logic         [AGE_W-1:0] line_age_q;
  bya_core_in_t             pri_fields;
  bya_core_in_t             chk_fields;

  assign preload = rcv_stg_preload_i | sync_stg_preload_i;

  // Halt compared on its own, the other fields as one word
  always_comb begin
    pri_fields      = stg_pri_core_in_q_o;
    pri_fields.halt = 1'b0;
    chk_fields      = stg_chk_core_in_q_o;
    chk_fields.halt = 1'b0;
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // Cycles since reset or the last preload, saturating at DEPTH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      line_age_q   <= '0;
    end else begin
      past_valid_q <= 1'b1;
      if (preload) begin
        line_age_q <= '0;
      end else if (line_age_q != AGE_W'(DEPTH)) begin
        line_age_q <= line_age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  a_delay_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cfg_delay_i >= DELAY_W'(1'b1)) && (cfg_delay_i <= DELAY_W'(DEPTH)));

  // A new delay takes effect at the edge that applies a preload
  a_delay_change_with_preload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && (cfg_delay_i != $past(
      cfg_delay_i
  )) |-> $past(
      preload
  ));

  // ==========================================================================
  // Primary register
  // ==========================================================================
  a_primary_register :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q |-> stg_pri_core_in_q_o == $past(
      stg_pri_bundle_d_i
  ));

  // ==========================================================================
  // Checker bundle
  // ==========================================================================
  a_forced_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rcv_stg_chk_halt_i |-> stg_chk_core_in_q_o.halt);

  a_halt_entry_after_preload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    preload |=> stg_chk_core_in_q_o.halt && (chk_fields == '0));

  a_halt_entries_while_refilling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (line_age_q < cfg_delay_i) |-> stg_chk_core_in_q_o.halt && (chk_fields == '0));

  // verilator lint_off TICKCOUNT
  // The exact delay needs up to DEPTH cycles of history
  for (genvar d = 1; d <= int'(DEPTH); d++) begin : g_exact_delay
    a_exact_delay :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cfg_delay_i == DELAY_W'(unsigned'(d))) && (line_age_q >= AGE_W'(unsigned'(d))) |->
        (chk_fields == $past(
        pri_fields, d
    )) && (stg_chk_core_in_q_o.halt == ($past(
        stg_pri_core_in_q_o.halt, d
    ) | rcv_stg_chk_halt_i)));
  end
  // verilator lint_on TICKCOUNT

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_delay_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && (cfg_delay_i != $past(
      cfg_delay_i
  )));

  c_both_preloads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rcv_stg_preload_i && sync_stg_preload_i);

  c_line_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (line_age_q == AGE_W'(DEPTH)) && (cfg_delay_i == DELAY_W'(DEPTH)));

  c_forced_halt_on_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rcv_stg_chk_halt_i && (line_age_q >= cfg_delay_i));

endmodule

bind bya_stagger bya_stagger_chk #(
    .DEPTH(DEPTH)
) u_stagger_chk (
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
