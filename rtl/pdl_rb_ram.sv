// Data array bank of the epoch buffer: one 128 x 64 register file, one read and one write
// port on the same clock, bit write mask
module pdl_rb_ram
  import pdl_rb_pkg::*;
(
    input  logic         clk_i,
    input  logic         read_enable_i,
    input  rb_ram_addr_t read_addr_i,
    output rb_ram_word_t read_data_o,
    input  logic         write_enable_i,
    input  rb_ram_addr_t write_addr_i,
    input  rb_ram_word_t write_data_i,
    input  rb_ram_word_t write_mask_i
);

endmodule
