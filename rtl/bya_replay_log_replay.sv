// ============================================================================
// bya_replay_log_replay.sv : replay lookahead, answers and differences
// ============================================================================

module bya_replay_log_replay
  import bya_pkg::*;
  import bya_replay_log_pkg::*;
#(
    parameter int unsigned PTR_W = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic               [    IRQ_W-1:0] irq_i,
    input  bya_cfg_t                           cfg_i,
    input  bya_commit_beat_t                   beat_i,
    input  bya_instr_idx_t                     beat_idx_i,
    input  logic                               flush_i,
    input  logic                               armed_q_i,
    input  logic                               irq_mask_q_i,
    input  logic               [      PTR_W:0] start_i,
    input  logic               [      PTR_W:0] end_q_i,
    input  logic                               wr_i,
    input  logic                               pend_valid_q_i,
    input  logic                               pend_done_q_i,
    input  logic               [      PTR_W:0] pend_ptr_q_i,
    input  bya_log_entry_t                     pend_entry_q_i,
    input  logic                               pend_fill_i,
    input  bya_devread_done_t                  done_i,
    input  logic               [LOG_RAM_W-1:0] ram_rdata_i,
    input  bya_devread_alloc_t                 req_i,
    output logic                               rd_o,
    output logic               [    PTR_W-1:0] rd_addr_o,
    output logic                               consume_o,
    output logic                               drop_o,
    output logic                               beat_diff_o,
    output logic                               diff_o,
    output bya_replay_rsp_t                    rsp_q_o,
    output logic               [    IRQ_W-1:0] irq_o,
    output logic                               halt_o
);

  typedef logic [PTR_W:0] ptr_t;

  // One of the next two entries to be consumed
  typedef struct packed {
    logic           valid;
    logic           pending;
    logic           answered;
    ptr_t           ptr;
    bya_instr_idx_t idx_m1;
    bya_log_entry_t entry;
  } slot_t;

  logic  beat_last;
  slot_t slot_q         [2];
  ptr_t  fill_q;
  logic  inflight_q;
  ptr_t  inflight_ptr_q;
  logic  fresh_q;

  assign beat_last = beat_i.valid & beat_i.last;

  // ==========================================================================
  // Lookahead compare
  // ==========================================================================
  logic eq_idx0;
  logic eq_prev0;
  logic eq_prev1;
  logic passed0;
  logic consume_ok;
  logic hit;

  assign eq_idx0  = beat_idx_i == slot_q[0].entry.idx;
  assign eq_prev0 = beat_idx_i == slot_q[0].idx_m1;
  assign eq_prev1 = beat_idx_i == slot_q[1].idx_m1;
  assign passed0  = beat_idx_i > slot_q[0].entry.idx;

  always_comb begin
    case (slot_q[0].entry.kind)
      KIND_IRQ:     consume_ok = beat_i.trap & beat_i.interrupt;
      KIND_WFI:     consume_ok = beat_i.wfi & ~beat_i.trap;
      KIND_DEVREAD: consume_ok = slot_q[0].answered & ~(beat_i.trap & beat_i.interrupt);
      default:      consume_ok = 1'b0;
    endcase
  end

  assign hit = armed_q_i & beat_last & slot_q[0].valid & eq_idx0 & consume_ok;

  // ==========================================================================
  // Differences at a commit
  // ==========================================================================
  logic device_store;
  logic irq_next;
  logic skipped;
  logic beat_diff;
  logic drop;

  assign device_store = beat_i.mem_valid & beat_i.mem_write & ~beat_i.trap & device_class(
      beat_i.mem_addr, cfg_i
  );
  assign irq_next = slot_q[0].valid & slot_q[0].entry.kind == KIND_IRQ & eq_prev0;
  assign skipped = slot_q[0].valid & (eq_idx0 | passed0);

  // An interrupt trap that consumes no entry is a difference as well, because live
  // lines are masked and only logged lines can have caused it.
  assign beat_diff = armed_q_i & beat_last & ~hit & ~flush_i &
      (skipped | (beat_i.wfi & ~irq_next) | device_store | (beat_i.trap & beat_i.interrupt));

  // Entries older than the restored index are freed before the first commit
  assign drop = armed_q_i & fresh_q & ~flush_i & ~beat_i.valid & slot_q[0].valid & passed0;

  // ==========================================================================
  // Replayed device loads
  // ==========================================================================
  bya_devread_alloc_t req_q;
  logic               req_match;
  logic               answer;
  logic               req_diff;
  logic               miss;

  assign req_match = slot_q[0].valid & slot_q[0].entry.kind == KIND_DEVREAD &
      ~slot_q[0].answered & slot_q[0].entry.idx == req_q.idx &
      slot_q[0].entry.addr == req_q.addr & slot_q[0].entry.size == req_q.size;
  assign answer = req_q.valid & req_match & ~slot_q[0].pending & ~flush_i & ~beat_diff;
  assign req_diff = req_q.valid & armed_q_i & slot_q[0].valid & ~req_match & ~flush_i;
  assign miss = req_q.valid & ~flush_i & (~armed_q_i | beat_diff | req_diff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      rsp_q_o <= '0;
    end else begin
      if (flush_i || answer || miss) begin
        req_q.valid <= 1'b0;
      end
      if (req_i.valid && !flush_i) begin
        req_q <= req_i;
      end
      rsp_q_o <= '{
          valid: answer | miss,
          miss: miss,
          err: answer & slot_q[0].entry.err,
          data: answer ? slot_q[0].entry.data : '0
      };
    end
  end

  // ==========================================================================
  // Lookahead fill
  // ==========================================================================
  // Writes go first. A fill read never overtakes a staged write, and the one entry
  // that can still be pending is taken from its flops when it lands.
  logic slot_room;

  assign slot_room = ~slot_q[1].valid & ~(slot_q[0].valid & inflight_q);
  assign rd_o      = armed_q_i & ~flush_i & ~wr_i & (fill_q != end_q_i) & slot_room;
  assign rd_addr_o = fill_q[PTR_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q     <= '0;
      inflight_q <= 1'b0;
      fresh_q    <= 1'b0;
    end else begin
      if (flush_i) begin
        fill_q <= start_i;
      end else if (rd_o) begin
        fill_q <= fill_q + 1'b1;
      end
      inflight_q <= rd_o;
      if (flush_i) begin
        fresh_q <= 1'b1;
      end else if (beat_last) begin
        fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_o) begin
      inflight_ptr_q <= fill_q;
    end
  end

  // ==========================================================================
  // Lookahead slots
  // ==========================================================================
  // A read that lands after the replay ended is dropped
  slot_t          land;
  bya_log_entry_t ram_entry;
  logic           land_pend;
  (* keep *)bya_instr_idx_t ram_idx_m1;
  (* keep *)bya_instr_idx_t pend_idx_m1;
  slot_t          slot_d      [2];
  logic           advance;
  logic           settled;

  assign ram_entry = bya_log_entry_t'(ram_rdata_i[LOG_ENTRY_W-1:0]);
  assign land_pend = pend_valid_q_i & (pend_ptr_q_i == inflight_ptr_q);
  assign advance = hit | drop;

  // The index is decremented on both sources before the choice, so that the
  // pointer compare and the borrow chain are not in series. The decrements are
  // kept, because synthesis would otherwise move one decrement behind the choice.
  assign ram_idx_m1 = ram_entry.idx - 1'b1;
  assign pend_idx_m1 = pend_entry_q_i.idx - 1'b1;

  always_comb begin
    land        = '0;
    land.valid  = inflight_q & armed_q_i;
    land.ptr    = inflight_ptr_q;
    land.entry  = ram_entry;
    land.idx_m1 = ram_idx_m1;
    if (land_pend) begin
      land.entry   = pend_entry_q_i;
      land.pending = ~pend_done_q_i;
      land.idx_m1  = pend_idx_m1;
    end
  end

  always_comb begin
    slot_d = slot_q;
    if (answer) begin
      slot_d[0].answered = 1'b1;
    end

    if (advance) begin
      slot_d[0] = slot_d[1];
      slot_d[1] = '0;
    end

    if (land.valid) begin
      if (!slot_d[0].valid) begin
        slot_d[0] = land;
      end else begin
        slot_d[1] = land;
      end
    end

    for (int i = 0; i < 2; i++) begin
      if (pend_fill_i && pend_valid_q_i && slot_d[i].valid && slot_d[i].ptr == pend_ptr_q_i) begin
        slot_d[i].entry.err  = done_i.err;
        slot_d[i].entry.data = done_i.data;
        slot_d[i].pending    = 1'b0;
      end
    end

    if (flush_i || beat_diff || req_diff) begin
      slot_d = '{'0, '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '{'0, '0};
    end else begin
      slot_q <= slot_d;
    end
  end

  // Both slots hold the next entries, or nothing is left to fetch
  assign settled = (slot_q[1].valid | ((fill_q == end_q_i) & ~inflight_q)) &
      ~(fresh_q & slot_q[0].valid & passed0);

  // ==========================================================================
  // Interrupt lines and halt toward the primary
  // ==========================================================================
  // The entry that follows this cycle's beat decides, slot 1 when the beat consumes slot 0
  slot_t next_head;
  logic  next_match;
  logic  present;

  always_comb begin
    if (hit) begin
      next_head  = slot_q[1];
      next_match = eq_prev1;
    end else if (beat_last) begin
      next_head  = slot_q[0];
      next_match = eq_prev0;
    end else begin
      next_head  = slot_q[0];
      next_match = eq_idx0;
    end
  end

  assign present = armed_q_i & ~beat_diff & next_head.valid &
      next_head.entry.kind == KIND_IRQ & next_match;

  // Wake-up lines of a replayed WFI, from its commit until the next commit
  logic             wake_now;
  logic             wake_valid_q;
  logic [IRQ_W-1:0] wake_lines_q;
  logic [IRQ_W-1:0] wake_lines;

  assign wake_now = hit & slot_q[0].entry.kind == KIND_WFI;

  always_comb begin
    if (wake_now) begin
      wake_lines = slot_q[0].entry.lines;
    end else if (wake_valid_q && !beat_last) begin
      wake_lines = wake_lines_q;
    end else begin
      wake_lines = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= 1'b0;
      wake_lines_q <= '0;
    end else if (flush_i) begin
      wake_valid_q <= 1'b0;
    end else if (beat_last) begin
      wake_valid_q <= wake_now;
      wake_lines_q <= slot_q[0].entry.lines;
    end
  end

  // Live lines pass only outside replay
  logic [IRQ_W-1:0] replay_lines;

  assign replay_lines = present ? next_head.entry.lines : wake_lines;

  always_comb begin
    if (armed_q_i) begin
      irq_o = replay_lines;
    end else begin
      irq_o = (irq_mask_q_i ? '0 : irq_i) | wake_lines;
    end
  end

  // Also holds the primary while the slots refill, so no beat outruns the lookahead
  assign halt_o      = armed_q_i & ((present & beat_last) | ~settled);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign consume_o   = hit;
  assign drop_o      = drop;
  assign beat_diff_o = beat_diff;
  assign diff_o      = beat_diff | req_diff;

  // verilator lint_off UNUSEDSIGNAL
  // Only the flags and memory fields of the beat and the read data of a done are read
  wire unused_inputs;
  assign unused_inputs = ^{beat_i, done_i.valid, ram_rdata_i, cfg_i, next_head};
  // verilator lint_on UNUSEDSIGNAL

endmodule
