// ============================================================================
// bya_state_ckpt_restore.sv : golden image restore sequencer
// ============================================================================

module bya_state_ckpt_restore
  import bya_pkg::*;
  import bya_secded_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic            [IMAGE_WORDS-1:0][CODE_W-1:0] image_code_i,
    input  logic                                          restore_start_i,
    input  logic                                          merge_pending_i,
    input  bya_ecc_inject_t                               inject_i,
    output bya_restore_t                                  restore_q_o,
    output logic                                          restore_done_q_o,
    output logic                                          ecc_corrected_q_o,
    output logic                                          ecc_fatal_q_o,
    output logic                                          inject_done_q_o,
    output logic                                          writeback_valid_d_o,
    output logic            [IMAGE_IDX_W-1:0]             writeback_index_d_o,
    output bya_code_t                                     writeback_code_d_o,
    output logic                                          read_o,
    output logic                                          busy_o
);

  localparam logic [IMAGE_IDX_W-1:0] LAST_WORD = IMAGE_IDX_W'(IMAGE_WORDS - 1);

  typedef enum logic [1:0] {
    RESTORE_IDLE,
    RESTORE_WAIT,
    RESTORE_READ
  } restore_state_e;

  // ==========================================================================
  // Read sequencer
  // ==========================================================================
  restore_state_e                   state_q;
  restore_state_e                   state_d;
  logic           [IMAGE_IDX_W-1:0] read_index_q;
  logic                             start_accept;
  logic                             read_go;
  logic                             read_last;

  assign start_accept = restore_start_i && !busy_o;
  assign read_last    = (read_index_q == LAST_WORD);

  // The image is read only once no merge is pending, so the stream never
  // mixes words from before and after a confirm.
  always_comb begin
    state_d = state_q;
    read_go = 1'b0;
    case (state_q)
      RESTORE_IDLE: begin
        if (start_accept) begin
          read_go = !merge_pending_i;
          state_d = merge_pending_i ? RESTORE_WAIT : RESTORE_READ;
        end
      end
      RESTORE_WAIT: begin
        if (!merge_pending_i) begin
          read_go = 1'b1;
          state_d = RESTORE_READ;
        end
      end
      RESTORE_READ: begin
        read_go = 1'b1;
        if (read_last) begin
          state_d = RESTORE_IDLE;
        end
      end
      default: state_d = RESTORE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RESTORE_IDLE;
      read_index_q <= '0;
    end else begin
      state_q <= state_d;
      if (read_go) begin
        read_index_q <= read_last ? '0 : read_index_q + 1'b1;
      end
    end
  end

  assign read_o = read_go;

  // ==========================================================================
  // Read stage with error injection
  // ==========================================================================
  logic                        inject_hit;
  bya_code_t                   inject_mask;
  bya_code_t                   read_code;

  logic                        read_valid_s1_q;
  logic      [IMAGE_IDX_W-1:0] read_index_s1_q;
  bya_code_t                   read_code_s1_q;

  assign inject_hit = read_go && inject_i.armed && (inject_i.index == read_index_q);

  always_comb begin
    inject_mask = '0;
    if (inject_hit) begin
      inject_mask = bya_code_t'(1) << inject_i.bit_a;
      if (inject_i.double_bit) begin
        inject_mask ^= bya_code_t'(1) << inject_i.bit_b;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_s1_q <= 1'b0;
      inject_done_q_o <= 1'b0;
    end else begin
      read_valid_s1_q <= read_go;
      inject_done_q_o <= inject_hit;
    end
  end

  // Select by compare so that indices 84 to 127 read nothing
  always_comb begin
    read_code = '0;
    for (int unsigned i = 0; i < IMAGE_WORDS; i++) begin
      if (read_index_q == IMAGE_IDX_W'(i)) begin
        read_code = image_code_i[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      read_index_s1_q <= read_index_q;
      read_code_s1_q  <= read_code ^ inject_mask;
    end
  end

  // ==========================================================================
  // Decode stage and restore ports
  // ==========================================================================
  bya_secded_dec_t decoded;
  bya_restore_t    restore_d;

  assign decoded = secded_decode(read_code_s1_q);

  always_comb begin
    restore_d = '0;
    if (read_valid_s1_q) begin
      restore_d.active = 1'b1;
      restore_d.write  = 1'b1;
      restore_d.index  = read_index_s1_q;
      restore_d.value  = decoded.data;
    end
  end

  // An uncorrectable word still goes out with its raw data bits and the
  // stream runs to the end. The fatal pulse makes the recovery manager
  // escalate, and the image word is left as it was.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q_o       <= '0;
      restore_done_q_o  <= 1'b0;
      ecc_corrected_q_o <= 1'b0;
      ecc_fatal_q_o     <= 1'b0;
    end else begin
      restore_q_o       <= restore_d;
      restore_done_q_o  <= restore_q_o.active && !read_valid_s1_q;
      ecc_corrected_q_o <= read_valid_s1_q && decoded.corrected;
      ecc_fatal_q_o     <= read_valid_s1_q && decoded.fatal;
    end
  end

  // Write the corrected code back into the image
  assign writeback_valid_d_o = read_valid_s1_q && decoded.corrected;
  assign writeback_index_d_o = read_index_s1_q;
  assign writeback_code_d_o  = decoded.code;

  assign busy_o              = (state_q != RESTORE_IDLE) || read_valid_s1_q || restore_q_o.active;

endmodule
