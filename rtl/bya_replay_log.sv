// ============================================================================
// bya_replay_log.sv : device-read and interrupt replay log
// ============================================================================

module bya_replay_log
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic               [IRQ_W-1:0] irq_i,
    input  bya_cfg_t                       cfg_i,
    input  bya_commit_beat_t               pri_log_commit_i,
    input  bya_commit_beat_t               sig_log_commit_q_i,
    input  bya_close_t                     sig_log_close_q_i,
    input  bya_epoch_event_t               sig_log_confirm_q_i,
    input  bya_instr_idx_t                 sync_log_pri_idx_q_i,
    input  bya_devread_alloc_t             mem_log_alloc_d_i,
    input  bya_devread_done_t              mem_log_done_d_i,
    input  bya_devread_alloc_t             mem_log_replay_req_d_i,
    input  bya_rollback_t                  rcv_log_ctl_q_i,
    output logic               [IRQ_W-1:0] log_stg_irq_d_o,
    output logic                           log_sync_irq_halt_d_o,
    output logic                           log_sync_high_water_q_o,
    output logic                           log_mem_full_q_o,
    output logic                           log_mem_replay_q_o,
    output bya_replay_rsp_t                log_mem_rsp_q_o,
    output logic                           log_all_replay_active_q_o,
    output bya_fault_t                     log_rcv_fault_q_o,
    output logic                           log_rcv_diff_q_o
);

  // ==========================================================================
  // Sizes and entry format
  // ==========================================================================
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned EPOCHS = 2 ** EPOCH_ID_W;
  localparam int unsigned RAM_W = 128;
  localparam int unsigned HIGH_WATER = REPLAY_HIGH_WATER * DEPTH / REPLAY_DEPTH;

  // Live interrupts are masked two entries short of full, so that a trap already on
  // its way and the device read ahead of it both still find a slot.
  localparam int unsigned IRQ_MASK_LEVEL = DEPTH - 2;

  // Machine interrupt codes of mcause
  localparam logic [XLEN-2:0] CODE_SOFTWARE = (XLEN - 1)'(3);
  localparam logic [XLEN-2:0] CODE_TIMER = (XLEN - 1)'(7);
  localparam logic [XLEN-2:0] CODE_EXTERNAL = (XLEN - 1)'(11);

  if (DEPTH != 2 ** PTR_W || DEPTH < 4) begin : gen_depth_check
    $error("bya_replay_log: DEPTH must be a power of two of at least 4");
  end

  // Pointers carry one wrap bit
  typedef logic [PTR_W:0] ptr_t;

  typedef enum logic [1:0] {
    KIND_DEVREAD = 2'd0,
    KIND_IRQ     = 2'd1,
    KIND_WFI     = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e             kind;
    logic [IRQ_W-1:0]  lines;
    logic              err;
    logic [SIZE_W-1:0] size;
    bya_instr_idx_t    idx;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // One of the next two entries to be consumed during replay
  typedef struct packed {
    logic           valid;
    logic           pending;
    logic           answered;
    ptr_t           ptr;
    bya_instr_idx_t idx_m1;
    entry_t         entry;
  } slot_t;

  // ==========================================================================
  // Primary beat and control
  // ==========================================================================
  bya_commit_beat_t beat;
  bya_instr_idx_t   beat_idx;
  logic             beat_last;
  logic             beat_irq_trap;
  logic             flush;
  logic             confirm;
  logic             alloc;
  logic             done;

  assign beat          = pri_log_commit_i;
  assign beat_idx      = sync_log_pri_idx_q_i;
  assign beat_last     = beat.valid & beat.last;
  assign beat_irq_trap = beat_last & beat.trap & beat.interrupt;
  assign flush         = rcv_log_ctl_q_i.flush;
  assign confirm       = sig_log_confirm_q_i.valid;
  assign alloc         = mem_log_alloc_d_i.valid;
  assign done          = mem_log_done_d_i.valid;

  // ==========================================================================
  // State
  // ==========================================================================
  ptr_t                           tail_q;
  ptr_t                           commit_q;
  ptr_t                           free_q;
  ptr_t                           end_q;
  ptr_t                           fill_q;
  ptr_t                           bound_q        [EPOCHS];
  logic                           armed_q;
  logic                           active_q;
  logic                           high_water_q;
  logic                           full_q;
  logic                           irq_mask_q;

  logic                           pend_valid_q;
  logic                           pend_done_q;
  ptr_t                           pend_ptr_q;
  entry_t                         pend_entry_q;

  logic                           irq_wr_valid_q;
  ptr_t                           irq_wr_ptr_q;
  entry_t                         irq_wr_entry_q;

  logic                           inflight_q;
  ptr_t                           inflight_ptr_q;
  slot_t                          slot_q         [     2];

  bya_devread_alloc_t             req_q;
  logic               [ XLEN-1:0] mcause_q;
  logic               [IRQ_W-1:0] pri_irq_q;

  // ==========================================================================
  // Interrupt and wake-up record
  // ==========================================================================
  // The taken line is decoded from mcause rather than sampled from the pins, because a
  // level interrupt may already have dropped by the time the trap commits.
  logic               [ XLEN-1:0] cause_now;
  logic               [IRQ_W-1:0] rec_lines;
  logic                           wfi_idle_q;
  logic                           wfi_logged_q;
  bya_instr_idx_t                 wfi_idx_q;
  logic                           rec_wfi_req;
  logic                           rec_req;
  logic                           rec_irq;
  logic                           rec_overflow;
  entry_t                         rec_entry;

  assign cause_now = (beat.valid && beat.rd_valid && beat.rd_index == IMG_MCAUSE) ?
      beat.rd_value : mcause_q;

  always_comb begin
    case (cause_now[XLEN-2:0])
      CODE_SOFTWARE: rec_lines = 3'b001;
      CODE_TIMER:    rec_lines = 3'b010;
      CODE_EXTERNAL: rec_lines = 3'b100;
      default:       rec_lines = pri_irq_q;
    endcase
  end

  // A WFI is logged with the first lines the idle primary sees, ahead of any device read
  // of the instruction after it. A trap entry that ends the WFI is logged instead.
  assign rec_wfi_req = wfi_idle_q & ~wfi_logged_q & ~beat_irq_trap & (pri_irq_q != '0);
  assign rec_req = (beat_irq_trap | rec_wfi_req) & ~armed_q;
  assign rec_irq = rec_req & ~full_q;
  assign rec_overflow = rec_req & full_q;

  always_comb begin
    rec_entry = '{
        kind: KIND_IRQ,
        lines: rec_lines,
        err: 1'b0,
        size: '0,
        idx: beat_idx,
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
      if (beat.valid && beat.rd_valid && beat.rd_index == IMG_MCAUSE) begin
        mcause_q <= beat.rd_value;
      end
      pri_irq_q <= log_stg_irq_d_o;

      if (flush) begin
        wfi_idle_q <= 1'b0;
      end else if (beat_last) begin
        wfi_idle_q   <= beat.wfi & ~armed_q;
        wfi_logged_q <= 1'b0;
        wfi_idx_q    <= beat_idx;
      end else if (rec_irq) begin
        wfi_logged_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lookahead compare
  // ==========================================================================
  logic eq_idx0;
  logic eq_prev0;
  logic eq_prev1;
  logic passed0;
  logic drop_wake;
  logic consume_replay;
  logic consume_ok;
  logic consume_normal;
  logic stray_irq;

  assign eq_idx0 = beat_idx == slot_q[0].entry.idx;
  assign eq_prev0 = beat_idx == slot_q[0].idx_m1;
  assign eq_prev1 = beat_idx == slot_q[1].idx_m1;
  assign passed0 = beat_idx > slot_q[0].entry.idx;

  // A wake entry logged after its WFI's epoch closed leads the replay set of a rollback to
  // the next epoch, whose restart point is already past it. It is dropped before release.
  assign drop_wake = armed_q & ~beat.valid & slot_q[0].valid & slot_q[0].entry.kind == KIND_WFI &
      passed0;
  assign consume_replay = (armed_q & beat_last & slot_q[0].valid & eq_idx0) | drop_wake;

  // A replayed interrupt that the restored state does not take is dropped, since the
  // faulty run may have taken one that the correct run cannot.
  always_comb begin
    unique case (slot_q[0].entry.kind)
      KIND_IRQ: consume_ok = 1'b1;
      KIND_WFI: consume_ok = beat.wfi & ~beat.trap;
      default:  consume_ok = slot_q[0].answered & ~(beat.trap & beat.interrupt);
    endcase
  end
  assign stray_irq = armed_q & beat_irq_trap &
      ~(slot_q[0].valid & eq_idx0 & slot_q[0].entry.kind == KIND_IRQ);

  // Outside replay the only unconsumed entry is the device read of the next instruction
  assign consume_normal = ~armed_q & beat_last & (commit_q != tail_q);

  // ==========================================================================
  // Pointers and levels
  // ==========================================================================
  ptr_t tail_d;
  ptr_t commit_d;
  ptr_t free_d;
  ptr_t count_d;
  logic armed_d;

  assign tail_d = tail_q + ptr_t'(rec_irq) + ptr_t'(alloc);
  assign free_d = confirm ? bound_q[sig_log_confirm_q_i.epoch] : free_q;

  always_comb begin
    if (flush) begin
      commit_d = free_d;
    end else if (armed_q) begin
      commit_d = commit_q + ptr_t'(consume_replay);
    end else if (rec_irq) begin
      commit_d = tail_q + 1'b1;
    end else begin
      commit_d = commit_q + ptr_t'(consume_normal);
    end
  end

  assign count_d = tail_d - free_d;
  assign armed_d = flush ? free_d != tail_d : armed_q & (commit_d != end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      commit_q     <= '0;
      free_q       <= '0;
      end_q        <= '0;
      bound_q      <= '{default: '0};
      armed_q      <= 1'b0;
      active_q     <= 1'b0;
      high_water_q <= 1'b0;
      full_q       <= 1'b0;
      irq_mask_q   <= 1'b0;
    end else begin
      tail_q       <= tail_d;
      commit_q     <= commit_d;
      free_q       <= free_d;
      armed_q      <= armed_d;
      high_water_q <= count_d >= ptr_t'(HIGH_WATER);
      full_q       <= count_d == ptr_t'(DEPTH);
      irq_mask_q   <= count_d >= ptr_t'(IRQ_MASK_LEVEL);
      if (flush) begin
        end_q <= tail_d;
      end
      if (sig_log_close_q_i.valid) begin
        bound_q[sig_log_close_q_i.epoch] <= commit_q;
      end

      // Replay runs from the release after a flush
      if (flush) begin
        active_q <= 1'b0;
      end else if (rcv_log_ctl_q_i.release_cores) begin
        active_q <= armed_d;
      end else begin
        active_q <= active_q & armed_d;
      end
    end
  end

  // ==========================================================================
  // Pending device read and interrupt write stage
  // ==========================================================================
  logic wr_pend;
  logic wr_irq;

  assign wr_pend = pend_valid_q & pend_done_q;
  assign wr_irq  = irq_wr_valid_q & ~wr_pend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q   <= 1'b0;
      pend_done_q    <= 1'b0;
      irq_wr_valid_q <= 1'b0;
    end else begin
      if (wr_pend) begin
        pend_valid_q <= 1'b0;
      end
      if (alloc) begin
        pend_valid_q <= 1'b1;
        pend_done_q  <= 1'b0;
      end else if (done) begin
        pend_done_q <= 1'b1;
      end

      if (wr_irq) begin
        irq_wr_valid_q <= 1'b0;
      end
      if (rec_irq) begin
        irq_wr_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      pend_ptr_q <= tail_q + ptr_t'(rec_irq);
      pend_entry_q <= '{
          kind: KIND_DEVREAD,
          lines: '0,
          err: 1'b0,
          size: mem_log_alloc_d_i.size,
          idx: mem_log_alloc_d_i.idx,
          addr: mem_log_alloc_d_i.addr,
          data: '0
      };
    end else if (done) begin
      pend_entry_q.err  <= mem_log_done_d_i.err;
      pend_entry_q.data <= mem_log_done_d_i.data;
    end

    if (rec_irq) begin
      irq_wr_ptr_q   <= tail_q;
      irq_wr_entry_q <= rec_entry;
    end
  end

  // ==========================================================================
  // RAM port
  // ==========================================================================
  // Writes go first. A fill read never overtakes a staged write, and the one entry
  // that can still be pending is taken from its flops when it lands.
  logic             rd_fill;
  logic             ram_req;
  logic [PTR_W-1:0] ram_addr;
  logic [RAM_W-1:0] ram_wdata;
  logic [RAM_W-1:0] ram_rdata;
  logic             slot_room;

  assign slot_room = ~slot_q[1].valid & ~(slot_q[0].valid & inflight_q);
  assign rd_fill   = armed_q & ~flush & ~wr_pend & ~irq_wr_valid_q & (fill_q != end_q) & slot_room;
  assign ram_req   = wr_pend | wr_irq | rd_fill;

  always_comb begin
    if (wr_pend) begin
      ram_addr  = pend_ptr_q[PTR_W-1:0];
      ram_wdata = RAM_W'(pend_entry_q);
    end else if (wr_irq) begin
      ram_addr  = irq_wr_ptr_q[PTR_W-1:0];
      ram_wdata = RAM_W'(irq_wr_entry_q);
    end else begin
      ram_addr  = fill_q[PTR_W-1:0];
      ram_wdata = '0;
    end
  end

  bya_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (wr_pend | wr_irq),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q     <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (flush) begin
        fill_q <= free_d;
      end else if (rd_fill) begin
        fill_q <= fill_q + 1'b1;
      end
      inflight_q <= rd_fill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fill) begin
      inflight_ptr_q <= fill_q;
    end
  end

  // ==========================================================================
  // Lookahead slots
  // ==========================================================================
  slot_t  land;
  entry_t ram_entry;
  slot_t  slot_d    [2];
  logic   answer;
  logic   settled;

  assign ram_entry = entry_t'(ram_rdata[ENTRY_W-1:0]);

  always_comb begin
    land       = '0;
    land.valid = inflight_q;
    land.ptr   = inflight_ptr_q;
    land.entry = ram_entry;
    if (pend_valid_q && pend_ptr_q == inflight_ptr_q) begin
      land.entry   = pend_entry_q;
      land.pending = ~pend_done_q;
    end
    land.idx_m1 = land.entry.idx - 1'b1;
  end

  always_comb begin
    slot_d = slot_q;
    if (answer) begin
      slot_d[0].answered = 1'b1;
    end

    if (consume_replay) begin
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
      if (done && pend_valid_q && slot_d[i].valid && slot_d[i].ptr == pend_ptr_q) begin
        slot_d[i].entry.err  = mem_log_done_d_i.err;
        slot_d[i].entry.data = mem_log_done_d_i.data;
        slot_d[i].pending    = 1'b0;
      end
    end

    if (flush) begin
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
  assign settled = slot_q[1].valid | ((fill_q == end_q) & ~inflight_q);

  // ==========================================================================
  // Replayed device loads
  // ==========================================================================
  logic req_match;
  logic reject;

  assign req_match = slot_q[0].valid & slot_q[0].entry.kind == KIND_DEVREAD &
      ~slot_q[0].answered & slot_q[0].entry.idx == req_q.idx &
      slot_q[0].entry.addr == req_q.addr & slot_q[0].entry.size == req_q.size;
  assign answer = req_q.valid & req_match & ~slot_q[0].pending & ~flush;
  assign reject = req_q.valid & ((slot_q[0].valid & ~req_match) | ~armed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q           <= '0;
      log_mem_rsp_q_o <= '0;
    end else begin
      if (flush || answer || reject) begin
        req_q.valid <= 1'b0;
      end
      if (mem_log_replay_req_d_i.valid && !flush) begin
        req_q <= mem_log_replay_req_d_i;
      end
      log_mem_rsp_q_o <= '{
          valid: answer,
          miss: 1'b0,
          err: answer & slot_q[0].entry.err,
          data: answer ? slot_q[0].entry.data : '0
      };
    end
  end

  // ==========================================================================
  // Interrupt lines and halt toward the primary
  // ==========================================================================
  // The entry that follows this cycle's beat decides, slot 1 when the beat consumes slot 0
  slot_t next_head;
  logic  next_match;
  logic  present;

  always_comb begin
    if (consume_replay) begin
      next_head  = slot_q[1];
      next_match = eq_prev1 & ~drop_wake;
    end else if (beat_last) begin
      next_head  = slot_q[0];
      next_match = eq_prev0;
    end else begin
      next_head  = slot_q[0];
      next_match = eq_idx0;
    end
  end

  assign present = armed_q & next_head.valid & next_head.entry.kind == KIND_IRQ & next_match;

  // Wake-up lines of a replayed WFI, from its commit until the next commit. A WFI that
  // has no wake entry, which only a dropped interrupt can cause, gets the live lines
  // instead, so the primary cannot sleep for good behind masked interrupts.
  logic             wake_now;
  logic             wake_valid_q;
  logic             wake_live_q;
  logic [IRQ_W-1:0] wake_lines_q;
  logic [IRQ_W-1:0] wake_lines;

  assign wake_now = consume_replay & ~drop_wake & slot_q[0].entry.kind == KIND_WFI;

  always_comb begin
    if (wake_now) begin
      wake_lines = slot_q[0].entry.lines;
    end else if (wake_valid_q && !beat_last) begin
      wake_lines = wake_live_q ? irq_i : wake_lines_q;
    end else begin
      wake_lines = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= 1'b0;
      wake_live_q  <= 1'b0;
      wake_lines_q <= '0;
    end else if (flush) begin
      wake_valid_q <= 1'b0;
    end else if (beat_last) begin
      wake_valid_q <= beat.wfi & armed_q;
      wake_live_q  <= ~wake_now;
      wake_lines_q <= slot_q[0].entry.lines;
    end
  end

  always_comb begin
    if (armed_q) begin
      log_stg_irq_d_o = present ? next_head.entry.lines : wake_lines;
    end else begin
      log_stg_irq_d_o = (irq_mask_q ? '0 : irq_i) | wake_lines;
    end
  end

  // Also holds the primary while the slots refill, so no beat outruns the lookahead
  assign log_sync_irq_halt_d_o = armed_q & ((present & beat_last) | ~settled);

  // ==========================================================================
  // Replay divergence
  // ==========================================================================
  logic fault_d;

  assign fault_d = ~flush & ((consume_replay & ~drop_wake & ~consume_ok) | stray_irq | reject | rec_overflow |
      (armed_q & beat_last & slot_q[0].valid & passed0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_rcv_fault_q_o <= '{valid: 1'b0, cause: CAUSE_NONE, pri_sig: '0, chk_sig: '0};
    end else begin
      log_rcv_fault_q_o <= '{
          valid: fault_d,
          cause: fault_d ? CAUSE_REPLAY : CAUSE_NONE,
          pri_sig: '0,
          chk_sig: '0
      };
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign log_sync_high_water_q_o   = high_water_q;
  assign log_mem_full_q_o          = full_q;
  assign log_mem_replay_q_o        = active_q;
  assign log_all_replay_active_q_o = active_q;

  // verilator lint_off UNUSEDSIGNAL
  // Consumption follows the unregistered beat, so the registered beat and the close count
  // are spare, as are the beat fields and rollback controls this unit does not act on
  logic unused_inputs;
  assign unused_inputs = ^{
      sig_log_commit_q_i,
      sig_log_close_q_i.count,
      ram_rdata,
      beat,
      rcv_log_ctl_q_i,
      irq_wr_ptr_q,
      cause_now,
      next_head
  };
  // verilator lint_on UNUSEDSIGNAL

  assign log_rcv_diff_q_o = 1'b0;

endmodule
