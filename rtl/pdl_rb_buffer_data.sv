// Data array of the epoch buffer: one row bank of register files per way, four column banks
// of four code bytes each, and as many macros deep as the sets need. A write goes to the
// row bank of its way with the mask set on the code bits of each strobed byte. A read
// addresses the set in the row banks it names and returns their codes in the next cycle.
module pdl_rb_buffer_data
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter  int unsigned SETS  = 128,
    parameter  int unsigned WAYS  = 4,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Write of one beat
    input  logic                                 write_i,
    input  logic     [SET_W-1:0]                 write_set_i,
    input  logic     [WAY_W-1:0]                 write_way_i,
    input  rb_code_t [RB_LINE_BYTES-1:0]         write_code_i,
    input  axi_strb_t                            write_strb_i,
    // Read of one set in the named row banks
    input  logic     [ WAYS-1:0]                 read_ways_i,
    input  logic     [SET_W-1:0]                 read_set_i,
    output rb_code_t [ WAYS-1:0][RB_LINE_BYTES-1:0] read_code_o
);

  localparam int unsigned BLOCKS = SETS / RB_RAM_DEPTH;
  localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  typedef logic [BLOCK_W-1:0] block_t;

  // verilator lint_off UNUSEDSIGNAL
  // With 128 sets no bit of the set selects a block
  function automatic block_t block_of(logic [SET_W-1:0] set);
    return block_t'({BLOCK_W'(0), set} >> RB_RAM_ADDR_W);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  block_t write_block;
  block_t read_block;

  assign write_block = BLOCKS > 1 ? block_of(write_set_i) : '0;
  assign read_block  = BLOCKS > 1 ? block_of(read_set_i) : '0;

  // Block of the last read, to select its macros' outputs
  block_t read_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_block_q <= '0;
    end else if (|read_ways_i) begin
      read_block_q <= read_block;
    end
  end

  // Code bits and mask of each column bank
  rb_ram_word_t [RB_COLUMN_BANKS-1:0] column_data;
  rb_ram_word_t [RB_COLUMN_BANKS-1:0] column_mask;
  logic         [RB_COLUMN_BANKS-1:0] column_strobed;

  for (genvar column = 0; column < RB_COLUMN_BANKS; column++) begin : gen_column
    always_comb begin
      column_data[column] = '0;
      column_mask[column] = '0;
      for (int unsigned slot = 0; slot < RB_BANK_BYTES; slot++) begin
        column_data[column][slot*RB_CODE_W+:RB_CODE_W] = write_code_i[column*RB_BANK_BYTES+slot];
        column_mask[column][slot*RB_CODE_W+:RB_CODE_W] =
            {RB_CODE_W{write_strb_i[column*RB_BANK_BYTES+slot]}};
      end
    end
    assign column_strobed[column] = |write_strb_i[column*RB_BANK_BYTES+:RB_BANK_BYTES];
  end

  // Macros
  for (genvar way = 0; way < WAYS; way++) begin : gen_way
    rb_ram_word_t [BLOCKS-1:0][RB_COLUMN_BANKS-1:0] word;

    for (genvar block = 0; block < BLOCKS; block++) begin : gen_block
      for (genvar column = 0; column < RB_COLUMN_BANKS; column++) begin : gen_column
        pdl_rb_ram u_ram (
            .clk_i         (clk_i),
            .read_enable_i (read_ways_i[way] && read_block == block_t'(block)),
            .read_addr_i   (read_set_i[RB_RAM_ADDR_W-1:0]),
            .read_data_o   (word[block][column]),
            .write_enable_i(write_i && write_way_i == WAY_W'(way)
                            && write_block == block_t'(block) && column_strobed[column]),
            .write_addr_i  (write_set_i[RB_RAM_ADDR_W-1:0]),
            .write_data_i  (column_data[column]),
            .write_mask_i  (column_mask[column])
        );
      end
    end

    // Block of the last read, without an index past the last block. Bits above the four
    // codes of a column bank are never written.
    // verilator lint_off UNUSEDSIGNAL
    rb_ram_word_t [RB_COLUMN_BANKS-1:0] read_word;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      read_word = '0;
      for (int unsigned block = 0; block < BLOCKS; block++) begin
        if (read_block_q == block_t'(block)) read_word = word[block];
      end
    end

    for (genvar column = 0; column < RB_COLUMN_BANKS; column++) begin : gen_read
      for (genvar slot = 0; slot < RB_BANK_BYTES; slot++) begin : gen_slot
        assign read_code_o[way][column*RB_BANK_BYTES+slot] =
            read_word[column][slot*RB_CODE_W+:RB_CODE_W];
      end
    end
  end

endmodule
