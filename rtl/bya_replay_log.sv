// ============================================================================
// bya_replay_log.sv : device-read and interrupt replay log
// ============================================================================

module bya_replay_log
  import bya_pkg::*;
  import bya_replay_log_pkg::*;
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
    output logic                           log_rcv_diff_q_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned EPOCHS = 2 ** EPOCH_ID_W;
  localparam int unsigned HIGH_WATER = REPLAY_HIGH_WATER * DEPTH / REPLAY_DEPTH;

  // Live interrupts are masked two entries short of full, so that a trap already on
  // its way and the device read ahead of it both still find a slot.
  localparam int unsigned IRQ_MASK_LEVEL = DEPTH - 2;

  if (DEPTH != 2 ** PTR_W || DEPTH < 4) begin : gen_depth_check
    $error("bya_replay_log: DEPTH must be a power of two of at least 4");
  end

  if (LOG_ENTRY_W > LOG_RAM_W) begin : gen_width_check
    $error("bya_replay_log: an entry does not fit the RAM word");
  end

  // Pointers carry one wrap bit
  typedef logic [PTR_W:0] ptr_t;

  // ==========================================================================
  // Primary beat and control
  // ==========================================================================
  bya_commit_beat_t beat;
  bya_instr_idx_t   beat_idx;
  logic             beat_last;
  logic             flush;
  logic             confirm;
  logic             alloc;

  assign beat      = pri_log_commit_i;
  assign beat_idx  = sync_log_pri_idx_q_i;
  assign beat_last = beat.valid & beat.last;
  assign flush     = rcv_log_ctl_q_i.flush;
  assign confirm   = sig_log_confirm_q_i.valid;
  assign alloc     = mem_log_alloc_d_i.valid;

  // ==========================================================================
  // State
  // ==========================================================================
  ptr_t                       tail_q;
  ptr_t                       commit_q;
  ptr_t                       free_q;
  ptr_t                       end_q;
  ptr_t                       bound_q        [EPOCHS];
  logic                       armed_q;
  logic                       active_q;
  logic                       high_water_q;
  logic                       full_q;
  logic                       irq_mask_q;
  logic                       diff_q;

  // ==========================================================================
  // Recording
  // ==========================================================================
  logic                       consume_replay;
  logic                       drop_old;
  logic                       beat_diff;
  logic                       diff;
  logic                       rec_irq;
  logic                       pend_valid_q;
  logic                       pend_done_q;
  ptr_t                       pend_ptr_q;
  bya_log_entry_t             pend_entry_q;
  logic                       pend_fill;
  logic                       wr;
  logic           [PTR_W-1:0] wr_addr;
  bya_log_entry_t             wr_entry;
  ptr_t                       tail_base;
  ptr_t                       alloc_ptr;
  logic                       live;
  logic                       room;

  // At a difference the differing entry and every younger one are discarded. A beat
  // that ends replay there belongs to the live run and may log an entry in its place.
  assign tail_base = diff ? commit_q : tail_q;
  assign live      = ~armed_q | beat_diff;
  assign room      = ~full_q | beat_diff;

  bya_replay_log_record #(
      .PTR_W(PTR_W)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_i        (beat),
      .beat_idx_i    (beat_idx),
      .flush_i       (flush),
      .live_i        (live),
      .room_i        (room),
      .irq_seen_i    (log_stg_irq_d_o),
      .tail_i        (tail_base),
      .alloc_ptr_i   (alloc_ptr),
      .discard_i     (diff),
      .alloc_i       (mem_log_alloc_d_i),
      .done_i        (mem_log_done_d_i),
      .rec_o         (rec_irq),
      .pend_valid_q_o(pend_valid_q),
      .pend_done_q_o (pend_done_q),
      .pend_ptr_q_o  (pend_ptr_q),
      .pend_entry_q_o(pend_entry_q),
      .pend_fill_o   (pend_fill),
      .wr_o          (wr),
      .wr_addr_o     (wr_addr),
      .wr_entry_o    (wr_entry)
  );

  // ==========================================================================
  // Pointers and levels, worked out ahead
  // ==========================================================================
  // Every tail, level and end compare that the cycle can end at is computed from
  // registered pointers. The beat's difference, the drop, the confirmation and the
  // new entries settle late in the cycle, so they only pick one of them. These
  // values are kept, because synthesis would otherwise share the adders behind
  // the choice and put the late signals back in front of them.
  localparam int FREES = 3;
  localparam int ADDS = 3;

  localparam int FREED_KEPT = 0;
  localparam int FREED_BOUND = 1;
  localparam int FREED_DROP = 2;

  typedef struct packed {
    logic empty;
    logic high_water;
    logic irq_mask;
    logic full;
  } level_t;

  function automatic level_t level_of(ptr_t count);
    level_of.empty      = count == '0;
    level_of.high_water = count >= ptr_t'(HIGH_WATER);
    level_of.irq_mask   = count >= ptr_t'(IRQ_MASK_LEVEL);
    level_of.full       = count == ptr_t'(DEPTH);
  endfunction

  logic   consume_normal;
  ptr_t   free_ahead      [     FREES];
  (* keep *)ptr_t   tail_ahead      [      ADDS];
  (* keep *)ptr_t   commit_ahead    [      ADDS];
  (* keep *)level_t level_tail      [     FREES] [ADDS];
  (* keep *)level_t level_commit    [FREED_DROP] [ADDS];
  (* keep *)logic   commit_end_ahead[      ADDS];
  (* keep *)logic   tail_end_ahead;
  ptr_t   tail_d;
  ptr_t   commit_d;
  ptr_t   free_d;
  level_t level_freed     [         2] [ADDS];
  level_t level_based     [      ADDS];
  ptr_t   tail_based      [      ADDS];
  level_t level_rec       [         2];
  ptr_t   tail_rec        [         2];
  level_t level_d;
  logic   commit_end;
  logic   armed_d;

  assign free_ahead = '{free_q, bound_q[sig_log_confirm_q_i.epoch], commit_q + 1'b1};

  always_comb begin
    for (int add = 0; add < ADDS; add++) begin
      tail_ahead[add]   = tail_q + ptr_t'(add);
      commit_ahead[add] = commit_q + ptr_t'(add);
      for (int free = 0; free < FREES; free++) begin
        level_tail[free][add] = level_of(tail_ahead[add] - free_ahead[free]);
      end
      for (int free = 0; free < FREED_DROP; free++) begin
        level_commit[free][add] = level_of(commit_ahead[add] - free_ahead[free]);
      end
    end
  end

  // Outside replay the only unconsumed entry is the device read of the next instruction
  assign consume_normal = ~armed_q & beat_last & (commit_q != tail_q);

  always_comb begin
    for (int add = 0; add < ADDS; add++) begin
      if (drop_old) begin
        level_freed[0][add] = level_tail[FREED_DROP][add];
        level_freed[1][add] = level_of(ptr_t'(add) - 1'b1);
      end else if (confirm) begin
        level_freed[0][add] = level_tail[FREED_BOUND][add];
        level_freed[1][add] = level_commit[FREED_BOUND][add];
      end else begin
        level_freed[0][add] = level_tail[FREED_KEPT][add];
        level_freed[1][add] = level_commit[FREED_KEPT][add];
      end
      level_based[add] = diff ? level_freed[1][add] : level_freed[0][add];
      tail_based[add]  = diff ? commit_ahead[add] : tail_ahead[add];
    end
  end

  // The new entries settle last, the allocation after the recorded interrupt,
  // so they make the last two choices
  always_comb begin
    for (int allocated = 0; allocated < 2; allocated++) begin
      level_rec[allocated] = rec_irq ? level_based[allocated+1] : level_based[allocated];
      tail_rec[allocated]  = rec_irq ? tail_based[allocated+1] : tail_based[allocated];
    end
  end

  assign level_d = alloc ? level_rec[1] : level_rec[0];
  assign tail_d = alloc ? tail_rec[1] : tail_rec[0];
  assign alloc_ptr = tail_rec[0];

  assign free_d = drop_old ? free_ahead[FREED_DROP] :
      confirm ? free_ahead[FREED_BOUND] : free_ahead[FREED_KEPT];

  always_comb begin
    if (flush) begin
      commit_d = free_d;
    end else if (rec_irq) begin
      commit_d = tail_based[1];
    end else if (armed_q) begin
      commit_d = commit_q + ptr_t'(consume_replay) + ptr_t'(drop_old);
    end else begin
      commit_d = commit_q + ptr_t'(consume_normal);
    end
  end

  // Only an armed log without a difference stays armed, so the commit pointer is
  // compared here for that case alone
  always_comb begin
    for (int add = 0; add < ADDS; add++) begin
      commit_end_ahead[add] = commit_ahead[add] == end_q;
    end
  end

  assign tail_end_ahead = tail_ahead[1] == end_q;

  always_comb begin
    if (rec_irq) begin
      commit_end = tail_end_ahead;
    end else if (consume_replay && drop_old) begin
      commit_end = commit_end_ahead[2];
    end else if (consume_replay || drop_old) begin
      commit_end = commit_end_ahead[1];
    end else begin
      commit_end = commit_end_ahead[0];
    end
  end

  assign armed_d = flush ? ~level_d.empty : armed_q & ~diff & ~commit_end;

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
      diff_q       <= 1'b0;
    end else begin
      tail_q       <= tail_d;
      commit_q     <= commit_d;
      free_q       <= free_d;
      armed_q      <= armed_d;
      high_water_q <= level_d.high_water;
      full_q       <= level_d.full;
      irq_mask_q   <= level_d.irq_mask;
      diff_q       <= diff;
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
  // Replay
  // ==========================================================================
  logic [LOG_RAM_W-1:0] ram_rdata;
  logic                 rd_fill;
  logic [    PTR_W-1:0] rd_addr;

  bya_replay_log_replay #(
      .PTR_W(PTR_W)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .irq_i         (irq_i),
      .cfg_i         (cfg_i),
      .beat_i        (beat),
      .beat_idx_i    (beat_idx),
      .flush_i       (flush),
      .armed_q_i     (armed_q),
      .irq_mask_q_i  (irq_mask_q),
      .start_i       (free_d),
      .end_q_i       (end_q),
      .wr_i          (wr),
      .pend_valid_q_i(pend_valid_q),
      .pend_done_q_i (pend_done_q),
      .pend_ptr_q_i  (pend_ptr_q),
      .pend_entry_q_i(pend_entry_q),
      .pend_fill_i   (pend_fill),
      .done_i        (mem_log_done_d_i),
      .ram_rdata_i   (ram_rdata),
      .req_i         (mem_log_replay_req_d_i),
      .rd_o          (rd_fill),
      .rd_addr_o     (rd_addr),
      .consume_o     (consume_replay),
      .drop_o        (drop_old),
      .beat_diff_o   (beat_diff),
      .diff_o        (diff),
      .rsp_q_o       (log_mem_rsp_q_o),
      .irq_o         (log_stg_irq_d_o),
      .halt_o        (log_sync_irq_halt_d_o)
  );

  // ==========================================================================
  // RAM port
  // ==========================================================================
  // A completed read is written in the cycle after its data, ahead of any fill read
  bya_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(LOG_RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr | rd_fill),
      .we_i   (wr),
      .addr_i (wr ? wr_addr : rd_addr),
      .wdata_i(LOG_RAM_W'(wr_entry)),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // A replay difference is recovered, so the log reports no fault
  assign log_rcv_diff_q_o          = diff_q;
  assign log_sync_high_water_q_o   = high_water_q;
  assign log_mem_full_q_o          = full_q;
  assign log_mem_replay_q_o        = active_q;
  assign log_all_replay_active_q_o = active_q;

  // verilator lint_off UNUSEDSIGNAL
  // Consumption follows the unregistered beat, so the registered beat and the close count
  // are spare, as are the rollback controls this unit does not act on
  wire unused_inputs;
  assign unused_inputs = ^{sig_log_commit_q_i, sig_log_close_q_i.count, rcv_log_ctl_q_i};
  // verilator lint_on UNUSEDSIGNAL

endmodule
