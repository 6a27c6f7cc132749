// ============================================================================
// bya_apb_driver.sv : APB4 requester with PSLVERR checks
// ============================================================================

package bya_apb_pkg;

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
      @(posedge bus.clk_i);
      bus.psel    <= 1'b1;
      bus.penable <= 1'b0;
      bus.pwrite  <= write;
      bus.paddr   <= addr;
      bus.pwdata  <= wdata;
      bus.pstrb   <= strobe;
      bus.pprot   <= 3'b000;
      @(posedge bus.clk_i);
      bus.penable <= 1'b1;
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
  endclass

endpackage
