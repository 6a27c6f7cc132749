// ============================================================================
// bya_replay_log_pkg.sv : replay log entry format
// ============================================================================

package bya_replay_log_pkg;

  import bya_pkg::*;

  // Word width of the log RAM macro
  localparam int unsigned LOG_RAM_W = 128;

  // Discarded device reads still on the bus
  localparam int unsigned LOG_ORPHAN_W = $clog2(READ_OUTSTANDING + 1);

  typedef enum logic [1:0] {
    KIND_DEVREAD = 2'd0,
    KIND_IRQ     = 2'd1,
    KIND_WFI     = 2'd2
  } bya_log_kind_e;

  typedef struct packed {
    bya_log_kind_e     kind;
    logic [IRQ_W-1:0]  lines;
    logic              err;
    logic [SIZE_W-1:0] size;
    bya_instr_idx_t    idx;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
  } bya_log_entry_t;

  localparam int unsigned LOG_ENTRY_W = $bits(bya_log_entry_t);

endpackage
