// ============================================================================
// bya_replay_log_prop_chk.sv : proven replay log properties as SVA
// ============================================================================

module bya_replay_log_prop_chk
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH
) (
    // The checker reads only some fields of the port structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               clk_i,
    input logic               rst_ni,
    input bya_devread_alloc_t mem_log_alloc_d_i,
    input bya_devread_done_t  mem_log_done_d_i,
    input bya_devread_alloc_t mem_log_replay_req_d_i,
    input bya_replay_rsp_t    log_mem_rsp_q_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RING = 2 * DEPTH;
  localparam int unsigned RING_W = $clog2(RING);

  typedef struct packed {
    bya_instr_idx_t    idx;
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
      for (int i = 0; i < RING; i++) ring_q[i] <= '0;
    end else begin
      if (mem_log_alloc_d_i.valid) begin
        ring_q[tail_q]     <= '0;
        ring_q[tail_q].idx <= mem_log_alloc_d_i.idx;
        tail_q             <= tail_q + 1'b1;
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
  logic           request_q;
  bya_instr_idx_t request_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else if (mem_log_replay_req_d_i.valid) begin
      request_q     <= 1'b1;
      request_idx_q <= mem_log_replay_req_d_i.idx;
    end else if (log_mem_rsp_q_o.valid) begin
      request_q <= 1'b0;
    end
  end

  // Youngest completed read of the requested instruction
  logic              found;
  logic              match_err;
  logic [DATA_W-1:0] match_data;

  always_comb begin
    found      = 1'b0;
    match_err  = 1'b0;
    match_data = '0;
    for (int i = 0; i < RING; i++) begin
      if (ring_q[i].done && ring_q[i].idx == request_idx_q) begin
        found      = 1'b1;
        match_err  = ring_q[i].err;
        match_data = ring_q[i].data;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_answer_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_mem_rsp_q_o.valid |-> request_q);

  a_answer_is_first_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   log_mem_rsp_q_o.valid && request_q
                   |-> found && log_mem_rsp_q_o.data == match_data
                       && log_mem_rsp_q_o.err == match_err);

endmodule

bind bya_replay_log bya_replay_log_prop_chk #(
    .DEPTH(DEPTH)
) u_replay_log_prop_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .mem_log_alloc_d_i     (mem_log_alloc_d_i),
    .mem_log_done_d_i      (mem_log_done_d_i),
    .mem_log_replay_req_d_i(mem_log_replay_req_d_i),
    .log_mem_rsp_q_o       (log_mem_rsp_q_o)
);
