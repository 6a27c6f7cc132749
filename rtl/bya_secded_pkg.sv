// ============================================================================
// bya_secded_pkg.sv : (39,32) Hsiao SECDED encoder and decoder
// ============================================================================

package bya_secded_pkg;

  import bya_pkg::*;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef logic [CODE_W-1:0] bya_code_t;
  typedef logic [ECC_W-1:0] bya_syndrome_t;

  typedef struct packed {
    logic [XLEN-1:0] data;
    bya_code_t       code;
    logic            corrected;
    logic            fatal;
  } bya_secded_dec_t;

  // ==========================================================================
  // Parity-check matrix
  // ==========================================================================
  // Data columns are 32 of the 35 weight-3 patterns. Leaving out 07, 38 and 43
  // keeps every check bit at 13 or 14 inputs, so each XOR tree is four levels.
  localparam bya_syndrome_t DATA_COLUMN[XLEN] = '{
      7'h0B,
      7'h0D,
      7'h0E,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1A,
      7'h1C,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2A,
      7'h2C,
      7'h31,
      7'h32,
      7'h34,
      7'h45,
      7'h46,
      7'h49,
      7'h4A,
      7'h4C,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62,
      7'h64,
      7'h68,
      7'h70
  };

  // ==========================================================================
  // Encoder
  // ==========================================================================
  function automatic bya_syndrome_t secded_check_bits(logic [XLEN-1:0] data);
    bya_syndrome_t check;
    check = '0;
    for (int unsigned i = 0; i < XLEN; i++) begin
      if (data[i]) check ^= DATA_COLUMN[i];
    end
    return check;
  endfunction

  // Code word layout: data in [31:0], check bits in [38:32]
  function automatic bya_code_t secded_encode(logic [XLEN-1:0] data);
    return {secded_check_bits(data), data};
  endfunction

  // ==========================================================================
  // Decoder and correction
  // ==========================================================================
  function automatic bya_secded_dec_t secded_decode(bya_code_t code);
    bya_secded_dec_t result;
    bya_syndrome_t   syndrome;
    bya_code_t       flip;

    syndrome = secded_check_bits(code[XLEN-1:0]) ^ code[CODE_W-1:XLEN];

    // Single-bit error locator
    for (int unsigned i = 0; i < XLEN; i++) begin
      flip[i] = (syndrome == DATA_COLUMN[i]);
    end
    for (int unsigned k = 0; k < ECC_W; k++) begin
      flip[XLEN+k] = (syndrome == (bya_syndrome_t'(1) << k));
    end

    result.code      = code ^ flip;
    result.data      = result.code[XLEN-1:0];
    result.corrected = |flip;
    result.fatal     = (syndrome != '0) && !result.corrected;
    return result;
  endfunction

endpackage
