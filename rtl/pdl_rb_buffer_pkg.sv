// Line states and the SECDED decoder of the epoch buffer
package pdl_rb_buffer_pkg;

  import pdl_rb_pkg::*;

  // Sets per group of the drain's find-first
  localparam int unsigned RB_PICK_GROUP_SETS = 8;

  typedef enum logic [1:0] {
    RB_LINE_INVALID = 2'd0,
    RB_LINE_DIRTY   = 2'd1,
    RB_LINE_CLEAN   = 2'd2
  } rb_line_state_e;

  // Line state with the drain generation of a clean copy, even parity over the entry
  typedef struct packed {
    rb_line_state_e state;
    rb_gen_t gen;
    logic parity;
  } rb_line_stat_t;

  localparam rb_line_stat_t RB_LINE_STAT_RESET = '{state: RB_LINE_INVALID, gen: '0, parity: 1'b0};

  function automatic rb_line_stat_t rb_line_stat(rb_line_state_e state, rb_gen_t gen);
    rb_line_stat_t stat;
    stat.state  = state;
    stat.gen    = gen;
    stat.parity = ^{state, gen};
    return stat;
  endfunction

  // A parity error or the unused state code
  function automatic logic rb_line_stat_bad(rb_line_stat_t stat);
    return (^stat) || stat.state == rb_line_state_e'(2'd3);
  endfunction

  // One byte out of the decoder
  typedef struct packed {
    logic [7:0] data;
    logic parity;
    logic uncorrectable;
  } rb_ecc_byte_t;

  // SECDED(13,8) decode of one byte, the inverse of rb_ecc_encode. A single flipped bit is
  // corrected. The data parity comes from the stored overall and check bits, fixed up by the
  // syndrome when the flipped bit is one of them, so it never passes through the correction.
  function automatic rb_ecc_byte_t rb_ecc_decode(rb_code_t code);
    logic [12:1] word;
    logic [3:0] syndrome;
    logic odd;
    logic [12:1] flip;
    logic check_flip;
    rb_ecc_byte_t result;
    word = code[11:0];
    syndrome[0] = word[1] ^ word[3] ^ word[5] ^ word[7] ^ word[9] ^ word[11];
    syndrome[1] = word[2] ^ word[3] ^ word[6] ^ word[7] ^ word[10] ^ word[11];
    syndrome[2] = word[4] ^ word[5] ^ word[6] ^ word[7] ^ word[12];
    syndrome[3] = word[8] ^ word[9] ^ word[10] ^ word[11] ^ word[12];
    odd = ^code;

    // Position of a single error
    for (int unsigned position = 1; position <= 12; position++) begin
      flip[position] = odd && syndrome == 4'(position);
    end
    word = word ^ flip;

    // Error in the overall bit or a check bit
    check_flip = odd && (syndrome == 4'd0 || syndrome == 4'd1 || syndrome == 4'd2 ||
                         syndrome == 4'd4 || syndrome == 4'd8);

    result.data = {word[12], word[11], word[10], word[9], word[7], word[6], word[5], word[3]};
    result.parity = code[12] ^ code[0] ^ code[1] ^ code[3] ^ code[7] ^ check_flip;
    result.uncorrectable = odd ? syndrome > 4'd12 : syndrome != 4'd0;
    return result;
  endfunction

endpackage
