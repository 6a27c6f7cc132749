// ============================================================================
// bya_stagger.sv : input stagger line for the checker core
// ============================================================================

module bya_stagger
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = STAGGER_DEPTH
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [DELAY_W-1:0] cfg_delay_i,
    input  bya_core_in_t       stg_pri_bundle_d_i,
    input  logic               rcv_stg_preload_i,
    input  logic               sync_stg_preload_i,
    input  logic               rcv_stg_chk_halt_i,
    output bya_core_in_t       stg_pri_core_in_q_o,
    output bya_core_in_t       stg_chk_core_in_q_o
);
endmodule
