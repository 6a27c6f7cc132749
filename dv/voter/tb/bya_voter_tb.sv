// ============================================================================
// bya_voter_tb.sv : testbench of the sensor voter
// ============================================================================

`timescale 1ns / 1ps

`ifndef BYA_VOTER_GROUPS
`define BYA_VOTER_GROUPS 4
`endif

module bya_voter_tb;
  import bya_voter_pkg::bya_voter_sample_t;
  import bya_voter_pkg::bya_voter_result_t;
  import bya_apb_pkg::*;
  import bya_voter_tb_pkg::*;
  import bya_voter_ref_pkg::*;

  parameter int unsigned GROUPS = `BYA_VOTER_GROUPS;
  localparam int unsigned CHANNELS = GROUPS * GROUP_CHANNELS;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [63:0] cycle = '0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 64'd1;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  bya_voter_sample_t [CHANNELS-1:0] sensor_sample = '0;
  logic                             frame_sync_manual = 1'b0;
  logic                             frame_sync_random = 1'b0;
  logic                             frame_sync;
  bya_voter_result_t [  GROUPS-1:0] result;
  logic                             frame_done;
  logic                             fail;
  logic                             irq;

  bya_apb_if apb (.clk_i(clk));

  assign frame_sync = frame_sync_manual | frame_sync_random;
  assign apb.cycle  = cycle;

  // A synthesized netlist keeps no parameter and is built at the default size
`ifdef BYA_NETLIST
  bya_voter u_dut (
`else
  bya_voter #(
      .GROUPS(GROUPS)
  ) u_dut (
`endif
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sensor_sample_i(sensor_sample),
      .frame_sync_i   (frame_sync),
      .result_o       (result),
      .frame_done_o   (frame_done),
      .fail_o         (fail),
      .irq_o          (irq),
      .apb_psel_i     (apb.psel),
      .apb_penable_i  (apb.penable),
      .apb_pwrite_i   (apb.pwrite),
      .apb_paddr_i    (apb.paddr),
      .apb_pwdata_i   (apb.pwdata),
      .apb_pstrb_i    (apb.pstrb),
      .apb_pprot_i    (apb.pprot),
      .apb_prdata_o   (apb.prdata),
      .apb_pready_o   (apb.pready),
      .apb_pslverr_o  (apb.pslverr)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  string              test_name;
  int unsigned        seed;
  bya_voter_rng       rng;
  bya_voter_rng       sync_rng;
  bya_voter_sensors   sensors;
  bya_voter_ref_model model;
  bya_apb_driver      apb_driver;
  int                 tb_errors;
  bit                 test_done;
  longint unsigned    max_cycles = 200_000;

  function automatic void tb_error(string text);
    if (tb_errors < 30) $display("ERROR: tb: %s (cycle %0d)", text, cycle);
    tb_errors++;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) tb_error(text);
  endfunction

  // ==========================================================================
  // Sensor and frame sync stimulus
  // ==========================================================================
  always @(posedge clk) begin
    if (sensors != null) begin
      sensors.step();
      for (int c = 0; c < CHANNELS; c++) sensor_sample[c] <= sensors.sample[c];
    end
  end

  int unsigned sync_period;
  int unsigned sync_jitter;
  int unsigned sync_rate;
  int unsigned sync_count;

  always @(posedge clk) begin
    bit fire;
    fire = 1'b0;
    if (sync_rng != null) begin
      if (sync_period != 0) begin
        if (sync_count == 0) begin
          fire       = 1'b1;
          sync_count = sync_period - 1 + sync_rng.below(sync_jitter + 1);
        end else begin
          sync_count--;
        end
      end
      if (sync_rng.chance(sync_rate)) fire = 1'b1;
    end
    frame_sync_random <= fire;
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Every output is compared in the middle of every cycle against the model's
  // state for that cycle, then the model takes the cycle's inputs.
  bit                     model_live;
  int unsigned            sb_errors;
  longint unsigned        sb_cycles;
  longint unsigned        sb_reset_cycles;
  longint unsigned        sb_frames;
  longint unsigned        sb_reads;
  longint unsigned        sb_writes;
  longint unsigned        sb_slverr;
  longint unsigned        ticks_accepted;
  longint unsigned        ticks_dropped;
  logic            [63:0] digest = 64'hCBF2_9CE4_8422_2325;
  logic            [63:0] last_tick_cycle;
  logic            [63:0] port_sync_cycle;
  logic            [63:0] port_done_cycle;
  logic            [63:0] port_done_cycles                 [$];

  function automatic void sb_error(string text);
    if (sb_errors < 30) $display("ERROR: scoreboard: %s (cycle %0d)", text, cycle);
    sb_errors++;
  endfunction

  function automatic void digest_add(logic [63:0] value);
    for (int b = 0; b < 8; b++) begin
      digest ^= 64'(value[8*b+:8]);
      digest *= 64'h0000_0100_0000_01B3;
    end
  endfunction

  function automatic void compare_outputs(bit in_reset);
    if (frame_done !== model.frame_done())
      sb_error($sformatf("frame_done_o %b, expected %b", frame_done, model.frame_done()));
    if (fail !== model.fail) sb_error($sformatf("fail_o %b, expected %b", fail, model.fail));
    if (irq !== model.irq()) sb_error($sformatf("irq_o %b, expected %b", irq, model.irq()));
    for (int g = 0; g < GROUPS; g++) begin
      if (result[g] !== model.result[g]) begin
        sb_error($sformatf("result_o[%0d] %h, expected %h", g, result[g], model.result[g]));
      end
    end
    // The reset tests check apb_pready_o while rst_ni is low
    if (!in_reset && apb.pready !== 1'b1) sb_error("apb_pready_o low");
  endfunction

  function automatic void scoreboard_cycle();
    logic [31:0] want_data;
    bit          want_error;

    sb_cycles++;
    compare_outputs(1'b0);

    // APB access phase
    if (apb.psel === 1'b1 && apb.penable === 1'b1) begin
      if (apb.pwrite === 1'b1) begin
        sb_writes++;
        want_error = model.write_error(apb.paddr, apb.pwdata, apb.pstrb);
        if (model.verbose) begin
          $display("WRITE 0x%03x 0x%08x strobe %h cycle %0d", apb.paddr, apb.pwdata, apb.pstrb,
                   cycle);
        end
        if (apb.pslverr !== want_error) begin
          sb_error($sformatf(
                   "write 0x%03x = 0x%08x strobe %h: PSLVERR %b, expected %b",
                   apb.paddr,
                   apb.pwdata,
                   apb.pstrb,
                   apb.pslverr,
                   want_error
                   ));
        end
      end else begin
        sb_reads++;
        want_data = model.read(apb.paddr, want_error);
        if (model.verbose) $display("READ 0x%03x 0x%08x cycle %0d", apb.paddr, apb.prdata, cycle);
        if (apb.pslverr !== want_error || apb.prdata !== want_data) begin
          sb_error($sformatf(
                   "read 0x%03x: 0x%08x PSLVERR %b, expected 0x%08x PSLVERR %b",
                   apb.paddr,
                   apb.prdata,
                   apb.pslverr,
                   want_data,
                   want_error
                   ));
        end
      end
      if (apb.pslverr === 1'b1) sb_slverr++;
    end

    // Digest of what the ports showed
    if (frame_sync === 1'b1) port_sync_cycle = cycle;
    if (frame_done === 1'b1) begin
      sb_frames++;
      port_done_cycle = cycle;
      port_done_cycles.push_back(cycle);
      if (port_done_cycles.size() > 64) void'(port_done_cycles.pop_front());
      digest_add(cycle);
      for (int g = 0; g < GROUPS; g++) digest_add(64'(result[g]));
      digest_add({63'd0, fail});
    end

    // Inputs of the cycle
    for (int c = 0; c < CHANNELS; c++) model.in_sample[c] = sensor_sample[c];
    model.in_frame_sync = frame_sync;
    model.in_apb_access = apb.psel && apb.penable;
    model.in_apb_write  = apb.pwrite;
    model.in_apb_addr   = apb.paddr;
    model.in_apb_wdata  = apb.pwdata;
    model.in_apb_strb   = apb.pstrb;
    model.step();
    if (model.last_tick_accepted) begin
      if (model.verbose) $display("TICK accepted in cycle %0d", cycle);
      ticks_accepted++;
      last_tick_cycle = cycle;
    end
    if (model.last_tick_dropped) ticks_dropped++;
  endfunction

  always @(negedge clk) begin
    if (model != null) begin
      if (rst_n !== 1'b1) begin
        model.reset();
        model_live = 1'b1;
        sb_reset_cycles++;
        compare_outputs(1'b1);
      end else if (model_live) begin
        scoreboard_cycle();
      end
    end
  end

  // ==========================================================================
  // APB access
  // ==========================================================================
  // An expected PSLVERR of -1 leaves the check to the scoreboard alone.
  task automatic apb_access(logic [11:0] addr, logic write, logic [31:0] wdata, logic [3:0] strobe,
                            output logic [31:0] rdata, output logic slverr);
    apb_driver.access(addr, write, wdata, strobe, rdata, slverr);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, int expect_error = -1);
    logic [31:0] unused_data;
    logic        slverr;
    apb_access(addr, 1'b1, data, 4'hF, unused_data, slverr);
    if (expect_error >= 0 && slverr !== expect_error[0]) begin
      tb_error($sformatf(
               "write 0x%03x = 0x%08x: PSLVERR %b, expected %0d", addr, data, slverr, expect_error
               ));
    end
  endtask

  task automatic apb_write_strobe(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                                  int expect_error = -1);
    logic [31:0] unused_data;
    logic        slverr;
    apb_access(addr, 1'b1, data, strobe, unused_data, slverr);
    if (expect_error >= 0 && slverr !== expect_error[0]) begin
      tb_error(
          $sformatf(
          "write 0x%03x strobe %h: PSLVERR %b, expected %0d", addr, strobe, slverr, expect_error));
    end
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input int expect_error = -1);
    logic slverr;
    apb_access(addr, 1'b0, '0, 4'h0, data, slverr);
    if (expect_error >= 0 && slverr !== expect_error[0]) begin
      tb_error($sformatf("read 0x%03x: PSLVERR %b, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task automatic apb_expect(logic [11:0] addr, logic [31:0] want, int expect_error = 0);
    logic [31:0] data;
    apb_read(addr, data, expect_error);
    if (data !== want) begin
      tb_error($sformatf("read 0x%03x: 0x%08x, expected 0x%08x", addr, data, want));
    end
  endtask

  // Transfers with no idle cycle between them, random protection bits and
  // read strobes
  task automatic apb_back_to_back(logic [11:0] addr[$], logic write[$], logic [31:0] data[$],
                                  logic [3:0] strobe[$]);
    @(posedge clk);
    foreach (addr[i]) begin
      apb.psel    <= 1'b1;
      apb.penable <= 1'b0;
      apb.pwrite  <= write[i];
      apb.paddr   <= addr[i];
      apb.pwdata  <= data[i];
      apb.pstrb   <= strobe[i];
      apb.pprot   <= 3'(rng.below(8));
      @(posedge clk);
      apb.penable <= 1'b1;
      @(posedge clk);
    end
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    apb.pprot   <= '0;
  endtask

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function automatic logic [11:0] group_reg(int unsigned group, logic [11:0] offset);
    return REG_GROUP_BASE + 12'(group * REG_GROUP_STRIDE) + offset;
  endfunction

  function automatic logic [11:0] result_reg(int unsigned group, logic [11:0] offset);
    return REG_RESULT_BASE + 12'(group * REG_RESULT_STRIDE) + offset;
  endfunction

  function automatic logic [11:0] chan_reg(int unsigned channel, logic [11:0] offset);
    return REG_CHAN_BASE + 12'(channel * REG_CHAN_STRIDE) + offset;
  endfunction

  task automatic set_group(int unsigned group, group_cfg_t cfg);
    apb_write(group_reg(group, REG_GROUP_CFG), model.gcfg_word(cfg));
    apb_write(group_reg(group, REG_DEV_LIMIT), 32'(cfg.dev_limit));
    apb_write(group_reg(group, REG_TIMEOUT), 32'(cfg.timeout));
    apb_write(group_reg(group, REG_RANGE_MIN), 32'(signed'(cfg.range_min)));
    apb_write(group_reg(group, REG_RANGE_MAX), 32'(signed'(cfg.range_max)));
    apb_write(group_reg(group, REG_DRIFT_WARN), 32'(cfg.drift_warn));
    apb_write(group_reg(group, REG_DRIFT_LIMIT), 32'(cfg.drift_limit));
  endtask

  task automatic set_enables(logic [31:0] chan_enable, logic [31:0] group_enable);
    apb_write(REG_CHAN_ENABLE, chan_enable);
    apb_write(REG_GROUP_ENABLE, group_enable);
  endtask

  task automatic set_ctrl(bit enable, bit external);
    apb_write(REG_CTRL, {30'd0, external, enable});
  endtask

  task automatic set_frame_period(int unsigned period_minus_one);
    apb_write(REG_FRAME_PERIOD, 32'(period_minus_one));
  endtask

  task automatic set_prescale(int unsigned prescale);
    apb_write(REG_PRESCALE, 32'(prescale));
  endtask

  task automatic clear_channels(logic [31:0] mask);
    apb_write(REG_CHAN_CLEAR, mask);
  endtask

  // ==========================================================================
  // Sensors and frame sync
  // ==========================================================================
  // Behaviour changes are made at the falling edge, away from the sensor
  // process at the rising edge.
  task automatic set_sensor(int unsigned channel, bya_voter_sensor_t behaviour);
    @(negedge clk);
    sensors.set(channel, behaviour);
  endtask

  task automatic set_truth(int unsigned group, int value, int slope = 0);
    @(negedge clk);
    sensors.set_truth(group, value, slope);
  endtask

  task automatic frame_sync_pulse();
    @(posedge clk);
    frame_sync_manual <= 1'b1;
    @(posedge clk);
    frame_sync_manual <= 1'b0;
  endtask

  // Period 0 stops the periodic pulses, rate is per 1024 cycles
  task automatic set_sync_generator(int unsigned period, int unsigned jitter = 0,
                                    int unsigned rate = 0);
    @(negedge clk);
    sync_period = period;
    sync_jitter = jitter;
    sync_rate   = rate;
    sync_count  = 0;
  endtask

  // ==========================================================================
  // Waits
  // ==========================================================================
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_frames(int unsigned count);
    repeat (count) @(posedge clk iff frame_done === 1'b1);
  endtask

  task automatic wait_ticks(int unsigned count);
    longint unsigned target;
    target = ticks_accepted + count;
    while (ticks_accepted < target) @(posedge clk);
  endtask

  task automatic wait_idle();
    @(posedge clk);
    while (model.busy()) @(posedge clk);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Asserted a little after a rising edge, released at a rising edge.
  task automatic apply_reset(int unsigned hold = 2);
    @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // The access phase of this access falls in the first cycle after reset
  task automatic apply_reset_access(int unsigned hold, logic [11:0] addr, logic write,
                                    logic [31:0] data);
    @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (hold - 1) @(posedge clk);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= write;
    apb.paddr   <= addr;
    apb.pwdata  <= data;
    apb.pstrb   <= 4'hF;
    @(posedge clk);
    rst_n       <= 1'b1;
    apb.penable <= 1'b1;
    @(posedge clk);
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
  endtask

  task automatic reset_in_frame(int unsigned after_tick, int unsigned hold = 2);
    wait_ticks(1);
    repeat (after_tick) @(posedge clk);
    apply_reset(hold);
  endtask

  // ==========================================================================
  // Register dump
  // ==========================================================================
  task automatic dump_compare();
    logic        [31:0] data;
    logic        [11:0] addr          [$];
    int unsigned        errors_before;

    for (int a = 'h000; a <= 'h044; a += 4) addr.push_back(12'(a));
    for (int g = 0; g <= GROUPS && g < GROUPS_MAX; g++) begin
      for (int o = 0; o < REG_GROUP_STRIDE; o += 4) addr.push_back(group_reg(g, 12'(o)));
      addr.push_back(result_reg(g, REG_RESULT_VALUE));
      addr.push_back(result_reg(g, REG_RESULT_STATUS));
    end
    for (int c = 0; c <= CHANNELS && c < CHANNELS_MAX; c++) begin
      for (int o = 0; o < REG_CHAN_STRIDE; o += 4) addr.push_back(chan_reg(c, 12'(o)));
    end
    addr.push_back(12'h002);
    addr.push_back(12'h0FC);
    addr.push_back(12'h3FC);
    addr.push_back(12'hFFC);

    errors_before = sb_errors;
    foreach (addr[i]) apb_read(addr[i], data);
    $display("DUMP %0d registers read, %0d mismatches (cycle %0d)", addr.size(),
             sb_errors - errors_before, cycle);
  endtask

  // ==========================================================================
  // Measurements
  // ==========================================================================
  function automatic void measure(string name, longint value, longint expected);
    $display("MEASURE %s groups=%0d value=%0d expected=%0d %s", name, GROUPS, value, expected,
             (value == expected) ? "PASS" : "FAIL");
    if (value != expected) tb_error($sformatf("%s is %0d, expected %0d", name, value, expected));
  endfunction

  function automatic void measure_limit(string name, longint value, longint limit);
    $display("MEASURE %s groups=%0d value=%0d limit=%0d %s", name, GROUPS, value, limit,
             (value <= limit) ? "PASS" : "FAIL");
    if (value > limit) tb_error($sformatf("%s is %0d, over the limit of %0d", name, value, limit));
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Every test runs in a process of its own, started by name. Verilator
  // inlines each task into its caller, and one process that called every
  // test took the C++ compiler minutes to build.
  bit          test_go;
  bit          test_ended;
  int unsigned test_matches;

`define BYA_VOTER_TEST_IF(MATCH, CALL) \
  initial begin \
    wait (test_go); \
    if (MATCH) begin \
      test_matches++; \
      CALL; \
      test_ended = 1'b1; \
    end \
  end

`define BYA_VOTER_TEST(NAME, CALL) `BYA_VOTER_TEST_IF(test_name == NAME, CALL)

  `include "bya_voter_tests_directed.svh"
  `include "bya_voter_tests_random.svh"
  `include "bya_voter_tests_measure.svh"
  `include "bya_voter_tests_cover.svh"
  `include "bya_voter_tests_header.svh"

  function automatic int unsigned total_errors();
    return tb_errors + sb_errors + apb_driver.error_count;
  endfunction

  task automatic finish_test();
    if (test_done) return;
    test_done = 1'b1;
    if (sb_cycles == 0) tb_error("the scoreboard compared no cycle");
    $display(
        "SCOREBOARD cycles=%0d reset_cycles=%0d frames=%0d reads=%0d writes=%0d slverr=%0d ticks=%0d dropped=%0d errors=%0d",
        sb_cycles, sb_reset_cycles, sb_frames, sb_reads, sb_writes, sb_slverr, ticks_accepted,
        ticks_dropped, sb_errors);
    $display("%s", model.summary());
    $display("DIGEST %016x", digest);
    if (total_errors() == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle >= max_cycles && !test_done) begin
      tb_error($sformatf("watchdog at %0d cycles", max_cycles));
      finish_test();
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rng           = new(seed);
    sync_rng      = new(seed ^ 32'h0000_5C5C);
    sensors       = new(CHANNELS, seed);
    model         = new(GROUPS);
    model.verbose = $test$plusargs("VERBOSE");
    apb_driver    = new(apb);
    apb_driver.idle();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every test process sees test_go before the matches are counted
    test_go = 1'b1;
    #1;
    if (test_matches == 0) tb_error($sformatf("no test named %s", test_name));
    else wait (test_ended);

    // Let a frame in flight finish under the scoreboard
    wait_cycles(2 * (GROUPS + DONE_DELAY + 2));
    finish_test();
  end

endmodule
