// ============================================================================
// bya_store_fifo_prop_chk.sv : proven store FIFO properties as SVA
// ============================================================================

module bya_store_fifo_prop_chk
  import bya_pkg::*;
#(
    parameter  int unsigned DEPTH       = STORE_FIFO_DEPTH,
    parameter  int unsigned DRAIN_BOUND = 8,
    parameter  bit          LOAD_CHECKS = 1'b1,
    localparam int unsigned PTR_W       = $clog2(DEPTH),
    localparam int unsigned WORD_W      = ADDR_W - 2,
    localparam int unsigned EPOCHS      = 2 ** EPOCH_ID_W,
    localparam int unsigned WOUT_W      = $clog2(WRITE_OUTSTANDING + 1)
) (
    // The checker reads only some fields of the port structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk_i,
    input logic                          rst_ni,
    input bya_cfg_t                      cfg_i,
    input bya_commit_beat_t              pri_mem_commit_i,
    input bya_data_req_t                 pri_mem_data_req_i,
    input bya_core_in_t                  pri_mem_core_in_i,
    input bya_epoch_id_t                 sync_mem_epoch_q_i,
    input bya_epoch_event_t              sig_mem_confirm_q_i,
    input bya_rollback_t                 rcv_mem_ctl_q_i,
    input bya_core_in_t                  mem_stg_bundle_d_o,
    input logic                          axi_awvalid_o,
    input logic                          axi_awready_i,
    input logic             [ADDR_W-1:0] axi_awaddr_o,
    input logic             [       2:0] axi_awprot_o,
    input logic             [       7:0] axi_awlen_o,
    input logic             [       1:0] axi_awburst_o,
    input logic                          axi_wvalid_o,
    input logic                          axi_wready_i,
    input logic             [DATA_W-1:0] axi_wdata_o,
    input logic             [STRB_W-1:0] axi_wstrb_o,
    input logic                          axi_wlast_o,
    input logic                          axi_bvalid_i,
    input logic                          axi_bready_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // unit state
    input logic          [    PTR_W:0]             head_q,
    input logic          [    PTR_W:0]             drain_q,
    input logic          [    PTR_W:0]             confirm_q,
    input logic          [    PTR_W:0]             tail_q,
    input logic          [ EPOCHS-1:0][   PTR_W:0] epoch_count_q,
    input logic          [2*DEPTH-1:0]             entry_state,
    input logic          [  DEPTH-1:0][WORD_W-1:0] entry_word,
    input logic          [  DEPTH-1:0][DATA_W-1:0] entry_data,
    input logic          [  DEPTH-1:0][STRB_W-1:0] entry_strb,
    input bya_epoch_id_t [  DEPTH-1:0]             entry_epoch,
    input logic          [  DEPTH-1:0][STRB_W-1:0] superseded_q,
    input logic          [  DEPTH-1:0][STRB_W-1:0] final_q,
    input bya_epoch_id_t [  DEPTH-1:0][STRB_W-1:0] superseder_q,
    input logic                                    reserved_q,
    input logic          [ WOUT_W-1:0]             write_count_q
);

  localparam int unsigned QUEUE = DEPTH + 1;
  localparam int unsigned QIDX_W = $clog2(QUEUE + 1);
  localparam int unsigned BOUND_W = $clog2(DRAIN_BOUND + 1);

  typedef struct packed {
    logic [ADDR_W-3:0] word;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bya_epoch_id_t     epoch;
    logic              confirmed;
  } shadow_t;

  // ==========================================================================
  // Shadow of committed stores, oldest first, until their write response
  // ==========================================================================
  shadow_t              shadow_q     [QUEUE];
  logic    [QIDX_W-1:0] shadow_n_q;
  logic    [QIDX_W-1:0] aw_ptr_q;
  logic    [QIDX_W-1:0] w_ptr_q;
  logic                 store_commit;
  logic                 store_push;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic                 flush;

  assign store_commit = pri_mem_commit_i.valid && pri_mem_commit_i.last
                      && pri_mem_commit_i.mem_valid && pri_mem_commit_i.mem_write;
  assign flush = rcv_mem_ctl_q_i.flush;

  // The unit takes only a store commit that holds a reserved slot
  assign store_push = store_commit && reserved_q && !flush;

  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign w_fire = axi_wvalid_o && axi_wready_i;
  assign b_fire = axi_bvalid_i && axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_n_q <= '0;
      aw_ptr_q   <= '0;
      w_ptr_q    <= '0;
    end else begin
      automatic shadow_t              next   [QUEUE];
      automatic logic    [QIDX_W-1:0] count;
      automatic logic    [QIDX_W-1:0] aw_ptr;
      automatic logic    [QIDX_W-1:0] w_ptr;
      next   = shadow_q;
      count  = shadow_n_q;
      aw_ptr = aw_ptr_q;
      w_ptr  = w_ptr_q;

      if (aw_fire) aw_ptr = aw_ptr + 1'b1;
      if (w_fire) w_ptr = w_ptr + 1'b1;

      if (sig_mem_confirm_q_i.valid) begin
        for (int unsigned i = 0; i < QUEUE; i++) begin
          if (QIDX_W'(i) < count && next[i].epoch == sig_mem_confirm_q_i.epoch) begin
            next[i].confirmed = 1'b1;
          end
        end
      end

      if (store_push && count != QIDX_W'(QUEUE)) begin
        next[count].word      = pri_mem_commit_i.mem_addr[ADDR_W-1:2];
        next[count].data      = pri_mem_commit_i.mem_wdata;
        next[count].strb      = pri_mem_commit_i.mem_wstrb;
        next[count].epoch     = sync_mem_epoch_q_i;
        next[count].confirmed = 1'b0;
        count                 = count + 1'b1;
      end

      if (b_fire && count != '0) begin
        for (int unsigned i = 0; i < QUEUE - 1; i++) next[i] = next[i+1];
        count  = count - 1'b1;
        aw_ptr = aw_ptr - 1'b1;
        w_ptr  = w_ptr - 1'b1;
      end

      if (flush) begin
        for (int unsigned i = QUEUE; i > 0; i--) begin
          if (QIDX_W'(i - 1) < count && !next[i-1].confirmed) count = QIDX_W'(i - 1);
        end
      end

      shadow_q   <= next;
      shadow_n_q <= count;
      aw_ptr_q   <= aw_ptr;
      w_ptr_q    <= w_ptr;
    end
  end

  // ==========================================================================
  // Loads: bytes held in the shadow at the request, then the response
  // ==========================================================================
  logic              load_fire;
  logic              rsp_fire;
  logic              load_q;
  logic              device_q;
  logic              pending_q;
  logic [DATA_W-1:0] fwd_data_q;
  logic [DATA_W-1:0] fwd_mask_q;
  logic [DATA_W-1:0] fwd_data;
  logic [DATA_W-1:0] fwd_mask;

  assign load_fire = pri_mem_data_req_i.valid && pri_mem_core_in_i.data_ready;
  assign rsp_fire  = mem_stg_bundle_d_o.data_rsp_valid;

  always_comb begin
    fwd_data = '0;
    fwd_mask = '0;
    for (int unsigned i = 0; i < QUEUE; i++) begin
      if (QIDX_W'(i) < shadow_n_q && shadow_q[i].word == pri_mem_data_req_i.addr[ADDR_W-1:2]) begin
        for (int unsigned b = 0; b < STRB_W; b++) begin
          if (shadow_q[i].strb[b]) begin
            fwd_data[8*b+:8] = shadow_q[i].data[8*b+:8];
            fwd_mask[8*b+:8] = 8'hFF;
          end
        end
      end
    end
  end

  // The answer may come in the handshake cycle, seen by the core one cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      load_q    <= 1'b0;
    end else if (flush) begin
      pending_q <= 1'b0;
    end else if (load_fire) begin
      pending_q  <= !rsp_fire;
      load_q     <= !pri_mem_data_req_i.write;
      fwd_data_q <= fwd_data;
      fwd_mask_q <= fwd_mask;
    end else if (rsp_fire) begin
      pending_q <= 1'b0;
    end
  end

  // Device-class loads are never forwarded, so only normal loads are checked
  logic request_device;
  assign request_device = in_region(
      pri_mem_data_req_i.addr, cfg_i.dev_base, cfg_i.dev_mask
  ) || in_region(
      pri_mem_data_req_i.addr, cfg_i.act_base, cfg_i.act_mask
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_q <= 1'b0;
    end else if (load_fire) begin
      device_q <= request_device;
    end
  end

  logic              open_load;
  logic [DATA_W-1:0] open_data;
  logic [DATA_W-1:0] open_mask;

  assign open_load = load_fire ? !pri_mem_data_req_i.write && !request_device : load_q && !device_q;
  assign open_data = load_fire ? fwd_data : fwd_data_q;
  assign open_mask = load_fire ? fwd_mask : fwd_mask_q;

  // ==========================================================================
  // Drain progress
  // ==========================================================================
  logic               drain_due;
  logic [BOUND_W-1:0] wait_q;

  // Writes outstanding up to the limit are legal bus latency, not a stall
  localparam int unsigned OPEN_W = $clog2(WRITE_OUTSTANDING + 1) + 1;
  logic [OPEN_W-1:0] writes_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) writes_open_q <= '0;
    else writes_open_q <= writes_open_q + OPEN_W'(aw_fire) - OPEN_W'(b_fire);
  end

  assign drain_due = aw_ptr_q < shadow_n_q && shadow_q[aw_ptr_q].confirmed
                   && axi_awready_i && axi_wready_i && !rcv_mem_ctl_q_i.safe_state
                   && 32'(writes_open_q) < WRITE_OUTSTANDING;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!drain_due || aw_fire) wait_q <= '0;
    else if (wait_q != BOUND_W'(DRAIN_BOUND)) wait_q <= wait_q + 1'b1;
  end

  // ==========================================================================
  // Unit state against the shadow
  // ==========================================================================
  // Entries from the head hold the shadow's stores in order: issued, then
  // confirmed, then unconfirmed, then free. The encodings are those of the
  // entry state enum.
  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [1:0] ENTRY_UNCONFIRMED = 2'd1;
  localparam logic [1:0] ENTRY_CONFIRMED = 2'd2;
  localparam logic [1:0] ENTRY_ISSUED = 2'd3;

  logic [PTR_W:0] issued_n;
  logic [PTR_W:0] confirmed_n;
  logic [PTR_W:0] stored_n;
  logic           entries_match;
  logic           counts_match;
  logic           ages_match;

  assign issued_n    = drain_q - head_q;
  assign confirmed_n = confirm_q - head_q;
  assign stored_n    = tail_q - head_q;

  always_comb begin
    entries_match = 32'(stored_n) == 32'(shadow_n_q) && issued_n <= confirmed_n
                  && confirmed_n <= stored_n;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      automatic logic [PTR_W-1:0] index;
      automatic logic [      1:0] expected;
      index = PTR_W'(head_q + (PTR_W + 1)'(k));
      if ((PTR_W + 1)'(k) >= stored_n) expected = ENTRY_FREE;
      else if ((PTR_W + 1)'(k) < issued_n) expected = ENTRY_ISSUED;
      else if ((PTR_W + 1)'(k) < confirmed_n) expected = ENTRY_CONFIRMED;
      else expected = ENTRY_UNCONFIRMED;
      if (entry_state[2*index+:2] != expected) entries_match = 1'b0;
      if ((PTR_W + 1)'(k) < stored_n
          && (entry_word[index] != shadow_q[k].word || entry_data[index] != shadow_q[k].data
              || entry_strb[index] != shadow_q[k].strb || entry_epoch[index] != shadow_q[k].epoch
              || shadow_q[k].confirmed != ((PTR_W + 1)'(k) < confirmed_n)))
        entries_match = 1'b0;
    end
  end

  // Each epoch's count is its number of unconfirmed stores
  always_comb begin
    counts_match = 1'b1;
    for (int unsigned e = 0; e < EPOCHS; e++) begin
      automatic int unsigned count;
      count = 0;
      for (int unsigned k = 0; k < QUEUE; k++) begin
        if (QIDX_W'(k) < shadow_n_q && !shadow_q[k].confirmed
            && shadow_q[k].epoch == bya_epoch_id_t'(e))
          count++;
      end
      if (32'(epoch_count_q[e]) != count) counts_match = 1'b0;
    end
  end

  // A byte is superseded exactly when a younger store wrote it, tagged with
  // the oldest such store's epoch until that store is confirmed
  always_comb begin
    ages_match = 1'b1;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      automatic logic [PTR_W-1:0] index;
      index = PTR_W'(head_q + (PTR_W + 1)'(k));
      if (QIDX_W'(k) < shadow_n_q) begin
        for (int unsigned b = 0; b < STRB_W; b++) begin
          automatic logic          found;
          automatic logic          younger_confirmed;
          automatic bya_epoch_id_t younger_epoch;
          found = 1'b0;
          younger_confirmed = 1'b0;
          younger_epoch = '0;
          for (int unsigned j = k + 1; j < QUEUE; j++) begin
            if (!found && QIDX_W'(j) < shadow_n_q && shadow_q[j].word == shadow_q[k].word
                && shadow_q[j].strb[b]) begin
              found = 1'b1;
              younger_confirmed = shadow_q[j].confirmed;
              younger_epoch = shadow_q[j].epoch;
            end
          end
          if (superseded_q[index][b] != found) ages_match = 1'b0;
          if (found && final_q[index][b] != younger_confirmed) ages_match = 1'b0;
          if (found && !younger_confirmed && superseder_q[index][b] != younger_epoch)
            ages_match = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Each is one expression, so that the proof harness can prove them too
  a_entries_match_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_match);

  a_epoch_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_match);

  a_byte_ages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ages_match);

  a_slot_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stored_n) + 32'(reserved_q) <= DEPTH);

  a_write_channels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(write_count_q) == 32'(issued_n)
                   && 32'(issued_n) == 32'(aw_ptr_q) + 32'(axi_awvalid_o)
                   && 32'(issued_n) == 32'(w_ptr_q) + 32'(axi_wvalid_o));

  a_write_channels_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!axi_awvalid_o || axi_awaddr_o[ADDR_W-1:2] == shadow_q[aw_ptr_q].word)
                   && (!axi_wvalid_o || (axi_wdata_o == shadow_q[w_ptr_q].data
                                         && axi_wstrb_o == shadow_q[w_ptr_q].strb)));

  a_aw_confirmed_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !aw_fire || (aw_ptr_q < shadow_n_q && shadow_q[aw_ptr_q].confirmed
                                && axi_awaddr_o[ADDR_W-1:2] == shadow_q[aw_ptr_q].word));

  // Bytes of the W beat
  logic [DATA_W-1:0] w_mask;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) w_mask[8*b+:8] = {8{axi_wstrb_o[b]}};
  end

  a_w_confirmed_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !w_fire || (w_ptr_q < shadow_n_q && shadow_q[w_ptr_q].confirmed
                               && axi_wstrb_o == shadow_q[w_ptr_q].strb
                               && ((axi_wdata_o ^ shadow_q[w_ptr_q].data) & w_mask) == '0));

  a_aw_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !axi_awvalid_o || (axi_awlen_o == '0 && axi_awburst_o == 2'b01
                                      && axi_awprot_o == '0));

  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_wvalid_o || axi_wlast_o);

  // A store commit without a reserved slot leaves the entries as they were
  logic           unreserved_q;
  logic [PTR_W:0] tail_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreserved_q  <= 1'b0;
      tail_before_q <= '0;
    end else begin
      unreserved_q  <= store_commit && !reserved_q && !flush;
      tail_before_q <= tail_q;
    end
  end

  a_unreserved_not_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !unreserved_q || tail_q == tail_before_q);

  a_store_entries_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(shadow_n_q) <= DEPTH);

  a_drain_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q != BOUND_W'(DRAIN_BOUND));

  // The proof harness checks loads against in-order memory instead
  if (LOAD_CHECKS) begin : g_load
    a_response_has_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !rsp_fire || flush || pending_q || load_fire);

    a_forwarded_bytes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(rsp_fire && !flush && (pending_q || load_fire) && open_load
                       && !mem_stg_bundle_d_o.data_rsp_err)
                     || ((mem_stg_bundle_d_o.data_rsp_data ^ open_data) & open_mask) == '0);
  end

endmodule
