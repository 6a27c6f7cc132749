// ============================================================================
// bya_store_fifo_fv.sv : proof harness for the store checkpoint FIFO
// ============================================================================

module bya_store_fifo_fv
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH       = 4,
    parameter bit          CHECK_ORDER = 1'b1,
    parameter bit          CHECK_FWD   = 1'b1,
    parameter int unsigned DRAIN_BOUND = 8,
    parameter bit          NARROW      = 1'b1
) (
    input logic clk_i,

    // core choices
    input logic              req_i,
    input logic              req_write_i,
    input logic [ADDR_W-1:0] req_addr_i,
    input logic [SIZE_W-1:0] req_size_i,
    input logic              commit_i,
    input logic              alu_commit_i,
    input logic [DATA_W-1:0] wdata_i,
    input logic [STRB_W-1:0] wstrb_i,

    // epoch and rollback choices
    input logic close_i,
    input logic confirm_i,
    input logic rollback_i,
    input logic restore_end_i,
    input logic confirmed_i,
    input logic apply_hold_i,

    // memory side
    input logic              awready_i,
    input logic              wready_i,
    input logic              bvalid_i,
    input logic              arready_i,
    input logic              rvalid_i,
    input logic [DATA_W-1:0] rdata_i,

    // watched byte of memory and a second word
    input logic [ADDR_W-3:0] watch_word_i,
    input logic [       1:0] watch_lane_i,
    input logic [ADDR_W-3:0] other_word_i
);

  localparam int unsigned QUEUE = DEPTH + 1;
  localparam int unsigned QIDX_W = $clog2(QUEUE + 1);
  localparam int unsigned READS = 4;
  localparam int unsigned RIDX_W = $clog2(READS + 1);
  localparam int unsigned BOUND_W = $clog2(DRAIN_BOUND + 1);

  // Lane select written as a mux, because a variable part-select leaves
  // undefined bits in the proof model
  function automatic logic [7:0] lane_of(logic [DATA_W-1:0] word, logic [1:0] lane);
    unique case (lane)
      2'd0:    return word[7:0];
      2'd1:    return word[15:8];
      2'd2:    return word[23:16];
      default: return word[31:24];
    endcase
  endfunction

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // ==========================================================================
  // Fixed configuration and quiet inputs
  // ==========================================================================
  bya_cfg_t        cfg;
  bya_data_req_t   chk_req;
  bya_core_in_t    chk_core_in;
  bya_replay_rsp_t log_rsp;

  assign cfg         = CFG_RESET;
  assign chk_req     = '0;
  assign chk_core_in = '{halt: 1'b1, default: '0};
  assign log_rsp     = '0;

  // Watched address, lane and second word are free but stable, in normal memory
  logic [ADDR_W-3:0] watch_word_q;
  logic [       1:0] watch_lane_q;
  logic [ADDR_W-3:0] other_word_q;

  always_ff @(posedge clk_i) begin
    watch_word_q <= watch_word_i;
    watch_lane_q <= watch_lane_i;
    other_word_q <= other_word_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (watch_word_i == watch_word_q);
      assume (watch_lane_i == watch_lane_q);
      assume (other_word_i == other_word_q);
    end
    assume (!in_region({watch_word_i, 2'b00}, cfg.dev_base, cfg.dev_mask));
    assume (!in_region({watch_word_i, 2'b00}, cfg.act_base, cfg.act_mask));
    assume (!in_region({other_word_i, 2'b00}, cfg.dev_base, cfg.dev_mask));
    assume (!in_region({other_word_i, 2'b00}, cfg.act_base, cfg.act_mask));
  end

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  bya_commit_beat_t                commit;
  bya_fetch_req_t                  fetch_req;
  bya_data_req_t                   data_req;
  bya_core_in_t                    core_in_q;
  bya_epoch_id_t                   open_epoch_q;
  bya_instr_idx_t                  pri_idx_q;
  bya_epoch_event_t                confirm;
  bya_rollback_t                   ctl;

  bya_core_in_t                    mem_stg_bundle_d_o;
  bya_mem_status_t                 mem_sync_status_q_o;
  bya_fault_t                      mem_rcv_fault_q_o;
  logic                            mem_rcv_werr_q_o;
  logic               [ADDR_W-1:0] mem_rcv_werr_addr_q_o;
  bya_devread_alloc_t              mem_log_alloc_d_o;
  bya_devread_done_t               mem_log_done_d_o;
  bya_devread_alloc_t              mem_log_replay_req_d_o;

  logic                            axi_awvalid_o;
  logic               [ADDR_W-1:0] axi_awaddr_o;
  logic               [       2:0] axi_awprot_o;
  logic               [       7:0] axi_awlen_o;
  logic               [       2:0] axi_awsize_o;
  logic               [       1:0] axi_awburst_o;
  logic                            axi_wvalid_o;
  logic               [DATA_W-1:0] axi_wdata_o;
  logic               [STRB_W-1:0] axi_wstrb_o;
  logic                            axi_wlast_o;
  logic                            axi_bready_o;
  logic                            axi_arvalid_o;
  logic               [ADDR_W-1:0] axi_araddr_o;
  logic               [       2:0] axi_arprot_o;
  logic               [       7:0] axi_arlen_o;
  logic               [       2:0] axi_arsize_o;
  logic               [       1:0] axi_arburst_o;
  logic                            axi_rready_o;
  logic               [DATA_W-1:0] axi_rdata;

  assign fetch_req = '0;

  bya_store_fifo #(
      .DEPTH(DEPTH)
  ) u_store_fifo (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (cfg),
      .pri_mem_commit_i       (commit),
      .pri_mem_fetch_req_i    (fetch_req),
      .pri_mem_data_req_i     (data_req),
      .chk_mem_data_req_i     (chk_req),
      .pri_mem_core_in_i      (core_in_q),
      .chk_mem_core_in_i      (chk_core_in),
      .sync_mem_epoch_q_i     (open_epoch_q),
      .sync_mem_pri_idx_q_i   (pri_idx_q),
      .sync_mem_chk_idx_q_i   ('0),
      .sync_mem_confirmed_q_i (confirmed_i),
      .sync_mem_apply_hold_q_i(apply_hold_i),
      .sig_mem_confirm_q_i    (confirm),
      .rcv_mem_ctl_q_i        (ctl),
      .log_mem_full_q_i       (1'b0),
      .log_mem_replay_q_i     (1'b0),
      .log_mem_rsp_q_i        (log_rsp),
      .mem_stg_bundle_d_o     (mem_stg_bundle_d_o),
      .mem_sync_status_q_o    (mem_sync_status_q_o),
      .mem_rcv_fault_q_o      (mem_rcv_fault_q_o),
      .mem_rcv_werr_q_o       (mem_rcv_werr_q_o),
      .mem_rcv_werr_addr_q_o  (mem_rcv_werr_addr_q_o),
      .mem_log_alloc_d_o      (mem_log_alloc_d_o),
      .mem_log_done_d_o       (mem_log_done_d_o),
      .mem_log_replay_req_d_o (mem_log_replay_req_d_o),
      .axi_awvalid_o          (axi_awvalid_o),
      .axi_awready_i          (awready_i),
      .axi_awaddr_o           (axi_awaddr_o),
      .axi_awprot_o           (axi_awprot_o),
      .axi_awlen_o            (axi_awlen_o),
      .axi_awsize_o           (axi_awsize_o),
      .axi_awburst_o          (axi_awburst_o),
      .axi_wvalid_o           (axi_wvalid_o),
      .axi_wready_i           (wready_i),
      .axi_wdata_o            (axi_wdata_o),
      .axi_wstrb_o            (axi_wstrb_o),
      .axi_wlast_o            (axi_wlast_o),
      .axi_bvalid_i           (bvalid_i),
      .axi_bready_o           (axi_bready_o),
      .axi_bresp_i            (2'b00),
      .axi_arvalid_o          (axi_arvalid_o),
      .axi_arready_i          (arready_i),
      .axi_araddr_o           (axi_araddr_o),
      .axi_arprot_o           (axi_arprot_o),
      .axi_arlen_o            (axi_arlen_o),
      .axi_arsize_o           (axi_arsize_o),
      .axi_arburst_o          (axi_arburst_o),
      .axi_rvalid_i           (rvalid_i),
      .axi_rready_o           (axi_rready_o),
      .axi_rdata_i            (axi_rdata),
      .axi_rresp_i            (2'b00),
      .axi_rlast_i            (1'b1)
  );

  // ==========================================================================
  // Rollback sequence: halt, flush pulse, restore, release
  // ==========================================================================
  typedef enum logic [1:0] {
    RB_IDLE,
    RB_HALT,
    RB_FLUSH,
    RB_RESTORE
  } rb_state_e;

  rb_state_e rb_q;
  logic      flush;
  logic      halt_both;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rb_q <= RB_IDLE;
    else begin
      unique case (rb_q)
        RB_IDLE:    if (rollback_i) rb_q <= RB_HALT;
        RB_HALT:    rb_q <= RB_FLUSH;
        RB_FLUSH:   rb_q <= RB_RESTORE;
        RB_RESTORE: if (restore_end_i) rb_q <= RB_IDLE;
        default:    rb_q <= RB_IDLE;
      endcase
    end
  end

  assign flush     = rb_q == RB_FLUSH;
  assign halt_both = rb_q != RB_IDLE;

  always_comb begin
    ctl              = '0;
    ctl.hold_confirm = halt_both;
    ctl.halt_both    = halt_both;
    ctl.flush        = flush;
    ctl.recovery     = halt_both;
  end

  // ==========================================================================
  // Epochs: open id, closed and unconfirmed count, confirm of the oldest
  // ==========================================================================
  logic          [1:0] unconf_q;
  logic                do_close;
  logic                do_confirm;
  bya_epoch_id_t       oldest;

  assign do_close   = close_i && unconf_q != 2'd3 && !halt_both;
  assign do_confirm = confirm_i && unconf_q != 2'd0 && !halt_both;
  assign oldest     = open_epoch_q - bya_epoch_id_t'(unconf_q);

  always_comb begin
    confirm       = '0;
    confirm.valid = do_confirm;
    confirm.epoch = oldest;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_epoch_q <= '0;
      unconf_q     <= '0;
    end else if (flush) begin
      unconf_q <= '0;
    end else begin
      if (do_close) open_epoch_q <= open_epoch_q + 1'b1;
      unconf_q <= unconf_q + 2'(do_close) - 2'(do_confirm);
    end
  end

  // Halt reaches the core one cycle later, through the stagger register
  logic halt_d;

  assign halt_d = halt_both || rollback_i || (unconf_q + 2'(do_close) - 2'(do_confirm)) == 2'd3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) core_in_q <= '0;
    else begin
      core_in_q      <= mem_stg_bundle_d_o;
      core_in_q.halt <= halt_d;
      core_in_q.irq  <= '0;
    end
  end

  // ==========================================================================
  // Core: one data request at a time, commit after the response
  // ==========================================================================
  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_REQ,
    CORE_WAIT,
    CORE_COMMIT
  } core_state_e;

  core_state_e   core_q;
  bya_data_req_t req_q;
  logic          handshake;
  logic          response;
  logic          can_commit;
  logic          store_commit;

  logic          present_new;

  // a new request may follow the previous commit in the next cycle
  assign present_new = core_q == CORE_IDLE && req_i && !core_in_q.halt && !alu_commit_i && !flush;
  assign handshake = data_req.valid && core_in_q.data_ready;
  assign response = core_in_q.data_rsp_valid && rb_q == RB_IDLE;
  assign can_commit = !core_in_q.halt;

  // Two symbolic words and two-bit byte values are enough to tell stores
  // apart, and keep the proof small
  localparam logic [DATA_W-1:0] BYTE_HIGH = 32'hFCFC_FCFC;

  always_comb begin
    if (NARROW) begin
      assume (req_addr_i[ADDR_W-1:2] == watch_word_i || req_addr_i[ADDR_W-1:2] == other_word_i);
      assume ((wdata_i & BYTE_HIGH) == '0);
      assume ((rdata_i & BYTE_HIGH) == '0);
    end
  end

  // Loads go to normal memory only
  always_comb begin
    if (req_i && !req_write_i) begin
      assume (!in_region(req_addr_i, cfg.dev_base, cfg.dev_mask));
      assume (!in_region(req_addr_i, cfg.act_base, cfg.act_mask));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_q <= CORE_IDLE;
      req_q  <= '0;
    end else if (flush) begin
      core_q <= CORE_IDLE;
      req_q  <= '0;
    end else begin
      unique case (core_q)
        CORE_IDLE:
        if (present_new) begin
          core_q <= handshake ? CORE_WAIT : CORE_REQ;
          req_q  <= data_req;
        end
        CORE_REQ:    if (handshake) core_q <= CORE_WAIT;
        CORE_WAIT:   if (response) core_q <= CORE_COMMIT;
        CORE_COMMIT: if (commit_i && can_commit) core_q <= CORE_IDLE;
        default:     core_q <= CORE_IDLE;
      endcase
    end
  end

  always_comb begin
    data_req = '0;
    if (present_new) begin
      data_req.valid = 1'b1;
      data_req.write = req_write_i;
      data_req.size  = req_write_i ? req_size_i : 2'd2;
      data_req.addr  = req_addr_i;
    end else if (core_q == CORE_REQ && !core_in_q.halt) begin
      data_req = req_q;
    end
  end

  // Commit beat: the memory instruction after its response, or a plain one
  assign store_commit = core_q == CORE_COMMIT && commit_i && can_commit && req_q.write && !flush;

  always_comb begin
    commit = '0;
    commit.valid     = !flush && can_commit
                     && ((core_q == CORE_COMMIT && commit_i) || (core_q == CORE_IDLE && alu_commit_i));
    commit.last = commit.valid;
    commit.mem_valid = core_q == CORE_COMMIT;
    commit.mem_write = req_q.write;
    commit.mem_size = req_q.size;
    commit.mem_addr = req_q.addr;
    commit.mem_wdata = wdata_i;
    commit.mem_wstrb = req_q.write ? wstrb_i : '0;
    if (!commit.valid) commit = '0;
  end

  always_comb begin
    if (store_commit) assume (wstrb_i != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pri_idx_q <= '0;
    else if (commit.valid) pri_idx_q <= pri_idx_q + 1'b1;
  end

  // ==========================================================================
  // Store properties and the shadow of committed stores
  // ==========================================================================
  // The property checker of the simulations keeps the shadow and holds the
  // store order, drain and entry properties, so they are proved as written
  // there. Its load checks are replaced here by in-order memory.
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic answered_store_q;

  assign aw_fire = axi_awvalid_o && awready_i;
  assign w_fire  = axi_wvalid_o && wready_i;
  assign b_fire  = bvalid_i && axi_bready_o;

  bya_store_fifo_prop_chk #(
      .DEPTH      (DEPTH),
      .DRAIN_BOUND(DRAIN_BOUND),
      .LOAD_CHECKS(1'b0)
  ) u_prop (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .pri_mem_commit_i   (commit),
      .pri_mem_data_req_i (data_req),
      .pri_mem_core_in_i  (core_in_q),
      .sync_mem_epoch_q_i (open_epoch_q),
      .sig_mem_confirm_q_i(confirm),
      .rcv_mem_ctl_q_i    (ctl),
      .mem_stg_bundle_d_o (mem_stg_bundle_d_o),
      .axi_awvalid_o      (axi_awvalid_o),
      .axi_awready_i      (awready_i),
      .axi_awaddr_o       (axi_awaddr_o),
      .axi_awprot_o       (axi_awprot_o),
      .axi_awlen_o        (axi_awlen_o),
      .axi_awburst_o      (axi_awburst_o),
      .axi_wvalid_o       (axi_wvalid_o),
      .axi_wready_i       (wready_i),
      .axi_wdata_o        (axi_wdata_o),
      .axi_wstrb_o        (axi_wstrb_o),
      .axi_wlast_o        (axi_wlast_o),
      .axi_bvalid_i       (bvalid_i),
      .axi_bready_o       (axi_bready_o),
      .head_q             (u_store_fifo.u_entries.head_q),
      .drain_q            (u_store_fifo.u_entries.drain_q),
      .confirm_q          (u_store_fifo.u_entries.confirm_q),
      .tail_q             (u_store_fifo.u_entries.tail_q),
      .epoch_count_q      (u_store_fifo.u_entries.epoch_count_q),
      .entry_state        ((2 * DEPTH)'(u_store_fifo.u_entries.state_q)),
      .entry_word         (u_store_fifo.u_entries.word_q),
      .entry_data         (u_store_fifo.u_entries.data_q),
      .entry_strb         (u_store_fifo.u_entries.strb_q),
      .entry_epoch        (u_store_fifo.u_entries.epoch_q),
      .superseded_q       (u_store_fifo.u_entries.superseded_q),
      .final_q            (u_store_fifo.u_entries.final_q),
      .superseder_q       (u_store_fifo.u_entries.superseder_q),
      .reserved_q         (u_store_fifo.reserved_q),
      .write_count_q      (u_store_fifo.u_drain.outstanding_q)
  );

  // B only for a write whose address and data have both been accepted
  always_comb begin
    assume (!bvalid_i || (u_prop.aw_ptr_q != '0 && u_prop.w_ptr_q != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) answered_store_q <= 1'b0;
    else if (flush || store_commit) answered_store_q <= 1'b0;
    else if (response && req_q.write && core_q == CORE_WAIT) answered_store_q <= 1'b1;
  end

  // ==========================================================================
  // Memory: writes take effect at B, reads sample at AR
  // ==========================================================================
  logic [       7:0] memory_q;
  logic [       7:0] arch_q;
  logic [       7:0] read_byte_q [READS];
  logic              read_watch_q[READS];
  logic [RIDX_W-1:0] reads_q;
  logic              ar_fire;
  logic              r_fire;
  logic [       7:0] head_byte;
  logic              head_hits;

  assign ar_fire = axi_arvalid_o && arready_i;
  assign r_fire = rvalid_i && axi_rready_o;
  assign head_hits = u_prop.shadow_q[0].word == watch_word_q && u_prop.shadow_q[0].strb[watch_lane_q];
  assign head_byte = lane_of(u_prop.shadow_q[0].data, watch_lane_q);

  always_comb begin
    assume (!rvalid_i || reads_q != '0);
    assume (!arready_i || reads_q != RIDX_W'(READS));
    axi_rdata = rdata_i;
    for (int b = 0; b < STRB_W; b++) begin
      if (read_watch_q[0] && watch_lane_q == 2'(b)) axi_rdata[8*b+:8] = read_byte_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_q <= '0;
      reads_q  <= '0;
    end else begin
      automatic logic [RIDX_W-1:0] n;
      n = reads_q;
      if (r_fire) begin
        for (int i = 0; i < READS - 1; i++) begin
          read_byte_q[i]  <= read_byte_q[i+1];
          read_watch_q[i] <= read_watch_q[i+1];
        end
        n = n - 1'b1;
      end
      if (ar_fire) begin
        read_byte_q[n]  <= memory_q;
        read_watch_q[n] <= axi_araddr_o[ADDR_W-1:2] == watch_word_q;
        n = n + 1'b1;
      end
      reads_q <= n;
      if (b_fire && head_hits) memory_q <= head_byte;
    end
  end

  // In-order memory as the program sees it: memory plus every store kept
  always_comb begin
    automatic logic [7:0] value;
    value = memory_q;
    for (int i = 0; i < QUEUE; i++) begin
      if (QIDX_W'(i) < u_prop.shadow_n_q && u_prop.shadow_q[i].word == watch_word_q
          && u_prop.shadow_q[i].strb[watch_lane_q])
        value = lane_of(u_prop.shadow_q[i].data, watch_lane_q);
    end
    arch_q = value;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_ni && CHECK_ORDER) begin
      assert (32'(u_prop.shadow_n_q) + 32'(answered_store_q) <= DEPTH);
    end
    if (rst_ni && CHECK_FWD) begin
      // load data equals in-order memory at the watched byte
      assert (!(response && core_q == CORE_WAIT && !req_q.write
                && req_q.addr[ADDR_W-1:2] == watch_word_q)
              || lane_of(
          core_in_q.data_rsp_data, watch_lane_q
      ) == arch_q);
      assert (!(response && core_q == CORE_WAIT) || !core_in_q.data_rsp_err);
      assert (!axi_arvalid_o || (axi_arlen_o == '0 && axi_arburst_o == 2'b01 && axi_arprot_o == '0));
    end
    if (rst_ni) begin
      // no response without a request
      assert (!response || core_q == CORE_WAIT);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // The harness state is tied to the unit's request state and to the shadow
  // of the property checker, whose own assertions tie it to the entries, so
  // that k-induction closes. The encodings below are those of the unit's
  // state enums.
  localparam int unsigned RQ_PTR_W = $clog2(READ_OUTSTANDING);

  localparam logic [2:0] REQ_IDLE = 3'd0;
  localparam logic [2:0] REQ_STORE = 3'd1;
  localparam logic [2:0] REQ_LOAD = 3'd2;
  localparam logic [2:0] REQ_READ = 3'd6;
  localparam logic [2:0] READ_LOAD = 3'd1;
  localparam logic [2:0] READ_DROPPED = 3'd3;

  logic [       2:0] request_state;
  logic              reserved;
  logic              rsp_q;
  logic [RQ_PTR_W:0] read_count;

  assign request_state = u_store_fifo.request_state_q;
  assign reserved      = u_store_fifo.reserved_q;
  assign rsp_q         = core_in_q.data_rsp_valid;
  assign read_count    = u_store_fifo.u_read.read_tail_q - u_store_fifo.u_read.read_head_q;

  // Unconfirmed stores carry live epochs, oldest first
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < QUEUE; k++) begin
        if (QIDX_W'(k) < u_prop.shadow_n_q && !u_prop.shadow_q[k].confirmed) begin
          assert (2'(u_prop.shadow_q[k].epoch - oldest) <= unconf_q);
          for (int j = k + 1; j < QUEUE; j++) begin
            if (QIDX_W'(j) < u_prop.shadow_n_q) begin
              assert (!u_prop.shadow_q[j].confirmed);
              assert (2'(u_prop.shadow_q[k].epoch - oldest) <= 2'(u_prop.shadow_q[j].epoch - oldest));
            end
          end
        end
      end
    end
  end

  // Drain state of the property checker and the unit
  always_comb begin
    if (rst_ni) begin
      assert (32'(u_prop.writes_open_q) == 32'(u_prop.aw_ptr_q));
      assert (u_prop.wait_q <= BOUND_W'(1));
      assert (!u_store_fifo.u_drain.b_ready_q || u_store_fifo.active_q);
      if (!u_store_fifo.active_q) begin
        assert (u_prop.shadow_n_q == '0 && u_prop.wait_q == '0 && core_q == CORE_IDLE
                && reads_q == '0);
      end
    end
  end

  // Core against the request state
  always_comb begin
    if (rst_ni) begin
      assert (rb_q == RB_IDLE || core_in_q.halt);
      assert (rb_q != RB_RESTORE || core_q == CORE_IDLE);
      assert (!core_in_q.data_ready || u_store_fifo.active_q);
      assert (request_state == REQ_IDLE || request_state == REQ_STORE
              || request_state == REQ_LOAD || request_state == REQ_READ);
      assert (!rsp_q || core_q == CORE_WAIT);
      if (core_q != CORE_IDLE) begin
        assert (req_q.valid);
        if (NARROW) begin
          assert (req_q.addr[ADDR_W-1:2] == watch_word_q || req_q.addr[ADDR_W-1:2] == other_word_q);
        end
        if (!req_q.write) begin
          assert (req_q.size == 2'd2);
          assert (!in_region(req_q.addr, cfg.dev_base, cfg.dev_mask));
          assert (!in_region(req_q.addr, cfg.act_base, cfg.act_mask));
        end
      end
      if (request_state != REQ_IDLE) begin
        assert (u_store_fifo.request_q.addr == req_q.addr);
        assert (u_store_fifo.request_q.size == req_q.size);
      end
      assert (answered_store_q == (core_q == CORE_COMMIT && req_q.write));
      if (core_q == CORE_IDLE || core_q == CORE_REQ || core_q == CORE_COMMIT) begin
        assert (request_state == REQ_IDLE);
      end
      if (core_q == CORE_IDLE || core_q == CORE_REQ) assert (!reserved);
      if (core_q == CORE_COMMIT) assert (reserved == req_q.write);
      if (core_q == CORE_WAIT && req_q.write) begin
        assert (request_state == REQ_IDLE || request_state == REQ_STORE);
        assert (request_state == REQ_STORE ? !reserved && !rsp_q
                                           : reserved && (rsp_q || rb_q != RB_IDLE));
      end
      if (core_q == CORE_WAIT && !req_q.write) begin
        assert (!reserved);
        assert (request_state != REQ_STORE);
        if (request_state == REQ_IDLE) assert (rsp_q || rb_q != RB_IDLE);
      end
    end
  end

  // Reads: loads only, and one live load read while the request waits on it
  always_comb begin
    if (rst_ni) begin
      automatic int unsigned loads;
      loads = 0;
      assert (u_store_fifo.u_read.fetch_head_q == u_store_fifo.u_read.fetch_tail_q);
      assert (u_store_fifo.u_read.fetch_owed_q == '0);
      assert (32'(read_count) == 32'(reads_q) + 32'(u_store_fifo.u_read.ar_valid_q));
      assert (32'(reads_q) <= READS);
      for (int i = 0; i < READ_OUTSTANDING; i++) begin
        automatic logic [RQ_PTR_W-1:0] index;
        automatic logic [2:0] kind;
        index = RQ_PTR_W'(u_store_fifo.u_read.read_head_q + (RQ_PTR_W + 1)'(i));
        kind  = u_store_fifo.u_read.kind_q[index];
        assert (kind == READ_LOAD || kind == READ_DROPPED);
        if ((RQ_PTR_W + 1)'(i) < read_count && kind == READ_LOAD) begin
          assert ((RQ_PTR_W + 1)'(i + 1) == read_count);
          loads++;
        end
      end
      assert (loads == 32'(request_state == REQ_READ));
    end
  end

  // Load forwarding: lookup hits, forwarded byte and bus byte of the one
  // outstanding load against in-order memory
  logic             watch_load;
  logic [DEPTH-1:0] watch_hits;
  logic             load_fwd;
  logic             covered;

  assign watch_load = req_q.addr[ADDR_W-1:2] == watch_word_q;
  assign watch_hits = u_store_fifo.u_fwd.hit_s1_q[watch_lane_q];
  assign load_fwd   = u_store_fifo.u_fwd.s1_valid_q ? |watch_hits
                                                    : u_store_fifo.u_fwd.fwd_mask_q_o[watch_lane_q];

  always_comb begin
    covered = 1'b0;
    for (int k = 0; k < QUEUE; k++) begin
      if (QIDX_W'(k) < u_prop.shadow_n_q && u_prop.shadow_q[k].word == watch_word_q
          && u_prop.shadow_q[k].strb[watch_lane_q])
        covered = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && CHECK_FWD) begin
      if (u_store_fifo.u_fwd.s1_valid_q) begin
        assert (request_state == REQ_READ);
        assert (u_store_fifo.u_read.ar_valid_q);
        if (watch_load) begin
          assert ((watch_hits & (watch_hits - 1'b1)) == '0);
          assert (|watch_hits || !covered);
          for (int i = 0; i < DEPTH; i++) begin
            if (watch_hits[i]) begin
              assert (lane_of(u_store_fifo.u_entries.data_q[i], watch_lane_q) == arch_q);
            end
          end
        end
      end
      if (request_state == REQ_READ && !u_store_fifo.u_fwd.s1_valid_q && watch_load) begin
        if (u_store_fifo.u_fwd.fwd_mask_q_o[watch_lane_q]) begin
          assert (lane_of(u_store_fifo.u_fwd.fwd_data_q_o, watch_lane_q) == arch_q);
        end else begin
          assert (!covered);
        end
      end
      if (request_state == REQ_READ) begin
        if (u_store_fifo.u_read.ar_valid_q) begin
          assert (u_store_fifo.u_read.ar_addr_q[ADDR_W-1:2] == req_q.addr[ADDR_W-1:2]);
        end else begin
          assert (reads_q != '0);
          for (int i = 0; i < READS; i++) begin
            if (RIDX_W'(i + 1) == reads_q) begin
              assert (read_watch_q[i] == watch_load);
              if (watch_load && !load_fwd) assert (read_byte_q[i] == memory_q);
            end
          end
        end
      end
      if (rsp_q && core_q == CORE_WAIT && !req_q.write && watch_load) begin
        assert (lane_of(core_in_q.data_rsp_data, watch_lane_q) == arch_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  logic load_response;
  logic store_then_load_q;

  assign load_response = response && core_q == CORE_WAIT && !req_q.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) store_then_load_q <= 1'b0;
    else if (store_commit) store_then_load_q <= 1'b1;
    else if (!(core_q == CORE_WAIT && !req_q.write) && core_q != CORE_IDLE)
      store_then_load_q <= 1'b0;
  end

  always_comb begin
    if (rst_ni) begin
      cover (w_fire && u_prop.shadow_n_q == QIDX_W'(DEPTH));
      cover (b_fire && flush);
      cover (load_response && arch_q != memory_q && req_q.addr[ADDR_W-1:2] == watch_word_q);
      cover (load_response && store_then_load_q && arch_q != memory_q
             && req_q.addr[ADDR_W-1:2] == watch_word_q);
      cover (aw_fire && rb_q == RB_RESTORE && u_prop.shadow_n_q > 1);
    end
  end

endmodule
