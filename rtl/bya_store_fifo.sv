// ============================================================================
// bya_store_fifo.sv : store checkpoint FIFO and AXI memory path
// ============================================================================

module bya_store_fifo
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = STORE_FIFO_DEPTH
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only some fields of the shared structs are used
    // verilator lint_off UNUSEDSIGNAL
    input  bya_cfg_t                        cfg_i,
    input  bya_commit_beat_t                pri_mem_commit_i,
    input  bya_fetch_req_t                  pri_mem_fetch_req_i,
    input  bya_data_req_t                   pri_mem_data_req_i,
    input  bya_data_req_t                   chk_mem_data_req_i,
    input  bya_core_in_t                    pri_mem_core_in_i,
    input  bya_core_in_t                    chk_mem_core_in_i,
    input  bya_epoch_id_t                   sync_mem_epoch_q_i,
    input  bya_instr_idx_t                  sync_mem_pri_idx_q_i,
    input  bya_instr_idx_t                  sync_mem_chk_idx_q_i,
    input  logic                            sync_mem_confirmed_q_i,
    input  logic                            sync_mem_apply_hold_q_i,
    input  bya_epoch_event_t                sig_mem_confirm_q_i,
    input  bya_rollback_t                   rcv_mem_ctl_q_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            log_mem_full_q_i,
    input  logic                            log_mem_replay_q_i,
    input  bya_replay_rsp_t                 log_mem_rsp_q_i,
    output bya_core_in_t                    mem_stg_bundle_d_o,
    output bya_mem_status_t                 mem_sync_status_q_o,
    output bya_fault_t                      mem_rcv_fault_q_o,
    output logic                            mem_rcv_werr_q_o,
    output logic               [ADDR_W-1:0] mem_rcv_werr_addr_q_o,
    output bya_devread_alloc_t              mem_log_alloc_d_o,
    output bya_devread_done_t               mem_log_done_d_o,
    output bya_devread_alloc_t              mem_log_replay_req_d_o,

    output logic              axi_awvalid_o,
    input  logic              axi_awready_i,
    output logic [ADDR_W-1:0] axi_awaddr_o,
    output logic [       2:0] axi_awprot_o,
    output logic [       7:0] axi_awlen_o,
    output logic [       2:0] axi_awsize_o,
    output logic [       1:0] axi_awburst_o,
    output logic              axi_wvalid_o,
    input  logic              axi_wready_i,
    output logic [DATA_W-1:0] axi_wdata_o,
    output logic [STRB_W-1:0] axi_wstrb_o,
    output logic              axi_wlast_o,
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,
    input  logic [       1:0] axi_bresp_i,
    output logic              axi_arvalid_o,
    input  logic              axi_arready_i,
    output logic [ADDR_W-1:0] axi_araddr_o,
    output logic [       2:0] axi_arprot_o,
    output logic [       7:0] axi_arlen_o,
    output logic [       2:0] axi_arsize_o,
    output logic [       1:0] axi_arburst_o,
    input  logic              axi_rvalid_i,
    output logic              axi_rready_o,
    input  logic [DATA_W-1:0] axi_rdata_i,
    input  logic [       1:0] axi_rresp_i,
    input  logic              axi_rlast_i
);

  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(STORE_FIFO_DEPTH + 1);
  // The high-water mark scales with a reduced FIFO (proofs run at DEPTH 4)
  localparam int unsigned HIGH_WATER = (STORE_HIGH_WATER * DEPTH) / STORE_FIFO_DEPTH;
  localparam int unsigned TIMER_W = DELAY_W + 2;

  if (DEPTH < 2 || (2 ** PTR_W) != DEPTH || DEPTH > STORE_FIFO_DEPTH) begin : g_depth_check
    $error("DEPTH must be a power of two between 2 and STORE_FIFO_DEPTH");
  end

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_STORE,
    REQ_LOAD,
    REQ_DEVICE,
    REQ_HELD,
    REQ_REPLAY,
    REQ_READ
  } request_state_e;

  typedef struct packed {
    logic [SIZE_W-1:0] size;
    logic [ADDR_W-1:0] addr;
    bya_instr_idx_t    idx;
  } held_request_t;

  // ==========================================================================
  // Control
  // ==========================================================================
  logic active_q;
  logic flush;
  logic safe_state;
  logic intake_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  assign flush       = rcv_mem_ctl_q_i.flush;
  assign safe_state  = rcv_mem_ctl_q_i.safe_state;
  assign intake_open = active_q && !rcv_mem_ctl_q_i.halt_both && !safe_state && !flush;

  // ==========================================================================
  // Primary data request
  // ==========================================================================
  request_state_e request_state_q, request_state_d;
  held_request_t request_q;
  logic          data_accept;
  logic          request_idle;
  logic          request_store;
  logic          request_load;
  logic          request_replay;
  logic          request_device_state;
  logic          request_held_state;
  logic          request_read;
  logic          fetch_accept;
  logic          request_device;
  logic          request_spec;
  logic          accept_store;
  logic          accept_load;
  logic          accept_device;
  logic          apply_hold;

  assign fetch_accept = pri_mem_fetch_req_i.valid && pri_mem_core_in_i.fetch_ready && intake_open;
  assign data_accept  = pri_mem_data_req_i.valid && pri_mem_core_in_i.data_ready && intake_open &&
                        request_idle;

  assign request_device = device_class(pri_mem_data_req_i.addr, cfg_i);
  assign request_spec = in_spec_window(
      pri_mem_data_req_i.addr, cfg_i.spec_en, cfg_i.spec_base, cfg_i.spec_mask
  );
  assign apply_hold = sync_mem_apply_hold_q_i;
  assign accept_store = data_accept && pri_mem_data_req_i.write;
  assign accept_load = data_accept && !pri_mem_data_req_i.write && !request_device;
  assign accept_device = data_accept && !pri_mem_data_req_i.write && request_device;

  always_ff @(posedge clk_i) begin
    if (data_accept) begin
      request_q.size <= pri_mem_data_req_i.size;
      request_q.addr <= pri_mem_data_req_i.addr;
      request_q.idx  <= sync_mem_pri_idx_q_i;
    end
  end

  // ==========================================================================
  // Store slot reservation
  // ==========================================================================
  // The slot is reserved when the store request is answered and filled by the
  // commit beat of the same store, so a commit always finds room. A store beat
  // without a reservation breaks the port rules and is dropped rather than
  // written over a live entry.
  // A store that finds a slot is answered in its accept cycle. The decision
  // uses flops only, because the answer goes straight to the input register.
  logic           reserved_q;
  logic [PTR_W:0] entry_count;
  logic           entry_full;
  logic           can_reserve;
  logic           store_now;
  logic           store_held;
  logic           store_rsp;
  logic           store_push;
  logic           store_commit;
  logic           push_device;

  assign can_reserve = reserved_q || !entry_full;
  assign store_now = accept_store && can_reserve;
  assign store_held = (accept_store || request_store) && !can_reserve && !flush;
  assign store_rsp = (request_store && can_reserve && !flush) || store_now;
  assign store_commit = pri_mem_commit_i.valid && pri_mem_commit_i.last &&
                        pri_mem_commit_i.mem_valid && pri_mem_commit_i.mem_write;
  assign store_push = store_commit && reserved_q && !flush;
  assign push_device = device_class(pri_mem_commit_i.mem_addr, cfg_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reserved_q <= 1'b0;
    else if (flush || store_push) reserved_q <= 1'b0;
    else if (store_rsp) reserved_q <= 1'b1;
  end

  // ==========================================================================
  // Store entries
  // ==========================================================================
  logic                          drain_issue;
  logic                          drain_free;
  logic                          issue_valid;
  logic [WORD_W-1:0]             issue_word;
  logic [DATA_W-1:0]             issue_data;
  logic [STRB_W-1:0]             issue_strb;
  logic [WORD_W-1:0]             head_word;
  logic                          device_pending_q;
  logic                          device_unconfirmed_q;
  logic [ DEPTH-1:0][WORD_W-1:0] entry_word;
  logic [ DEPTH-1:0][DATA_W-1:0] entry_data;
  logic [ DEPTH-1:0][STRB_W-1:0] entry_live;

  bya_store_fifo_entries #(
      .DEPTH(DEPTH)
  ) u_entries (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .push_i                (store_push),
      .push_word_i           (pri_mem_commit_i.mem_addr[ADDR_W-1:2]),
      .push_data_i           (pri_mem_commit_i.mem_wdata),
      .push_strb_i           (pri_mem_commit_i.mem_wstrb),
      .push_epoch_i          (sync_mem_epoch_q_i),
      .push_device_i         (push_device),
      .confirm_i             (sig_mem_confirm_q_i),
      .flush_i               (flush),
      .issue_i               (drain_issue),
      .free_i                (drain_free),
      .count_o               (entry_count),
      .full_o                (entry_full),
      .issue_valid_o         (issue_valid),
      .issue_word_o          (issue_word),
      .issue_data_o          (issue_data),
      .issue_strb_o          (issue_strb),
      .head_word_o           (head_word),
      .device_pending_q_o    (device_pending_q),
      .device_unconfirmed_q_o(device_unconfirmed_q),
      .entry_word_o          (entry_word),
      .entry_data_o          (entry_data),
      .entry_live_o          (entry_live)
  );

  // ==========================================================================
  // Forwarding lookup
  // ==========================================================================
  logic              lookup;
  logic [WORD_W-1:0] lookup_word;
  logic [STRB_W-1:0] fwd_mask_q;
  logic [DATA_W-1:0] fwd_data_q;
  logic [ADDR_W-1:0] read_addr;
  logic [SIZE_W-1:0] read_size;

  // A load is searched in its accept cycle, so a store committed one cycle
  // earlier must already sit in its entry, which the commit edge guarantees.
  assign read_addr   = request_idle ? pri_mem_data_req_i.addr : request_q.addr;
  assign read_size   = request_idle ? pri_mem_data_req_i.size : request_q.size;
  assign lookup_word = read_addr[ADDR_W-1:2];

  bya_store_fifo_fwd #(
      .DEPTH(DEPTH)
  ) u_fwd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_i     (lookup),
      .lookup_word_i(lookup_word),
      .cancel_i     (flush),
      .entry_word_i (entry_word),
      .entry_data_i (entry_data),
      .entry_live_i (entry_live),
      .fwd_mask_q_o (fwd_mask_q),
      .fwd_data_q_o (fwd_data_q)
  );

  // ==========================================================================
  // Device-class load classes
  // ==========================================================================
  // A read in the window with nothing to wait for leaves in its acceptance
  // cycle. Its window and region compares run side by side on the request
  // address, so the issue path still holds a single compare. A read that waits
  // uses the registered window match instead. A request held for an apply
  // takes its class again from the new regions in the cycle the hold falls.
  logic spec_q;
  logic spec_now;
  logic device_push_q;
  logic reclassify;
  logic held_device;
  logic held_spec;
  logic replay_over_q;
  logic replay_miss;
  logic replay;

  assign reclassify = request_held_state && !apply_hold && !flush;
  assign held_device = device_class(request_q.addr, cfg_i);
  assign held_spec = in_spec_window(
      request_q.addr, cfg_i.spec_en, cfg_i.spec_base, cfg_i.spec_mask
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spec_q <= 1'b0;
    else if (data_accept) spec_q <= request_spec;
    else if (reclassify) spec_q <= held_spec;
  end

  // A miss from the log ends replay for this load and every later one, even
  // while the log still reports replay for a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) replay_over_q <= 1'b0;
    else if (flush || !log_mem_replay_q_i) replay_over_q <= 1'b0;
    else if (replay_miss) replay_over_q <= 1'b1;
  end

  assign replay = log_mem_replay_q_i && !replay_over_q;

  // The pending flag of the entries lags a push by two edges, and a load may be
  // accepted in the cycle after the commit of an older store. A device-class
  // push in the last cycle therefore holds the read here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) device_push_q <= 1'b0;
    else device_push_q <= store_push && push_device;
  end

  assign spec_now = accept_device && request_spec && !replay && !apply_hold && !device_pending_q &&
                    !device_push_q && !log_mem_full_q_i;

  // ==========================================================================
  // Device-class load checks
  // ==========================================================================
  // A checked read needs every older instruction confirmed and the checker's
  // own request for the same instruction. The checker's request is recorded
  // from acceptance on, through an apply hold or a replay request, because it
  // comes exactly D cycles after the primary's whatever the load's class.
  logic               checker_handshake;
  logic               checker_same_idx;
  logic               checker_match;
  logic               checker_ok_q;
  logic               devreq_fault_q;
  logic               listening;
  logic               watching;
  logic [TIMER_W-1:0] devreq_timer_q;
  logic [TIMER_W-1:0] devreq_limit;
  logic               devreq_fault;
  logic               checked_ready;
  logic               device_clear;
  logic               device_ready;
  logic               device_held;
  logic               replay_request;
  logic               held_for_apply;

  assign checker_handshake = chk_mem_data_req_i.valid && chk_mem_core_in_i.data_ready;
  assign checker_same_idx = checker_handshake && (sync_mem_chk_idx_q_i == request_q.idx);
  assign checker_match     = checker_same_idx && !chk_mem_data_req_i.write &&
                             (chk_mem_data_req_i.addr == request_q.addr) &&
                             (chk_mem_data_req_i.size == request_q.size);
  assign listening = (request_device_state || request_held_state || request_replay) &&
                     !checker_ok_q && !devreq_fault_q && !flush;
  assign watching = request_device_state && !replay && !spec_q && !apply_hold && !checker_ok_q &&
                    !devreq_fault_q && !flush;
  assign devreq_limit = TIMER_W'(cfg_i.delay) + TIMER_W'(DEVREQ_MARGIN);
  assign devreq_fault      = watching && (checker_same_idx ? !checker_match :
                                                             (devreq_timer_q >= devreq_limit));

  // The timer saturates, since a hold can last far past the limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checker_ok_q   <= 1'b0;
      devreq_fault_q <= 1'b0;
      devreq_timer_q <= '0;
    end else if (data_accept || flush) begin
      checker_ok_q   <= 1'b0;
      devreq_fault_q <= 1'b0;
      devreq_timer_q <= '0;
    end else begin
      if (listening) checker_ok_q <= checker_match;
      if (devreq_fault) devreq_fault_q <= 1'b1;
      if (listening && !(&devreq_timer_q)) devreq_timer_q <= devreq_timer_q + 1'b1;
    end
  end

  // The checker's match in this cycle may issue the read at once. This puts
  // one index and address compare in front of the read issue, and nothing else.
  assign device_clear   = request_device_state && !replay && !apply_hold && !device_pending_q &&
                          !log_mem_full_q_i && !devreq_fault_q;
  assign checked_ready = sync_mem_confirmed_q_i && (checker_ok_q || checker_match);
  assign device_ready = device_clear && (spec_q || checked_ready);
  assign held_for_apply = apply_hold && (request_device_state || request_held_state);

  // A read in the window that waits is counted from the cycle after its
  // acceptance, as any request other than a checked read.
  assign device_held = !flush && ((accept_device && (!request_spec || apply_hold)) ||
                                  request_held_state ||
                                  (request_device_state && !replay && !device_ready));
  assign replay_request = request_device_state && replay && !apply_hold && !flush;

  // ==========================================================================
  // Read path
  // ==========================================================================
  logic              data_read;
  logic              data_device;
  logic              device_issue;
  logic              data_grant;
  logic              fetch_credit_d;
  logic              fetch_pending;
  logic              fetch_rsp_valid;
  logic              load_rsp_valid;
  logic              device_rsp_valid;
  logic              device_rsp_orphan;
  logic              read_err;
  logic [DATA_W-1:0] read_data;
  logic [DATA_W-1:0] load_data;

  assign data_read    = !flush && (request_load || device_ready || accept_load || spec_now);
  assign data_device  = request_device_state || accept_device;
  assign device_issue = data_grant && data_device;
  assign lookup       = data_grant && !data_device;

  bya_store_fifo_read u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .active_i           (active_q),
      .flush_i            (flush),
      .safe_state_i       (safe_state),
      .fetch_accept_i     (fetch_accept),
      .fetch_addr_i       (pri_mem_fetch_req_i.addr),
      .data_read_i        (data_read),
      .data_device_i      (data_device),
      .data_addr_i        (read_addr),
      .data_size_i        (read_size),
      .data_grant_o       (data_grant),
      .fetch_credit_d_o   (fetch_credit_d),
      .fetch_pending_o    (fetch_pending),
      .fetch_rsp_valid_o  (fetch_rsp_valid),
      .load_rsp_valid_o   (load_rsp_valid),
      .device_rsp_valid_o (device_rsp_valid),
      .device_rsp_orphan_o(device_rsp_orphan),
      .rsp_err_o          (read_err),
      .rsp_data_o         (read_data),
      .axi_arvalid_o      (axi_arvalid_o),
      .axi_arready_i      (axi_arready_i),
      .axi_araddr_o       (axi_araddr_o),
      .axi_arprot_o       (axi_arprot_o),
      .axi_arlen_o        (axi_arlen_o),
      .axi_arsize_o       (axi_arsize_o),
      .axi_arburst_o      (axi_arburst_o),
      .axi_rvalid_i       (axi_rvalid_i),
      .axi_rready_o       (axi_rready_o),
      .axi_rdata_i        (axi_rdata_i),
      .axi_rresp_i        (axi_rresp_i),
      .axi_rlast_i        (axi_rlast_i)
  );

  // Forwarded bytes replace the bus bytes
  for (genvar b = 0; b < STRB_W; b++) begin : g_merge
    assign load_data[8*b+:8] = fwd_mask_q[b] ? fwd_data_q[8*b+:8] : read_data[8*b+:8];
  end

  // ==========================================================================
  // Store drain
  // ==========================================================================
  bya_store_fifo_drain u_drain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (active_q),
      .safe_state_i (safe_state),
      .issue_valid_i(issue_valid),
      .issue_word_i (issue_word),
      .issue_data_i (issue_data),
      .issue_strb_i (issue_strb),
      .head_word_i  (head_word),
      .issue_o      (drain_issue),
      .free_o       (drain_free),
      .werr_q_o     (mem_rcv_werr_q_o),
      .werr_addr_q_o(mem_rcv_werr_addr_q_o),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_awaddr_o (axi_awaddr_o),
      .axi_awprot_o (axi_awprot_o),
      .axi_awlen_o  (axi_awlen_o),
      .axi_awsize_o (axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_wvalid_o (axi_wvalid_o),
      .axi_wready_i (axi_wready_i),
      .axi_wdata_o  (axi_wdata_o),
      .axi_wstrb_o  (axi_wstrb_o),
      .axi_wlast_o  (axi_wlast_o),
      .axi_bvalid_i (axi_bvalid_i),
      .axi_bready_o (axi_bready_o),
      .axi_bresp_i  (axi_bresp_i)
  );

  // ==========================================================================
  // Request sequencing
  // ==========================================================================
  logic device_rsp;
  logic replay_rsp;

  assign device_rsp  = device_rsp_valid && !device_rsp_orphan && request_read;
  assign replay_rsp  = request_replay && log_mem_rsp_q_i.valid && !log_mem_rsp_q_i.miss && !flush;
  assign replay_miss = request_replay && log_mem_rsp_q_i.valid && log_mem_rsp_q_i.miss && !flush;

  always_comb begin
    request_state_d = request_state_q;
    unique case (request_state_q)
      REQ_IDLE: begin
        if (accept_store && !can_reserve) request_state_d = REQ_STORE;
        else if (accept_device && apply_hold) request_state_d = REQ_HELD;
        else if (accept_device) request_state_d = data_grant ? REQ_READ : REQ_DEVICE;
        else if (accept_load) request_state_d = data_grant ? REQ_READ : REQ_LOAD;
      end
      REQ_STORE: if (store_rsp) request_state_d = REQ_IDLE;
      REQ_LOAD:  if (data_grant) request_state_d = REQ_READ;
      REQ_DEVICE: begin
        if (apply_hold) request_state_d = REQ_HELD;
        else if (replay_request) request_state_d = REQ_REPLAY;
        else if (data_grant) request_state_d = REQ_READ;
      end
      REQ_HELD:  if (reclassify) request_state_d = held_device ? REQ_DEVICE : REQ_LOAD;
      REQ_REPLAY: begin
        if (replay_rsp) request_state_d = REQ_IDLE;
        else if (replay_miss) request_state_d = REQ_DEVICE;
      end
      REQ_READ:  if (load_rsp_valid || device_rsp) request_state_d = REQ_IDLE;
    endcase
    if (flush) request_state_d = REQ_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) request_state_q <= REQ_IDLE;
    else request_state_q <= request_state_d;
  end

  assign request_idle         = request_state_q == REQ_IDLE;
  assign request_store        = request_state_q == REQ_STORE;
  assign request_load         = request_state_q == REQ_LOAD;
  assign request_replay       = request_state_q == REQ_REPLAY;
  assign request_device_state = request_state_q == REQ_DEVICE;
  assign request_held_state   = request_state_q == REQ_HELD;
  assign request_read         = request_state_q == REQ_READ;

  // ==========================================================================
  // Replay log
  // ==========================================================================
  always_comb begin
    mem_log_alloc_d_o            = '0;
    mem_log_alloc_d_o.valid      = device_issue;
    mem_log_alloc_d_o.size       = read_size;
    mem_log_alloc_d_o.addr       = read_addr;
    mem_log_alloc_d_o.idx        = request_idle ? sync_mem_pri_idx_q_i : request_q.idx;

    mem_log_done_d_o             = '0;
    mem_log_done_d_o.valid       = device_rsp_valid;
    mem_log_done_d_o.err         = read_err;
    mem_log_done_d_o.data        = read_data;

    mem_log_replay_req_d_o       = '0;
    mem_log_replay_req_d_o.valid = replay_request;
    mem_log_replay_req_d_o.size  = request_q.size;
    mem_log_replay_req_d_o.addr  = request_q.addr;
    mem_log_replay_req_d_o.idx   = request_q.idx;
  end

  // ==========================================================================
  // Primary input bundle, next value
  // ==========================================================================
  logic ready;

  assign ready = active_q && !rcv_mem_ctl_q_i.halt_both && !safe_state;

  always_comb begin
    mem_stg_bundle_d_o                 = '0;
    mem_stg_bundle_d_o.fetch_ready     = ready && fetch_credit_d;
    mem_stg_bundle_d_o.fetch_rsp_valid = fetch_rsp_valid;
    mem_stg_bundle_d_o.fetch_rsp_err   = fetch_rsp_valid && read_err;
    mem_stg_bundle_d_o.fetch_rsp_data  = fetch_rsp_valid ? read_data : '0;
    mem_stg_bundle_d_o.data_ready      = ready;
    if (store_rsp) begin
      mem_stg_bundle_d_o.data_rsp_valid = 1'b1;
    end else if (load_rsp_valid) begin
      mem_stg_bundle_d_o.data_rsp_valid = 1'b1;
      mem_stg_bundle_d_o.data_rsp_err   = read_err;
      mem_stg_bundle_d_o.data_rsp_data  = load_data;
    end else if (device_rsp) begin
      mem_stg_bundle_d_o.data_rsp_valid = 1'b1;
      mem_stg_bundle_d_o.data_rsp_err   = read_err;
      mem_stg_bundle_d_o.data_rsp_data  = read_data;
    end else if (replay_rsp) begin
      mem_stg_bundle_d_o.data_rsp_valid = 1'b1;
      mem_stg_bundle_d_o.data_rsp_err   = log_mem_rsp_q_i.err;
      mem_stg_bundle_d_o.data_rsp_data  = log_mem_rsp_q_i.data;
    end
  end

  // ==========================================================================
  // Status and fault
  // ==========================================================================
  logic               owed;
  logic               device_waiting;
  logic               beat_last;
  logic               device_busy_d;
  logic [COUNT_W-1:0] count_status;

  always_comb begin
    count_status          = '0;
    count_status[PTR_W:0] = entry_count;
  end

  // A request held for an apply is not owed, since the apply waits for
  // everything owed and would otherwise never start.
  assign owed = (!request_idle && !held_for_apply) || pri_mem_data_req_i.valid ||
                pri_mem_fetch_req_i.valid || fetch_pending;
  assign device_waiting = request_device_state && !replay && !apply_hold;

  // Device read issued or answered from the log, until its load commits. The
  // load is the next instruction, so its last beat is the next one.
  assign beat_last = pri_mem_commit_i.valid && pri_mem_commit_i.last;

  always_comb begin
    device_busy_d = mem_sync_status_q_o.device_busy;
    if (beat_last) device_busy_d = 1'b0;
    if (device_issue || replay_rsp) device_busy_d = 1'b1;
    if (flush) device_busy_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_sync_status_q_o <= '0;
      mem_rcv_fault_q_o   <= '0;
    end else begin
      mem_sync_status_q_o.request_held <= store_held || device_held;
      mem_sync_status_q_o.store_wait <= request_store && !can_reserve;
      mem_sync_status_q_o.devload_wait_unconf <= device_waiting && device_unconfirmed_q;
      mem_sync_status_q_o.devload_wait_log <= device_waiting && log_mem_full_q_i;
      mem_sync_status_q_o.devload_wait_confirm <= device_waiting && !spec_q &&
                                                  !sync_mem_confirmed_q_i;
      mem_sync_status_q_o.device_busy <= device_busy_d;
      mem_sync_status_q_o.high_water <= entry_count >= (PTR_W + 1)'(HIGH_WATER);
      mem_sync_status_q_o.owed <= owed;
      mem_sync_status_q_o.count <= count_status;
      mem_rcv_fault_q_o.valid <= devreq_fault;
      mem_rcv_fault_q_o.cause <= devreq_fault ? CAUSE_DEVREQ : CAUSE_NONE;
    end
  end

endmodule
