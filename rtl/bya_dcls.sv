// ============================================================================
// bya_dcls.sv : staggered dual-core lockstep checker, top level
// ============================================================================

module bya_dcls
  import bya_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Primary core
    input  bya_commit_beat_t pri_commit_i,
    input  bya_fetch_req_t   pri_fetch_req_i,
    input  bya_data_req_t    pri_data_req_i,
    output bya_core_in_t     pri_core_in_o,
    output bya_restore_t     pri_restore_o,

    // Checker core
    input  bya_commit_beat_t chk_commit_i,
    input  bya_fetch_req_t   chk_fetch_req_i,
    input  bya_data_req_t    chk_data_req_i,
    output bya_core_in_t     chk_core_in_o,
    output bya_restore_t     chk_restore_o,

    // Interrupt lines
    input logic [IRQ_W-1:0] irq_i,

    // AXI4 manager, write channels
    output logic              axi_awvalid_o,
    input  logic              axi_awready_i,
    output logic [ADDR_W-1:0] axi_awaddr_o,
    output logic [       2:0] axi_awprot_o,
    output logic [       7:0] axi_awlen_o,
    output logic [       2:0] axi_awsize_o,
    output logic [       1:0] axi_awburst_o,
    output logic              axi_wvalid_o,
    input  logic              axi_wready_i,
    output logic [DATA_W-1:0] axi_wdata_o,
    output logic [STRB_W-1:0] axi_wstrb_o,
    output logic              axi_wlast_o,
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,
    input  logic [       1:0] axi_bresp_i,

    // AXI4 manager, read channels
    output logic              axi_arvalid_o,
    input  logic              axi_arready_i,
    output logic [ADDR_W-1:0] axi_araddr_o,
    output logic [       2:0] axi_arprot_o,
    output logic [       7:0] axi_arlen_o,
    output logic [       2:0] axi_arsize_o,
    output logic [       1:0] axi_arburst_o,
    input  logic              axi_rvalid_i,
    output logic              axi_rready_o,
    input  logic [DATA_W-1:0] axi_rdata_i,
    input  logic [       1:0] axi_rresp_i,
    input  logic              axi_rlast_i,

    // APB4 target
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [    DATA_W-1:0] apb_pwdata_i,
    input  logic [    STRB_W-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [    DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // Feathering request
    output logic safe_state_o
);

  // ==========================================================================
  // Unit interconnect
  // ==========================================================================
  bya_cfg_t                        rcv_all_cfg_q;
  bya_rollback_t                   rcv_all_ctl_q;
  logic                            rcv_sync_apply_req_q;
  bya_ecc_inject_t                 rcv_ckpt_inject_q;

  bya_core_in_t                    stg_pri_bundle_d;
  bya_core_in_t                    mem_stg_bundle_d;
  logic                            sync_stg_halt_d;
  logic                            sync_stg_preload_d;
  logic               [ IRQ_W-1:0] log_stg_irq_d;

  bya_commit_beat_t                sig_all_pri_commit_q;
  bya_commit_beat_t                sig_all_chk_commit_q;
  bya_close_t                      sync_sig_close_d;
  bya_close_t                      sig_all_close_q;
  bya_epoch_event_t                sig_all_confirm_q;
  bya_epoch_event_t                sig_sync_chk_close_q;
  bya_fault_t                      sig_rcv_fault_q;

  bya_epoch_id_t                   sync_mem_epoch_q;
  bya_instr_idx_t                  sync_all_pri_idx_q;
  bya_instr_idx_t                  sync_mem_chk_idx_q;
  bya_fault_t                      sync_rcv_fault_q;
  bya_epoch_info_t                 sync_rcv_oldest_q;
  logic                            sync_rcv_apply_load_d;
  logic                            sync_rcv_idle_q;
  logic               [       1:0] sync_rcv_unconfirmed_q;
  logic                            sync_rcv_stall_q;
  logic                            sync_mem_confirmed_q;
  logic                            sync_mem_apply_hold_q;

  bya_mem_status_t                 mem_sync_status_q;
  bya_fault_t                      mem_rcv_fault_q;
  logic                            mem_rcv_werr_q;
  logic               [ADDR_W-1:0] mem_rcv_werr_addr_q;
  bya_devread_alloc_t              mem_log_alloc_d;
  bya_devread_done_t               mem_log_done_d;
  bya_devread_alloc_t              mem_log_replay_req_d;

  bya_replay_rsp_t                 log_mem_rsp_q;
  logic                            log_mem_full_q;
  logic                            log_mem_replay_q;
  logic                            log_sync_high_water_q;
  logic                            log_sync_irq_halt_d;
  logic                            log_all_replay_active_q;
  logic                            log_rcv_diff_q;

  logic                            ckpt_sync_merge_busy_q;
  logic                            ckpt_rcv_restore_done_q;
  logic                            ckpt_rcv_ecc_corrected_q;
  logic                            ckpt_rcv_ecc_fatal_q;
  logic                            ckpt_rcv_inject_done_q;

  // ==========================================================================
  // Primary input bundle, next value
  // ==========================================================================
  always_comb begin
    stg_pri_bundle_d      = mem_stg_bundle_d;
    stg_pri_bundle_d.halt = sync_stg_halt_d;
    stg_pri_bundle_d.irq  = log_stg_irq_d;
  end

  // ==========================================================================
  // Stagger line
  // ==========================================================================
  bya_stagger u_stagger (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_delay_i        (rcv_all_cfg_q.delay),
      .stg_pri_bundle_d_i (stg_pri_bundle_d),
      .rcv_stg_preload_i  (rcv_all_ctl_q.preload),
      .sync_stg_preload_i (sync_stg_preload_d),
      .rcv_stg_chk_halt_i (rcv_all_ctl_q.halt_both),
      .stg_pri_core_in_q_o(pri_core_in_o),
      .stg_chk_core_in_q_o(chk_core_in_o)
  );

  // ==========================================================================
  // Signature unit
  // ==========================================================================
  bya_signature u_signature (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pri_sig_commit_i      (pri_commit_i),
      .pri_sig_fetch_req_i   (pri_fetch_req_i),
      .pri_sig_data_req_i    (pri_data_req_i),
      .pri_sig_core_in_i     (pri_core_in_o),
      .pri_sig_restore_i     (pri_restore_o),
      .chk_sig_commit_i      (chk_commit_i),
      .chk_sig_fetch_req_i   (chk_fetch_req_i),
      .chk_sig_data_req_i    (chk_data_req_i),
      .chk_sig_core_in_i     (chk_core_in_o),
      .chk_sig_restore_i     (chk_restore_o),
      .sync_sig_close_d_i    (sync_sig_close_d),
      .rcv_sig_ctl_q_i       (rcv_all_ctl_q),
      .sync_sig_fault_q_i    (sync_rcv_fault_q.valid),
      .mem_sig_fault_q_i     (mem_rcv_fault_q.valid),
      .sig_all_pri_commit_q_o(sig_all_pri_commit_q),
      .sig_all_chk_commit_q_o(sig_all_chk_commit_q),
      .sig_all_close_q_o     (sig_all_close_q),
      .sig_all_confirm_q_o   (sig_all_confirm_q),
      .sig_sync_chk_close_q_o(sig_sync_chk_close_q),
      .sig_rcv_fault_q_o     (sig_rcv_fault_q)
  );

  // ==========================================================================
  // Sync controller
  // ==========================================================================
  bya_sync_ctrl u_sync_ctrl (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .cfg_i                   (rcv_all_cfg_q),
      .pri_sync_commit_i       (pri_commit_i),
      .pri_sync_core_in_i      (pri_core_in_o),
      .sig_sync_pri_commit_q_i (sig_all_pri_commit_q),
      .sig_sync_chk_commit_q_i (sig_all_chk_commit_q),
      .sig_sync_confirm_q_i    (sig_all_confirm_q),
      .sig_sync_chk_close_q_i  (sig_sync_chk_close_q),
      .mem_sync_status_q_i     (mem_sync_status_q),
      .log_sync_high_water_q_i (log_sync_high_water_q),
      .log_sync_irq_halt_d_i   (log_sync_irq_halt_d),
      .log_sync_replay_q_i     (log_all_replay_active_q),
      .ckpt_sync_merge_busy_q_i(ckpt_sync_merge_busy_q),
      .rcv_sync_ctl_q_i        (rcv_all_ctl_q),
      .rcv_sync_apply_req_q_i  (rcv_sync_apply_req_q),
      .sync_stg_halt_d_o       (sync_stg_halt_d),
      .sync_stg_preload_d_o    (sync_stg_preload_d),
      .sync_sig_close_d_o      (sync_sig_close_d),
      .sync_mem_epoch_q_o      (sync_mem_epoch_q),
      .sync_all_pri_idx_q_o    (sync_all_pri_idx_q),
      .sync_mem_chk_idx_q_o    (sync_mem_chk_idx_q),
      .sync_rcv_fault_q_o      (sync_rcv_fault_q),
      .sync_rcv_oldest_q_o     (sync_rcv_oldest_q),
      .sync_rcv_apply_load_d_o (sync_rcv_apply_load_d),
      .sync_rcv_idle_q_o       (sync_rcv_idle_q),
      .sync_rcv_unconfirmed_q_o(sync_rcv_unconfirmed_q),
      .sync_rcv_stall_q_o      (sync_rcv_stall_q),
      .sync_mem_confirmed_q_o  (sync_mem_confirmed_q),
      .sync_mem_apply_hold_q_o (sync_mem_apply_hold_q)
  );

  // ==========================================================================
  // Store checkpoint FIFO and memory path
  // ==========================================================================
  bya_store_fifo u_store_fifo (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (rcv_all_cfg_q),
      .pri_mem_commit_i       (pri_commit_i),
      .pri_mem_fetch_req_i    (pri_fetch_req_i),
      .pri_mem_data_req_i     (pri_data_req_i),
      .chk_mem_data_req_i     (chk_data_req_i),
      .pri_mem_core_in_i      (pri_core_in_o),
      .chk_mem_core_in_i      (chk_core_in_o),
      .sync_mem_epoch_q_i     (sync_mem_epoch_q),
      .sync_mem_pri_idx_q_i   (sync_all_pri_idx_q),
      .sync_mem_chk_idx_q_i   (sync_mem_chk_idx_q),
      .sync_mem_confirmed_q_i (sync_mem_confirmed_q),
      .sync_mem_apply_hold_q_i(sync_mem_apply_hold_q),
      .sig_mem_confirm_q_i    (sig_all_confirm_q),
      .rcv_mem_ctl_q_i        (rcv_all_ctl_q),
      .log_mem_full_q_i       (log_mem_full_q),
      .log_mem_replay_q_i     (log_mem_replay_q),
      .log_mem_rsp_q_i        (log_mem_rsp_q),
      .mem_stg_bundle_d_o     (mem_stg_bundle_d),
      .mem_sync_status_q_o    (mem_sync_status_q),
      .mem_rcv_fault_q_o      (mem_rcv_fault_q),
      .mem_rcv_werr_q_o       (mem_rcv_werr_q),
      .mem_rcv_werr_addr_q_o  (mem_rcv_werr_addr_q),
      .mem_log_alloc_d_o      (mem_log_alloc_d),
      .mem_log_done_d_o       (mem_log_done_d),
      .mem_log_replay_req_d_o (mem_log_replay_req_d),
      .axi_awvalid_o          (axi_awvalid_o),
      .axi_awready_i          (axi_awready_i),
      .axi_awaddr_o           (axi_awaddr_o),
      .axi_awprot_o           (axi_awprot_o),
      .axi_awlen_o            (axi_awlen_o),
      .axi_awsize_o           (axi_awsize_o),
      .axi_awburst_o          (axi_awburst_o),
      .axi_wvalid_o           (axi_wvalid_o),
      .axi_wready_i           (axi_wready_i),
      .axi_wdata_o            (axi_wdata_o),
      .axi_wstrb_o            (axi_wstrb_o),
      .axi_wlast_o            (axi_wlast_o),
      .axi_bvalid_i           (axi_bvalid_i),
      .axi_bready_o           (axi_bready_o),
      .axi_bresp_i            (axi_bresp_i),
      .axi_arvalid_o          (axi_arvalid_o),
      .axi_arready_i          (axi_arready_i),
      .axi_araddr_o           (axi_araddr_o),
      .axi_arprot_o           (axi_arprot_o),
      .axi_arlen_o            (axi_arlen_o),
      .axi_arsize_o           (axi_arsize_o),
      .axi_arburst_o          (axi_arburst_o),
      .axi_rvalid_i           (axi_rvalid_i),
      .axi_rready_o           (axi_rready_o),
      .axi_rdata_i            (axi_rdata_i),
      .axi_rresp_i            (axi_rresp_i),
      .axi_rlast_i            (axi_rlast_i)
  );

  // ==========================================================================
  // State checkpoint
  // ==========================================================================
  bya_state_ckpt u_state_ckpt (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .sig_ckpt_commit_q_i       (sig_all_pri_commit_q),
      .sig_ckpt_close_q_i        (sig_all_close_q),
      .sig_ckpt_confirm_q_i      (sig_all_confirm_q),
      .rcv_ckpt_ctl_q_i          (rcv_all_ctl_q),
      .rcv_ckpt_inject_q_i       (rcv_ckpt_inject_q),
      .ckpt_sync_merge_busy_q_o  (ckpt_sync_merge_busy_q),
      .ckpt_pri_restore_q_o      (pri_restore_o),
      .ckpt_chk_restore_q_o      (chk_restore_o),
      .ckpt_rcv_restore_done_q_o (ckpt_rcv_restore_done_q),
      .ckpt_rcv_ecc_corrected_q_o(ckpt_rcv_ecc_corrected_q),
      .ckpt_rcv_ecc_fatal_q_o    (ckpt_rcv_ecc_fatal_q),
      .ckpt_rcv_inject_done_q_o  (ckpt_rcv_inject_done_q)
  );

  // ==========================================================================
  // Replay log
  // ==========================================================================
  bya_replay_log u_replay_log (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .irq_i                    (irq_i),
      .cfg_i                    (rcv_all_cfg_q),
      .pri_log_commit_i         (pri_commit_i),
      .sig_log_commit_q_i       (sig_all_pri_commit_q),
      .sig_log_close_q_i        (sig_all_close_q),
      .sig_log_confirm_q_i      (sig_all_confirm_q),
      .sync_log_pri_idx_q_i     (sync_all_pri_idx_q),
      .mem_log_alloc_d_i        (mem_log_alloc_d),
      .mem_log_done_d_i         (mem_log_done_d),
      .mem_log_replay_req_d_i   (mem_log_replay_req_d),
      .rcv_log_ctl_q_i          (rcv_all_ctl_q),
      .log_stg_irq_d_o          (log_stg_irq_d),
      .log_sync_irq_halt_d_o    (log_sync_irq_halt_d),
      .log_sync_high_water_q_o  (log_sync_high_water_q),
      .log_mem_full_q_o         (log_mem_full_q),
      .log_mem_replay_q_o       (log_mem_replay_q),
      .log_mem_rsp_q_o          (log_mem_rsp_q),
      .log_all_replay_active_q_o(log_all_replay_active_q),
      .log_rcv_diff_q_o         (log_rcv_diff_q)
  );

  // ==========================================================================
  // Recovery manager and registers
  // ==========================================================================
  bya_recovery u_recovery (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .apb_psel_i                (apb_psel_i),
      .apb_penable_i             (apb_penable_i),
      .apb_pwrite_i              (apb_pwrite_i),
      .apb_paddr_i               (apb_paddr_i),
      .apb_pwdata_i              (apb_pwdata_i),
      .apb_pstrb_i               (apb_pstrb_i),
      .apb_pprot_i               (apb_pprot_i),
      .apb_prdata_o              (apb_prdata_o),
      .apb_pready_o              (apb_pready_o),
      .apb_pslverr_o             (apb_pslverr_o),
      .pri_rcv_halt_q_i          (pri_core_in_o.halt),
      .sig_rcv_fault_q_i         (sig_rcv_fault_q),
      .sync_rcv_fault_q_i        (sync_rcv_fault_q),
      .mem_rcv_fault_q_i         (mem_rcv_fault_q),
      .log_rcv_diff_q_i          (log_rcv_diff_q),
      .sig_rcv_confirm_q_i       (sig_all_confirm_q),
      .sync_rcv_oldest_q_i       (sync_rcv_oldest_q),
      .sync_rcv_apply_load_d_i   (sync_rcv_apply_load_d),
      .sync_rcv_idle_q_i         (sync_rcv_idle_q),
      .sync_rcv_unconfirmed_q_i  (sync_rcv_unconfirmed_q),
      .sync_rcv_stall_q_i        (sync_rcv_stall_q),
      .mem_rcv_werr_q_i          (mem_rcv_werr_q),
      .mem_rcv_werr_addr_q_i     (mem_rcv_werr_addr_q),
      .log_rcv_replay_q_i        (log_all_replay_active_q),
      .ckpt_rcv_restore_done_q_i (ckpt_rcv_restore_done_q),
      .ckpt_rcv_ecc_corrected_q_i(ckpt_rcv_ecc_corrected_q),
      .ckpt_rcv_ecc_fatal_q_i    (ckpt_rcv_ecc_fatal_q),
      .ckpt_rcv_inject_done_q_i  (ckpt_rcv_inject_done_q),
      .rcv_all_cfg_q_o           (rcv_all_cfg_q),
      .rcv_all_ctl_q_o           (rcv_all_ctl_q),
      .rcv_sync_apply_req_q_o    (rcv_sync_apply_req_q),
      .rcv_ckpt_inject_q_o       (rcv_ckpt_inject_q),
      .rcv_safe_state_q_o        (safe_state_o)
  );

endmodule
