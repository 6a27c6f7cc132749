// ============================================================================
// bya_crc64.sv : one-step CRC-64 fold of a wide word
// ============================================================================

// CRC-64 ECMA-182: polynomial 0x42F0E1EBA9EA3693, data MSB first, no
// reflection. The caller seeds all ones and applies no final XOR.
module bya_crc64 #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [     63:0] crc_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [     63:0] crc_o
);

  localparam logic [63:0] POLY = 64'h42F0_E1EB_A9EA_3693;

  typedef logic [63:0][63:0] state_matrix_t;
  typedef logic [63:0][WIDTH-1:0] data_matrix_t;

  // ==========================================================================
  // Elaboration-time XOR matrix
  // ==========================================================================
  // Bit-serial reference step, evaluated only on constants
  function automatic logic [63:0] serial_fold(logic [63:0] crc, logic [WIDTH-1:0] data);
    logic feedback;
    for (int i = int'(WIDTH) - 1; i >= 0; i--) begin
      feedback = crc[63] ^ data[i];
      crc      = {crc[62:0], 1'b0} ^ (feedback ? POLY : 64'd0);
    end
    return crc;
  endfunction

  function automatic state_matrix_t build_state_matrix();
    state_matrix_t matrix;
    logic [63:0] column;
    for (int k = 0; k < 64; k++) begin
      column = serial_fold(64'd1 << k, '0);
      for (int j = 0; j < 64; j++) matrix[j][k] = column[j];
    end
    return matrix;
  endfunction

  // A data bit k places POLY in the register and then sees k zero steps
  function automatic data_matrix_t build_data_matrix();
    data_matrix_t matrix;
    logic [63:0] column;
    column = POLY;
    for (int k = 0; k < int'(WIDTH); k++) begin
      for (int j = 0; j < 64; j++) matrix[j][k] = column[j];
      column = {column[62:0], 1'b0} ^ (column[63] ? POLY : 64'd0);
    end
    return matrix;
  endfunction

  localparam state_matrix_t STATE_MATRIX = build_state_matrix();
  localparam data_matrix_t DATA_MATRIX = build_data_matrix();

  // ==========================================================================
  // Fold
  // ==========================================================================
  always_comb begin
    for (int j = 0; j < 64; j++) begin
      crc_o[j] = ^(crc_i & STATE_MATRIX[j]) ^ ^(data_i & DATA_MATRIX[j]);
    end
  end

endmodule
