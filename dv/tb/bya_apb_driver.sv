// ============================================================================
// bya_apb_driver.sv : APB4 requester with PSLVERR checks
// ============================================================================

package bya_apb_pkg;

  typedef struct {
    logic [11:0] addr;
    logic        write;
    logic [31:0] wdata;
    logic [3:0]  strobe;
  } bya_apb_transfer_t;

  typedef struct {
    logic [31:0] rdata;
    logic        slverr;
    logic [63:0] cycle;
    int unsigned waits;
  } bya_apb_result_t;

  localparam int unsigned APB_WAIT_LIMIT = 16;

  class bya_apb_driver;
    virtual bya_apb_if        bus;
    int                       error_count;
    logic              [63:0] last_cycle;

    function new(virtual bya_apb_if bus);
      this.bus = bus;
    endfunction

    task idle();
      bus.psel    = 1'b0;
      bus.penable = 1'b0;
      bus.pwrite  = 1'b0;
      bus.paddr   = '0;
      bus.pwdata  = '0;
      bus.pstrb   = '0;
      bus.pprot   = '0;
    endtask

    // Setup, access, and sampling in the middle of the cycle away from the edge
    task access (logic [11:0] addr, logic write, logic [31:0] wdata, logic [3:0] strobe,
                 output logic [31:0] rdata, output logic slverr);
      start('{addr: addr, write: write, wdata: wdata, strobe: strobe});
      enter_access();
      forever begin
        @(negedge bus.clk_i);
        if (bus.pready) break;
      end
      rdata      = bus.prdata;
      slverr     = bus.pslverr;
      last_cycle = bus.cycle;
      @(posedge bus.clk_i);
      bus.psel    <= 1'b0;
      bus.penable <= 1'b0;
    endtask

    function void fail(string text);
      $display("ERROR: apb: %s (cycle %0d)", text, bus.cycle);
      error_count++;
    endfunction

    task write(logic [11:0] addr, logic [31:0] data, bit expect_error);
      logic [31:0] unused;
      logic slverr;
      access (addr, 1'b1, data, 4'hF, unused, slverr);
      if (slverr !== expect_error) begin
        fail($sformatf(
             "write 0x%03x = 0x%08x: PSLVERR %b, expected %b", addr, data, slverr, expect_error));
      end
    endtask

    task read(logic [11:0] addr, output logic [31:0] data, input bit expect_error);
      logic slverr;
      access (addr, 1'b0, '0, 4'h0, data, slverr);
      if (slverr !== expect_error) begin
        fail($sformatf("read 0x%03x: PSLVERR %b, expected %b", addr, slverr, expect_error));
      end
    endtask

    task expect_value(logic [11:0] addr, logic [31:0] want, string what);
      logic [31:0] data;
      read(addr, data, 1'b0);
      if (data !== want) begin
        fail($sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", what, addr, data, want));
      end
    endtask

    // ========================================================================
    // Transfers placed cycle by cycle
    // ========================================================================
    function bya_apb_transfer_t read_of(logic [11:0] addr);
      bya_apb_transfer_t transfer;
      transfer = '{addr: addr, write: 1'b0, wdata: '0, strobe: 4'h0};
      return transfer;
    endfunction

    function bya_apb_transfer_t write_of(logic [11:0] addr, logic [31:0] data,
                                         logic [3:0] strobe = 4'hF);
      bya_apb_transfer_t transfer;
      transfer = '{addr: addr, write: 1'b1, wdata: data, strobe: strobe};
      return transfer;
    endfunction

    // Setup phase from the next rising edge, or at once when the caller is
    // already between edges, for example where reset is released
    task start(bya_apb_transfer_t transfer, bit at_once = 1'b0);
      if (at_once) begin
        bus.psel    = 1'b1;
        bus.penable = 1'b0;
        bus.pwrite  = transfer.write;
        bus.paddr   = transfer.addr;
        bus.pwdata  = transfer.wdata;
        bus.pstrb   = transfer.strobe;
        bus.pprot   = 3'b000;
      end else begin
        @(posedge bus.clk_i);
        bus.psel    <= 1'b1;
        bus.penable <= 1'b0;
        bus.pwrite  <= transfer.write;
        bus.paddr   <= transfer.addr;
        bus.pwdata  <= transfer.wdata;
        bus.pstrb   <= transfer.strobe;
        bus.pprot   <= 3'b000;
      end
    endtask

    task enter_access();
      @(posedge bus.clk_i);
      bus.penable <= 1'b1;
    endtask

    // Sampled at the falling edge of each access cycle. A target that holds
    // PREADY low past the limit fails, so a broken target cannot hang the test.
    task complete(output bya_apb_result_t result);
      result.waits = 0;
      forever begin
        @(negedge bus.clk_i);
        if (bus.pready === 1'b1) break;
        if (result.waits == APB_WAIT_LIMIT) begin
          fail($sformatf("no PREADY within %0d wait cycles at 0x%03x", APB_WAIT_LIMIT, bus.paddr));
          break;
        end
        result.waits++;
      end
      result.rdata  = bus.prdata;
      result.slverr = bus.pslverr;
      result.cycle  = bus.cycle;
      last_cycle    = bus.cycle;
    endtask

    // Each setup phase follows the previous access phase with no idle cycle
    task burst(bya_apb_transfer_t transfers[$], output bya_apb_result_t results[$],
               input bit at_once = 1'b0);
      bya_apb_result_t result;
      results.delete();
      foreach (transfers[i]) begin
        start(transfers[i], at_once && i == 0);
        enter_access();
        complete(result);
        results.push_back(result);
      end
      @(posedge bus.clk_i);
      bus.psel    <= 1'b0;
      bus.penable <= 1'b0;
    endtask
  endclass

endpackage
