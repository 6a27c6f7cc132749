// ============================================================================
// bya_store_fifo_tb_axi.sv : in-order AXI memory and device model
// ============================================================================

`timescale 1ns / 1ps

module bya_store_fifo_tb_axi
  import bya_store_fifo_tb_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  int unsigned        ready_percent_i,
    input  int unsigned        rsp_percent_i,
    input  int unsigned        latency_max_i,
    input  bit                 write_stall_i,
    input  logic               awvalid_i,
    output logic               awready_o,
    input  logic        [31:0] awaddr_i,
    input  logic               wvalid_i,
    output logic               wready_o,
    input  logic        [31:0] wdata_i,
    input  logic        [ 3:0] wstrb_i,
    output logic               bvalid_o,
    input  logic               bready_i,
    output logic        [ 1:0] bresp_o,
    input  logic               arvalid_i,
    output logic               arready_o,
    input  logic        [31:0] araddr_i,
    input  logic        [ 2:0] arprot_i,
    input  logic        [ 2:0] arsize_i,
    output logic               rvalid_o,
    input  logic               rready_i,
    output logic        [31:0] rdata_o,
    output logic        [ 1:0] rresp_o,
    output logic               rlast_o
);

  typedef struct {
    longint      due;
    logic [31:0] data;
    logic [1:0]  resp;
  } response_t;

  logic        [31:0] memory         [logic [29:0]];
  logic        [31:0] aw_queue       [$];
  write_t             w_queue        [$];
  response_t          r_queue        [$];
  response_t          b_queue        [$];
  bit                 r_presenting;
  bit                 b_presenting;
  int unsigned        reads_accepted;
  int unsigned        writes_applied;
  bit                 reset_seen;

  function automatic logic [31:0] peek(logic [31:0] addr);
    return memory.exists(addr[31:2]) ? memory[addr[31:2]] : init_word(addr[31:2]);
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    if (is_status(addr)) return peek(mirror_of(addr)) ^ STATUS_XOR;
    return peek(addr);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint due_after();
    return cycle + 1 + longint'($urandom_range(latency_max_i));
  endfunction

  // ==========================================================================
  // Address and data channels
  // ==========================================================================
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      awready_o = 1'b0;
      wready_o  = 1'b0;
      arready_o = 1'b0;
      aw_queue.delete();
      w_queue.delete();
      r_queue.delete();
      b_queue.delete();
      reset_seen = 1;
    end else if (reset_seen) begin
      awready_o = chance(ready_percent_i) && !write_stall_i;
      wready_o  = chance(ready_percent_i) && !write_stall_i;
      arready_o = chance(ready_percent_i);

      if (awvalid_i && awready_o) aw_queue.push_back(awaddr_i);
      if (wvalid_i && wready_o) w_queue.push_back('{addr: '0, data: wdata_i, strb: wstrb_i});

      // Apply each complete write in order
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_t write;
        write      = w_queue.pop_front();
        write.addr = aw_queue.pop_front();
        check_write(write);
        if (!is_err(write.addr))
          memory[write.addr[31:2]] = merge(peek(write.addr), write.data, write.strb);
        if (write.addr[31:30] == 2'b01) begin
          device_events.push_back('{write: 1'b1, addr: write.addr, cycle: cycle});
        end
        writes_applied++;
        b_queue.push_back('{due: due_after(), data: '0,
                          resp: is_err(write.addr) ? RESP_SLVERR : RESP_OKAY});
      end

      // Read data is taken when the address is accepted
      if (arvalid_i && arready_o) begin
        reads_accepted++;
        if (araddr_i[31:30] == 2'b01) begin
          device_events.push_back('{write: 1'b0, addr: araddr_i, cycle: cycle});
        end
        r_queue.push_back('{due: due_after(), data: read_word(araddr_i),
                          resp: is_err(araddr_i) ? RESP_SLVERR : RESP_OKAY});
      end
    end
  end

  // The bench scoreboard holds the confirmed stores in commit order
  function automatic void check_write(write_t write);
    write_t expected;
    if (expected_writes.size() == 0) begin
      fail($sformatf(
           "unexpected AXI write addr %h data %h strb %b", write.addr, write.data, write.strb));
      return;
    end
    expected = expected_writes.pop_front();
    if (write.addr != expected.addr || write.strb != expected.strb || merge(
            32'h0, write.data, write.strb
        ) != merge(
            32'h0, expected.data, expected.strb
        )) begin
      fail($sformatf(
           "AXI write addr %h data %h strb %b, expected addr %h data %h strb %b",
           write.addr,
           write.data,
           write.strb,
           expected.addr,
           expected.data,
           expected.strb
           ));
    end
  endfunction

  // ==========================================================================
  // Response channels
  // ==========================================================================
  // A response stays on the bus unchanged until it is taken.
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      rvalid_o     = 1'b0;
      bvalid_o     = 1'b0;
      r_presenting = 1'b0;
      b_presenting = 1'b0;
    end else if (reset_seen) begin
      if (!r_presenting && r_queue.size() > 0 && r_queue[0].due <= cycle && chance(
              rsp_percent_i
          )) begin
        r_presenting = 1'b1;
        rdata_o      = r_queue[0].data;
        rresp_o      = r_queue[0].resp;
      end
      rvalid_o = r_presenting;
      if (r_presenting && rready_i) begin
        void'(r_queue.pop_front());
        r_presenting = 1'b0;
      end

      if (!b_presenting && b_queue.size() > 0 && b_queue[0].due <= cycle && chance(
              rsp_percent_i
          )) begin
        b_presenting = 1'b1;
        bresp_o      = b_queue[0].resp;
      end
      bvalid_o = b_presenting;
      if (b_presenting && bready_i) begin
        void'(b_queue.pop_front());
        b_presenting = 1'b0;
      end
    end
  end

  assign rlast_o = 1'b1;

  // Fetches are word reads of code
  always @(negedge clk_i) begin
    if (rst_ni && arvalid_i && arprot_i[2] && arsize_i != 3'd2) begin
      fail($sformatf("fetch read of size %0d", arsize_i));
    end
  end

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && r_queue.size() == 0 &&
           b_queue.size() == 0 && !r_presenting && !b_presenting;
  endfunction

endmodule
