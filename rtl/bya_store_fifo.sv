// ============================================================================
// bya_store_fifo.sv : store checkpoint FIFO and AXI memory path
// ============================================================================

module bya_store_fifo
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = STORE_FIFO_DEPTH
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  bya_cfg_t           cfg_i,
    input  bya_commit_beat_t   pri_mem_commit_i,
    input  bya_fetch_req_t     pri_mem_fetch_req_i,
    input  bya_data_req_t      pri_mem_data_req_i,
    input  bya_data_req_t      chk_mem_data_req_i,
    input  bya_core_in_t       pri_mem_core_in_i,
    input  bya_core_in_t       chk_mem_core_in_i,
    input  bya_epoch_id_t      sync_mem_epoch_q_i,
    input  bya_instr_idx_t     sync_mem_pri_idx_q_i,
    input  bya_instr_idx_t     sync_mem_chk_idx_q_i,
    input  bya_epoch_event_t   sig_mem_confirm_q_i,
    input  bya_rollback_t      rcv_mem_ctl_q_i,
    input  logic               log_mem_full_q_i,
    input  logic               log_mem_replay_q_i,
    input  bya_replay_rsp_t    log_mem_rsp_q_i,
    output bya_core_in_t       mem_stg_bundle_d_o,
    output bya_mem_status_t    mem_sync_status_q_o,
    output bya_fault_t         mem_rcv_fault_q_o,
    output logic               mem_rcv_werr_q_o,
    output logic [ADDR_W-1:0]  mem_rcv_werr_addr_q_o,
    output bya_devread_alloc_t mem_log_alloc_d_o,
    output bya_devread_done_t  mem_log_done_d_o,
    output bya_devread_alloc_t mem_log_replay_req_d_o,

    output logic               axi_awvalid_o,
    input  logic               axi_awready_i,
    output logic [ADDR_W-1:0]  axi_awaddr_o,
    output logic [2:0]         axi_awprot_o,
    output logic [7:0]         axi_awlen_o,
    output logic [2:0]         axi_awsize_o,
    output logic [1:0]         axi_awburst_o,
    output logic               axi_wvalid_o,
    input  logic               axi_wready_i,
    output logic [DATA_W-1:0]  axi_wdata_o,
    output logic [STRB_W-1:0]  axi_wstrb_o,
    output logic               axi_wlast_o,
    input  logic               axi_bvalid_i,
    output logic               axi_bready_o,
    input  logic [1:0]         axi_bresp_i,
    output logic               axi_arvalid_o,
    input  logic               axi_arready_i,
    output logic [ADDR_W-1:0]  axi_araddr_o,
    output logic [2:0]         axi_arprot_o,
    output logic [7:0]         axi_arlen_o,
    output logic [2:0]         axi_arsize_o,
    output logic [1:0]         axi_arburst_o,
    input  logic               axi_rvalid_i,
    output logic               axi_rready_o,
    input  logic [DATA_W-1:0]  axi_rdata_i,
    input  logic [1:0]         axi_rresp_i,
    input  logic               axi_rlast_i
);
endmodule
