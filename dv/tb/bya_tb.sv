// ============================================================================
// bya_tb.sv : top-level testbench of the lockstep checker
// ============================================================================

`timescale 1ns / 1ps

module bya_tb;
  import bya_pkg::bya_commit_beat_t;
  import bya_pkg::bya_fetch_req_t;
  import bya_pkg::bya_data_req_t;
  import bya_pkg::bya_core_in_t;
  import bya_pkg::bya_restore_t;
  import bya_tb_pkg::*;
  import bya_apb_pkg::*;

  // ==========================================================================
  // Clock, resets and cycle count
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n;
  logic        pri_rst_n;
  logic        chk_rst_n;
  logic [63:0] cycle;

  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 64'd1;
  end

  // ==========================================================================
  // Lockstep ports
  // ==========================================================================
  bya_commit_beat_t                  pri_commit;
  bya_fetch_req_t                    pri_fetch_req;
  bya_data_req_t                     pri_data_req;
  bya_core_in_t                      pri_core_in;
  bya_restore_t                      pri_restore;
  bya_commit_beat_t                  chk_commit;
  bya_fetch_req_t                    chk_fetch_req;
  bya_data_req_t                     chk_data_req;
  bya_core_in_t                      chk_core_in;
  bya_restore_t                      chk_restore;

  bya_commit_beat_t                  seq_pri_commit;
  bya_fetch_req_t                    seq_pri_fetch_req;
  bya_data_req_t                     seq_pri_data_req;
  bya_commit_beat_t                  seq_chk_commit;
  bya_fetch_req_t                    seq_chk_fetch_req;
  bya_data_req_t                     seq_chk_data_req;
  bya_commit_beat_t                  model_pri_commit;
  bya_fetch_req_t                    model_pri_fetch_req;
  bya_data_req_t                     model_pri_data_req;
  bya_commit_beat_t                  model_chk_commit;
  bya_fetch_req_t                    model_chk_fetch_req;
  bya_data_req_t                     model_chk_data_req;

  logic             [     IRQ_W-1:0] irq;

  // ==========================================================================
  // AXI and APB
  // ==========================================================================
  logic                              axi_awvalid;
  logic                              axi_awready;
  logic             [    ADDR_W-1:0] axi_awaddr;
  logic             [           2:0] axi_awprot;
  logic             [           7:0] axi_awlen;
  logic             [           2:0] axi_awsize;
  logic             [           1:0] axi_awburst;
  logic                              axi_wvalid;
  logic                              axi_wready;
  logic             [    DATA_W-1:0] axi_wdata;
  logic             [    STRB_W-1:0] axi_wstrb;
  logic                              axi_wlast;
  logic                              axi_bvalid;
  logic                              axi_bready;
  logic             [           1:0] axi_bresp;
  logic                              axi_arvalid;
  logic                              axi_arready;
  logic             [    ADDR_W-1:0] axi_araddr;
  logic             [           2:0] axi_arprot;
  logic             [           7:0] axi_arlen;
  logic             [           2:0] axi_arsize;
  logic             [           1:0] axi_arburst;
  logic                              axi_rvalid;
  logic                              axi_rready;
  logic             [    DATA_W-1:0] axi_rdata;
  logic             [           1:0] axi_rresp;
  logic                              axi_rlast;

  wire                               apb_psel;
  wire                               apb_penable;
  wire                               apb_pwrite;
  wire              [APB_ADDR_W-1:0] apb_paddr;
  wire              [    DATA_W-1:0] apb_pwdata;
  wire              [    STRB_W-1:0] apb_pstrb;
  wire              [           2:0] apb_pprot;
  logic             [    DATA_W-1:0] apb_prdata;
  logic                              apb_pready;
  logic                              apb_pslverr;

  logic                              safe_state;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  bya_dcls u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pri_commit_i   (pri_commit),
      .pri_fetch_req_i(pri_fetch_req),
      .pri_data_req_i (pri_data_req),
      .pri_core_in_o  (pri_core_in),
      .pri_restore_o  (pri_restore),
      .chk_commit_i   (chk_commit),
      .chk_fetch_req_i(chk_fetch_req),
      .chk_data_req_i (chk_data_req),
      .chk_core_in_o  (chk_core_in),
      .chk_restore_o  (chk_restore),
      .irq_i          (irq),
      .axi_awvalid_o  (axi_awvalid),
      .axi_awready_i  (axi_awready),
      .axi_awaddr_o   (axi_awaddr),
      .axi_awprot_o   (axi_awprot),
      .axi_awlen_o    (axi_awlen),
      .axi_awsize_o   (axi_awsize),
      .axi_awburst_o  (axi_awburst),
      .axi_wvalid_o   (axi_wvalid),
      .axi_wready_i   (axi_wready),
      .axi_wdata_o    (axi_wdata),
      .axi_wstrb_o    (axi_wstrb),
      .axi_wlast_o    (axi_wlast),
      .axi_bvalid_i   (axi_bvalid),
      .axi_bready_o   (axi_bready),
      .axi_bresp_i    (axi_bresp),
      .axi_arvalid_o  (axi_arvalid),
      .axi_arready_i  (axi_arready),
      .axi_araddr_o   (axi_araddr),
      .axi_arprot_o   (axi_arprot),
      .axi_arlen_o    (axi_arlen),
      .axi_arsize_o   (axi_arsize),
      .axi_arburst_o  (axi_arburst),
      .axi_rvalid_i   (axi_rvalid),
      .axi_rready_o   (axi_rready),
      .axi_rdata_i    (axi_rdata),
      .axi_rresp_i    (axi_rresp),
      .axi_rlast_i    (axi_rlast),
      .apb_psel_i     (apb_psel),
      .apb_penable_i  (apb_penable),
      .apb_pwrite_i   (apb_pwrite),
      .apb_paddr_i    (apb_paddr),
      .apb_pwdata_i   (apb_pwdata),
      .apb_pstrb_i    (apb_pstrb),
      .apb_pprot_i    (apb_pprot),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .safe_state_o   (safe_state)
  );

  // ==========================================================================
  // Cores
  // ==========================================================================
  // The trace-driven core models run the pitch-loop programs and the sequence
  // cores run directed and random operation lists. A test selects one pair.
  bit use_model;

  bya_seq_core #(
      .IS_CHECKER(1'b0)
  ) u_seq_pri (
      .clk_i      (clk),
      .rst_ni     (pri_rst_n && !use_model),
      .core_in_i  (pri_core_in),
      .restore_i  (pri_restore),
      .commit_o   (seq_pri_commit),
      .fetch_req_o(seq_pri_fetch_req),
      .data_req_o (seq_pri_data_req)
  );

  bya_seq_core #(
      .IS_CHECKER(1'b1)
  ) u_seq_chk (
      .clk_i      (clk),
      .rst_ni     (chk_rst_n && !use_model),
      .core_in_i  (chk_core_in),
      .restore_i  (chk_restore),
      .commit_o   (seq_chk_commit),
      .fetch_req_o(seq_chk_fetch_req),
      .data_req_o (seq_chk_data_req)
  );

  bya_core_model #(
      .IS_CHECKER(1'b0)
  ) u_model_pri (
      .clk_i      (clk),
      .rst_ni     (pri_rst_n && use_model),
      .core_in_i  (pri_core_in),
      .restore_i  (pri_restore),
      .commit_o   (model_pri_commit),
      .fetch_req_o(model_pri_fetch_req),
      .data_req_o (model_pri_data_req)
  );

  bya_core_model #(
      .IS_CHECKER(1'b1)
  ) u_model_chk (
      .clk_i      (clk),
      .rst_ni     (chk_rst_n && use_model),
      .core_in_i  (chk_core_in),
      .restore_i  (chk_restore),
      .commit_o   (model_chk_commit),
      .fetch_req_o(model_chk_fetch_req),
      .data_req_o (model_chk_data_req)
  );

  assign pri_commit    = use_model ? model_pri_commit : seq_pri_commit;
  assign pri_fetch_req = use_model ? model_pri_fetch_req : seq_pri_fetch_req;
  assign pri_data_req  = use_model ? model_pri_data_req : seq_pri_data_req;
  assign chk_commit    = use_model ? model_chk_commit : seq_chk_commit;
  assign chk_fetch_req = use_model ? model_chk_fetch_req : seq_chk_fetch_req;
  assign chk_data_req  = use_model ? model_chk_data_req : seq_chk_data_req;

  function automatic int unsigned pri_retired();
    return use_model ? u_model_pri.retired() : u_seq_pri.retired();
  endfunction

  function automatic int unsigned chk_retired();
    return use_model ? u_model_chk.retired() : u_seq_chk.retired();
  endfunction

  function automatic bit primary_finished();
    return use_model ? u_model_pri.finished() : u_seq_pri.finished();
  endfunction

  function automatic bit cores_finished();
    return use_model ? (u_model_pri.finished() && u_model_chk.finished()) :
                       (u_seq_pri.finished() && u_seq_chk.finished());
  endfunction

  function automatic int core_errors();
    return use_model ? (u_model_pri.error_count + u_model_chk.error_count) :
                       (u_seq_pri.error_count + u_seq_chk.error_count);
  endfunction

  // ==========================================================================
  // Memory, devices, reference model and assertions
  // ==========================================================================
  bya_axi_mem_model u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .awvalid_i(axi_awvalid),
      .awready_o(axi_awready),
      .awaddr_i (axi_awaddr),
      .wvalid_i (axi_wvalid),
      .wready_o (axi_wready),
      .wdata_i  (axi_wdata),
      .wstrb_i  (axi_wstrb),
      .bvalid_o (axi_bvalid),
      .bready_i (axi_bready),
      .bresp_o  (axi_bresp),
      .arvalid_i(axi_arvalid),
      .arready_o(axi_arready),
      .araddr_i (axi_araddr),
      .arprot_i (axi_arprot),
      .arsize_i (axi_arsize),
      .rvalid_o (axi_rvalid),
      .rready_i (axi_rready),
      .rdata_o  (axi_rdata),
      .rresp_o  (axi_rresp),
      .rlast_o  (axi_rlast)
  );

  bya_ref_model u_ref (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_i       (cycle),
      .pri_commit_i  (pri_commit),
      .chk_commit_i  (chk_commit),
      .pri_data_req_i(pri_data_req),
      .pri_core_in_i (pri_core_in),
      .awvalid_i     (axi_awvalid),
      .awready_i     (axi_awready),
      .awaddr_i      (axi_awaddr),
      .wvalid_i      (axi_wvalid),
      .wready_i      (axi_wready),
      .wdata_i       (axi_wdata),
      .wstrb_i       (axi_wstrb),
      .arvalid_i     (axi_arvalid),
      .arready_i     (axi_arready),
      .araddr_i      (axi_araddr),
      .arprot_i      (axi_arprot),
      .rvalid_i      (axi_rvalid),
      .rready_i      (axi_rready),
      .rdata_i       (axi_rdata),
      .rresp_i       (axi_rresp)
  );

  bya_tb_assert u_assert (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pri_commit_i   (pri_commit),
      .pri_fetch_req_i(pri_fetch_req),
      .pri_data_req_i (pri_data_req),
      .pri_core_in_i  (pri_core_in),
      .pri_restore_i  (pri_restore),
      .chk_commit_i   (chk_commit),
      .chk_fetch_req_i(chk_fetch_req),
      .chk_data_req_i (chk_data_req),
      .chk_core_in_i  (chk_core_in),
      .chk_restore_i  (chk_restore),
      .awvalid_i      (axi_awvalid),
      .awready_i      (axi_awready),
      .awaddr_i       (axi_awaddr),
      .awprot_i       (axi_awprot),
      .awlen_i        (axi_awlen),
      .awsize_i       (axi_awsize),
      .awburst_i      (axi_awburst),
      .wvalid_i       (axi_wvalid),
      .wready_i       (axi_wready),
      .wdata_i        (axi_wdata),
      .wstrb_i        (axi_wstrb),
      .wlast_i        (axi_wlast),
      .bvalid_i       (axi_bvalid),
      .bready_i       (axi_bready),
      .arvalid_i      (axi_arvalid),
      .arready_i      (axi_arready),
      .araddr_i       (axi_araddr),
      .arprot_i       (axi_arprot),
      .arlen_i        (axi_arlen),
      .arsize_i       (axi_arsize),
      .arburst_i      (axi_arburst),
      .rvalid_i       (axi_rvalid),
      .rready_i       (axi_rready),
      .psel_i         (apb_psel),
      .penable_i      (apb_penable),
      .pwrite_i       (apb_pwrite),
      .paddr_i        (apb_paddr),
      .pwdata_i       (apb_pwdata),
      .pready_i       (apb_pready),
      .pslverr_i      (apb_pslverr),
      .prdata_i       (apb_prdata),
      .safe_state_i   (safe_state)
  );

  // White-box monitors read names that a synthesized netlist does not keep
`ifndef BYA_NETLIST
  bya_sig_monitor u_sig_monitor (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .pri_commit_i     (pri_commit),
      .pri_fetch_req_i  (pri_fetch_req),
      .pri_data_req_i   (pri_data_req),
      .pri_core_in_i    (pri_core_in),
      .pri_restore_i    (pri_restore),
      .chk_commit_i     (chk_commit),
      .chk_fetch_req_i  (chk_fetch_req),
      .chk_data_req_i   (chk_data_req),
      .chk_core_in_i    (chk_core_in),
      .chk_restore_i    (chk_restore),
      .close_i          (u_dut.sig_all_close_q.valid),
      .flush_i          (u_dut.rcv_all_ctl_q.flush),
      .compare_i        (u_dut.sig_sync_chk_close_q.valid),
      .compare_pri_sig_i(u_dut.u_signature.compare_pri_sig_s2),
      .compare_chk_sig_i(u_dut.u_signature.compare_chk_sig_s2)
  );

  // ==========================================================================
  // Epoch close rules
  // ==========================================================================
  // Fields of the design's own records, read one by one
  params_t dut_cfg;

  assign dut_cfg.interval  = u_dut.rcv_all_cfg_q.interval;
  assign dut_cfg.delay     = u_dut.rcv_all_cfg_q.delay;
  assign dut_cfg.dev_base  = u_dut.rcv_all_cfg_q.dev_base;
  assign dut_cfg.dev_mask  = u_dut.rcv_all_cfg_q.dev_mask;
  assign dut_cfg.act_base  = u_dut.rcv_all_cfg_q.act_base;
  assign dut_cfg.act_mask  = u_dut.rcv_all_cfg_q.act_mask;
  assign dut_cfg.spec_en   = u_dut.rcv_all_cfg_q.spec_en;
  assign dut_cfg.spec_base = u_dut.rcv_all_cfg_q.spec_base;
  assign dut_cfg.spec_mask = u_dut.rcv_all_cfg_q.spec_mask;

  bya_close_checker u_close (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_i       (cycle),
      .pri_commit_i  (pri_commit),
      .pri_data_req_i(pri_data_req),
      .pri_core_in_i (pri_core_in),
      .pri_restore_i (pri_restore),
      .chk_commit_i  (chk_commit),
      .bvalid_i      (axi_bvalid),
      .bready_i      (axi_bready),
      .arvalid_i     (axi_arvalid),
      .arready_i     (axi_arready),
      .araddr_i      (axi_araddr),
      .arprot_i      (axi_arprot),
      .psel_i        (apb_psel),
      .penable_i     (apb_penable),
      .pwrite_i      (apb_pwrite),
      .paddr_i       (apb_paddr),
      .pwdata_i      (apb_pwdata),
      .pstrb_i       (apb_pstrb),
      .pready_i      (apb_pready),
      .pslverr_i     (apb_pslverr),
      .safe_state_i  (safe_state),
      .close_i       (u_dut.sync_sig_close_d.valid),
      .close_count_i (u_dut.sync_sig_close_d.count),
      .cfg_i         (dut_cfg)
  );

  function automatic int monitor_errors();
    return u_close.error_count + u_sig_monitor.error_count;
  endfunction

  function automatic void monitor_summary();
    u_close.final_check();
    u_close.summary();
  endfunction

  function automatic void monitor_rollback(int unsigned pri_idx, int unsigned chk_idx);
    u_close.rollback(pri_idx, chk_idx);
  endfunction

  function automatic int unsigned first_end_after_rollback();
    return (u_close.first_end_after_rollback.size() != 0) ?
        int'(u_close.first_end_after_rollback[0]) : '1;
  endfunction
