// ============================================================================
// bya_store_fifo_prop_bind.sv : store FIFO property checker in the unit
// ============================================================================

// Kept apart from the checker, because the proof harness instantiates the
// checker itself and must not read this binding.
bind bya_store_fifo bya_store_fifo_prop_chk #(
    .DEPTH(DEPTH)
) u_store_fifo_prop_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .pri_mem_commit_i   (pri_mem_commit_i),
    .pri_mem_data_req_i (pri_mem_data_req_i),
    .pri_mem_core_in_i  (pri_mem_core_in_i),
    .sync_mem_epoch_q_i (sync_mem_epoch_q_i),
    .sig_mem_confirm_q_i(sig_mem_confirm_q_i),
    .rcv_mem_ctl_q_i    (rcv_mem_ctl_q_i),
    .mem_stg_bundle_d_o (mem_stg_bundle_d_o),
    .axi_awvalid_o      (axi_awvalid_o),
    .axi_awready_i      (axi_awready_i),
    .axi_awaddr_o       (axi_awaddr_o),
    .axi_awprot_o       (axi_awprot_o),
    .axi_awlen_o        (axi_awlen_o),
    .axi_awburst_o      (axi_awburst_o),
    .axi_wvalid_o       (axi_wvalid_o),
    .axi_wready_i       (axi_wready_i),
    .axi_wdata_o        (axi_wdata_o),
    .axi_wstrb_o        (axi_wstrb_o),
    .axi_wlast_o        (axi_wlast_o),
    .axi_bvalid_i       (axi_bvalid_i),
    .axi_bready_o       (axi_bready_o),
    .head_q             (u_entries.head_q),
    .drain_q            (u_entries.drain_q),
    .confirm_q          (u_entries.confirm_q),
    .tail_q             (u_entries.tail_q),
    .epoch_count_q      (u_entries.epoch_count_q),
    .entry_state        ((2 * DEPTH)'(u_entries.state_q)),
    .entry_word         (u_entries.word_q),
    .entry_data         (u_entries.data_q),
    .entry_strb         (u_entries.strb_q),
    .entry_epoch        (u_entries.epoch_q),
    .superseded_q       (u_entries.superseded_q),
    .final_q            (u_entries.final_q),
    .superseder_q       (u_entries.superseder_q),
    .reserved_q         (reserved_q),
    .write_count_q      (u_drain.outstanding_q)
);
