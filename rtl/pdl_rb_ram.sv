// Data array bank of the epoch buffer: one 128 x 64 register file, one read and one write
// port on the same clock, bit write mask. Enables and mask bits are active high.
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

  fakeregfile_128x64 u_macro (
      .rclk     (clk_i),
      .ren_in   (read_enable_i),
      .raddr_in (read_addr_i),
      .rdata_out(read_data_o),
      .wclk     (clk_i),
      .wen_in   (write_enable_i),
      .waddr_in (write_addr_i),
      .wdata_in (write_data_i),
      .wmask_in (write_mask_i)
  );

endmodule
