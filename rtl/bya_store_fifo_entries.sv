// ============================================================================
// bya_store_fifo_entries.sv : store entries, pointers and byte ages
// ============================================================================

module bya_store_fifo_entries
  import bya_pkg::*;
#(
    parameter  int unsigned DEPTH  = STORE_FIFO_DEPTH,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned WORD_W = ADDR_W - 2
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      push_i,
    input  logic             [WORD_W-1:0]             push_word_i,
    input  logic             [DATA_W-1:0]             push_data_i,
    input  logic             [STRB_W-1:0]             push_strb_i,
    input  bya_epoch_id_t                             push_epoch_i,
    input  logic                                      push_device_i,
    input  bya_epoch_event_t                          confirm_i,
    input  logic                                      flush_i,
    input  logic                                      issue_i,
    input  logic                                      free_i,
    output logic             [   PTR_W:0]             count_o,
    output logic                                      full_o,
    output logic                                      issue_valid_o,
    output logic             [WORD_W-1:0]             issue_word_o,
    output logic             [DATA_W-1:0]             issue_data_o,
    output logic             [STRB_W-1:0]             issue_strb_o,
    output logic             [WORD_W-1:0]             head_word_o,
    output logic                                      device_pending_q_o,
    output logic                                      device_unconfirmed_q_o,
    output logic             [ DEPTH-1:0][WORD_W-1:0] entry_word_o,
    output logic             [ DEPTH-1:0][DATA_W-1:0] entry_data_o,
    output logic             [ DEPTH-1:0][STRB_W-1:0] entry_live_o
);

  localparam int unsigned EPOCHS = 2 ** EPOCH_ID_W;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_UNCONFIRMED,
    ENTRY_CONFIRMED,
    ENTRY_ISSUED
  } entry_state_e;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // Every pointer carries one wrap bit above the index.
  logic [PTR_W:0] head_q, drain_q, confirm_q, tail_q;
  logic [PTR_W:0] head_d, drain_d, confirm_d, tail_d;
  logic [EPOCHS-1:0][PTR_W:0] epoch_count_q, epoch_count_d;

  logic push;
  logic confirm;

  assign push    = push_i && !flush_i;
  assign confirm = confirm_i.valid;

  always_comb begin
    head_d        = head_q;
    drain_d       = drain_q;
    confirm_d     = confirm_q;
    tail_d        = tail_q;
    epoch_count_d = epoch_count_q;

    if (free_i) head_d = head_q + 1'b1;
    if (issue_i) drain_d = drain_q + 1'b1;

    if (confirm) begin
      confirm_d                      = confirm_q + epoch_count_q[confirm_i.epoch];
      epoch_count_d[confirm_i.epoch] = '0;
    end

    if (flush_i) begin
      tail_d        = confirm_d;
      epoch_count_d = '0;
    end else if (push) begin
      tail_d                      = tail_q + 1'b1;
      epoch_count_d[push_epoch_i] = epoch_count_d[push_epoch_i] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      drain_q       <= '0;
      confirm_q     <= '0;
      tail_q        <= '0;
      epoch_count_q <= '0;
    end else begin
      head_q        <= head_d;
      drain_q       <= drain_d;
      confirm_q     <= confirm_d;
      tail_q        <= tail_d;
      epoch_count_q <= epoch_count_d;
    end
  end

  // Full by pointer equality keeps the subtraction off the push path
  assign count_o = tail_q - head_q;
  assign full_o = (tail_q[PTR_W] != head_q[PTR_W]) && (tail_q[PTR_W-1:0] == head_q[PTR_W-1:0]);
  assign issue_valid_o = drain_q != confirm_q;

  // ==========================================================================
  // Entry array
  // ==========================================================================
  // A byte is superseded by the oldest younger store that wrote it. The bit
  // stays tentative, tagged with that store's epoch, until the epoch is
  // confirmed, because a flush must make the byte live again.
  entry_state_e  [DEPTH-1:0]             state_q;
  logic          [DEPTH-1:0][WORD_W-1:0] word_q;
  logic          [DEPTH-1:0][DATA_W-1:0] data_q;
  logic          [DEPTH-1:0][STRB_W-1:0] strb_q;
  bya_epoch_id_t [DEPTH-1:0]             epoch_q;
  logic          [DEPTH-1:0]             device_q;
  logic          [DEPTH-1:0][STRB_W-1:0] superseded_q;
  logic          [DEPTH-1:0][STRB_W-1:0] final_q;
  bya_epoch_id_t [DEPTH-1:0][STRB_W-1:0] superseder_q;

  logic          [DEPTH-1:0]             entry_valid;
  logic          [DEPTH-1:0]             entry_unconfirmed;
  logic [PTR_W-1:0] tail_index, drain_index, head_index;

  assign tail_index  = tail_q[PTR_W-1:0];
  assign drain_index = drain_q[PTR_W-1:0];
  assign head_index  = head_q[PTR_W-1:0];

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    localparam logic [PTR_W-1:0] INDEX = PTR_W'(i);

    logic                       is_tail;
    logic                       same_word;
    logic                       confirm_hit;
    entry_state_e               state_d;
    logic          [STRB_W-1:0] superseded_d;
    logic          [STRB_W-1:0] final_d;
    bya_epoch_id_t [STRB_W-1:0] superseder_d;

    assign is_tail = push && (tail_index == INDEX);
    assign same_word = entry_valid[i] && (word_q[i] == push_word_i);
    assign confirm_hit = confirm && (state_q[i] == ENTRY_UNCONFIRMED) &&
                         (epoch_q[i] == confirm_i.epoch);

    // State
    always_comb begin
      state_d = state_q[i];
      if (confirm_hit) state_d = ENTRY_CONFIRMED;
      else if (flush_i && state_q[i] == ENTRY_UNCONFIRMED) state_d = ENTRY_FREE;
      if (issue_i && drain_index == INDEX) state_d = ENTRY_ISSUED;
      if (free_i && head_index == INDEX) state_d = ENTRY_FREE;
      if (is_tail) state_d = ENTRY_UNCONFIRMED;
    end

    // Byte ages
    always_comb begin
      superseded_d = superseded_q[i];
      final_d      = final_q[i];
      superseder_d = superseder_q[i];
      for (int unsigned b = 0; b < STRB_W; b++) begin
        if (confirm && superseded_q[i][b] && !final_q[i][b] &&
            superseder_q[i][b] == confirm_i.epoch) begin
          final_d[b] = 1'b1;
        end
        if (flush_i && superseded_q[i][b] && !final_d[b]) superseded_d[b] = 1'b0;
        if (push && same_word && push_strb_i[b] && !superseded_q[i][b]) begin
          superseded_d[b] = 1'b1;
          final_d[b]      = 1'b0;
          superseder_d[b] = push_epoch_i;
        end
      end
      if (is_tail) begin
        superseded_d = '0;
        final_d      = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[i]      <= ENTRY_FREE;
        superseded_q[i] <= '0;
        final_q[i]      <= '0;
        superseder_q[i] <= '0;
      end else begin
        state_q[i]      <= state_d;
        superseded_q[i] <= superseded_d;
        final_q[i]      <= final_d;
        superseder_q[i] <= superseder_d;
      end
    end

    // Payload, data only
    always_ff @(posedge clk_i) begin
      if (is_tail) begin
        word_q[i]   <= push_word_i;
        data_q[i]   <= push_data_i;
        strb_q[i]   <= push_strb_i;
        epoch_q[i]  <= push_epoch_i;
        device_q[i] <= push_device_i;
      end
    end

    assign entry_valid[i]       = state_q[i] != ENTRY_FREE;
    assign entry_unconfirmed[i] = state_q[i] == ENTRY_UNCONFIRMED;
    assign entry_live_o[i]      = entry_valid[i] ? (strb_q[i] & ~superseded_q[i]) : '0;
  end

  assign entry_word_o = word_q;
  assign entry_data_o = data_q;

  // ==========================================================================
  // Drain and head reads
  // ==========================================================================
  assign issue_word_o = word_q[drain_index];
  assign issue_data_o = data_q[drain_index];
  assign issue_strb_o = strb_q[drain_index];
  assign head_word_o  = word_q[head_index];

  // ==========================================================================
  // Device-class stores in the FIFO
  // ==========================================================================
  // Registered reduce: a device load arrives at least two cycles after the
  // youngest store push, so the one-cycle lag never hides a store.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_pending_q_o     <= 1'b0;
      device_unconfirmed_q_o <= 1'b0;
    end else begin
      device_pending_q_o     <= |(device_q & entry_valid);
      device_unconfirmed_q_o <= |(device_q & entry_unconfirmed);
    end
  end

endmodule
