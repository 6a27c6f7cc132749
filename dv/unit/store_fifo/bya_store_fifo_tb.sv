// ============================================================================
// bya_store_fifo_tb.sv : unit testbench of the store FIFO and memory path
// ============================================================================

`timescale 1ns / 1ps

module bya_store_fifo_tb
  import bya_pkg::*;
  import bya_store_fifo_tb_pkg::*;
#(
    parameter int unsigned DEPTH = STORE_FIFO_DEPTH
);

  // The high-water mark scales with a reduced FIFO
  localparam int unsigned HIGH_WATER = (STORE_HIGH_WATER * DEPTH) / STORE_FIFO_DEPTH;
  localparam longint WATCHDOG_CYCLES = 400_000;

  // ==========================================================================
  // Clock, reset and test selection
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  string       test_name;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Unit ports
  // ==========================================================================
  bya_cfg_t                        cfg;
  bya_commit_beat_t                commit;
  bya_fetch_req_t                  fetch_req;
  bya_data_req_t                   data_req;
  bya_data_req_t                   chk_data_req;
  bya_core_in_t                    pri_in_q;
  bya_core_in_t                    chk_in;
  bya_epoch_id_t                   epoch;
  bya_instr_idx_t                  pri_idx;
  bya_instr_idx_t                  chk_idx;
  bya_epoch_event_t                confirm;
  bya_rollback_t                   ctl;
  logic                            ctl_flush;
  logic                            ctl_halt_both;
  logic                            ctl_safe_state;
  logic                            log_full;
  logic                            log_replay;
  logic                            sync_confirmed;
  logic                            apply_hold;
  bya_replay_rsp_t                 log_rsp;
  bya_core_in_t                    bundle_d;
  bya_mem_status_t                 status;
  bya_fault_t                      fault;
  logic                            werr;
  logic               [ADDR_W-1:0] werr_addr;
  bya_devread_alloc_t              alloc;
  bya_devread_done_t               done;
  bya_devread_alloc_t              replay_req;

  logic awvalid, awready, wvalid, wready, bvalid, bready, wlast;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [31:0] awaddr, wdata, araddr, rdata;
  logic [3:0] wstrb;
  logic [2:0] awprot, awsize, arprot, arsize;
  logic [7:0] awlen, arlen;
  logic [1:0] awburst, arburst, bresp, rresp;

  int unsigned ready_percent;
  int unsigned rsp_percent;
  int unsigned latency_max;
  bit          write_stall;

  always_comb begin
    ctl            = '0;
    ctl.flush      = ctl_flush;
    ctl.halt_both  = ctl_halt_both;
    ctl.safe_state = ctl_safe_state;
  end

  bya_store_fifo #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cfg_i                  (cfg),
      .pri_mem_commit_i       (commit),
      .pri_mem_fetch_req_i    (fetch_req),
      .pri_mem_data_req_i     (data_req),
      .chk_mem_data_req_i     (chk_data_req),
      .pri_mem_core_in_i      (pri_in_q),
      .chk_mem_core_in_i      (chk_in),
      .sync_mem_epoch_q_i     (epoch),
      .sync_mem_pri_idx_q_i   (pri_idx),
      .sync_mem_chk_idx_q_i   (chk_idx),
      .sync_mem_confirmed_q_i (sync_confirmed),
      .sync_mem_apply_hold_q_i(apply_hold),
      .sig_mem_confirm_q_i    (confirm),
      .rcv_mem_ctl_q_i        (ctl),
      .log_mem_full_q_i       (log_full),
      .log_mem_replay_q_i     (log_replay),
      .log_mem_rsp_q_i        (log_rsp),
      .mem_stg_bundle_d_o     (bundle_d),
      .mem_sync_status_q_o    (status),
      .mem_rcv_fault_q_o      (fault),
      .mem_rcv_werr_q_o       (werr),
      .mem_rcv_werr_addr_q_o  (werr_addr),
      .mem_log_alloc_d_o      (alloc),
      .mem_log_done_d_o       (done),
      .mem_log_replay_req_d_o (replay_req),
      .axi_awvalid_o          (awvalid),
      .axi_awready_i          (awready),
      .axi_awaddr_o           (awaddr),
      .axi_awprot_o           (awprot),
      .axi_awlen_o            (awlen),
      .axi_awsize_o           (awsize),
      .axi_awburst_o          (awburst),
      .axi_wvalid_o           (wvalid),
      .axi_wready_i           (wready),
      .axi_wdata_o            (wdata),
      .axi_wstrb_o            (wstrb),
      .axi_wlast_o            (wlast),
      .axi_bvalid_i           (bvalid),
      .axi_bready_o           (bready),
      .axi_bresp_i            (bresp),
      .axi_arvalid_o          (arvalid),
      .axi_arready_i          (arready),
      .axi_araddr_o           (araddr),
      .axi_arprot_o           (arprot),
      .axi_arlen_o            (arlen),
      .axi_arsize_o           (arsize),
      .axi_arburst_o          (arburst),
      .axi_rvalid_i           (rvalid),
      .axi_rready_o           (rready),
      .axi_rdata_i            (rdata),
      .axi_rresp_i            (rresp),
      .axi_rlast_i            (rlast)
  );

  bya_store_fifo_tb_axi u_axi (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ready_percent_i(ready_percent),
      .rsp_percent_i  (rsp_percent),
      .latency_max_i  (latency_max),
      .write_stall_i  (write_stall),
      .awvalid_i      (awvalid),
      .awready_o      (awready),
      .awaddr_i       (awaddr),
      .wvalid_i       (wvalid),
      .wready_o       (wready),
      .wdata_i        (wdata),
      .wstrb_i        (wstrb),
      .bvalid_o       (bvalid),
      .bready_i       (bready),
      .bresp_o        (bresp),
      .arvalid_i      (arvalid),
      .arready_o      (arready),
      .araddr_i       (araddr),
      .arprot_i       (arprot),
      .arsize_i       (arsize),
      .rvalid_o       (rvalid),
      .rready_i       (rready),
      .rdata_o        (rdata),
      .rresp_o        (rresp),
      .rlast_o        (rlast)
  );

  // ==========================================================================
  // Stagger line model
  // ==========================================================================
  // The primary's input register, and the same bundle D cycles later for
  // the checker together with the primary's data requests and indices.
  bya_core_in_t   chk_in_line      [STAGGER_DEPTH];
  bya_data_req_t  chk_req_line     [STAGGER_DEPTH];
  bya_instr_idx_t chk_idx_line     [STAGGER_DEPTH];
  logic           sync_halt;
  logic           preload;
  logic           halt_d;
  bya_core_in_t   halt_entry;
  bit             corrupt_checker;
  bit             suppress_checker;

  assign halt_d = sync_halt || ctl_halt_both || ctl_safe_state;

  always_comb begin
    halt_entry      = '0;
    halt_entry.halt = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pri_in_q <= '0;
    end else begin
      pri_in_q      <= bundle_d;
      pri_in_q.halt <= halt_d;
      pri_in_q.irq  <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGGER_DEPTH; i++) begin
        chk_in_line[i]  <= halt_entry;
        chk_req_line[i] <= '0;
        chk_idx_line[i] <= '0;
      end
    end else if (preload) begin
      for (int i = 0; i < STAGGER_DEPTH; i++) begin
        chk_in_line[i]  <= halt_entry;
        chk_req_line[i] <= '0;
      end
    end else begin
      chk_in_line[0]  <= pri_in_q;
      chk_req_line[0] <= pri_in_q.halt ? '0 : data_req;
      chk_idx_line[0] <= pri_idx;
      for (int i = 1; i < STAGGER_DEPTH; i++) begin
        chk_in_line[i]  <= chk_in_line[i-1];
        chk_req_line[i] <= chk_req_line[i-1];
        chk_idx_line[i] <= chk_idx_line[i-1];
      end
    end
  end

  always_comb begin
    chk_in       = chk_in_line[cfg.delay-1];
    chk_data_req = chk_req_line[cfg.delay-1];
    chk_idx      = chk_idx_line[cfg.delay-1];
    if (corrupt_checker && !chk_data_req.write) chk_data_req.addr = chk_data_req.addr ^ 32'h4;
    if (suppress_checker) chk_data_req.valid = 1'b0;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // In-order memory as the program sees it, and the image of confirmed stores
  // that a rollback returns to.
  typedef struct {
    bya_epoch_id_t epoch;
    write_t        write;
  } pending_t;

  typedef struct {
    bya_epoch_id_t id;
    int unsigned   instructions;
    longint        closed_at;
  } epoch_t;

  // A device-class fetch is answered locally, after every read that was on
  // AR before its acceptance
  typedef struct {
    logic [31:0] addr;
    bit          device;
    longint      accepted;
    longint      reads_before;
  } fetch_expect_t;

  logic               [31:0] arch_mem           [logic [29:0]];
  logic               [31:0] confirmed_mem      [logic [29:0]];
  pending_t                  pending            [$];
  epoch_t                    closed             [$];
  epoch_t                    open_epoch;
  int unsigned               confirmed_idx;
  int unsigned               flush_count;
  int                        ref_count;
  int                        count_history      [2];
  int unsigned               data_outstanding;
  fetch_expect_t             fetch_expected     [$];
  int unsigned               fetch_responses;
  int unsigned               fetch_faults;
  longint                    fetch_latency;
  longint                    ar_handshakes;
  longint                    r_handshakes;
  int unsigned               done_count;
  logic               [31:0] last_done_data;
  int unsigned               fault_count;
  bya_cause_e                last_fault_cause;
  longint                    last_fault_cycle;
  logic               [31:0] werr_seen          [$];
  bit                        saw_store_wait;
  bit                        saw_high_water;
  bit                        saw_wait_unconf;
  bit                        saw_wait_log;
  bit                        saw_wait_confirm;
  bit                        saw_device_busy;
  bit                        ref_device_busy;
  longint                    last_store_commit;
  longint                    min_store_to_load;
  longint                    last_accept_cycle;
  bit                        store_requested;
  bya_devread_alloc_t        allocs             [$];
  int unsigned               alloc_count;
  int unsigned               replay_requests;
  int unsigned               loads_checked;
  bya_devread_alloc_t        last_alloc;
  bya_devread_alloc_t        last_replay;
  logic               [ 2:0] last_device_arsize;

  function automatic bit device_class(logic [31:0] addr);
    return in_region(addr, cfg.dev_base, cfg.dev_mask) ||
        in_region(addr, cfg.act_base, cfg.act_mask);
  endfunction

  function automatic logic [31:0] arch_read(logic [31:0] addr);
    return arch_mem.exists(addr[31:2]) ? arch_mem[addr[31:2]] : init_word(addr[31:2]);
  endfunction

  function automatic logic [31:0] expected_load(logic [31:0] addr);
    if (is_status(addr)) return arch_read(mirror_of(addr)) ^ STATUS_XOR;
    return arch_read(addr);
  endfunction

  function automatic void apply_confirm(bya_epoch_id_t id);
    while (pending.size() > 0 && pending[0].epoch == id) begin
      write_t write;
      write = pending.pop_front().write;
      expected_writes.push_back(write);
      confirmed_mem[write.addr[31:2]] = merge(
          confirmed_mem.exists(
              write.addr[31:2]
          ) ? confirmed_mem[write.addr[31:2]] : init_word(
              write.addr[31:2]
          ),
          write.data,
          write.strb
      );
    end
    foreach (pending[i]) begin
      if (pending[i].epoch == id) fail($sformatf("store of epoch %0d out of commit order", id));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pri_idx <= '0;
      commit  <= '0;
      ref_device_busy = 0;
      store_requested = 0;
      // Reads open at a reset are abandoned
      r_handshakes    = ar_handshakes;
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR: cycle watchdog expired, %0d epochs closed, status %p", closed.size(),
                 status);
        $display("TEST FAILED: %s", test_name);
        $finish;
      end

      // Entry count, two cycles behind the events
      if (status.count != ($bits(status.count))'(count_history[1])) begin
        fail($sformatf("status count %0d, expected %0d", status.count, count_history[1]));
      end
      saw_store_wait |= status.store_wait;
      saw_high_water |= status.high_water;
      saw_wait_unconf |= status.devload_wait_unconf;
      saw_wait_log |= status.devload_wait_log;
      saw_wait_confirm |= status.devload_wait_confirm;
      saw_device_busy |= status.device_busy;

      // Device busy from issue or log answer until the load's last beat
      if (status.device_busy != ref_device_busy) begin
        fail($sformatf("device_busy %0d, expected %0d", status.device_busy, ref_device_busy));
      end
      if (ctl_flush) ref_device_busy = 0;
      else if (alloc.valid || (log_rsp.valid && !log_rsp.miss)) ref_device_busy = 1;
      else if (commit.valid && commit.last) ref_device_busy = 0;
      if (status.high_water != (status.count >= ($bits(status.count))'(HIGH_WATER))) begin
        fail("high_water does not follow count");
      end

      // Responses to the primary
      if (pri_in_q.data_rsp_valid) begin
        if (data_outstanding == 0) fail("data response without a request");
        else data_outstanding--;
      end
      if (pri_in_q.fetch_rsp_valid) begin
        fetch_responses++;
        if (fetch_expected.size() == 0) begin
          fail("fetch response without a request");
        end else begin
          fetch_expect_t expect_fetch;
          logic [31:0] addr;
          expect_fetch = fetch_expected.pop_front();
          addr = expect_fetch.addr;
          if (expect_fetch.device) begin
            fetch_faults++;
            fetch_latency = cycle - expect_fetch.accepted;
            if (!pri_in_q.fetch_rsp_err || pri_in_q.fetch_rsp_data != '0) begin
              fail($sformatf(
                   "device-class fetch %h answered err %0d data %h",
                   addr,
                   pri_in_q.fetch_rsp_err,
                   pri_in_q.fetch_rsp_data
                   ));
            end
            if (cycle <= expect_fetch.accepted) fail($sformatf("fetch %h answered at once", addr));
            if (r_handshakes < expect_fetch.reads_before) begin
              fail($sformatf(
                   "device-class fetch %h answered ahead of %0d older reads",
                   addr,
                   expect_fetch.reads_before - r_handshakes
                   ));
            end
          end else begin
            if (pri_in_q.fetch_rsp_err != is_err(addr)) fail($sformatf("fetch %h err flag", addr));
            if (!is_err(addr) && pri_in_q.fetch_rsp_data != init_word(addr[31:2])) begin
              fail($sformatf("fetch %h data %h", addr, pri_in_q.fetch_rsp_data));
            end
          end
        end
      end

      // Read channel handshakes, and no device-class fetch on AR
      if (arvalid && arready) ar_handshakes++;
      if (rvalid && rready) r_handshakes++;
      if (arvalid && arprot[2] && device_class(araddr)) begin
        fail($sformatf("device-class fetch %h issued on AR", araddr));
      end

      // Requests taken by the unit
      if (data_req.valid && pri_in_q.data_ready && !ctl_halt_both && !ctl_safe_state &&
          !ctl_flush) begin
        data_outstanding++;
        last_accept_cycle = cycle;
        store_requested   = data_req.write;
        if (!data_req.write && cycle - last_store_commit < min_store_to_load) begin
          min_store_to_load = cycle - last_store_commit;
        end
      end
      if (fetch_req.valid && pri_in_q.fetch_ready && !ctl_halt_both && !ctl_safe_state &&
          !ctl_flush) begin
        fetch_expected.push_back('{addr: fetch_req.addr, device: device_class(fetch_req.addr),
                                 accepted: cycle, reads_before: ar_handshakes});
      end

      // Epoch events
      if (confirm.valid) apply_confirm(confirm.epoch);
      if (ctl_flush) begin
        ref_count -= pending.size();
        pending.delete();
        arch_mem         = confirmed_mem;
        data_outstanding = 0;
        fetch_expected.delete();
        flush_count++;
        store_requested = 0;
        pri_idx <= confirmed_idx;
      end else if (commit.valid && commit.last) begin
        open_epoch.instructions++;
        pri_idx <= pri_idx + 1;
        // Pushed only after a write request
        if (commit.mem_valid && commit.mem_write && store_requested) begin
          write_t write;
          write = '{
              addr: {commit.mem_addr[31:2], 2'b00},
              data: commit.mem_wdata,
              strb: commit.mem_wstrb
          };
          pending.push_back('{epoch: epoch, write: write});
          arch_mem[write.addr[31:2]] = merge(arch_read(write.addr), write.data, write.strb);
          ref_count++;
          last_store_commit = cycle;
        end
        store_requested = 0;
      end
      if (bvalid && bready) ref_count--;

      // A beat lasts one cycle
      commit <= '0;
      count_history[1] = count_history[0];
      count_history[0] = ref_count;

      // Replay log side
      if (alloc.valid) begin
        allocs.push_back(alloc);
        alloc_count++;
        last_alloc = alloc;
      end
      if (arvalid && arready && araddr[31:30] == 2'b01) last_device_arsize = arsize;
      if (done.valid) begin
        if (allocs.size() == 0) fail("device read done without allocation");
        else void'(allocs.pop_front());
        done_count++;
        last_done_data = done.data;
      end
      if (replay_req.valid) begin
        replay_requests++;
        last_replay = replay_req;
      end
      if (fault.valid) begin
        fault_count++;
        last_fault_cause = fault.cause;
        last_fault_cycle = cycle;
      end
      if (werr) werr_seen.push_back(werr_addr);
    end
  end

  // ==========================================================================
  // Request latency monitor
  // ==========================================================================
  // Cycles from a data request's accept cycle to its response at the core's
  // input register, and to the first cycle of its read on AR
  longint             monitor_cycle;
  longint             accept_cycle;
  longint             checker_cycle;
  logic        [31:0] request_addr;
  bit                 rsp_open;
  bit                 ar_open;
  bit                 checker_open;
  longint             rsp_latency;
  longint             ar_latency;
  longint             ar_after_checker;
  int unsigned        held_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_cycle = 0;
      rsp_open      = 0;
      ar_open       = 0;
      checker_open  = 0;
      held_cycles   = 0;
    end else begin
      monitor_cycle++;
      if (status.request_held) held_cycles++;
      if (rsp_open && pri_in_q.data_rsp_valid) begin
        rsp_latency = monitor_cycle - accept_cycle;
        rsp_open    = 0;
      end
      if (ar_open && arvalid && arprot == 3'b000 && araddr[31:2] == request_addr[31:2]) begin
        ar_latency       = monitor_cycle - accept_cycle;
        ar_after_checker = monitor_cycle - checker_cycle;
        ar_open          = 0;
      end
      if (checker_open && chk_data_req.valid && chk_in.data_ready) begin
        checker_cycle = monitor_cycle;
        checker_open  = 0;
      end
      if (data_req.valid && pri_in_q.data_ready && !ctl_halt_both && !ctl_safe_state &&
          !ctl_flush) begin
        accept_cycle     = monitor_cycle;
        checker_cycle    = monitor_cycle;
        request_addr     = data_req.addr;
        rsp_latency      = -1;
        ar_latency       = -1;
        ar_after_checker = -1;
        rsp_open         = 1;
        ar_open          = !data_req.write;
        checker_open     = !data_req.write;
      end
    end
  end

  // ==========================================================================
  // Epoch controller
  // ==========================================================================
  // Plays the sync controller and signature unit: closes the open epoch,
  // confirms the oldest, and performs the flush of a rollback.
  bit          auto_epochs;
  int unsigned close_percent;
  int unsigned confirm_percent;
  int unsigned confirm_age;
  int unsigned close_requests;
  int unsigned confirm_requests;
  bit          flush_request;

  function automatic bit close_epoch();
    if (open_epoch.instructions == 0 || closed.size() >= MAX_UNCONFIRMED) return 0;
    open_epoch.closed_at = cycle;
    closed.push_back(open_epoch);
    open_epoch = '{id: open_epoch.id + 1'b1, instructions: 0, closed_at: 0};
    return 1;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      confirm        = '0;
      ctl_flush      = 1'b0;
      preload        = 1'b0;
      sync_confirmed = 1'b0;
    end else begin
      // Confirmed as the state stood before this cycle's events
      sync_confirmed = closed.size() == 0 && open_epoch.instructions == 0;
      if (hold_with_confirm && sync_confirmed) begin
        apply_hold        = 1'b1;
        hold_with_confirm = 0;
      end
      confirm   = '0;
      ctl_flush = 1'b0;
      preload   = 1'b0;

      if (flush_request) begin
        flush_request = 0;
        ctl_flush     = 1'b1;
        preload       = 1'b1;
        closed.delete();
        open_epoch = '{id: open_epoch.id + 1'b1, instructions: 0, closed_at: 0};
      end else begin
        // A requested close waits for the beat still on the port
        if (close_requests > 0) begin
          if (close_epoch()) close_requests--;
        end else if (status.store_wait || status.devload_wait_unconf ||
                     status.devload_wait_confirm ||
                     (auto_epochs && (($urandom_range(
                99
            ) < close_percent) || status.high_water))) begin
          void'(close_epoch());
        end
        if (closed.size() > 0 && (confirm_requests > 0 ||
            (auto_epochs && cycle - closed[0].closed_at >= confirm_age &&
             $urandom_range(
                99
            ) < confirm_percent))) begin
          if (confirm_requests > 0) confirm_requests--;
          confirm = '{valid: 1'b1, epoch: closed[0].id};
          confirmed_idx += closed[0].instructions;
          void'(closed.pop_front());
        end
      end
      epoch     = open_epoch.id;
      sync_halt = closed.size() >= MAX_UNCONFIRMED;
    end
  end

  // ==========================================================================
  // Replay log model
  // ==========================================================================
  logic   [31:0] replay_data;
  longint        replay_due;
  bit            replay_busy;
  bit            replay_miss;
  bit            replay_ended;
  bit            hold_with_confirm;

  always @(posedge clk) begin
    if (rst_n && replay_req.valid) begin
      replay_busy = 1;
      replay_due  = cycle + 2;
    end
  end

  always @(negedge clk) begin
    log_rsp = '0;
    if (rst_n && replay_busy && cycle >= replay_due) begin
      log_rsp = '{
          valid: 1'b1,
          miss: replay_miss,
          err: 1'b0,
          data: replay_miss ? '0 : replay_data
      };
      replay_ended = replay_miss;
      replay_busy = 0;
    end
  end

  // ==========================================================================
  // Primary core model
  // ==========================================================================
  task automatic tick();
    @(negedge clk);
  endtask

  task automatic ticks(int unsigned n);
    repeat (n) tick();
  endtask

  // Presents one data request and waits for its response
  task automatic core_request(input bit write, input logic [1:0] size, input logic [31:0] addr,
                              output bit ok, output bya_core_in_t rsp);
    int unsigned   generation;
    bya_data_req_t request;
    generation = flush_count;
    request    = '{valid: 1'b1, write: write, size: size, addr: addr};
    ok         = 0;
    tick();
    forever begin
      if (generation != flush_count) begin
        data_req = '0;
        return;
      end
      if (pri_in_q.halt) begin
        data_req = '0;
      end else begin
        data_req = request;
        if (pri_in_q.data_ready) break;
      end
      tick();
    end
    tick();
    data_req = '0;
    while (!pri_in_q.data_rsp_valid) begin
      if (generation != flush_count) return;
      tick();
    end
    rsp = pri_in_q;
    ok  = 1;
  endtask

  task automatic core_commit(input bya_commit_beat_t beat, input int unsigned generation,
                             output bit ok);
    ok = 0;
    tick();
    while (pri_in_q.halt) begin
      if (generation != flush_count) return;
      tick();
    end
    if (generation != flush_count) return;
    commit = beat;
    ok     = 1;
  endtask

  function automatic bya_commit_beat_t beat_of(bit memory, bit write, logic [1:0] size,
                                               logic [31:0] addr, logic [31:0] data,
                                               logic [3:0] strb);
    bya_commit_beat_t beat;
    beat           = '0;
    beat.valid     = 1'b1;
    beat.last      = 1'b1;
    beat.pc        = CODE_BASE + {pri_idx[29:0], 2'b00};
    beat.next_pc   = beat.pc + 4;
    beat.mem_valid = memory;
    beat.mem_write = write;
    beat.mem_size  = size;
    beat.mem_addr  = addr;
    beat.mem_wdata = data;
    beat.mem_wstrb = strb;
    beat.rd_valid  = memory && !write;
    beat.rd_value  = data;
    return beat;
  endfunction

  task automatic core_store(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    bit           ok;
    bya_core_in_t rsp;
    int unsigned  generation;
    generation = flush_count;
    core_request(1'b1, 2'd2, addr, ok, rsp);
    if (!ok) return;
    if (rsp.data_rsp_err) fail("store answered with an error");
    core_commit(beat_of(1'b1, 1'b1, 2'd2, addr, data, strb), generation, ok);
  endtask

  task automatic core_load(logic [31:0] addr, logic [1:0] size);
    bit                  ok;
    bit                  device;
    bya_core_in_t        rsp;
    int unsigned         generation;
    int unsigned         done_before;
    logic         [31:0] expected;
    generation  = flush_count;
    done_before = done_count;
    device      = addr[31:30] == 2'b01;
    core_request(1'b0, size, addr, ok, rsp);
    if (!ok) return;
    expected = log_replay && !replay_ended && device ? replay_data : expected_load(addr);
    if (rsp.data_rsp_err != is_err(addr)) begin
      fail($sformatf("load %h err flag %0d", addr, rsp.data_rsp_err));
    end else if (!is_err(addr) && rsp.data_rsp_data != expected) begin
      fail($sformatf("load %h returned %h, expected %h", addr, rsp.data_rsp_data, expected));
    end
    loads_checked++;
    if (device && !(log_replay && !replay_ended)) begin
      if (done_count == done_before) fail($sformatf("device load %h answered before done", addr));
      else if (last_done_data != rsp.data_rsp_data) fail("device load data differs from done");
    end
    core_commit(beat_of(1'b1, 1'b0, size, addr, rsp.data_rsp_data, 4'b0), generation, ok);
  endtask

  task automatic core_alu();
    bit ok;
    core_commit(beat_of(1'b0, 1'b0, 2'd0, '0, '0, '0), flush_count, ok);
  endtask

  // ==========================================================================
  // Fetch stream
  // ==========================================================================
  bit                 fetch_enable;
  int unsigned        fetch_percent;
  int unsigned        fetch_err_percent;
  int unsigned        fetch_dev_percent;
  logic        [31:0] fetch_script      [$];

  bit                 fetch_taken;

  // Stray fetch targets in both regions
  localparam logic [31:0] DEVICE_FETCH_ADDR[4] = '{DEV_STATUS, DEV_SCRATCH, ACT_CMD, ACT_STATE};

  // A request stays on the port until the cycle in which it is taken
  always @(negedge clk) begin
    if (!rst_n) begin
      fetch_req   = '0;
      fetch_taken = 0;
    end else begin
      if (fetch_taken || pri_in_q.halt) fetch_req = '0;
      if (!fetch_req.valid && !pri_in_q.halt && fetch_script.size() > 0) begin
        fetch_req.valid = 1'b1;
        fetch_req.addr  = fetch_script.pop_front();
      end else if (!fetch_req.valid && fetch_enable && !pri_in_q.halt && $urandom_range(
              99
          ) < fetch_percent) begin
        fetch_req.valid = 1'b1;
        fetch_req.addr = ($urandom_range(99) < fetch_err_percent) ?
            ERR_BASE + {$urandom_range(255), 2'b00} : CODE_BASE + {$urandom_range(4095), 2'b00};
        if (fetch_dev_percent != 0 && $urandom_range(99) < fetch_dev_percent) begin
          fetch_req.addr = DEVICE_FETCH_ADDR[$urandom_range(3)];
        end
      end
      fetch_taken = fetch_req.valid && pri_in_q.fetch_ready;
    end
  end

  // ==========================================================================
  // Rollback and end of test
  // ==========================================================================
  task automatic rollback(int unsigned halt_cycles);
    ctl_halt_both = 1'b1;
    ticks(halt_cycles);
    flush_request = 1;
    while (flush_request) tick();
    ticks(3);
    ctl_halt_both = 1'b0;
  endtask

  task automatic drain_and_check();
    int unsigned guard;
    fetch_enable = 0;
    ticks(2);
    guard = 0;
    while (open_epoch.instructions > 0 || closed.size() > 0 || status.count != 0 ||
           expected_writes.size() > 0 || fetch_expected.size() > 0 || fetch_script.size() > 0 ||
           fetch_req.valid || !u_axi.idle()) begin
      if (open_epoch.instructions > 0 && close_requests == 0) close_requests++;
      if (closed.size() > 0 && confirm_requests == 0) confirm_requests++;
      tick();
      guard++;
      if (guard > 20000) begin
        fail("drain did not finish");
        break;
      end
    end
    ticks(4);
    foreach (arch_mem[word]) begin
      logic [31:0] addr;
      addr = {word, 2'b00};
      if (!is_err(addr) && u_axi.peek(addr) != arch_mem[word]) begin
        fail($sformatf("memory %h holds %h, expected %h", addr, u_axi.peek(addr), arch_mem[word]));
      end
    end
    if (expected_writes.size() != 0) fail("confirmed stores never written");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] pool_addr(int unsigned words);
    return DATA_BASE + {$urandom_range(words - 1), 2'b00};
  endfunction

  function automatic logic [3:0] random_strb();
    logic [3:0] strb;
    strb = 4'($urandom_range(14) + 1);
    return strb;
  endfunction

  function automatic bit device_read_seen(logic [31:0] addr);
    foreach (device_events[i]) begin
      if (!device_events[i].write && device_events[i].addr == addr) return 1;
    end
    return 0;
  endfunction

  task automatic confirm_all();
    tick();
    if (open_epoch.instructions > 0) close_requests++;
    ticks(2);
    while (closed.size() > 0 || close_requests > 0) begin
      confirm_requests++;
      ticks(2);
    end
  endtask

  task automatic wait_for_fault(int unsigned limit);
    for (int unsigned i = 0; i < limit && fault_count == 0; i++) tick();
  endtask

  task automatic random_op(int unsigned words);
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 35) core_store(pool_addr(words), $urandom, random_strb());
    else if (choice < 68) core_load(pool_addr(words), 2'($urandom_range(2)));
    else if (choice < 72) core_store($urandom_range(1) ? DEV_CTRL : ACT_CMD, $urandom, 4'hF);
    else if (choice < 78) begin
      case ($urandom_range(
          2
      ))
        0: core_load(DEV_STATUS, 2'd2);
        1: core_load(ACT_STATE + 2, 2'd1);
        default: core_load(DEV_SCRATCH, 2'd2);
      endcase
    end else if (choice < 80) core_load(ERR_BASE + {$urandom_range(15), 2'b00}, 2'd2);
    else if (choice < 81) core_store(ERR_BASE + {$urandom_range(15), 2'b00}, $urandom, 4'hF);
    else core_alu();
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  task automatic test_smoke();
    fetch_enable = 1;
    core_store(DATA_BASE, 32'h1111_2222, 4'hF);
    core_load(DATA_BASE, 2'd2);
    core_store(DATA_BASE + 4, 32'hAABB_CCDD, 4'b0101);
    core_alu();
    core_load(DATA_BASE + 4, 2'd2);
    core_load(DATA_BASE + 8, 2'd2);
    confirm_all();
    core_load(DATA_BASE, 2'd2);
    drain_and_check();
  endtask

  // Store committed at T and load of the same word requested at T+1
  task automatic test_dr2_strobes();
    latency_max = 6;
    for (int unsigned s = 1; s < 16; s++) begin
      logic [31:0] addr;
      addr = DATA_BASE + 32'h100 + {s[29:0], 2'b00};
      if ((4'hF ^ 4'(s)) != 4'h0) core_store(addr, $urandom, 4'hF ^ 4'(s));
      core_store(addr, $urandom, 4'(s));
      core_load(addr, 2'd2);
      core_store(addr + 4, $urandom, 4'(s));
      core_load(addr + 4, 2'd2);
      if (s % 5 == 0) confirm_all();
    end
    for (int unsigned s = 1; s < 16; s++) begin
      logic [31:0] addr;
      addr = DATA_BASE + 32'h100 + {s[29:0], 2'b00};
      core_store(addr, $urandom, 4'(s));
      core_load(addr, 2'd2);
    end
    if (min_store_to_load != 1) begin
      fail($sformatf("closest load came %0d cycles after a store commit", min_store_to_load));
    end
    drain_and_check();
  endtask

  // Write of one device register, then a read of another register of it
  task automatic test_device_order();
    int write_at;
    int read_at;
    ready_percent = 70;
    latency_max   = 5;
    core_store(DEV_CTRL, 32'h0000_1234, 4'hF);
    fork
      core_load(DEV_STATUS, 2'd2);
      begin
        for (int i = 0; i < 200 && !saw_wait_unconf; i++) tick();
        if (!saw_wait_unconf) fail("devload_wait_unconf never asserted");
        if (device_read_seen(DEV_STATUS)) fail("device read issued ahead of the store");
        ticks(5);
        confirm_all();
      end
    join
    write_at = -1;
    read_at  = -1;
    foreach (device_events[i]) begin
      if (device_events[i].write && device_events[i].addr == DEV_CTRL && write_at < 0) write_at = i;
      if (!device_events[i].write && device_events[i].addr == DEV_STATUS && read_at < 0)
        read_at = i;
    end
    if (write_at < 0 || read_at < 0 || read_at < write_at) begin
      fail($sformatf("device saw write at %0d and read at %0d", write_at, read_at));
    end
    drain_and_check();
  endtask

  // An actuator-region load is a device load with its own address and size
  task automatic test_actuator_load();
    int unsigned index;
    core_store(ACT_CMD, 32'hCAFE_0042, 4'hF);
    // The store's beat is on the port, so the load is the next instruction
    index = pri_idx + 1;
    fork
      core_load(ACT_STATE + 2, 2'd1);
      begin
        for (int i = 0; i < 200 && !saw_wait_unconf; i++) tick();
        if (!saw_wait_unconf) fail("devload_wait_unconf never asserted");
        ticks(cfg.delay + 4);
        if (device_read_seen(ACT_STATE + 2)) fail("actuator read issued ahead of the store");
        confirm_all();
      end
    join
    if (!device_read_seen(ACT_STATE + 2)) fail("actuator read not issued at its own address");
    if (done_count != 1) fail($sformatf("%0d device reads completed", done_count));
    if (last_alloc.addr != ACT_STATE + 2 || last_alloc.size != 2'd1 || last_alloc.idx != index) begin
      fail($sformatf(
           "allocation addr %h size %0d idx %0d", last_alloc.addr, last_alloc.size, last_alloc.idx
           ));
    end
    if (last_device_arsize != 3'd1) fail("actuator read not issued with its size");
    drain_and_check();
  endtask

  // Store answer, load issue and device issue at their minimum latency, and
  // the held status counted against the measured waits
  task automatic check_latency(string what, longint seen, longint expected);
    $display("LATENCY %s: %0d cycles (expected %0d)", what, seen, expected);
    if (seen != expected) fail($sformatf("%s took %0d cycles, expected %0d", what, seen, expected));
  endtask

  task automatic test_latency();
    int unsigned held_before;
    int unsigned delays      [3] = '{1, 8, 32};
    longint      store_rsp;

    // Store with a free slot, then a dependent load one cycle after its commit
    held_before = held_cycles;
    core_store(DATA_BASE + 32'h40, 32'h0102_0304, 4'hF);
    check_latency("store response", rsp_latency, 1);
    core_load(DATA_BASE + 32'h40, 2'd2);
    check_latency("load AR", ar_latency, 1);
    ticks(3);
    if (held_cycles != held_before)
      fail("request_held set for a store and a load that never waited");

    // Checked reads at several checker delays, each with its older
    // instructions already confirmed
    foreach (delays[i]) begin
      ticks(STAGGER_DEPTH + 2);
      cfg.delay = DELAY_W'(delays[i]);
      ticks(STAGGER_DEPTH + 2);
      confirm_all();
      held_before = held_cycles;
      core_load(DEV_SCRATCH, 2'd2);
      check_latency($sformatf("device AR after checker request, D=%0d", delays[i]),
                    ar_after_checker, 1);
      check_latency($sformatf("device AR after primary request, D=%0d", delays[i]), ar_latency,
                    longint'(delays[i]) + 1);
      ticks(3);
      check_latency($sformatf("device load held, D=%0d", delays[i]), held_cycles - held_before,
                    longint'(delays[i]));
      confirm_all();
      core_load(ACT_STATE, 2'd2);
      check_latency($sformatf("actuator AR after checker request, D=%0d", delays[i]),
                    ar_after_checker, 1);
    end
    ticks(STAGGER_DEPTH + 2);
    cfg.delay = CFG_RESET.delay;
    ticks(STAGGER_DEPTH + 2);

    // Fill the FIFO, then one store more: it is held exactly until it is answered
    confirm_all();
    for (int i = 0; i < 200 && status.count != 0; i++) tick();
    for (int unsigned i = 0; i < DEPTH; i++) begin
      core_store(DATA_BASE + 32'h2000 + 4 * i, i, 4'hF);
      if (rsp_latency != 1) fail($sformatf("store %0d answered after %0d cycles", i, rsp_latency));
    end
    held_before = held_cycles;
    fork
      core_store(DATA_BASE + 32'h2000 + 4 * DEPTH, DEPTH, 4'hF);
      begin
        for (int i = 0; i < 200 && !saw_store_wait; i++) tick();
        if (!saw_store_wait) fail("store_wait never asserted");
        ticks(4);
        confirm_all();
      end
    join
    store_rsp = rsp_latency;
    ticks(3);
    if (store_rsp <= 1) fail("store into a full FIFO answered at once");
    check_latency("full-FIFO store held", held_cycles - held_before, store_rsp - 1);
    drain_and_check();
  endtask

  // Full FIFO: the store waits, a forced close and confirm let it drain
  task automatic test_fifo_full();
    bit core_done;
    core_done = 0;
    fork
      begin
        for (int unsigned i = 0; i < DEPTH + 6; i++) begin
          core_store(DATA_BASE + 32'h1000 + 4 * (i % 20), i, random_strb());
          if (i % 7 == 0) core_load(DATA_BASE + 32'h1000 + 4 * (i % 20), 2'd2);
        end
        core_done = 1;
      end
      begin
        for (int i = 0; i < 5000 && !saw_store_wait; i++) begin
          tick();
        end
        if (!saw_store_wait) fail("store_wait never asserted");
        if (status.count != ($bits(status.count))'(DEPTH)) fail("store waits below full");
        ticks(10);
        if (!status.store_wait) fail("store_wait dropped while the FIFO is full");
        while (!core_done) begin
          confirm_all();
          ticks(20);
        end
      end
    join
    if (!saw_high_water) fail("high_water never asserted");
    drain_and_check();
  endtask

  task automatic test_read_error();
    fetch_enable      = 1;
    fetch_err_percent = 20;
    core_load(ERR_BASE + 16, 2'd2);
    core_store(DATA_BASE, 32'h0101_0202, 4'hF);
    core_load(ERR_BASE + 20, 2'd0);
    core_load(DATA_BASE, 2'd2);
    ticks(100);
    drain_and_check();
  endtask

  task automatic test_write_error();
    core_store(ERR_BASE + 8, 32'h0000_0001, 4'hF);
    core_store(DATA_BASE, 32'h0202_0303, 4'hF);
    drain_and_check();
    if (werr_seen.size() != 1 || werr_seen[0] != ERR_BASE + 8) begin
      fail($sformatf("%0d write errors reported", werr_seen.size()));
    end
  endtask

  // Rollback with stores of several epochs buffered
  task automatic test_rollback_epochs();
    ready_percent = 30;
    latency_max   = 10;
    for (int e = 0; e < 4; e++) begin
      for (int i = 0; i < 4; i++) core_store(pool_addr(6), $urandom, random_strb());
      core_load(pool_addr(6), 2'd2);
      if (e < 3) close_requests++;
      ticks(2);
      if (e == 1) confirm_requests++;
      ticks(2);
    end
    rollback(3);
    for (int unsigned w = 0; w < 6; w++) core_load(DATA_BASE + {w[29:0], 2'b00}, 2'd2);
    auto_epochs = 1;
    for (int i = 0; i < 10; i++) random_op(6);
    auto_epochs = 0;
    drain_and_check();
  endtask

  // Rollback of a store that had already forwarded to a load
  task automatic test_rollback_forwarded();
    logic [31:0] addr;
    addr        = DATA_BASE + 32'h40;
    write_stall = 1;
    core_store(addr, 32'h1111_1111, 4'hF);
    confirm_all();
    core_store(addr, 32'h2222_2222, 4'b0011);
    core_load(addr, 2'd2);
    close_requests++;
    core_store(addr, 32'h3333_3333, 4'b1000);
    core_load(addr, 2'd2);
    confirm_requests++;
    while (confirm_requests > 0) tick();
    rollback(2);
    core_load(addr, 2'd2);
    core_store(addr, 32'h4444_4444, 4'b0100);
    core_load(addr, 2'd2);
    if (u_axi.writes_applied != 0) fail("stores left the FIFO while writes were stalled");
    write_stall = 0;
    drain_and_check();
  endtask

  // Rollback with loads and fetches in flight
  task automatic test_rollback_inflight();
    bit core_done;
    latency_max   = 40;
    rsp_percent   = 50;
    fetch_enable  = 1;
    fetch_percent = 60;
    core_done     = 0;
    auto_epochs   = 1;
    fork
      begin
        for (int i = 0; i < 60; i++) random_op(8);
        core_done = 1;
      end
      begin
        ticks(60);
        rollback(2);
        ticks(70);
        rollback(1);
      end
    join
    drain_and_check();
  endtask

  task automatic test_devreq_mismatch();
    corrupt_checker = 1;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        wait_for_fault(300);
        if (fault_count != 1 || last_fault_cause != CAUSE_DEVREQ) fail("no DEVREQ fault");
        ticks(40);
        if (fault_count != 1) fail("DEVREQ fault repeated");
        if (device_read_seen(DEV_SCRATCH)) fail("device read issued after a mismatch");
        corrupt_checker = 0;
        rollback(2);
      end
    join
    core_load(DEV_SCRATCH, 2'd2);
    if (fault_count != 1) fail("fault after the rollback");
    drain_and_check();
  endtask

  task automatic test_devreq_timeout();
    longint accepted;
    suppress_checker = 1;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        wait_for_fault(300);
        accepted = last_accept_cycle;
        if (fault_count != 1 || last_fault_cause != CAUSE_DEVREQ) fail("no DEVREQ fault");
        else if (last_fault_cycle - accepted < cfg.delay + DEVREQ_MARGIN + 1 ||
                 last_fault_cycle - accepted > cfg.delay + DEVREQ_MARGIN + 3) begin
          fail($sformatf("DEVREQ timeout after %0d cycles", last_fault_cycle - accepted));
        end
        if (device_read_seen(DEV_SCRATCH)) fail("device read issued without the checker");
        suppress_checker = 0;
        rollback(2);
      end
    join
    drain_and_check();
  endtask

  task automatic test_devload_log_full();
    log_full = 1'b1;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        ticks(80);
        if (!saw_wait_log) fail("devload_wait_log never asserted");
        if (device_read_seen(DEV_SCRATCH) || allocs.size() != 0) fail("device read with log full");
        log_full = 1'b0;
      end
    join
    if (!device_read_seen(DEV_SCRATCH)) fail("device read never issued");
    drain_and_check();
  endtask

  task automatic test_replay_load();
    int unsigned index;
    log_replay  = 1'b1;
    replay_data = 32'h1234_5678;
    core_store(DATA_BASE, 32'h5555_6666, 4'hF);
    index = pri_idx + 1;
    core_load(DEV_SCRATCH, 2'd2);
    core_load(DATA_BASE, 2'd2);
    if (replay_requests != 1) fail($sformatf("%0d replay requests", replay_requests));
    if (last_replay.addr != DEV_SCRATCH || last_replay.size != 2'd2 || last_replay.idx != index) begin
      fail("replay request fields");
    end
    if (device_read_seen(DEV_SCRATCH) || done_count != 0) fail("replayed load reached AXI");
    log_replay = 1'b0;
    drain_and_check();
  endtask

  // Device read in flight at a rollback: logged, never answered to the core
  task automatic test_orphan_devload();
    rsp_percent = 2;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        for (int i = 0; i < 300 && last_alloc.valid == 1'b0; i++) tick();
        if (!last_alloc.valid) fail("device read never allocated");
        ticks(2);
        rollback(2);
      end
    join
    for (int i = 0; i < 3000 && done_count == 0; i++) tick();
    if (done_count != 1) fail("orphan device read not completed toward the log");
    rsp_percent = 100;
    core_load(DATA_BASE, 2'd2);
    drain_and_check();
  endtask

  // --------------------------------------------------------------------------
  // Request direction upsets
  // --------------------------------------------------------------------------
  logic [31:0] upset_addrs[$];

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      foreach (upset_addrs[i]) begin
        if (awaddr[31:2] == upset_addrs[i][31:2]) begin
          fail($sformatf("AXI write to %h of an instruction committed against its request",
                         awaddr));
        end
      end
    end
  end

  // Data request of one direction, committed as the other
  task automatic core_direction_upset(bit request_write, logic [31:0] addr, logic [31:0] data,
                                      logic [3:0] strb);
    bit           ok;
    bya_core_in_t rsp;
    int unsigned  generation;
    generation = flush_count;
    upset_addrs.push_back(addr);
    core_request(request_write, 2'd2, addr, ok, rsp);
    if (!ok) begin
      fail($sformatf("request to %h never answered", addr));
      return;
    end
    if (rsp.data_rsp_err) fail($sformatf("request to %h answered with an error", addr));
    core_commit(beat_of(1'b1, !request_write, 2'd2, addr, data, strb), generation, ok);
  endtask

  // A write request committed as a load and a read request committed as a
  // store push nothing, even once their epochs are confirmed. Real stores
  // around them leave once each, in commit order, and every slot is free
  // afterwards.
  task automatic test_direction_upset();
    logic [31:0] load_addr;
    logic [31:0] store_addr;
    int unsigned stores;
    load_addr  = DATA_BASE + 32'h700;
    store_addr = DATA_BASE + 32'h704;
    stores     = 0;

    // Write request, load commit
    core_store(DATA_BASE + 32'h500, 32'h1111_0001, 4'hF);
    core_direction_upset(1'b1, load_addr, 32'hA5A5_0001, 4'b0);
    core_store(DATA_BASE + 32'h504, 32'h1111_0002, 4'b0011);
    core_load(load_addr, 2'd2);
    stores += 2;
    confirm_all();
    ticks(20);
    if (u_axi.writes_applied != stores) begin
      fail($sformatf("%0d AXI writes after the first confirm, expected %0d",
                     u_axi.writes_applied, stores));
    end

    // Read request, store commit
    core_store(DATA_BASE + 32'h508, 32'h2222_0001, 4'b1100);
    core_direction_upset(1'b0, store_addr, 32'h5A5A_0002, 4'hF);
    core_store(DATA_BASE + 32'h50C, 32'h2222_0002, 4'hF);
    core_load(store_addr, 2'd2);
    stores += 2;
    confirm_all();
    ticks(20);
    if (u_axi.writes_applied != stores) begin
      fail($sformatf("%0d AXI writes after the second confirm, expected %0d",
                     u_axi.writes_applied, stores));
    end

    // Every slot free again
    for (int i = 0; i < 200 && status.count != 0; i++) tick();
    saw_store_wait = 0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      core_store(DATA_BASE + 32'h3000 + 4 * i, 32'h3000_0000 + i, 4'hF);
    end
    stores += DEPTH;
    ticks(3);
    if (saw_store_wait) fail("store_wait asserted while filling an empty FIFO");
    if (status.count != ($bits(status.count))'(DEPTH)) begin
      fail($sformatf("%0d entries after %0d stores", status.count, DEPTH));
    end
    drain_and_check();

    if (u_axi.writes_applied != stores) begin
      fail($sformatf("%0d AXI writes, expected %0d", u_axi.writes_applied, stores));
    end
    foreach (upset_addrs[i]) begin
      if (u_axi.peek(upset_addrs[i]) != init_word(upset_addrs[i][31:2])) begin
        fail($sformatf("memory %h changed by an instruction committed against its request",
                       upset_addrs[i]));
      end
    end
  endtask


  // --------------------------------------------------------------------------
  // Speculative and checked reads, apply hold, replay miss
  // --------------------------------------------------------------------------
  task automatic set_window(logic [31:0] addr);
    cfg.spec_en   = 1'b1;
    cfg.spec_base = addr & 32'hFFFF_FF00;
    cfg.spec_mask = 32'hFFFF_FF00;
  endtask

  // A read in the window leaves on AR one cycle after its acceptance, as a
  // normal load, with older instructions unconfirmed and no checker request
  task automatic test_spec_read();
    int unsigned held_before;
    set_window(DEV_SCRATCH);
    suppress_checker = 1;
    core_alu();
    core_store(DATA_BASE, 32'h0A0B_0C0D, 4'hF);
    core_alu();
    held_before = held_cycles;
    core_load(DEV_SCRATCH, 2'd2);
    check_latency("speculative read AR after primary request", ar_latency, 1);
    ticks(cfg.delay + DEVREQ_MARGIN + 8);
    check_latency("speculative read held", held_cycles - held_before, 0);
    if (done_count != 1) fail("speculative read not completed toward the log");
    if (fault_count != 0) fail("fault for a speculative read without a checker request");
    if (saw_wait_confirm) fail("speculative read waited for confirmation");
    if (!saw_device_busy) fail("device_busy never asserted for the speculative read");
    if (closed.size() != 0) fail("speculative read closed the open epoch");
    if (status.device_busy) fail("device_busy still set after the load committed");

    // Outside the window the next read of the same device is checked again
    suppress_checker = 0;
    fork
      core_load(DEV_STATUS, 2'd2);
      begin
        for (int i = 0; i < 200 && !saw_wait_confirm; i++) tick();
        if (!saw_wait_confirm) fail("read outside the window did not wait for confirmation");
        confirm_all();
      end
    join
    drain_and_check();
  endtask

  // A read in the window with nothing to wait for is issued at acceptance
  // and logged with its own index, address and size. One behind an
  // unanswered device-class store waits for the B response, and is counted
  // as held from the cycle after its acceptance until the cycle before issue.
  task automatic test_spec_at_once();
    int unsigned held_before;
    int unsigned alloc_before;
    int unsigned index;
    int          write_at;
    int          read_at;
    set_window(DEV_SCRATCH);
    suppress_checker = 1;

    // Nothing to wait for
    core_alu();
    core_store(DATA_BASE + 16, 32'h2468_ACE0, 4'hF);
    core_alu();
    held_before = held_cycles;
    // The ALU beat is on the port, so the load is the next instruction
    index = pri_idx + 1;
    core_load(DEV_SCRATCH + 2, 2'd1);
    check_latency("speculative read AR after acceptance", ar_latency, 1);
    if (last_alloc.addr != DEV_SCRATCH + 2 || last_alloc.size != 2'd1 || last_alloc.idx != index) begin
      fail($sformatf(
           "allocation addr %h size %0d idx %0d", last_alloc.addr, last_alloc.size, last_alloc.idx
           ));
    end
    if (last_device_arsize != 3'd1) fail("speculative read not issued at its own size");
    ticks(3);
    check_latency("speculative read held", held_cycles - held_before, 0);
    if (!saw_device_busy) fail("device_busy never asserted for the speculative read");
    if (status.device_busy) fail("device_busy still set after the load committed");

    // Behind an unconfirmed device-class store
    core_store(DEV_CTRL, 32'h0000_5678, 4'hF);
    held_before  = held_cycles;
    alloc_before = alloc_count;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        ticks(10);
        if (alloc_count != alloc_before) fail("speculative read issued ahead of the store");
        confirm_all();
      end
    join
    ticks(3);
    if (ar_latency <= 1) fail("speculative read did not wait for the store");
    check_latency("waiting speculative read held", held_cycles - held_before, ar_latency - 2);
    write_at = -1;
    read_at  = -1;
    foreach (device_events[i]) begin
      if (device_events[i].write && device_events[i].addr == DEV_CTRL && write_at < 0) write_at = i;
      if (!device_events[i].write && device_events[i].addr == DEV_SCRATCH && read_at < 0)
        read_at = i;
    end
    if (write_at < 0 || read_at < 0 || read_at < write_at) begin
      fail($sformatf("device saw write at %0d and read at %0d", write_at, read_at));
    end
    if (fault_count != 0) fail("fault for a speculative read without a checker request");
    if (saw_wait_confirm) fail("speculative read waited for confirmation");
    suppress_checker = 0;
    drain_and_check();
  endtask

  // A checked read waits for its older instructions to be confirmed even
  // after the checker's matching request, and leaves right after the confirm
  task automatic test_checked_confirm();
    longint confirm_at;
    longint ar_at;
    int unsigned held_before;
    core_alu();
    core_store(DATA_BASE + 8, 32'h1357_9BDF, 4'hF);
    held_before = held_cycles;
    fork
      core_load(DEV_STATUS, 2'd2);
      begin
        for (int i = 0; i < 200 && !saw_wait_confirm; i++) tick();
        if (!saw_wait_confirm) fail("devload_wait_confirm never asserted");
        ticks(cfg.delay + 10);
        if (checker_open) fail("checker never presented its request");
        if (alloc_count != 0)
          fail("checked read issued before its older instructions were confirmed");
        if (closed.size() != 1) fail("open epoch not closed ahead of the checked read");
        if (!status.request_held) fail("checked read not counted as held while it waits");
        if (!status.devload_wait_confirm) fail("devload_wait_confirm dropped while waiting");
        if (fault_count != 0) fail("fault while the checked read waits");
        confirm_requests++;
        while (confirm_requests > 0) tick();
        confirm_at = monitor_cycle;
      end
    join
    ar_at = accept_cycle + ar_latency;
    $display("LATENCY checked read AR after confirm: %0d cycles", ar_at - confirm_at);
    if (ar_latency < 0 || ar_at <= confirm_at || ar_at > confirm_at + 3) begin
      fail($sformatf("checked read AR %0d cycles after the confirm", ar_at - confirm_at));
    end
    ticks(3);
    check_latency("checked read held", held_cycles - held_before, ar_latency - 1);
    drain_and_check();
  endtask

  // Apply hold: a read already issued is answered and commits, a new one is
  // held before AR without being owed, and is classified again at the end
  task automatic test_apply_hold();
    longint       release_at;
    bit           ok;
    bya_core_in_t rsp;
    int unsigned  done_before;
    int unsigned  generation;
    int unsigned  alloc_before;

    // Hold rising in the very cycle the waiting checked read becomes ready
    core_alu();
    alloc_before = alloc_count;
    fork
      core_load(DEV_STATUS, 2'd2);
      begin
        for (int i = 0; i < 200 && !saw_wait_confirm; i++) tick();
        ticks(cfg.delay + 4);
        if (checker_open) fail("checker never presented its request");
        hold_with_confirm = 1;
        confirm_requests++;
        ticks(cfg.delay + 10);
        if (!apply_hold) fail("hold never raised");
        if (alloc_count != alloc_before) fail("read issued in the cycle the hold rose");
        if (status.owed) fail("request held for the apply counted as owed");
        apply_hold = 1'b0;
      end
    join
    if (done_count != 1) fail("read held at its ready cycle not issued after the release");
    confirm_all();

    // Read in flight when the hold rises
    latency_max = 30;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        for (int i = 0; i < 300 && allocs.size() == 0; i++) tick();
        if (allocs.size() == 0) fail("device read never issued");
        apply_hold = 1'b1;
      end
    join
    ticks(3);
    if (done_count != 2) fail("device read in flight not answered under the hold");
    if (status.device_busy) fail("device_busy still set after the load committed");
    latency_max  = 0;

    // New request under the hold; the checker's request comes meanwhile
    alloc_before = alloc_count;
    fork
      core_load(DEV_STATUS, 2'd2);
      begin
        ticks(cfg.delay + DEVREQ_MARGIN + 10);
        if (alloc_count != alloc_before) fail("held request reached AR");
        if (status.owed) fail("request held for the apply counted as owed");
        if (!status.request_held) fail("request held for the apply not counted as held");
        if (status.device_busy) fail("held request counted as device busy");
        if (status.devload_wait_confirm) fail("held request raised devload_wait_confirm");
        if (fault_count != 0) fail("fault while the request is held");
        confirm_all();
        apply_hold = 1'b0;
        release_at = monitor_cycle;
      end
    join
    if (fault_count != 0) fail("held checked read faulted after the release");
    if (accept_cycle + ar_latency > release_at + 3) begin
      fail($sformatf(
           "held read issued %0d cycles after the release", accept_cycle + ar_latency - release_at
           ));
    end

    // Held with the checker silent, then put in the window by the apply
    suppress_checker = 1;
    confirm_all();
    apply_hold   = 1'b1;
    alloc_before = alloc_count;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        ticks(cfg.delay + DEVREQ_MARGIN + 10);
        if (alloc_count != alloc_before) fail("held request reached AR");
        if (fault_count != 0) fail("DEVREQ fault for a request held for an apply");
        set_window(DEV_SCRATCH);
        apply_hold = 1'b0;
      end
    join
    if (fault_count != 0) fail("held request not classified again under the new window");
    if (done_count != 4) fail($sformatf("%0d device reads completed, expected 4", done_count));
    suppress_checker = 0;

    // Held, then moved out of the device region: a normal word read
    done_before = done_count;
    alloc_before = alloc_count;
    apply_hold = 1'b1;
    generation = flush_count;
    fork
      core_request(1'b0, 2'd2, DEV_SCRATCH + 4, ok, rsp);
      begin
        ticks(cfg.delay + 6);
        if (alloc_count != alloc_before) fail("held request reached AR");
        cfg.dev_base = 32'h6000_0000;
        cfg.act_base = 32'h6100_0000;
        apply_hold   = 1'b0;
      end
    join
    if (!ok) fail("held request never answered");
    else if (rsp.data_rsp_data != expected_load(DEV_SCRATCH + 4)) fail("reclassified load data");
    core_commit(beat_of(1'b1, 1'b0, 2'd2, DEV_SCRATCH + 4, rsp.data_rsp_data, 4'b0), generation,
                ok);
    if (done_count != done_before) fail("load moved out of the device region was logged");
    if (fault_count != 0) fail("fault after the region change");
    cfg.dev_base = CFG_RESET.dev_base;
    cfg.act_base = CFG_RESET.act_base;
    drain_and_check();
  endtask

  // A miss from the log ends replay: the load is issued as a checked read,
  // and a later device read does not ask the log again
  task automatic test_replay_miss();
    log_replay  = 1'b1;
    replay_miss = 1;
    core_alu();
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        for (int i = 0; i < 100 && replay_requests == 0; i++) tick();
        if (replay_requests != 1) fail($sformatf("%0d replay requests", replay_requests));
        for (int i = 0; i < 200 && !saw_wait_confirm; i++) tick();
        if (!saw_wait_confirm) fail("read after a replay miss did not wait for confirmation");
        if (device_read_seen(DEV_SCRATCH)) fail("read after a miss issued unconfirmed");
        confirm_all();
      end
    join
    if (done_count != 1 || !device_read_seen(DEV_SCRATCH)) fail("load not issued after the miss");
    confirm_all();
    core_load(DEV_STATUS, 2'd2);
    if (replay_requests != 1) fail("a device read after the miss asked the log again");
    if (done_count != 2) fail("device read after the miss not issued");
    if (fault_count != 0) fail("fault around the replay miss");
    log_replay  = 1'b0;
    replay_miss = 0;
    drain_and_check();
  endtask

  // A held read that the apply moves out of the window becomes a checked
  // read. The checker's request came during the hold and is not presented
  // again, so it must already count.
  task automatic test_apply_reclassify();
    longint      release_at;
    int unsigned alloc_before;
    int unsigned done_before;

    // Accepted under the hold, checker request during the hold
    set_window(DEV_SCRATCH);
    core_alu();
    confirm_all();
    apply_hold   = 1'b1;
    alloc_before = alloc_count;
    done_before  = done_count;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        ticks(cfg.delay + DEVREQ_MARGIN + 10);
        if (checker_open) fail("checker never presented its request");
        if (alloc_count != alloc_before) fail("held request reached AR");
        if (fault_count != 0) fail("fault while the request is held");
        cfg.spec_en = 1'b0;
        apply_hold  = 1'b0;
        release_at  = monitor_cycle;
        await_reclassified(done_before);
      end
    join
    if (done_count != done_before + 1) fail("held read reclassified as checked not issued");
    else if (accept_cycle + ar_latency > release_at + 3) begin
      fail($sformatf(
           "reclassified read issued %0d cycles after the release",
           accept_cycle + ar_latency - release_at
           ));
    end
    confirm_all();

    // Waiting behind a device-class store when the hold rises
    set_window(DEV_SCRATCH);
    core_store(DEV_CTRL, 32'h0000_4321, 4'hF);
    alloc_before = alloc_count;
    done_before  = done_count;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        ticks(cfg.delay + 4);
        if (checker_open) fail("checker never presented its request");
        if (alloc_count != alloc_before) fail("read issued ahead of the device store");
        apply_hold = 1'b1;
        ticks(DEVREQ_MARGIN + 4);
        confirm_all();
        ticks(4);
        if (alloc_count != alloc_before) fail("held request reached AR");
        cfg.spec_en = 1'b0;
        apply_hold  = 1'b0;
        await_reclassified(done_before);
      end
    join
    if (done_count != done_before + 1) fail("waiting read reclassified as checked not issued");
    confirm_all();

    // A differing checker request during the hold is a DEVREQ fault once the
    // read is checked
    if (fault_count != 0) return;
    set_window(DEV_SCRATCH);
    core_alu();
    confirm_all();
    apply_hold      = 1'b1;
    corrupt_checker = 1;
    alloc_before    = alloc_count;
    fork
      core_load(DEV_SCRATCH, 2'd2);
      begin
        ticks(cfg.delay + 6);
        if (fault_count != 0) fail("fault while the request is held");
        cfg.spec_en = 1'b0;
        apply_hold  = 1'b0;
        wait_for_fault(cfg.delay + DEVREQ_MARGIN + 8);
        if (fault_count != 1 || last_fault_cause != CAUSE_DEVREQ) fail("no DEVREQ fault");
        if (alloc_count != alloc_before) fail("read issued after a differing checker request");
        corrupt_checker = 0;
        rollback(2);
      end
    join
    drain_and_check();
  endtask

  // The read must leave without a fault. A fault is rolled back, so the core
  // model does not wait forever.
  task automatic await_reclassified(int unsigned done_before);
    for (int i = 0; i < cfg.delay + DEVREQ_MARGIN + 8; i++) begin
      if (done_count != done_before || fault_count != 0) break;
      tick();
    end
    if (fault_count != 0) begin
      fail($sformatf("fault cause %0d for a held read reclassified as checked", last_fault_cause));
      rollback(2);
    end
  endtask

  // --------------------------------------------------------------------------
  // Device-class fetches
  // --------------------------------------------------------------------------
  task automatic wait_fetches(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (fetch_script.size() > 0 || fetch_req.valid || fetch_expected.size() > 0) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("%0d fetches unanswered", fetch_expected.size() + fetch_script.size()));
        break;
      end
    end
  endtask

  // Answered as an access fault with no AR and no device read
  task automatic test_fetch_device();
    int unsigned reads_before;
    reads_before = u_axi.reads_accepted;
    fetch_script.push_back(DEV_STATUS);
    wait_fetches(50);
    if (fetch_faults != 1) fail($sformatf("%0d fetch faults, expected 1", fetch_faults));
    if (u_axi.reads_accepted != reads_before) fail("device-class fetch reached AR");
    if (device_read_seen(DEV_STATUS)) fail("device-class fetch read the device");
    $display("LATENCY device-class fetch answer: %0d cycles", fetch_latency);

    // The queue goes on with normal fetches
    fetch_script.push_back(CODE_BASE + 32'h40);
    fetch_script.push_back(DEV_SCRATCH);
    fetch_script.push_back(CODE_BASE + 32'h44);
    wait_fetches(50);
    if (fetch_faults != 2) fail($sformatf("%0d fetch faults, expected 2", fetch_faults));
    if (u_axi.reads_accepted != reads_before + 2) fail("normal fetches not issued on AR");
    drain_and_check();
  endtask

  // Between two normal fetches with R held back, in order
  task automatic test_fetch_device_order();
    int unsigned reads_before;
    rsp_percent   = 25;
    latency_max   = 10;
    ready_percent = 70;
    reads_before  = u_axi.reads_accepted;
    for (int i = 0; i < 24; i++) begin
      fetch_script.push_back(CODE_BASE + {i[29:0], 3'b000});
      fetch_script.push_back((i % 3 == 0) ? DEV_CTRL : DEV_SCRATCH + {i[29:0], 2'b00});
      fetch_script.push_back(CODE_BASE + {i[29:0], 3'b100});
    end
    wait_fetches(3000);
    if (fetch_faults != 24) fail($sformatf("%0d fetch faults, expected 24", fetch_faults));
    if (u_axi.reads_accepted != reads_before + 48) begin
      fail($sformatf("%0d fetches on AR, expected 48", u_axi.reads_accepted - reads_before));
    end

    // Back to back, and behind a full credit window
    for (int i = 0; i < 4; i++) fetch_script.push_back(DEV_STATUS + {i[29:0], 2'b00});
    for (int i = 0; i < 10; i++) fetch_script.push_back(CODE_BASE + {i[29:0], 2'b00});
    for (int i = 0; i < 4; i++) fetch_script.push_back(ACT_STATE);
    wait_fetches(3000);
    if (fetch_faults != 32) fail($sformatf("%0d fetch faults, expected 32", fetch_faults));
    drain_and_check();
  endtask

  // Between a load and a fetch on the single read ID
  task automatic test_fetch_device_load();
    rsp_percent = 40;
    latency_max = 12;
    for (int i = 0; i < 6; i++) begin
      fork
        core_load(DATA_BASE + {i[29:0], 2'b00}, 2'd2);
        begin
          while (data_outstanding == 0) tick();
          fetch_script.push_back(DEV_SCRATCH);
          fetch_script.push_back(CODE_BASE + {i[29:0], 2'b00});
        end
      join
      wait_fetches(500);

      // Fetch first, then the load
      fetch_script.push_back(CODE_BASE + 32'h100);
      fetch_script.push_back(ACT_CMD);
      core_load(DATA_BASE + 32'h40 + {i[29:0], 2'b00}, 2'd2);
      fetch_script.push_back(CODE_BASE + 32'h104);
      wait_fetches(500);
    end
    if (fetch_faults != 12) fail($sformatf("%0d fetch faults, expected 12", fetch_faults));
    if (device_read_seen(DEV_SCRATCH) || device_read_seen(ACT_CMD)) begin
      fail("device-class fetch read the device");
    end
    drain_and_check();
  endtask

  // The actuator region, moved by a new configuration, and the word just
  // past it
  task automatic test_fetch_actuator();
    logic [31:0] outside;
    outside = ACT_CMD + 32'h0001_0000;
    fetch_script.push_back(ACT_CMD);
    fetch_script.push_back(outside);
    wait_fetches(100);
    if (fetch_faults != 1) fail($sformatf("%0d fetch faults, expected 1", fetch_faults));
    if (device_read_seen(ACT_CMD)) fail("fetch read the actuator register");
    if (!device_read_seen(outside)) fail("fetch outside the actuator region not issued");

    cfg.act_base = 32'h6000_0000;
    fetch_script.push_back(32'h6000_0020);
    fetch_script.push_back(ACT_CMD + 8);
    wait_fetches(100);
    if (fetch_faults != 2) fail($sformatf("%0d fetch faults, expected 2", fetch_faults));
    if (!device_read_seen(ACT_CMD + 8)) fail("fetch outside the moved region not issued");
    cfg.act_base = CFG_RESET.act_base;
    drain_and_check();
  endtask

  // A rollback's flush at each point of a local answer's life
  task automatic test_fetch_device_flush();
    rsp_percent = 50;
    latency_max = 6;
    for (int k = 0; k < 10; k++) begin
      fetch_script.push_back(CODE_BASE + 32'h200);
      fetch_script.push_back(DEV_STATUS);
      fetch_script.push_back(CODE_BASE + 32'h204);
      fetch_script.push_back(ACT_CMD);
      ticks(k);
      rollback(1);
      fetch_script.delete();
      fetch_script.push_back(DEV_SCRATCH);
      fetch_script.push_back(CODE_BASE + 32'h208);
      fetch_script.push_back(ACT_STATE);
      fetch_script.push_back(CODE_BASE + 32'h20C);
      wait_fetches(300);
    end
    if (fetch_faults < 20) fail($sformatf("%0d fetch faults, expected at least 20", fetch_faults));
    if (device_read_seen(DEV_STATUS) || device_read_seen(DEV_SCRATCH)) begin
      fail("device-class fetch read the device");
    end
    drain_and_check();
  endtask

  // Random traffic and rollbacks with stray device-class fetches
  task automatic test_fetch_random();
    bit core_done;
    random_setup();
    fetch_dev_percent = 15;
    core_done = 0;
    fork
      begin
        for (int i = 0; i < 1500; i++) random_op(12);
        core_done = 1;
      end
      while (!core_done) begin
        ticks(150 + $urandom_range(300));
        if (!core_done) rollback(1 + $urandom_range(3));
      end
    join
    auto_epochs = 0;
    drain_and_check();
    if (fetch_faults == 0) fail("no device-class fetch answered");
  endtask

  // Safe state: started transfers complete, no new one starts
  task automatic test_safe_state();
    int unsigned applied;
    write_stall = 1;
    for (int i = 0; i < 5; i++) core_store(DATA_BASE + {i[29:0], 2'b00}, $urandom, 4'hF);
    confirm_all();
    ticks(5);
    ctl_safe_state = 1'b1;
    ticks(2);
    write_stall = 0;
    ticks(100);
    applied = u_axi.writes_applied;
    if (applied > 1) fail($sformatf("%0d writes after safe state", applied));
    if (pri_in_q.data_ready || pri_in_q.fetch_ready) fail("ready in safe state");
  endtask

  // Random traffic with back-pressure, latencies and epochs
  task automatic random_setup();
    ready_percent   = 40 + $urandom_range(60);
    rsp_percent     = 40 + $urandom_range(60);
    latency_max     = $urandom_range(12);
    fetch_enable    = 1;
    fetch_percent   = 20 + $urandom_range(50);
    auto_epochs     = 1;
    close_percent   = 1 + $urandom_range(5);
    confirm_percent = 10 + $urandom_range(40);
    confirm_age     = cfg.delay + 4;
    if ($urandom_range(1) == 1) set_window(DEV_SCRATCH);
  endtask

  task automatic test_random_traffic();
    random_setup();
    for (int i = 0; i < 1500; i++) random_op(12);
    auto_epochs = 0;
    drain_and_check();
  endtask

  task automatic test_random_rollback();
    bit core_done;
    random_setup();
    core_done = 0;
    fork
      begin
        for (int i = 0; i < 1500; i++) random_op(12);
        core_done = 1;
      end
      while (!core_done) begin
        ticks(150 + $urandom_range(300));
        if (!core_done) rollback(1 + $urandom_range(3));
      end
    join
    auto_epochs = 0;
    drain_and_check();
  endtask

  // Reset of the whole unit under traffic. Whatever memory holds is the new
  // truth, every buffered store and outstanding request is lost.
  task automatic reset_block(int unsigned cycles);
    rst_n = 1'b0;
    flush_count++;
    pending.delete();
    expected_writes.delete();
    closed.delete();
    allocs.delete();
    fetch_expected.delete();
    fetch_script.delete();
    open_epoch       = '{id: '0, instructions: 0, closed_at: 0};
    confirmed_idx    = 0;
    close_requests   = 0;
    confirm_requests = 0;
    data_outstanding = 0;
    ref_count        = 0;
    count_history    = '{0, 0};
    ticks(cycles);
    arch_mem      = u_axi.memory;
    confirmed_mem = u_axi.memory;
    rst_n         = 1'b1;
  endtask

  task automatic test_reset_traffic();
    bit core_done;
    random_setup();
    core_done = 0;
    fork
      begin
        for (int i = 0; i < 600; i++) random_op(12);
        core_done = 1;
      end
      begin
        ticks(700);
        reset_block(4);
        ticks(900);
        reset_block(2);
      end
    join
    auto_epochs = 0;
    reset_block(3);
    core_load(DATA_BASE, 2'd2);
    core_store(DATA_BASE, 32'h7777_8888, 4'b0110);
    core_load(DATA_BASE, 2'd2);
    drain_and_check();
  endtask

  task automatic run_test(string name);
    case (name)
      "smoke":              test_smoke();
      "dr2_strobes":        test_dr2_strobes();
      "device_order":       test_device_order();
      "actuator_load":      test_actuator_load();
      "fifo_full":          test_fifo_full();
      "latency":            test_latency();
      "read_error":         test_read_error();
      "write_error":        test_write_error();
      "rollback_epochs":    test_rollback_epochs();
      "rollback_forwarded": test_rollback_forwarded();
      "rollback_inflight":  test_rollback_inflight();
      "devreq_mismatch":    test_devreq_mismatch();
      "devreq_timeout":     test_devreq_timeout();
      "devload_log_full":   test_devload_log_full();
      "replay_load":        test_replay_load();
      "orphan_devload":     test_orphan_devload();
      "direction_upset":    test_direction_upset();
      "safe_state":         test_safe_state();
      "spec_read":          test_spec_read();
      "spec_at_once":       test_spec_at_once();
      "checked_confirm":    test_checked_confirm();
      "apply_hold":         test_apply_hold();
      "replay_miss":        test_replay_miss();
      "apply_reclassify":   test_apply_reclassify();
      "fetch_device":       test_fetch_device();
      "fetch_device_order": test_fetch_device_order();
      "fetch_device_load":  test_fetch_device_load();
      "fetch_actuator":     test_fetch_actuator();
      "fetch_device_flush": test_fetch_device_flush();
      "fetch_random":       test_fetch_random();
      "random_traffic":     test_random_traffic();
      "random_rollback":    test_random_rollback();
      "reset_traffic":      test_reset_traffic();
      default:              fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg               = CFG_RESET;
    commit            = '0;
    data_req          = '0;
    epoch             = '0;
    ctl_halt_both     = 1'b0;
    ctl_safe_state    = 1'b0;
    log_full          = 1'b0;
    log_replay        = 1'b0;
    apply_hold        = 1'b0;
    replay_miss       = 0;
    replay_ended      = 0;
    hold_with_confirm = 0;
    sync_halt         = 1'b0;
    corrupt_checker   = 0;
    suppress_checker  = 0;
    ready_percent     = 100;
    rsp_percent       = 100;
    latency_max       = 0;
    write_stall       = 0;
    auto_epochs       = 0;
    close_percent     = 5;
    confirm_percent   = 30;
    confirm_age       = 10;
    fetch_enable      = 0;
    fetch_percent     = 30;
    fetch_err_percent = 0;
    fetch_dev_percent = 0;
    open_epoch        = '{id: '0, instructions: 0, closed_at: 0};
    min_store_to_load = 1000;
    last_store_commit = -1000;
    count_history     = '{0, 0};
    replay_data       = 32'hFEED_0001;
    last_alloc        = '0;
    last_replay       = '0;

    // Reset falls after time zero, so every flop sees the edge
    rst_n             = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    tick();

    run_test(test_name);
    ticks(5);

    $display(
        "%0d cycles, %0d loads checked, %0d writes, %0d fetches, %0d fetch faults, %0d rollbacks",
        cycle, loads_checked, u_axi.writes_applied, fetch_responses, fetch_faults, flush_count);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  end

endmodule
