// ============================================================================
// bya_store_fifo_tb_pkg.sv : memory map and scoreboard of the unit bench
// ============================================================================

package bya_store_fifo_tb_pkg;

  // ==========================================================================
  // Memory map
  // ==========================================================================
  localparam logic [31:0] CODE_BASE = 32'h8000_0000;
  localparam logic [31:0] DATA_BASE = 32'h8010_0000;
  localparam logic [31:0] ERR_BASE = 32'h0BAD_0000;
  localparam logic [31:0] ERR_MASK = 32'hFFFF_0000;
  localparam logic [31:0] DEV_CTRL = 32'h4000_0100;
  localparam logic [31:0] DEV_STATUS = 32'h4000_0104;
  localparam logic [31:0] DEV_SCRATCH = 32'h4000_0200;
  localparam logic [31:0] ACT_CMD = 32'h5000_0010;
  localparam logic [31:0] ACT_STATE = 32'h5000_0014;

  // The status register mirrors the control register of the same device, so
  // a read that overtakes the write returns the old value.
  localparam logic [31:0] STATUS_XOR = 32'h5A5A_0000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic logic [31:0] init_word(logic [29:0] word);
    return {word[15:0], ~word[15:0]} ^ {word[29:16], 2'b00, word[29:16], 2'b11};
  endfunction

  function automatic bit is_err(logic [31:0] addr);
    return (addr & ERR_MASK) == ERR_BASE;
  endfunction

  function automatic bit is_status(logic [31:0] addr);
    return addr[31:2] == DEV_STATUS[31:2] || addr[31:2] == ACT_STATE[31:2];
  endfunction

  function automatic logic [31:0] mirror_of(logic [31:0] addr);
    return (addr[31:2] == DEV_STATUS[31:2]) ? DEV_CTRL : ACT_CMD;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } write_t;

  typedef struct {
    bit          write;
    logic [31:0] addr;
    longint      cycle;
  } device_event_t;

  int unsigned errors;
  longint cycle;
  write_t expected_writes[$];
  device_event_t device_events[$];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

endpackage
