// ============================================================================
// bya_store_fifo_chk.sv : assertions of the store FIFO and memory path
// ============================================================================

module bya_store_fifo_chk
  import bya_pkg::*;
#(
    parameter  int unsigned DEPTH    = STORE_FIFO_DEPTH,
    localparam int unsigned PTR_W    = $clog2(DEPTH),
    localparam int unsigned WORD_W   = ADDR_W - 2,
    localparam int unsigned RQ_PTR_W = $clog2(READ_OUTSTANDING),
    localparam int unsigned WOUT_W   = $clog2(WRITE_OUTSTANDING + 1)
) (
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    // Only some fields of the shared structs are watched
    // verilator lint_off UNUSEDSIGNAL
    input bya_cfg_t                                                        cfg_i,
    input bya_rollback_t                                                   rcv_mem_ctl_q_i,
    input bya_commit_beat_t                                                pri_mem_commit_i,
    input bya_data_req_t                                                   pri_mem_data_req_i,
    input bya_fetch_req_t                                                  pri_mem_fetch_req_i,
    input bya_core_in_t                                                    pri_mem_core_in_i,
    input bya_data_req_t                                                   chk_mem_data_req_i,
    input bya_core_in_t                                                    chk_mem_core_in_i,
    input bya_instr_idx_t                                                  sync_mem_chk_idx_q_i,
    input logic                                                            sync_mem_confirmed_q_i,
    input logic                                                            sync_mem_apply_hold_q_i,
    input bya_core_in_t                                                    mem_stg_bundle_d_o,
    input bya_mem_status_t                                                 mem_sync_status_q_o,
    input bya_fault_t                                                      mem_rcv_fault_q_o,
    input bya_devread_alloc_t                                              mem_log_alloc_d_o,
    input bya_devread_done_t                                               mem_log_done_d_o,
    input bya_devread_alloc_t                                              mem_log_replay_req_d_o,
    input bya_replay_rsp_t                                                 log_mem_rsp_q_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                            log_mem_full_q_i,
    input logic                                                            axi_awvalid_o,
    input logic                                                            axi_awready_i,
    input logic               [                    ADDR_W-1:0]             axi_awaddr_o,
    input logic               [                           2:0]             axi_awsize_o,
    input logic                                                            axi_wvalid_o,
    input logic                                                            axi_wready_i,
    input logic               [                    DATA_W-1:0]             axi_wdata_o,
    input logic               [                    STRB_W-1:0]             axi_wstrb_o,
    input logic                                                            axi_bvalid_i,
    input logic                                                            axi_bready_o,
    input logic                                                            axi_arvalid_o,
    input logic                                                            axi_arready_i,
    input logic               [                    ADDR_W-1:0]             axi_araddr_o,
    input logic               [                           2:0]             axi_arprot_o,
    input logic               [                           7:0]             axi_arlen_o,
    input logic               [                           2:0]             axi_arsize_o,
    input logic               [                           1:0]             axi_arburst_o,
    input logic                                                            axi_rvalid_i,
    input logic                                                            axi_rready_o,
    input logic               [                   2*DEPTH-1:0]             entry_state,
    input logic               [                     DEPTH-1:0][WORD_W-1:0] entry_word,
    input logic               [                     DEPTH-1:0][STRB_W-1:0] entry_live,
    input logic               [                       PTR_W:0]             head_q,
    input logic               [                       PTR_W:0]             drain_q,
    input logic               [                       PTR_W:0]             confirm_q,
    input logic               [                       PTR_W:0]             tail_q,
    input logic               [                       PTR_W:0]             entry_count,
    input logic                                                            reserved_q,
    input logic                                                            store_commit,
    input logic                                                            store_rsp,
    input logic                                                            store_now,
    input logic                                                            store_held,
    input logic                                                            accept_store,
    input logic                                                            accept_load,
    input logic                                                            accept_device,
    input logic                                                            data_grant,
    input logic                                                            device_held,
    input logic                                                            device_clear,
    input logic                                                            checker_match,
    input logic                                                            drain_issue,
    input logic                                                            lookup,
    input logic               [                    WORD_W-1:0]             lookup_word,
    input logic                                                            load_rsp_valid,
    input logic                                                            device_rsp_valid,
    input logic                                                            device_rsp,
    input logic                                                            replay_rsp,
    input logic                                                            device_pending_q,
    input logic               [                    RQ_PTR_W:0]             read_count_q,
    input logic               [                    WOUT_W-1:0]             write_count_q,
    input logic                                                            request_idle,
    input logic                                                            request_store,
    input logic                                                            request_device,
    input logic                                                            request_read,
    input logic                                                            request_held,
    input logic                                                            request_replay,
    input logic                                                            replay,
    input logic                                                            spec_q,
    input logic               [$clog2(READ_OUTSTANDING+1)-1:0]             fetch_owed_q,
    input logic                                                            read_head_local,
    input logic                                                            checker_ok_q
);

  localparam logic [1:0] BURST_INCR = 2'b01;

  // Entry state encoding of the FIFO
  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [1:0] ENTRY_UNCONFIRMED = 2'd1;
  localparam logic [1:0] ENTRY_CONFIRMED = 2'd2;
  localparam logic [1:0] ENTRY_ISSUED = 2'd3;

  logic             flush;
  logic             safe_state;
  logic [DEPTH-1:0] entry_valid;
  logic [DEPTH-1:0] entry_unconfirmed;
  logic [DEPTH-1:0] entry_confirmed;
  logic [DEPTH-1:0] entry_issued;

  for (genvar i = 0; i < DEPTH; i++) begin : g_decode
    assign entry_valid[i]       = entry_state[2*i+:2] != ENTRY_FREE;
    assign entry_unconfirmed[i] = entry_state[2*i+:2] == ENTRY_UNCONFIRMED;
    assign entry_confirmed[i]   = entry_state[2*i+:2] == ENTRY_CONFIRMED;
    assign entry_issued[i]      = entry_state[2*i+:2] == ENTRY_ISSUED;
  end

  assign flush      = rcv_mem_ctl_q_i.flush;
  assign safe_state = rcv_mem_ctl_q_i.safe_state;

  // ==========================================================================
  // AXI channel rules
  // ==========================================================================
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      axi_awaddr_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      axi_wdata_o
  ) && $stable(
      axi_wstrb_o
  ));

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      axi_araddr_o
  ) && $stable(
      axi_arprot_o
  ) && $stable(
      axi_arsize_o
  ));

  // Burst length, type, protection and WLAST are checked with the store
  // order in the property checker
  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o |-> axi_awsize_o == 3'd2 && axi_awaddr_o[1:0] == 2'b00);

  a_ar_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o |-> axi_arlen_o == 8'd0 && axi_arburst_o == BURST_INCR &&
      axi_arprot_o[1:0] == 2'b00 && axi_arsize_o <= 3'd2);

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_bvalid_i && axi_bready_o |-> write_count_q != '0);

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rvalid_i && axi_rready_o |-> read_count_q != '0);

  a_write_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_count_q <= WOUT_W'(WRITE_OUTSTANDING));

  a_read_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_count_q <= (RQ_PTR_W + 1)'(READ_OUTSTANDING));

  // Outputs quiet in reset and at the first edge after it
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk_i)
      !out_of_reset_q |-> !axi_awvalid_o && !axi_wvalid_o && !axi_arvalid_o && !axi_bready_o &&
      !axi_rready_o && !mem_stg_bundle_d_o.fetch_ready && !mem_stg_bundle_d_o.data_ready);

  // ==========================================================================
  // Safe state
  // ==========================================================================
  a_safe_no_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      safe_state && (!axi_arvalid_o || axi_arready_i) |=> !axi_arvalid_o);

  a_safe_no_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      safe_state && (!axi_awvalid_o || axi_awready_i) |=> !axi_awvalid_o);

  a_safe_no_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      safe_state && (!axi_wvalid_o || axi_wready_i) |=> !axi_wvalid_o);

  // ==========================================================================
  // FIFO pointers and entry states
  // ==========================================================================
  logic [PTR_W:0] drained, confirmed, allocated;

  assign drained   = drain_q - head_q;
  assign confirmed = confirm_q - head_q;
  assign allocated = tail_q - head_q;

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drained <= confirmed && confirmed <= allocated &&
      allocated <= (PTR_W + 1)'(DEPTH) && entry_count == allocated);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [PTR_W:0] offset;
    logic           state_ok;

    assign offset = {1'b0, PTR_W'(unsigned'(i)) - head_q[PTR_W-1:0]};
    assign state_ok = (offset < drained) ? entry_issued[i] :
                      (offset < confirmed) ? entry_confirmed[i] :
                      (offset < allocated) ? entry_unconfirmed[i] : !entry_valid[i];

    a_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok);
  end

  a_drain_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_issue |-> entry_confirmed[drain_q[PTR_W-1:0]]);

  a_flush_discards :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> entry_unconfirmed == '0);

  // A store commit without a reserved slot comes from a request presented
  // with the wrong direction. It is dropped and left to the sync point.
  logic store_push;

  assign store_push = store_commit && reserved_q && !flush;

  a_push_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush |=> tail_q == $past(
      tail_q
  ) + (PTR_W + 1)'($past(
      store_push
  )));

  // AW and W beats come only from drained entries
  a_aw_from_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_awvalid_o && !$past(
      axi_awvalid_o && !axi_awready_i
  ) |-> $past(
      drain_issue
  ));

  a_w_from_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o && !$past(
      axi_wvalid_o && !axi_wready_i
  ) |-> $past(
      drain_issue
  ));

  a_store_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_rsp |-> reserved_q || entry_count < (PTR_W + 1)'(DEPTH));

  // ==========================================================================
  // Forwarding
  // ==========================================================================
  // At most one live writer per byte of a word
  for (genvar b = 0; b < STRB_W; b++) begin : g_byte
    logic [DEPTH-1:0] holders;
    for (genvar i = 0; i < DEPTH; i++) begin : g_holder
      assign holders[i] = entry_live[i][b] && entry_word[i] == lookup_word;
    end

    a_single_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup |-> $onehot0(holders));
  end

  // The R beat of a load comes after both lookup stages
  a_fwd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup |-> !load_rsp_valid ##1 !load_rsp_valid);

  // ==========================================================================
  // Primary data channel
  // ==========================================================================
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pri_mem_data_req_i.valid && pri_mem_core_in_i.data_ready && !rcv_mem_ctl_q_i.halt_both &&
      !flush |-> request_idle);

  a_rsp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_stg_bundle_d_o.data_rsp_valid |-> !request_idle || store_now);

  a_rsp_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {store_rsp, load_rsp_valid, device_rsp, replay_rsp}
  ));

  a_rsp_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_rsp_valid |-> request_read);

  a_store_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_sync_status_q_o.store_wait |-> $past(
      request_store
  ));

  a_owed_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !request_idle && !(sync_mem_apply_hold_q_i && (request_held || request_device)) |=>
      mem_sync_status_q_o.owed);

  a_fetch_rsp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_stg_bundle_d_o.fetch_rsp_valid |-> fetch_owed_q != '0);

  a_fetch_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_owed_q <= ($clog2(
      READ_OUTSTANDING + 1
  ))'(READ_OUTSTANDING));

  // ==========================================================================
  // Request latency
  // ==========================================================================
  logic ar_free;

  assign ar_free = (!axi_arvalid_o || axi_arready_i) &&
      read_count_q < (RQ_PTR_W + 1)'(READ_OUTSTANDING) && !safe_state;

  // A store with a slot is answered in its accept cycle
  a_store_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_store && (reserved_q || entry_count < (PTR_W + 1)'(DEPTH)) |->
      store_rsp && mem_stg_bundle_d_o.data_rsp_valid);

  // A normal load is searched and issued in its accept cycle unless AR is busy
  a_load_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_load && ar_free |-> data_grant && lookup);

  // A device load leaves in the cycle its last condition is met
  a_device_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      device_clear && (spec_q || (sync_mem_confirmed_q_i && (checker_ok_q || checker_match))) &&
      ar_free && !flush |-> mem_log_alloc_d_o.valid);

  // Held status follows every wait that is not on the bus
  a_held_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (store_held || device_held) |=> mem_sync_status_q_o.request_held);

  a_held_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_sync_status_q_o.request_held |-> $past(
      accept_store || accept_device || request_store || request_device || request_held
  ));

  a_held_not_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_held || device_held |-> !mem_stg_bundle_d_o.data_rsp_valid &&
      !mem_log_alloc_d_o.valid);

  // ==========================================================================
  // Drain order
  // ==========================================================================
  logic [WORD_W-1:0] drain_word;

  assign drain_word = entry_word[drain_q[PTR_W-1:0]];

  a_drain_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_issue |=> axi_awvalid_o && axi_awaddr_o == {$past(
      drain_word
  ), 2'b00});

  // ==========================================================================
  // Device reads and replay log
  // ==========================================================================
  // A device-class store committed in the last cycle is not yet in the
  // pending flag, so it is tracked here from the commit beat.
  logic device_commit;
  logic device_commit_q;

  assign device_commit = store_push && device_class(pri_mem_commit_i.mem_addr, cfg_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) device_commit_q <= 1'b0;
    else device_commit_q <= device_commit;
  end

  a_devread_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_alloc_d_o.valid |-> (request_device || accept_device) && !device_pending_q &&
      !device_commit_q && !log_mem_full_q_i);

  // A read in the window with nothing to wait for leaves in its accept cycle
  logic accept_in_window;

  assign accept_in_window = in_spec_window(
      pri_mem_data_req_i.addr, cfg_i.spec_en, cfg_i.spec_base, cfg_i.spec_mask
  );

  a_spec_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_device && accept_in_window && !replay && !sync_mem_apply_hold_q_i &&
      !device_pending_q && !device_commit_q && !log_mem_full_q_i && ar_free && !flush |->
      data_grant && mem_log_alloc_d_o.valid && !lookup);

  // A checked read leaves only with every older instruction confirmed and
  // the checker's request for the same index, address and size. The record
  // of the checker's last read request is kept here, apart from the design.
  logic                        checker_read;
  logic                        checker_seen_q;
  bya_instr_idx_t              checker_idx_q;
  logic           [ADDR_W-1:0] checker_addr_q;
  logic           [SIZE_W-1:0] checker_size_q;
  logic                        checker_same_now;
  logic                        checker_same_before;
  logic                        alloc_in_window;

  assign checker_read = chk_mem_data_req_i.valid && chk_mem_core_in_i.data_ready &&
      !chk_mem_data_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checker_seen_q <= 1'b0;
    end else if (flush) begin
      checker_seen_q <= 1'b0;
    end else if (checker_read) begin
      checker_seen_q <= 1'b1;
      checker_idx_q  <= sync_mem_chk_idx_q_i;
      checker_addr_q <= chk_mem_data_req_i.addr;
      checker_size_q <= chk_mem_data_req_i.size;
    end
  end

  assign checker_same_now = checker_read && sync_mem_chk_idx_q_i == mem_log_alloc_d_o.idx &&
      chk_mem_data_req_i.addr == mem_log_alloc_d_o.addr &&
      chk_mem_data_req_i.size == mem_log_alloc_d_o.size;
  assign checker_same_before = checker_seen_q && checker_idx_q == mem_log_alloc_d_o.idx &&
      checker_addr_q == mem_log_alloc_d_o.addr && checker_size_q == mem_log_alloc_d_o.size;
  assign alloc_in_window = in_spec_window(
      mem_log_alloc_d_o.addr, cfg_i.spec_en, cfg_i.spec_base, cfg_i.spec_mask
  );

  a_checked_read_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_alloc_d_o.valid && !alloc_in_window |-> sync_mem_confirmed_q_i);

  a_checked_read_matched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_alloc_d_o.valid && !alloc_in_window |-> checker_same_now || checker_same_before);

  a_spec_read_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_alloc_d_o.valid |-> (accept_device || spec_q) == alloc_in_window);

  a_wait_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_device && !replay && !sync_mem_apply_hold_q_i && !spec_q &&
      !sync_mem_confirmed_q_i |=> mem_sync_status_q_o.devload_wait_confirm);

  a_wait_confirm_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_sync_status_q_o.devload_wait_confirm |-> $past(
      request_device && !spec_q && !sync_mem_confirmed_q_i
  ));

  // ==========================================================================
  // Apply hold
  // ==========================================================================
  a_hold_no_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_mem_apply_hold_q_i |-> !mem_log_alloc_d_o.valid && !mem_log_replay_req_d_o.valid);

  a_hold_keeps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (request_held || request_device) && sync_mem_apply_hold_q_i && !flush |=> request_held);

  a_hold_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_device && sync_mem_apply_hold_q_i && !flush |=> request_held);

  // The held request is classified again in the first cycle without the hold
  a_hold_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_held && !sync_mem_apply_hold_q_i |=> !request_held);

  a_hold_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_held && sync_mem_apply_hold_q_i && !pri_mem_data_req_i.valid &&
      !pri_mem_fetch_req_i.valid && fetch_owed_q == '0 |=> !mem_sync_status_q_o.owed);

  a_hold_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_held && !flush |=> mem_sync_status_q_o.request_held);

  // ==========================================================================
  // Device busy
  // ==========================================================================
  logic device_busy;
  logic beat_last;

  assign device_busy = mem_sync_status_q_o.device_busy;
  assign beat_last   = pri_mem_commit_i.valid && pri_mem_commit_i.last;

  a_busy_on_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mem_log_alloc_d_o.valid || replay_rsp) && !flush |=> device_busy);

  a_busy_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      device_busy
  ) |-> $past(
      mem_log_alloc_d_o.valid || replay_rsp
  ));

  a_busy_until_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      device_busy && !beat_last && !flush |=> device_busy);

  a_busy_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      device_busy && (beat_last || flush) && !mem_log_alloc_d_o.valid && !replay_rsp |=>
      !device_busy);

  a_busy_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |=> !device_busy);

  a_busy_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_held |-> !device_busy);

  // ==========================================================================
  // Replay
  // ==========================================================================
  // A miss sends the load back to normal issue, and no later load of the
  // same replay asks the log again
  a_miss_to_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_replay && log_mem_rsp_q_i.valid && log_mem_rsp_q_i.miss && !flush |=>
      request_device && !replay);

  a_miss_not_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_mem_rsp_q_i.valid && log_mem_rsp_q_i.miss |-> !replay_rsp);

  a_devread_on_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_alloc_d_o.valid |=> axi_arvalid_o && axi_araddr_o == $past(
      mem_log_alloc_d_o.addr
  ));

  a_done_on_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_done_d_o.valid |-> axi_rvalid_i && axi_rready_o && device_rsp_valid);

  a_replay_not_on_axi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_log_replay_req_d_o.valid |-> !mem_log_alloc_d_o.valid);

  a_fault_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rcv_fault_q_o.valid |-> mem_rcv_fault_q_o.cause == CAUSE_DEVREQ &&
      $past(
      request_device
  ));

  // ==========================================================================
  // Device-class fetches
  // ==========================================================================
  a_fetch_device_not_on_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o && axi_arprot_o[2] |-> !device_class(
      axi_araddr_o, cfg_i
  ));

  // A local fetch fault takes no R beat and answers zero data
  a_local_no_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_head_local |-> !axi_rready_o);

  a_local_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_stg_bundle_d_o.fetch_rsp_valid && read_head_local |->
      mem_stg_bundle_d_o.fetch_rsp_err && mem_stg_bundle_d_o.fetch_rsp_data == '0);

