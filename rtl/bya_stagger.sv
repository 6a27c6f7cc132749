// ============================================================================
// bya_stagger.sv : input stagger line for the checker core
// ============================================================================

module bya_stagger
  import bya_pkg::*;
#(
    parameter int unsigned DEPTH = STAGGER_DEPTH
) (
    input  logic                       clk_i,
    // verilator lint_off SYNCASYNCNET
    // The bound assertions also use the reset, as their disable condition
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic         [DELAY_W-1:0] cfg_delay_i,
    input  bya_core_in_t               stg_pri_bundle_d_i,
    input  logic                       rcv_stg_preload_i,
    input  logic                       sync_stg_preload_i,
    input  logic                       rcv_stg_chk_halt_i,
    output bya_core_in_t               stg_pri_core_in_q_o,
    output bya_core_in_t               stg_chk_core_in_q_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bya_core_in_t HALT_ENTRY = '{halt: 1'b1, default: '0};

  typedef logic [PTR_W-1:0] ptr_t;

  // ==========================================================================
  // Primary input register
  // ==========================================================================
  bya_core_in_t pri_core_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_core_in_q <= '0;
    end else begin
      pri_core_in_q <= stg_pri_bundle_d_i;
    end
  end

  assign stg_pri_core_in_q_o = pri_core_in_q;

  // ==========================================================================
  // Delay setting
  // ==========================================================================
  logic [DELAY_W-1:0] delay_clamped;
  logic [DELAY_W-1:0] delay_less;
  logic [    PTR_W:0] delay_lag;
  logic               delay_bypass;
  logic               preload;

  // Out-of-range settings are clamped so the read index stays inside the line
  always_comb begin
    if (cfg_delay_i == '0) begin
      delay_clamped = DELAY_W'(1);
    end else if (cfg_delay_i > DELAY_W'(DEPTH)) begin
      delay_clamped = DELAY_W'(DEPTH);
    end else begin
      delay_clamped = cfg_delay_i;
    end
  end

  assign delay_less   = delay_clamped - 1'b1;
  assign delay_lag    = delay_less[PTR_W:0];
  assign delay_bypass = (delay_clamped == DELAY_W'(1'b1));
  assign preload      = rcv_stg_preload_i | sync_stg_preload_i;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // The line holds the primary register of the last DEPTH cycles. The read
  // pointer addresses the entry the checker needs one cycle ahead, so the
  // checker bundle comes from its own output register.
  ptr_t           write_ptr_q;
  ptr_t           write_ptr_d;
  ptr_t           read_ptr_q;
  ptr_t           read_ptr_d;
  logic [PTR_W:0] read_base;

  assign write_ptr_d = (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
  assign read_base   = {1'b0, write_ptr_d};

  always_comb begin
    if (read_base >= delay_lag) begin
      read_ptr_d = PTR_W'(read_base - delay_lag);
    end else begin
      read_ptr_d = PTR_W'(read_base + (PTR_W + 1)'(DEPTH) - delay_lag);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
    end
  end

  // ==========================================================================
  // Line entries
  // ==========================================================================
  // An entry without its valid bit reads as a halt entry, so only the valid
  // bits need a reset and a preload.
  bya_core_in_t [DEPTH-1:0] line_q;
  logic         [DEPTH-1:0] line_valid_q;
  logic         [DEPTH-1:0] line_write;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      line_write[i] = (write_ptr_q == PTR_W'(i));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(DEPTH); i++) begin
      if (line_write[i]) begin
        line_q[i] <= pri_core_in_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else if (preload) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= line_valid_q | line_write;
    end
  end

  // ==========================================================================
  // Checker output register
  // ==========================================================================
  bya_core_in_t chk_core_in_d;
  bya_core_in_t chk_core_in_q;

  always_comb begin
    if (preload) begin
      chk_core_in_d = HALT_ENTRY;
    end else if (delay_bypass) begin
      chk_core_in_d = pri_core_in_q;
    end else if (line_valid_q[read_ptr_q]) begin
      chk_core_in_d = line_q[read_ptr_q];
    end else begin
      chk_core_in_d = HALT_ENTRY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_core_in_q <= HALT_ENTRY;
    end else begin
      chk_core_in_q <= chk_core_in_d;
    end
  end

  // Forced halt acts in the same cycle, on the halt field alone
  always_comb begin
    stg_chk_core_in_q_o      = chk_core_in_q;
    stg_chk_core_in_q_o.halt = chk_core_in_q.halt | rcv_stg_chk_halt_i;
  end

endmodule
