// ============================================================================
// bya_state_ckpt.sv : commit deltas, SECDED golden image and restore
// ============================================================================

module bya_state_ckpt
  import bya_pkg::*;
  import bya_secded_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // Shared structs, of which only some fields are used here
    // verilator lint_off UNUSEDSIGNAL
    input  bya_commit_beat_t sig_ckpt_commit_q_i,
    input  bya_close_t       sig_ckpt_close_q_i,
    input  bya_epoch_event_t sig_ckpt_confirm_q_i,
    input  bya_rollback_t    rcv_ckpt_ctl_q_i,
    // verilator lint_on UNUSEDSIGNAL
    input  bya_ecc_inject_t  rcv_ckpt_inject_q_i,
    output logic             ckpt_sync_merge_busy_q_o,
    output bya_restore_t     ckpt_pri_restore_q_o,
    output bya_restore_t     ckpt_chk_restore_q_o,
    output logic             ckpt_rcv_restore_done_q_o,
    output logic             ckpt_rcv_ecc_corrected_q_o,
    output logic             ckpt_rcv_ecc_fatal_q_o,
    output logic             ckpt_rcv_inject_done_q_o
);

  // ==========================================================================
  // Local types
  // ==========================================================================
  localparam int unsigned SLOTS = MAX_UNCONFIRMED;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] slot_count_t;
  typedef logic [IMAGE_WORDS-1:0] word_mask_t;
  typedef logic [IMAGE_WORDS-1:0][CODE_W-1:0] image_t;

  localparam slot_count_t SLOTS_FULL = slot_count_t'(SLOTS);

  function automatic slot_t slot_next(slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + slot_t'(1);
  endfunction

  // Zero encodes to zero, so only the PC and misa carry check bits at reset
  function automatic image_t image_reset();
    image_t image;
    image           = '0;
    image[IMG_PC]   = secded_encode(RESET_PC);
    image[IMG_MISA] = secded_encode(MISA_RESET);
    return image;
  endfunction

  localparam image_t IMAGE_RESET = image_reset();

  // ==========================================================================
  // Slot bookkeeping
  // ==========================================================================
  slot_t                                   slot_open_q;
  slot_t                                   slot_open_d;
  slot_t                                   slot_oldest_q;
  slot_t                                   slot_oldest_d;
  slot_count_t                             slot_closed_q;
  slot_count_t                             slot_closed_d;
  // Epoch of each closed slot, read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)
  logic        [SLOTS-1:0][EPOCH_ID_W-1:0] slot_epoch_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                                    flush;
  logic                                    slot_available;
  logic                                    close_accept;
  logic                                    confirm_accept;

  assign flush          = rcv_ckpt_ctl_q_i.flush;
  assign slot_available = (slot_closed_q != SLOTS_FULL) && !flush;
  assign close_accept   = sig_ckpt_close_q_i.valid && slot_available;
  assign confirm_accept = sig_ckpt_confirm_q_i.valid && (slot_closed_q != '0);

  always_comb begin
    slot_oldest_d = confirm_accept ? slot_next(slot_oldest_q) : slot_oldest_q;
    slot_open_d   = close_accept ? slot_next(slot_open_q) : slot_open_q;
    slot_closed_d = slot_closed_q + slot_count_t'(close_accept) - slot_count_t'(confirm_accept);

    // Flush keeps only a slot confirmed in the same cycle
    if (flush) begin
      slot_open_d   = slot_oldest_d;
      slot_closed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_open_q   <= '0;
      slot_oldest_q <= '0;
      slot_closed_q <= '0;
    end else begin
      slot_open_q   <= slot_open_d;
      slot_oldest_q <= slot_oldest_d;
      slot_closed_q <= slot_closed_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_epoch_q <= '0;
    end else if (close_accept) begin
      slot_epoch_q[slot_open_q] <= sig_ckpt_close_q_i.epoch;
    end
  end

  // ==========================================================================
  // Delta FIFO
  // ==========================================================================
  logic       [SLOTS-1:0][IMAGE_WORDS-1:0]             delta_dirty_q;
  logic       [SLOTS-1:0][IMAGE_WORDS-1:0]             delta_dirty_d;
  logic       [SLOTS-1:0][IMAGE_WORDS-1:0][CODE_W-1:0] delta_code_q;

  bya_code_t                                           rd_code;
  bya_code_t                                           pc_code;
  word_mask_t                                          word_set;

  logic                                                merge_valid_q;
  slot_t                                               merge_slot_q;

  assign rd_code = secded_encode(sig_ckpt_commit_q_i.rd_value);
  assign pc_code = secded_encode(sig_ckpt_commit_q_i.next_pc);

  // Word 0 is fed only from next_pc, so an rd_index of 0 never reaches it
  always_comb begin
    word_set = '0;
    if (sig_ckpt_commit_q_i.valid && slot_available) begin
      word_set[IMG_PC] = sig_ckpt_commit_q_i.last;
      for (int unsigned i = 1; i < IMAGE_WORDS; i++) begin
        word_set[i] = sig_ckpt_commit_q_i.rd_valid &&
            (sig_ckpt_commit_q_i.rd_index == IMAGE_IDX_W'(i));
      end
    end
  end

  // A new write wins over the clear of a slot that is merged in the same cycle
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      delta_dirty_d[s] = delta_dirty_q[s];
      if (merge_valid_q && (merge_slot_q == slot_t'(s))) begin
        delta_dirty_d[s] = '0;
      end
      if (flush && !(confirm_accept && (slot_oldest_q == slot_t'(s)))) begin
        delta_dirty_d[s] = '0;
      end
      if (slot_open_q == slot_t'(s)) begin
        delta_dirty_d[s] |= word_set;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_dirty_q <= '0;
    end else begin
      delta_dirty_q <= delta_dirty_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned i = 0; i < IMAGE_WORDS; i++) begin
        if (word_set[i] && (slot_open_q == slot_t'(s))) begin
          delta_code_q[s][i] <= (i == 0) ? pc_code : rd_code;
        end
      end
    end
  end

  // ==========================================================================
  // Merge into the golden image
  // ==========================================================================
  // The confirm is registered first and the whole slot is copied in the next
  // cycle, so the slot select fans out from a local flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
      merge_slot_q  <= '0;
    end else begin
      merge_valid_q <= confirm_accept;
      if (confirm_accept) begin
        merge_slot_q <= slot_oldest_q;
      end
    end
  end

  assign ckpt_sync_merge_busy_q_o = merge_valid_q;

  // ==========================================================================
  // Golden image
  // ==========================================================================
  image_t                       image_code_q;
  image_t                       image_code_d;
  word_mask_t                   image_write;
  image_t                       merge_code;
  word_mask_t                   merge_dirty;

  logic                         writeback_valid_d;
  logic       [IMAGE_IDX_W-1:0] writeback_index_d;
  bya_code_t                    writeback_code_d;

  // Select by compare so that the unused slot code 3 reads nothing
  always_comb begin
    merge_dirty = '0;
    merge_code  = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (merge_valid_q && (merge_slot_q == slot_t'(s))) begin
        merge_dirty = delta_dirty_q[s];
        merge_code  = delta_code_q[s];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IMAGE_WORDS; i++) begin
      image_write[i]  = 1'b0;
      image_code_d[i] = merge_code[i];
      if (merge_dirty[i]) begin
        image_write[i] = 1'b1;
      end else if (writeback_valid_d && (writeback_index_d == IMAGE_IDX_W'(i))) begin
        image_write[i]  = 1'b1;
        image_code_d[i] = writeback_code_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_code_q <= IMAGE_RESET;
    end else begin
      for (int unsigned i = 0; i < IMAGE_WORDS; i++) begin
        if (image_write[i]) begin
          image_code_q[i] <= image_code_d[i];
        end
      end
    end
  end

  // ==========================================================================
  // Restore sequencer
  // ==========================================================================
  bya_restore_t restore_q;

  // Sequencer state for the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)
  logic         restore_busy;
  (* maybe_unused *)
  logic         restore_read;
  // verilator lint_on UNUSEDSIGNAL

  bya_state_ckpt_restore u_restore (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .image_code_i       (image_code_q),
      .restore_start_i    (rcv_ckpt_ctl_q_i.restore_start),
      .merge_pending_i    (merge_valid_q || confirm_accept),
      .inject_i           (rcv_ckpt_inject_q_i),
      .restore_q_o        (restore_q),
      .restore_done_q_o   (ckpt_rcv_restore_done_q_o),
      .ecc_corrected_q_o  (ckpt_rcv_ecc_corrected_q_o),
      .ecc_fatal_q_o      (ckpt_rcv_ecc_fatal_q_o),
      .inject_done_q_o    (ckpt_rcv_inject_done_q_o),
      .writeback_valid_d_o(writeback_valid_d),
      .writeback_index_d_o(writeback_index_d),
      .writeback_code_d_o (writeback_code_d),
      .read_o             (restore_read),
      .busy_o             (restore_busy)
  );

  assign ckpt_pri_restore_q_o = restore_q;
  assign ckpt_chk_restore_q_o = restore_q;

endmodule