endmodule

bind bya_store_fifo bya_store_fifo_chk #(
    .DEPTH(DEPTH)
) u_store_fifo_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cfg_i                  (cfg_i),
    .rcv_mem_ctl_q_i        (rcv_mem_ctl_q_i),
    .pri_mem_commit_i       (pri_mem_commit_i),
    .pri_mem_data_req_i     (pri_mem_data_req_i),
    .pri_mem_fetch_req_i    (pri_mem_fetch_req_i),
    .pri_mem_core_in_i      (pri_mem_core_in_i),
    .chk_mem_data_req_i     (chk_mem_data_req_i),
    .chk_mem_core_in_i      (chk_mem_core_in_i),
    .sync_mem_chk_idx_q_i   (sync_mem_chk_idx_q_i),
    .sync_mem_confirmed_q_i (sync_mem_confirmed_q_i),
    .sync_mem_apply_hold_q_i(sync_mem_apply_hold_q_i),
    .log_mem_rsp_q_i        (log_mem_rsp_q_i),
    .mem_stg_bundle_d_o     (mem_stg_bundle_d_o),
    .mem_sync_status_q_o    (mem_sync_status_q_o),
    .mem_rcv_fault_q_o      (mem_rcv_fault_q_o),
    .mem_log_alloc_d_o      (mem_log_alloc_d_o),
    .mem_log_done_d_o       (mem_log_done_d_o),
    .mem_log_replay_req_d_o (mem_log_replay_req_d_o),
    .log_mem_full_q_i       (log_mem_full_q_i),
    .axi_awvalid_o          (axi_awvalid_o),
    .axi_awready_i          (axi_awready_i),
    .axi_awaddr_o           (axi_awaddr_o),
    .axi_awsize_o           (axi_awsize_o),
    .axi_wvalid_o           (axi_wvalid_o),
    .axi_wready_i           (axi_wready_i),
    .axi_wdata_o            (axi_wdata_o),
    .axi_wstrb_o            (axi_wstrb_o),
    .axi_bvalid_i           (axi_bvalid_i),
    .axi_bready_o           (axi_bready_o),
    .axi_arvalid_o          (axi_arvalid_o),
    .axi_arready_i          (axi_arready_i),
    .axi_araddr_o           (axi_araddr_o),
    .axi_arprot_o           (axi_arprot_o),
    .axi_arlen_o            (axi_arlen_o),
    .axi_arsize_o           (axi_arsize_o),
    .axi_arburst_o          (axi_arburst_o),
    .axi_rvalid_i           (axi_rvalid_i),
    .axi_rready_o           (axi_rready_o),
    .entry_state            ((2 * STORE_FIFO_DEPTH)'(u_entries.state_q)),
    .entry_word             (entry_word),
    .entry_live             (entry_live),
    .head_q                 (u_entries.head_q),
    .drain_q                (u_entries.drain_q),
    .confirm_q              (u_entries.confirm_q),
    .tail_q                 (u_entries.tail_q),
    .entry_count            (entry_count),
    .reserved_q             (reserved_q),
    .store_commit           (store_commit),
    .store_rsp              (store_rsp),
    .store_now              (store_now),
    .store_held             (store_held),
    .accept_store           (accept_store),
    .accept_load            (accept_load),
    .accept_device          (accept_device),
    .data_grant             (data_grant),
    .device_held            (device_held),
    .device_clear           (device_clear),
    .checker_match          (checker_match),
    .drain_issue            (drain_issue),
    .lookup                 (lookup),
    .lookup_word            (lookup_word),
    .load_rsp_valid         (load_rsp_valid),
    .device_rsp_valid       (device_rsp_valid),
    .device_rsp             (device_rsp),
    .replay_rsp             (replay_rsp),
    .device_pending_q       (device_pending_q),
    .read_count_q           (u_read.read_count),
    .write_count_q          (u_drain.outstanding_q),
    .request_idle           (request_idle),
    .request_store          (request_store),
    .request_device         (request_device_state),
    .request_read           (request_read),
    .request_held           (request_held_state),
    .request_replay         (request_replay),
    .replay                 (replay),
    .spec_q                 (spec_q),
    .fetch_owed_q           (u_read.fetch_owed_q),
    .read_head_local        (u_read.head_local),
    .checker_ok_q           (checker_ok_q)
);
