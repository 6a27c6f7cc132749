// ============================================================================
// bya_store_fifo_read.sv : fetch and load reads on AXI read channels
// ============================================================================

module bya_store_fifo_read
  import bya_pkg::*;
#(
    localparam int unsigned FETCH_CREDITS = READ_OUTSTANDING,
    localparam int unsigned FQ_PTR_W      = $clog2(FETCH_CREDITS),
    localparam int unsigned RQ_PTR_W      = $clog2(READ_OUTSTANDING),
    localparam int unsigned CREDIT_W      = $clog2(FETCH_CREDITS + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Only the region fields of the configuration are read
    // verilator lint_off UNUSEDSIGNAL
    input  bya_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  active_i,
    input  logic                  flush_i,
    input  logic                  safe_state_i,
    input  logic                  fetch_accept_i,
    input  logic     [ADDR_W-1:0] fetch_addr_i,
    input  logic                  data_read_i,
    input  logic                  data_device_i,
    input  logic     [ADDR_W-1:0] data_addr_i,
    input  logic     [SIZE_W-1:0] data_size_i,
    output logic                  data_grant_o,
    output logic                  fetch_credit_d_o,
    output logic                  fetch_pending_o,
    output logic                  fetch_rsp_valid_o,
    output logic                  load_rsp_valid_o,
    output logic                  device_rsp_valid_o,
    output logic                  device_rsp_orphan_o,
    output logic                  rsp_err_o,
    output logic     [DATA_W-1:0] rsp_data_o,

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

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] PROT_DATA = 3'b000;
  localparam logic [2:0] PROT_FETCH = 3'b100;

  typedef enum logic [2:0] {
    READ_FETCH,
    READ_LOAD,
    READ_DEVICE,
    READ_DROPPED,
    READ_ORPHAN,
    READ_FAULT,
    READ_VOID
  } read_kind_e;

  // ==========================================================================
  // Fetch address queue
  // ==========================================================================
  logic [FETCH_CREDITS-1:0][ADDR_W-1:0] fetch_addr_q;
  logic [FQ_PTR_W:0] fetch_head_q, fetch_tail_q;
  logic [CREDIT_W-1:0] fetch_owed_q, fetch_owed_d;
  logic fetch_waiting;
  logic fetch_take;
  logic [ADDR_W-1:0] fetch_head_addr;
  logic fetch_device;

  assign fetch_waiting = fetch_head_q != fetch_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_head_q <= '0;
      fetch_tail_q <= '0;
    end else if (flush_i) begin
      fetch_head_q <= '0;
      fetch_tail_q <= '0;
    end else begin
      if (fetch_accept_i) fetch_tail_q <= fetch_tail_q + 1'b1;
      if (fetch_take) fetch_head_q <= fetch_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_accept_i) fetch_addr_q[fetch_tail_q[FQ_PTR_W-1:0]] <= fetch_addr_i;
  end

  // Credits count fetches owed to the core, so the ready sent for the next
  // cycle already accounts for a response leaving in this one.
  always_comb begin
    fetch_owed_d = fetch_owed_q;
    if (flush_i) fetch_owed_d = '0;
    else fetch_owed_d = fetch_owed_q + CREDIT_W'(fetch_accept_i) - CREDIT_W'(fetch_rsp_valid_o);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetch_owed_q <= '0;
    else fetch_owed_q <= fetch_owed_d;
  end

  assign fetch_credit_d_o = fetch_owed_d < CREDIT_W'(FETCH_CREDITS);
  assign fetch_pending_o  = fetch_owed_q != '0;

  // A device-class fetch never reaches AR, so an upset or wrong-path fetch
  // address cannot read a device register. The region compare runs on the
  // queued word address, the one AR would carry, off the core's request path.
  assign fetch_head_addr = {fetch_addr_q[fetch_head_q[FQ_PTR_W-1:0]][ADDR_W-1:2], 2'b00};
  assign fetch_device    = device_class(fetch_head_addr, cfg_i);

  // ==========================================================================
  // Address channel
  // ==========================================================================
  // Data requests win over fetches because the core waits on them. A
  // device-class fetch takes a queue entry in its turn without AR, so it
  // does not wait for a free address register.
  logic       [RQ_PTR_W:0] read_count;
  logic                    ar_valid_q;
  logic       [ADDR_W-1:0] ar_addr_q;
  logic       [       2:0] ar_prot_q;
  logic       [SIZE_W-1:0] ar_size_q;
  logic                    ar_load;
  logic                    ar_slot;
  logic                    fetch_issue;
  logic                    fetch_local;
  logic                    read_push;
  logic                    queue_room;
  read_kind_e              new_kind;

  assign queue_room = read_count < (RQ_PTR_W + 1)'(READ_OUTSTANDING);
  // Nothing is issued in a flush cycle, so every new entry is live
  assign ar_slot = (!ar_valid_q || axi_arready_i) && queue_room && active_i && !safe_state_i &&
                   !flush_i;
  assign data_grant_o = ar_slot && data_read_i;
  assign fetch_issue = ar_slot && !data_read_i && fetch_waiting && !fetch_device;
  assign fetch_local  = queue_room && active_i && !safe_state_i && !flush_i && !data_read_i &&
                        fetch_waiting && fetch_device;
  assign ar_load = data_grant_o || fetch_issue;
  assign read_push = ar_load || fetch_local;
  assign fetch_take = fetch_issue || fetch_local;

  always_comb begin
    if (data_read_i) new_kind = data_device_i ? READ_DEVICE : READ_LOAD;
    else if (fetch_device) new_kind = READ_FAULT;
    else new_kind = READ_FETCH;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_valid_q <= 1'b0;
    else if (ar_load) ar_valid_q <= 1'b1;
    else if (axi_arready_i) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      if (data_read_i) begin
        ar_addr_q <= data_device_i ? data_addr_i : {data_addr_i[ADDR_W-1:2], 2'b00};
        ar_size_q <= data_device_i ? data_size_i : SIZE_W'(2);
        ar_prot_q <= PROT_DATA;
      end else begin
        ar_addr_q <= fetch_head_addr;
        ar_size_q <= SIZE_W'(2);
        ar_prot_q <= PROT_FETCH;
      end
    end
  end

  assign axi_arvalid_o = ar_valid_q;
  assign axi_araddr_o  = ar_addr_q;
  assign axi_arprot_o  = ar_prot_q;
  assign axi_arlen_o   = 8'd0;
  assign axi_arsize_o  = {1'b0, ar_size_q};
  assign axi_arburst_o = BURST_INCR;

  // ==========================================================================
  // Outstanding read queue
  // ==========================================================================
  read_kind_e [READ_OUTSTANDING-1:0] kind_q;
  logic [RQ_PTR_W:0] read_head_q, read_tail_q;
  logic       r_ready_q;
  logic       r_take;
  logic       local_take;
  logic       head_local;
  read_kind_e head_kind;

  // A local entry at the head is answered without an R beat, and R waits
  // for that cycle, so at most one read completes per cycle.
  assign head_kind = kind_q[read_head_q[RQ_PTR_W-1:0]];
  assign head_local = read_head_q != read_tail_q &&
                      (head_kind == READ_FAULT || head_kind == READ_VOID);
  assign local_take = r_ready_q && head_local;
  assign r_take = axi_rvalid_i && axi_rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      r_ready_q   <= 1'b0;
    end else begin
      r_ready_q <= active_i;
      if (read_push) read_tail_q <= read_tail_q + 1'b1;
      if (r_take || local_take) read_head_q <= read_head_q + 1'b1;
    end
  end

  assign read_count = read_tail_q - read_head_q;

  // Reads issued before a flush are consumed without an answer, except device
  // reads, whose data the replay log still records. A local fetch fault stays
  // local, so it never waits for an R beat.
  for (genvar i = 0; i < READ_OUTSTANDING; i++) begin : g_kind
    localparam logic [RQ_PTR_W-1:0] INDEX = RQ_PTR_W'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kind_q[i] <= READ_DROPPED;
      end else if (read_push && read_tail_q[RQ_PTR_W-1:0] == INDEX) begin
        kind_q[i] <= new_kind;
      end else if (flush_i) begin
        unique case (kind_q[i])
          READ_DEVICE, READ_ORPHAN:            kind_q[i] <= READ_ORPHAN;
          READ_FAULT, READ_VOID:               kind_q[i] <= READ_VOID;
          READ_FETCH, READ_LOAD, READ_DROPPED: kind_q[i] <= READ_DROPPED;
        endcase
      end
    end
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================
  assign fetch_rsp_valid_o   = !flush_i && ((r_take && head_kind == READ_FETCH) ||
                                             (local_take && head_kind == READ_FAULT));
  assign load_rsp_valid_o = r_take && head_kind == READ_LOAD && !flush_i;
  assign device_rsp_valid_o = r_take && (head_kind == READ_DEVICE || head_kind == READ_ORPHAN);
  assign device_rsp_orphan_o = head_kind == READ_ORPHAN || flush_i;
  // A single-beat read without rlast is malformed and answered as an error.
  // A local fetch fault carries data zero.
  assign rsp_err_o = head_local || (axi_rresp_i != RESP_OKAY) || !axi_rlast_i;
  assign rsp_data_o = head_local ? '0 : axi_rdata_i;
  assign axi_rready_o = r_ready_q && !head_local;

endmodule
