// ============================================================================
// bya_voter_prop_bind.sv : voter property checker in the unit
// ============================================================================

// Kept apart from the checker, because the proof harness instantiates the
// checker itself and must not read this binding.
bind bya_voter bya_voter_prop_chk #(
    .GROUPS(GROUPS)
) u_voter_prop_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .frame_sync_i     (frame_sync_i),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_prdata_o     (apb_prdata_o),
    .result_o         (result_o),
    .frame_done_o     (frame_done_o),
    .fail_o           (fail_o),
    .seq_vote_clear_q (seq_vote_clear_q),
    .seq_vote_slot_q  (seq_vote_slot_q),
    .vote_reg_commit_q(vote_reg_commit_q),
    .vote_reg_state_q (vote_reg_state_q),
    .pending_clear_q  (u_regs.clear_q),
    .overrun_count_q  (u_regs.overrun_count_q),
    .irq_status_q     (u_regs.irq_status_q)
);