`else
  function automatic int monitor_errors();
    return 0;
  endfunction

  function automatic void monitor_summary();
    $display("tb: close checker and signature monitor are off on a netlist");
  endfunction

  function automatic void monitor_rollback(int unsigned pri_idx, int unsigned chk_idx);
  endfunction

  function automatic int unsigned first_end_after_rollback();
    return '1;
  endfunction
`endif

  // ==========================================================================
  // Test state
  // ==========================================================================
  string         test_name;
  string         cases_dir;
  bya_apb_driver apb_driver;
  int unsigned   seed;
  int            tb_errors;
  bit            test_done;
  longint        max_cycles;
  int unsigned   cfg_delay;
  int unsigned   cfg_interval;
  int unsigned   cfg_watchdog;

  function automatic void tb_error(string text);
    $display("ERROR: tb: %s (cycle %0d)", text, cycle);
    tb_errors++;
  endfunction

  function automatic int total_errors();
    return tb_errors + apb_driver.error_count + u_assert.error_count + u_ref.error_count + u_mem.error_count +
        monitor_errors() + core_errors();
  endfunction

  function automatic void finish_test();
    if (test_done) return;
    test_done = 1'b1;
    u_ref.summary();
    monitor_summary();
    digest_report();
    if (total_errors() == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  endfunction

  function automatic void measure(string name, longint value, longint limit);
    string verdict;
    verdict = (value <= limit) ? "PASS" : "FAIL";
    $display("MEASURE %s %0d %0d %s", name, value, limit, verdict);
    if (value > limit) tb_error($sformatf("%s of %0d exceeds %0d", name, value, limit));
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (max_cycles != 0 && cycle > 64'(max_cycles) && !test_done) begin
      tb_error($sformatf("cycle watchdog: test still running after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // ==========================================================================
  // APB driver
  // ==========================================================================
  // The driver is a class, so its tasks are not copied into every caller
  bya_apb_if apb_bus (.clk_i(clk));
  logic [63:0] apb_last_cycle;

  assign apb_bus.cycle   = cycle;
  assign apb_psel        = apb_bus.psel;
  assign apb_penable     = apb_bus.penable;
  assign apb_pwrite      = apb_bus.pwrite;
  assign apb_paddr       = apb_bus.paddr;
  assign apb_pwdata      = apb_bus.pwdata;
  assign apb_pstrb       = apb_bus.pstrb;
  assign apb_pprot       = apb_bus.pprot;
  assign apb_bus.prdata  = apb_prdata;
  assign apb_bus.pready  = apb_pready;
  assign apb_bus.pslverr = apb_pslverr;


  // ==========================================================================
  // Interrupt source
  // ==========================================================================
  // A raised line stays high until the primary commits an interrupt trap entry.
  logic        [IRQ_W-1:0] irq_request;
  int unsigned             irq_request_count;
  int unsigned             irq_request_seen;
  int unsigned             wfi_wake_delay;
  int unsigned             wfi_idle_cycles;
  int unsigned             irq_random_percent;
  int unsigned             model_wait_cycles;
  int unsigned             model_irq_delay = 8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq               <= '0;
      irq_request_seen  <= 0;
      wfi_idle_cycles   <= 0;
      model_wait_cycles <= 0;
    end else begin
      logic [IRQ_W-1:0] next;
      int unsigned      roll;
      next = irq;

      // Drawn every cycle, as in the memory model
      roll = $urandom % 1000;
      if (irq_request_count != irq_request_seen) begin
        next |= irq_request;
        irq_request_seen <= irq_request_count;
      end
      if (!use_model && wfi_wake_delay != 0 && u_seq_pri.idle_after_wfi() &&
          !u_seq_pri.finished() && !pri_restore.active) begin
        wfi_idle_cycles <= wfi_idle_cycles + 1;
        if (wfi_idle_cycles + 1 >= wfi_wake_delay) next |= 3'b100;
      end else begin
        wfi_idle_cycles <= 0;
      end
      // Trace-driven cores wait at each recorded trap entry for its line
      if (use_model && pri_rst_n && u_model_pri.irq_waiting() != 0 && irq == '0) begin
        model_wait_cycles <= model_wait_cycles + 1;
        if (model_wait_cycles + 1 >= model_irq_delay) next |= u_model_pri.irq_waiting();
      end else begin
        model_wait_cycles <= 0;
      end
      if (use_model && irq != '0 && pri_commit.valid && pri_commit.last) next = '0;
      if (irq_random_percent != 0 && pri_rst_n && roll < irq_random_percent) begin
        next |= 3'(1 << ($urandom % 3));
      end
      if (pri_commit.valid && pri_commit.last && pri_commit.trap && pri_commit.interrupt) begin
        next = '0;
      end
      irq <= next;
    end
  end

  task automatic raise_irq(logic [IRQ_W-1:0] lines);
    irq_request = lines;
    irq_request_count++;
  endtask

  // ==========================================================================
  // Rollback notice to the reference model
  // ==========================================================================
  // The cores rewind at the first edge after the restore ends, so the model
  // reads their positions one cycle later, before the next commit can appear.
  logic restore_seen;
  logic restore_fell;
  int unsigned restore_count;

  longint restore_start_cycle;
  longint restore_end_cycle;
  longint restore_word_cycle[IMAGE_WORDS];

  always @(negedge clk) begin
    if (!rst_n) begin
      restore_seen <= 1'b0;
      restore_fell <= 1'b0;
    end else begin
      if (pri_restore.active && !restore_seen) begin
        restore_start_cycle = longint'(cycle);
        u_ref.restore_started();
      end
      if (!pri_restore.active && restore_seen) restore_end_cycle = longint'(cycle);
      if (pri_restore.write) restore_word_cycle[pri_restore.index] = longint'(cycle);
      restore_seen <= pri_restore.active;
      restore_fell <= restore_seen && !pri_restore.active;
      if (restore_fell) begin
        restore_count++;
        u_ref.rollback(pri_retired(), chk_retired());
        monitor_rollback(pri_retired(), chk_retired());
      end
    end
  end

  // ==========================================================================
  // Stall and timing monitors
  // ==========================================================================
  bit          stall_enable;
  longint      primary_cycles;
  longint      halt_cycles;
  longint      held_cycles;
  longint      store_wait_cycles;
  longint      store_wait_max;
  longint      store_request_cycle;
  bit          store_outstanding;
  longint      devload_wait_cycles;
  longint      devload_request_cycle;
  bit          devload_outstanding;
  longint      load_request_cycle;
  bit          load_outstanding;
  longint      load_issue_min = -1;
  longint      load_issue_max;
  longint      window_issue_min = -1;
  longint      window_issue_max;
  longint      last_commit_cycle;
  longint      first_commit_cycle;

  int unsigned watch_instr;
  longint      watch_commit_cycle;
  longint      safe_state_cycle;

  always @(negedge clk) begin
    if (rst_n && pri_rst_n) begin
      if (pri_commit.valid && pri_commit.last) begin
        if (first_commit_cycle < 0) first_commit_cycle = longint'(cycle);
        last_commit_cycle = longint'(cycle);
        if (watch_commit_cycle < 0 && pri_retired() == watch_instr) begin
          watch_commit_cycle = longint'(cycle);
        end
      end
      if (stall_enable && !primary_finished()) begin
        primary_cycles++;
        if (pri_core_in.halt) halt_cycles++;
        else if ((pri_fetch_req.valid && !pri_core_in.fetch_ready) ||
                 (pri_data_req.valid && !pri_core_in.data_ready))
          held_cycles++;
        if (pri_data_req.valid && pri_core_in.data_ready && !pri_core_in.halt) begin
          if (pri_data_req.write) begin
            store_outstanding   = 1'b1;
            store_request_cycle = longint'(cycle);
          end else if (u_ref.device_class(pri_data_req.addr)) begin
            devload_outstanding   = 1'b1;
            devload_request_cycle = longint'(cycle);
          end else begin
            load_outstanding   = 1'b1;
            load_request_cycle = longint'(cycle);
          end
        end
        if (store_outstanding && pri_core_in.data_rsp_valid) begin
          store_outstanding = 1'b0;
          if (longint'(cycle) - store_request_cycle > 1) begin
            store_wait_cycles += longint'(cycle) - store_request_cycle - 1;
          end
          if (longint'(cycle) - store_request_cycle > store_wait_max) begin
            store_wait_max = longint'(cycle) - store_request_cycle;
          end
        end
        // Request to AR of loads that wait for nothing, for comparison
        if (load_outstanding && axi_arvalid && axi_arready && !axi_arprot[2]) begin
          load_outstanding = 1'b0;
          if (load_issue_min < 0 || longint'(cycle) - load_request_cycle < load_issue_min) begin
            load_issue_min = longint'(cycle) - load_request_cycle;
          end
          if (longint'(cycle) - load_request_cycle > load_issue_max) begin
            load_issue_max = longint'(cycle) - load_request_cycle;
          end
        end
        if (devload_outstanding && axi_arvalid && axi_arready && u_ref.device_class(
                axi_araddr
            )) begin
          devload_outstanding = 1'b0;
          if (window_issue_min < 0 || longint'(cycle) - devload_request_cycle < window_issue_min) begin
            window_issue_min = longint'(cycle) - devload_request_cycle;
          end
          if (longint'(cycle) - devload_request_cycle > 1) begin
            devload_wait_cycles += longint'(cycle) - devload_request_cycle - 1;
          end
        end
      end
      if (safe_state && safe_state_cycle < 0) safe_state_cycle = longint'(cycle);
    end
  end

  // ==========================================================================
  // Port digest
  // ==========================================================================
  // Running hashes of what the ports carried, each record with its cycle. A
  // race in the testbench shows as a digest that differs between two builds
  // of the same test and seed. +DIGEST_TRACE prints every record.
  typedef struct {
    longint unsigned hash;
    int unsigned     count;
  } digest_t;

  localparam longint unsigned DIGEST_BASIS = 64'hCBF2_9CE4_8422_2325;
  localparam longint unsigned DIGEST_PRIME = 64'h0000_0100_0000_01B3;

  digest_t digest_writes;
  digest_t digest_reads;
  digest_t digest_pri;
  digest_t digest_chk;
  digest_t digest_apb;
  bit      digest_trace;

  initial begin
    digest_trace  = $test$plusargs("DIGEST_TRACE");
    digest_writes = '{DIGEST_BASIS, 0};
    digest_reads  = '{DIGEST_BASIS, 0};
    digest_pri    = '{DIGEST_BASIS, 0};
    digest_chk    = '{DIGEST_BASIS, 0};
    digest_apb    = '{DIGEST_BASIS, 0};
  end

  function automatic digest_t digest_add(digest_t digest, string kind, logic [191:0] record);
    if (digest_trace) $display("DIGEST_TRACE %0d %s %0h", cycle, kind, record);
    digest.hash = (digest.hash ^ cycle) * DIGEST_PRIME;
    for (int i = 0; i < 3; i++) begin
      digest.hash = (digest.hash ^ record[64*i+:64]) * DIGEST_PRIME;
      digest.hash ^= digest.hash >> 29;
    end
    digest.count++;
    return digest;
  endfunction

  // Sampled at the falling edge, where every port is settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (axi_awvalid && axi_awready) begin
        digest_writes = digest_add(digest_writes, "aw", 192'(axi_awaddr));
      end
      if (axi_wvalid && axi_wready) begin
        digest_writes = digest_add(digest_writes, "w", 192'({axi_wdata, axi_wstrb}));
      end
      if (axi_arvalid && axi_arready) begin
        digest_reads = digest_add(digest_reads, "ar", 192'({axi_arprot, axi_araddr}));
      end
      if (pri_commit.valid) digest_pri = digest_add(digest_pri, "pri", 192'(pri_commit));
      if (chk_commit.valid) digest_chk = digest_add(digest_chk, "chk", 192'(chk_commit));
      if (apb_psel && apb_penable && apb_pready) begin
        digest_apb = digest_add(digest_apb, "apb", 192'({apb_pslverr, apb_prdata, apb_pwrite,
                                                        apb_pstrb, apb_pwdata, apb_paddr}));
      end
    end
  end

  function automatic void digest_report();
    $display("DIGEST %s %0d writes %0d %016x reads %0d %016x pri %0d %016x chk %0d %016x apb %0d %016x",
             test_name, seed, digest_writes.count, digest_writes.hash, digest_reads.count,
             digest_reads.hash, digest_pri.count, digest_pri.hash, digest_chk.count,
             digest_chk.hash, digest_apb.count, digest_apb.hash);
  endfunction

  // ==========================================================================
  // Test environment
  // ==========================================================================
  // Sequences and tests are class methods, so the simulator keeps each one a
  // separate routine instead of expanding every call in place.
  class bya_tb_env;

    task apb_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0);
      apb_driver.write(addr, data, expect_error);
      if (!expect_error) note_spec_window(addr, data);
    endtask

    // Software places only side-effect-free registers in the speculative-read
    // window, so every window a test enables is latched for the reference
    // model's side-effect checks
    logic [31:0] spec_mask_written;

    function void note_spec_window(logic [11:0] addr, logic [31:0] data);
      if (addr == REG_SPEC_MASK) spec_mask_written = data;
      if (addr == REG_SPEC_BASE && data[0])
        u_ref.add_latched({data[31:2], 2'b00}, spec_mask_written);
    endfunction

    task apb_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
      apb_driver.read(addr, data, expect_error);
      apb_last_cycle = apb_driver.last_cycle;
    endtask

    task apb_expect(logic [11:0] addr, logic [31:0] want, string what);
      apb_driver.expect_value(addr, want, what);
    endtask

    // ==========================================================================
    // Common sequences
    // ==========================================================================
    task wait_cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    task reset_all();
      // A real falling edge resets a block that starts from a random state
      rst_n = 1'b1;
      #1;
      rst_n     = 1'b0;
      pri_rst_n = 1'b0;
      chk_rst_n = 1'b0;
      apb_driver.idle();
      repeat (5) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    endtask

    task set_regions(logic [31:0] dev_base, logic [31:0] dev_mask, logic [31:0] act_base,
                     logic [31:0] act_mask);
      u_ref.dev_base      = dev_base;
      u_ref.dev_mask      = dev_mask;
      u_ref.act_base      = act_base;
      u_ref.act_mask      = act_mask;
      u_mem.device_base   = dev_base;
      u_mem.device_mask   = dev_mask;
      u_mem.actuator_base = act_base;
      u_mem.actuator_mask = act_mask;
    endtask

    // Device range whose reads have no side effect, for the device model and
    // the reference model's side-effect checks
    function void declare_latched(logic [31:0] base, logic [31:0] mask);
      u_mem.add_latched(base, mask);
      u_ref.add_latched(base, mask);
    endfunction

    // Shadow registers only; the next apply loads them. A base is refused with
    // bits outside the mask in force, so the base is cleared before the mask
    // changes.
    task set_spec_window(logic [31:0] base, logic [31:0] mask, bit enable = 1'b1);
      apb_write(REG_SPEC_BASE, 32'h0);
      apb_write(REG_SPEC_MASK, mask);
      apb_write(REG_SPEC_BASE, {base[31:2], 1'b0, enable});
    endtask

    task wait_apply_done();
      logic [31:0] status;
      int unsigned polls;
      polls = 0;
      do begin
        apb_read(REG_STATUS, status);
        polls++;
      end while (status[STATUS_APPLY_PENDING] && polls < 2000);
      if (status[STATUS_APPLY_PENDING]) tb_error("parameter apply never completed");
    endtask

    // Parameters go in with the cores held in reset, then CTRL.APPLY
    task configure(int unsigned delay, int unsigned interval,
                   int unsigned watchdog = WATCHDOG_RESET,
                   int unsigned retry_budget = RETRY_BUDGET_RESET,
                   int unsigned retry_window = RETRY_WINDOW_RESET);
      apb_write(REG_DELAY, delay);
      apb_write(REG_INTERVAL, interval);
      apb_write(REG_WATCHDOG, watchdog);
      apb_write(REG_RETRY_BUDGET, retry_budget);
      apb_write(REG_RETRY_WINDOW, retry_window);
      apb_write(REG_CTRL, CTRL_APPLY);
      wait_apply_done();
      apb_expect(REG_DELAY + REG_ACTIVE_OFFSET, delay, "active DELAY");
      apb_expect(REG_INTERVAL + REG_ACTIVE_OFFSET, interval, "active INTERVAL");
      apb_expect(REG_WATCHDOG + REG_ACTIVE_OFFSET, watchdog, "active WATCHDOG");
      cfg_delay    = delay;
      cfg_interval = interval;
      cfg_watchdog = watchdog;
      u_ref.interval = interval;
      u_ref.delay    = delay;
    endtask

    function void init_memory(logic [31:0] addr, logic [31:0] data);
      u_mem.write_word(addr, data);
      u_ref.load_word(addr, data);
    endfunction

    task start_program(seq_op_t ops[$], bit with_fetch);
      use_model = 1'b0;
      u_seq_pri.load_program(ops, with_fetch);
      u_seq_chk.load_program(ops, with_fetch);
      release_cores();
    endtask

    // The checker leaves reset D cycles after the primary, so it starts on the
    // primary's first input bundle like it would after a reset of the block.
    task release_cores();
      @(negedge clk);
      pri_rst_n    = 1'b1;
      stall_enable = 1'b1;
      repeat (cfg_delay) @(negedge clk);
      chk_rst_n = 1'b1;
    endtask

    // Both cores done, every epoch confirmed and every store on AXI
    task wait_quiet(longint limit, bit expect_safe = 1'b0);
      logic [31:0] status;
      longint start;
      start = longint'(cycle);
      while (!cores_finished() && longint'(cycle) - start < limit && !(expect_safe && safe_state)) begin
        @(posedge clk);
      end
      if (expect_safe) return;
      if (!cores_finished()) begin
        tb_error($sformatf(
                 "cores not finished after %0d cycles (primary %0d, checker %0d)",
                 limit,
                 pri_retired(),
                 chk_retired()
                 ));
        return;
      end
      do begin
        wait_cycles(8);
        apb_read(REG_STATUS, status);
      end while ((!status[STATUS_IDLE] || status[9:8] != 0 || !u_ref.drained() ||
                  status[STATUS_RECOVERY] || pri_restore.active || !cores_finished()) &&
                 longint'(cycle) - start < limit + 4 * longint'(cfg_interval) + 400);
      if (!status[STATUS_IDLE] || status[9:8] != 0) begin
        tb_error($sformatf("block not idle at the end (STATUS 0x%08x)", status));
      end
      if (!cores_finished()) tb_error("cores restarted and did not finish");
    endtask

    task check_end(int unsigned expect_rollbacks = 0, bit expect_fault = 1'b0);
      logic [31:0] value;
      logic [31:0] status;
      u_ref.final_check();
      apb_read(REG_STATUS, status);
      apb_read(REG_ROLLBACKS, value);
      if (value != expect_rollbacks)
        tb_error($sformatf("ROLLBACKS %0d, expected %0d", value, expect_rollbacks));
      if (u_ref.rollbacks != expect_rollbacks) begin
        tb_error(
            $sformatf(
            "%0d restores seen at the core ports, expected %0d", u_ref.rollbacks, expect_rollbacks
            ));
      end
      if (status[STATUS_FAULT_VALID] != expect_fault) begin
        logic [31:0] cause;
        logic [31:0] instr_idx;
        longint fault_cycle;
        tb_error($sformatf(
                 "STATUS.fault_valid %0b, expected %0b", status[STATUS_FAULT_VALID], expect_fault));
        read_fault(cause, instr_idx, fault_cycle);
      end
      if (status[STATUS_SAFE_STATE] || safe_state) tb_error("safe state raised");
      apb_read(REG_CONFIRMED_EPOCHS, value);
      if (value < u_ref.lower_bound_closes) begin
        tb_error($sformatf(
                 "CONFIRMED_EPOCHS %0d below the %0d epochs the program needs",
                 value,
                 u_ref.lower_bound_closes
                 ));
      end
      if (expect_rollbacks == 0 && value > u_ref.pri_idx) begin
        tb_error($sformatf(
                 "CONFIRMED_EPOCHS %0d above the %0d instructions run", value, u_ref.pri_idx));
      end
      $display("tb: CONFIRMED_EPOCHS %0d (at least %0d, predicted %0d)", value,
               u_ref.lower_bound_closes, u_ref.predicted_closes);
    endtask

    // Testbench cycle minus CYCLES, read in one access phase
    task cycles_offset(output longint offset);
      logic [31:0] value;
      apb_read(REG_CYCLES_LO, value);
      offset = longint'(apb_last_cycle[31:0]) - longint'(value);
    endtask

    task read_fault(output logic [31:0] cause, output logic [31:0] instr_idx,
                    output longint fault_cycle);
      logic [31:0] low;
      logic [31:0] high;
      apb_read(REG_FAULT_CAUSE, cause);
      apb_read(REG_FAULT_INSTR_IDX, instr_idx);
      apb_read(REG_FAULT_CYCLE_LO, low);
      apb_read(REG_FAULT_CYCLE_HI, high);
      fault_cycle = longint'({high, low});
      $display("tb: fault cause %0d epoch %0d valid %0b, instruction %0d, cycle %0d", cause[3:0],
               cause[9:8], cause[31], instr_idx, fault_cycle);
    endtask

    task expect_fault(int unsigned cause_code, output longint fault_cycle);
      logic [31:0] cause;
      logic [31:0] instr_idx;
      longint offset;
      read_fault(cause, instr_idx, fault_cycle);
      if (!cause[31] || cause[3:0] != 4'(cause_code)) begin
        tb_error($sformatf("FAULT_CAUSE 0x%08x, expected valid cause %0d", cause, cause_code));
      end
      cycles_offset(offset);
      if (offset != 0) $display("tb: testbench cycle minus CYCLES is %0d", offset);
      fault_cycle += offset;
    endtask

    // Restore end against the fault event
    task measure_restore(longint fault_cycle);
      if (restore_end_cycle < 0) begin
        tb_error("no restore seen at the core ports");
        return;
      end
      measure({"restore_latency_", test_name}, restore_end_cycle - fault_cycle, RESTORE_BOUND);
    endtask

    // ==========================================================================
    // Program generation
    // ==========================================================================
    function logic [3:0] random_strobe();
      logic [3:0] strobe;
      do strobe = 4'($urandom); while (strobe == 0);
      return strobe;
    endfunction

    function void random_data_init(int unsigned words);
      for (int i = 0; i < words; i++) init_memory(DATA_BASE + 32'(i) * 4, $urandom);
    endfunction

    function void random_program(ref seq_op_t ops[$], input int unsigned count, input bit devices,
                                 input bit interrupts);
      int unsigned roll;
      logic [1:0] size;
      logic [31:0] addr;
      ops.delete();
      if (interrupts) ops.push_back(op_irq_enable());
      for (int i = 0; i < count; i++) begin
        roll = $urandom % 100;
        if (roll < 35) begin
          ops.push_back(op_alu(1 + $urandom % 30, $urandom, $urandom % 31));
        end else if (roll < 55) begin
          ops.push_back(op_store(
                        DATA_BASE + 4 * ($urandom % 16), $urandom, random_strobe(), $urandom % 31));
        end else if (roll < 78) begin
          size = 2'($urandom % 3);
          addr = DATA_BASE + 4 * ($urandom % 16);
          if (size == 2'd0) addr[1:0] = 2'($urandom);
          if (size == 2'd1) addr[1] = 1'($urandom);
          ops.push_back(op_load(1 + $urandom % 30, addr, size));
        end else if (roll < 83 && devices) begin
          ops.push_back(op_load(1 + $urandom % 30, SENSOR_BASE + 4 * ($urandom % 4)));
        end else if (roll < 86 && devices) begin
          ops.push_back(op_store(ACTUATOR_BASE + 4 * ($urandom % 4), $urandom, 4'hF, $urandom % 31
                        ));
        end else if (roll < 90) begin
          ops.push_back(op_csr_multi(33 + $urandom % 28, $urandom));
        end else if (roll < 92 && interrupts) begin
          ops.push_back(op_wfi());
        end else begin
          ops.push_back(op_alu(1 + $urandom % 30, $urandom, $urandom % 31, 1 + $urandom % 12));
        end
      end
    endfunction

    function void alu_program(ref seq_op_t ops[$], input int unsigned count);
      for (int i = 0; i < count; i++)
      ops.push_back(op_alu(1 + i % 30, 32'(i) * 32'h9E37_79B9, i % 7));
    endfunction

    `include "bya_tb_tests.svh"
    `include "bya_tb_tests_devread.svh"
    `include "bya_tb_tests_regs.svh"
    `include "bya_tb_tests_campaign.svh"
    `include "bya_tb_tests_reqpath.svh"
    `include "bya_tb_tests_probe.svh"
    `include "bya_tb_tests_apb.svh"
`ifndef BYA_NETLIST
    `include "bya_tb_tests_closure.svh"
    `include "bya_tb_tests_events.svh"
`else
    task run_test_closure(string name, output bit found);
      found = 1'b0;
    endtask
    task run_test_events(string name, output bit found);
      found = 1'b0;
    endtask
`endif

  endclass


  // ==========================================================================
  // Test selection
  // ==========================================================================
  bya_tb_env env;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_reset";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    void'($urandom(seed));
    max_cycles          = 200_000;
    first_commit_cycle  = -1;
    watch_commit_cycle  = -1;
    safe_state_cycle    = -1;
    restore_start_cycle = -1;
    restore_end_cycle   = -1;
    watch_instr         = '1;
    cfg_delay           = DELAY_RESET;
    cfg_interval        = INTERVAL_RESET;
    cfg_watchdog        = WATCHDOG_RESET;
    irq_request         = '0;
    use_model           = 1'b0;
    $display("tb: test %s seed %0d", test_name, seed);
    apb_driver = new(apb_bus);
    env = new();
    env.reset_all();
    env.run_test(test_name);
    finish_test();
  end

endmodule
