// ============================================================================
// bya_replay_log_record.sv : replay log entry recording and RAM writes
// ============================================================================

module bya_replay_log_record
  import bya_pkg::*;
  import bya_replay_log_pkg::*;
#(
    parameter int unsigned PTR_W = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  bya_commit_beat_t               beat_i,
    input  bya_instr_idx_t                 beat_idx_i,
    input  logic                           flush_i,
    input  logic                           live_i,
    input  logic                           room_i,
    input  logic               [IRQ_W-1:0] irq_seen_i,
    input  logic               [  PTR_W:0] tail_i,
    input  logic               [  PTR_W:0] alloc_ptr_i,
    input  logic                           discard_i,
    input  bya_devread_alloc_t             alloc_i,
    input  bya_devread_done_t              done_i,
    output logic                           rec_o,
    output logic                           pend_valid_q_o,
    output logic                           pend_done_q_o,
    output logic               [  PTR_W:0] pend_ptr_q_o,
    output bya_log_entry_t                 pend_entry_q_o,
    output logic                           pend_fill_o,
    output logic                           wr_o,
    output logic               [PTR_W-1:0] wr_addr_o,
    output bya_log_entry_t                 wr_entry_o
);

  // ==========================================================================
  // Machine interrupt codes of mcause
  // ==========================================================================
  localparam logic [XLEN-2:0] CODE_SOFTWARE = (XLEN - 1)'(3);
  localparam logic [XLEN-2:0] CODE_TIMER = (XLEN - 1)'(7);
  localparam logic [XLEN-2:0] CODE_EXTERNAL = (XLEN - 1)'(11);

  typedef logic [PTR_W:0] ptr_t;

  logic beat_last;
  logic beat_irq_trap;

  assign beat_last     = beat_i.valid & beat_i.last;
  assign beat_irq_trap = beat_last & beat_i.trap & beat_i.interrupt;

  // ==========================================================================
  // Interrupt and wake-up entries
  // ==========================================================================
  // The taken line is decoded from mcause rather than sampled from the pins, because a
  // level interrupt may already have dropped by the time the trap commits.
  logic           [ XLEN-1:0] mcause_q;
  logic           [IRQ_W-1:0] pri_irq_q;
  logic           [ XLEN-1:0] cause_now;
  logic           [IRQ_W-1:0] rec_lines;
  logic                       wfi_idle_q;
  logic                       wfi_logged_q;
  bya_instr_idx_t             wfi_idx_q;
  logic                       rec_wfi_req;
  logic                       rec_req;
  bya_log_entry_t             rec_entry;

  assign cause_now = (beat_i.valid && beat_i.rd_valid && beat_i.rd_index == IMG_MCAUSE) ?
      beat_i.rd_value : mcause_q;

  always_comb begin
    case (cause_now[XLEN-2:0])
      CODE_SOFTWARE: rec_lines = 3'b001;
      CODE_TIMER:    rec_lines = 3'b010;
      CODE_EXTERNAL: rec_lines = 3'b100;
      default:       rec_lines = pri_irq_q;
    endcase
  end

  // A WFI is logged with the first lines the idle primary sees, ahead of any device read
  // of the instruction after it. A trap entry that ends the WFI is logged instead. A WFI
  // or trap that ends replay at a difference belongs to the live run and is logged too.
  assign rec_wfi_req = wfi_idle_q & ~wfi_logged_q & ~beat_irq_trap & (pri_irq_q != '0);
  assign rec_req = (beat_irq_trap | rec_wfi_req) & live_i;
  assign rec_o = rec_req & room_i;

  always_comb begin
    rec_entry = '{
        kind: KIND_IRQ,
        lines: rec_lines,
        err: 1'b0,
        size: '0,
        idx: beat_idx_i,
        addr: '0,
        data: '0
    };
    if (rec_wfi_req) begin
      rec_entry.kind  = KIND_WFI;
      rec_entry.lines = pri_irq_q;
      rec_entry.idx   = wfi_idx_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcause_q     <= '0;
      pri_irq_q    <= '0;
      wfi_idle_q   <= 1'b0;
      wfi_logged_q <= 1'b0;
      wfi_idx_q    <= '0;
    end else begin
      if (beat_i.valid && beat_i.rd_valid && beat_i.rd_index == IMG_MCAUSE) begin
        mcause_q <= beat_i.rd_value;
      end
      pri_irq_q <= irq_seen_i;

      if (flush_i) begin
        wfi_idle_q <= 1'b0;
      end else if (beat_last) begin
        wfi_idle_q   <= beat_i.wfi & live_i;
        wfi_logged_q <= 1'b0;
        wfi_idx_q    <= beat_idx_i;
      end else if (rec_o) begin
        wfi_logged_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pending device read
  // ==========================================================================
  // Reads discarded at a replay difference may still be on the bus. Their data
  // arrives first, in issue order, and is dropped.
  logic                              pend_valid_q;
  logic                              pend_done_q;
  ptr_t                              pend_ptr_q;
  bya_log_entry_t                    pend_entry_q;
  logic           [LOG_ORPHAN_W-1:0] orphan_q;
  logic                              orphan_done;
  logic                              orphan_new;
  logic                              wr_pend;

  assign orphan_done = done_i.valid & (orphan_q != '0);
  assign pend_fill_o = done_i.valid & (orphan_q == '0);
  assign orphan_new  = discard_i & pend_valid_q & ~pend_done_q & ~pend_fill_o;
  assign wr_pend     = pend_valid_q & pend_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_done_q  <= 1'b0;
      orphan_q     <= '0;
    end else begin
      if (wr_pend || discard_i) begin
        pend_valid_q <= 1'b0;
      end
      if (alloc_i.valid) begin
        pend_valid_q <= 1'b1;
        pend_done_q  <= 1'b0;
      end else if (pend_fill_o) begin
        pend_done_q <= 1'b1;
      end
      orphan_q <= orphan_q - LOG_ORPHAN_W'(orphan_done) + LOG_ORPHAN_W'(orphan_new);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i.valid) begin
      pend_ptr_q <= alloc_ptr_i;
      pend_entry_q <= '{
          kind: KIND_DEVREAD,
          lines: '0,
          err: 1'b0,
          size: alloc_i.size,
          idx: alloc_i.idx,
          addr: alloc_i.addr,
          data: '0
      };
    end else if (pend_fill_o) begin
      pend_entry_q.err  <= done_i.err;
      pend_entry_q.data <= done_i.data;
    end
  end

  // ==========================================================================
  // Interrupt entry write stage
  // ==========================================================================
  logic           irq_wr_valid_q;
  ptr_t           irq_wr_ptr_q;
  bya_log_entry_t irq_wr_entry_q;
  logic           wr_irq;

  assign wr_irq = irq_wr_valid_q & ~wr_pend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_wr_valid_q <= 1'b0;
    end else begin
      if (wr_irq) begin
        irq_wr_valid_q <= 1'b0;
      end
      if (rec_o) begin
        irq_wr_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_o) begin
      irq_wr_ptr_q   <= tail_i;
      irq_wr_entry_q <= rec_entry;
    end
  end

  // ==========================================================================
  // RAM write, completed device read first
  // ==========================================================================
  assign wr_o           = wr_pend | wr_irq;
  assign wr_addr_o      = wr_pend ? pend_ptr_q[PTR_W-1:0] : irq_wr_ptr_q[PTR_W-1:0];
  assign wr_entry_o     = wr_pend ? pend_entry_q : irq_wr_entry_q;

  assign pend_valid_q_o = pend_valid_q;
  assign pend_done_q_o  = pend_done_q;
  assign pend_ptr_q_o   = pend_ptr_q;
  assign pend_entry_q_o = pend_entry_q;

  // verilator lint_off UNUSEDSIGNAL
  // Only the flags, the destination word and the last beat's fields are read
  wire unused_beat;
  assign unused_beat = ^{beat_i, irq_wr_ptr_q[PTR_W], cause_now[XLEN-1]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
