// ============================================================================
// bya_replay_log_prop_chk.sv : proven replay log properties as SVA
// ============================================================================

module bya_replay_log_prop_chk
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH,
    parameter int unsigned PTR_W = $clog2(DEPTH)
) (
    // The checker reads only some fields of the port structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               clk_i,
    input logic               rst_ni,
    input bya_devread_alloc_t mem_log_alloc_d_i,
    input bya_devread_done_t  mem_log_done_d_i,
    input bya_devread_alloc_t mem_log_replay_req_d_i,
    input bya_replay_rsp_t    log_mem_rsp_q_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // pointers and flags of the log
    input logic [PTR_W:0] tail_q_i,
    input logic [PTR_W:0] commit_q_i,
    input logic [PTR_W:0] free_q_i,
    input logic [PTR_W:0] end_q_i,
    input logic [PTR_W:0] fill_q_i,
    input logic           armed_q_i,
    input logic           active_q_i,
    input logic           full_q_i,
    input logic           high_water_q_i,
    input logic           irq_mask_q_i,
    input logic           pend_valid_q_i,
    input logic           pend_done_q_i,
    input logic [PTR_W:0] pend_ptr_q_i
);

  localparam int unsigned RING = 2 * DEPTH;
  localparam int unsigned RING_W = $clog2(RING);

  typedef struct packed {
    logic              valid;
    bya_instr_idx_t    idx;
    logic [ADDR_W-1:0] addr;
    logic [SIZE_W-1:0] size;
    logic              done;
    logic              err;
    logic [DATA_W-1:0] data;
  } read_t;

  // ==========================================================================
  // Every device read as first issued, newest overwriting the oldest
  // ==========================================================================
  read_t              ring_q    [RING];
  logic  [RING_W-1:0] head_q;
  logic  [RING_W-1:0] tail_q;
  logic  [  RING_W:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      pending_q <= '0;
      for (int unsigned i = 0; i < RING; i++) ring_q[i] <= '0;
    end else begin
      if (mem_log_alloc_d_i.valid) begin
        ring_q[tail_q] <= '{
            valid: 1'b1,
            idx: mem_log_alloc_d_i.idx,
            addr: mem_log_alloc_d_i.addr,
            size: mem_log_alloc_d_i.size,
            done: 1'b0,
            err: 1'b0,
            data: '0
        };
        tail_q <= tail_q + 1'b1;
      end
      if (mem_log_done_d_i.valid && pending_q != '0) begin
        ring_q[head_q].done <= 1'b1;
        ring_q[head_q].err  <= mem_log_done_d_i.err;
        ring_q[head_q].data <= mem_log_done_d_i.data;
        head_q              <= head_q + 1'b1;
      end
      pending_q <= pending_q + (RING_W + 1)'(mem_log_alloc_d_i.valid)
                 - (RING_W + 1)'(mem_log_done_d_i.valid && pending_q != '0);
    end
  end

  // ==========================================================================
  // Replay request waiting for its answer
  // ==========================================================================
  // The request's valid bit is kept in request_q
  /* verilator lint_off UNUSEDSIGNAL */
  logic               request_q;
  bya_devread_alloc_t request_info_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else if (mem_log_replay_req_d_i.valid) begin
      request_q      <= 1'b1;
      request_info_q <= mem_log_replay_req_d_i;
    end else if (log_mem_rsp_q_o.valid) begin
      request_q <= 1'b0;
    end
  end

  // Youngest read issued for the requested instruction, in ring order from the oldest
  // The instruction index of the match is known to be equal
  /* verilator lint_off UNUSEDSIGNAL */
  logic               found;
  read_t              match;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [RING_W-1:0] position;

  always_comb begin
    found    = 1'b0;
    match    = '0;
    position = tail_q;
    for (int unsigned i = 0; i < RING; i++) begin
      if (ring_q[position].valid && ring_q[position].idx == request_info_q.idx) begin
        found = 1'b1;
        match = ring_q[position];
      end
      position = position + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_answer_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_mem_rsp_q_o.valid |-> request_q);

  a_answer_is_first_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   log_mem_rsp_q_o.valid && !log_mem_rsp_q_o.miss && request_q
                   |-> found && match.done && log_mem_rsp_q_o.data == match.data
                       && log_mem_rsp_q_o.err == match.err);

  a_answer_same_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   log_mem_rsp_q_o.valid && !log_mem_rsp_q_o.miss && request_q
                   |-> match.addr == request_info_q.addr && match.size == request_info_q.size);

  // ==========================================================================
  // Invariants of the unbounded proof
  // ==========================================================================
  localparam int unsigned HIGH_WATER = REPLAY_HIGH_WATER * DEPTH / REPLAY_DEPTH;

  typedef logic [PTR_W:0] ptr_t;

  ptr_t stored_n;
  ptr_t consumed_n;

  assign stored_n   = tail_q_i - free_q_i;
  assign consumed_n = commit_q_i - free_q_i;

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   consumed_n <= stored_n && stored_n <= ptr_t'(DEPTH));

  a_level_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   full_q_i == (stored_n == ptr_t'(DEPTH))
                   && high_water_q_i == (stored_n >= ptr_t'(HIGH_WATER))
                   && irq_mask_q_i == (stored_n >= ptr_t'(DEPTH - 2)));

  a_replay_within_log :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   armed_q_i |-> end_q_i == tail_q_i && commit_q_i != tail_q_i
                                 && ptr_t'(fill_q_i - commit_q_i) <= ptr_t'(end_q_i - commit_q_i));

  a_active_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q_i |-> armed_q_i);

  a_pending_read_logged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pend_valid_q_i |-> ptr_t'(pend_ptr_q_i - free_q_i) < stored_n);

  a_pending_read_unconsumed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pend_valid_q_i && !pend_done_q_i |-> ptr_t'(pend_ptr_q_i - free_q_i) >= consumed_n);

endmodule

bind bya_replay_log bya_replay_log_prop_chk #(
    .DEPTH(DEPTH)
) u_replay_log_prop_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .mem_log_alloc_d_i     (mem_log_alloc_d_i),
    .mem_log_done_d_i      (mem_log_done_d_i),
    .mem_log_replay_req_d_i(mem_log_replay_req_d_i),
    .log_mem_rsp_q_o       (log_mem_rsp_q_o),
    .tail_q_i              (tail_q),
    .commit_q_i            (commit_q),
    .free_q_i              (free_q),
    .end_q_i               (end_q),
    .fill_q_i              (u_replay.fill_q),
    .armed_q_i             (armed_q),
    .active_q_i            (active_q),
    .full_q_i              (full_q),
    .high_water_q_i        (high_water_q),
    .irq_mask_q_i          (irq_mask_q),
    .pend_valid_q_i        (pend_valid_q),
    .pend_done_q_i         (pend_done_q),
    .pend_ptr_q_i          (pend_ptr_q)
);
