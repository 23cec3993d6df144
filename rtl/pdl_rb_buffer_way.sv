// Tags, byte masks and line states of one way for 128 sets, in flops. The store pipeline
// reads a set in S1 and writes the line in S2, lookups and drain picks share a second read
// port, and every write comes from registers. The drain marks a line clean, a retire
// clears the clean lines of one generation and a discard clears every line.
module pdl_rb_buffer_way
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
  import pdl_rb_buffer_pkg::*;
#(
    parameter  int unsigned TAG_W    = 29,
    localparam int unsigned TAG_P_W  = TAG_W + 1,
    localparam int unsigned MASK_P_W = RB_LINE_BYTES + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Store read in S1
    input  rb_ram_addr_t               store_set_i,
    output logic          [ TAG_P_W-1:0] store_tag_o,
    output logic          [MASK_P_W-1:0] store_mask_o,
    output rb_line_stat_t              store_stat_o,
    // Store write in S2: the mask, and for a new line its tag and state
    input  logic                       write_i,
    input  logic                       alloc_i,
    input  rb_ram_addr_t               write_set_i,
    input  logic          [   TAG_W-1:0] write_tag_i,
    input  logic          [MASK_P_W-1:0] write_mask_i,
    // Lookup and drain read port
    input  rb_ram_addr_t               read_set_i,
    output logic          [ TAG_P_W-1:0] read_tag_o,
    output logic          [MASK_P_W-1:0] read_mask_o,
    output rb_line_stat_t              read_stat_o,
    // Drain pick
    input  logic                       clean_i,
    input  rb_ram_addr_t               clean_set_i,
    input  rb_gen_t                    clean_gen_i,
    // Flash clears
    input  logic                       retire_i,
    input  rb_gen_t                    retire_gen_i,
    input  logic                       discard_i,
    // Line summary
    output logic [RB_RAM_DEPTH-1:0]    dirty_o,
    output logic                       stat_error_o
);

  logic          [ TAG_P_W-1:0] tag_q [RB_RAM_DEPTH];
  logic          [MASK_P_W-1:0] mask_q[RB_RAM_DEPTH];
  rb_line_stat_t                stat_q[RB_RAM_DEPTH];

  // Tags and masks
  always_ff @(posedge clk_i) begin
    if (alloc_i) tag_q[write_set_i] <= {^write_tag_i, write_tag_i};
    if (write_i) mask_q[write_set_i] <= write_mask_i;
  end

  assign store_tag_o  = tag_q[store_set_i];
  assign store_mask_o = mask_q[store_set_i];
  assign read_tag_o   = tag_q[read_set_i];
  assign read_mask_o  = mask_q[read_set_i];

  // Line states
  for (genvar set = 0; set < RB_RAM_DEPTH; set++) begin : gen_stat
    logic          retired;
    logic          enable;
    rb_line_stat_t stat_d;

    assign retired = retire_i && stat_q[set].state == RB_LINE_CLEAN
        && stat_q[set].gen == retire_gen_i;

    always_comb begin
      stat_d = stat_q[set];
      enable = 1'b0;
      if (discard_i || retired) begin
        stat_d = RB_LINE_STAT_RESET;
        enable = 1'b1;
      end else if (alloc_i && write_set_i == RB_RAM_ADDR_W'(set)) begin
        stat_d = rb_line_stat(RB_LINE_DIRTY, '0);
        enable = 1'b1;
      end else if (clean_i && clean_set_i == RB_RAM_ADDR_W'(set)) begin
        stat_d = rb_line_stat(RB_LINE_CLEAN, clean_gen_i);
        enable = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stat_q[set] <= RB_LINE_STAT_RESET;
      end else if (enable) begin
        stat_q[set] <= stat_d;
      end
    end

    assign dirty_o[set] = stat_q[set].state == RB_LINE_DIRTY;
  end

  assign store_stat_o = stat_q[store_set_i];
  assign read_stat_o  = stat_q[read_set_i];

  // Every state is read by the drain's find-first in every cycle, so all are checked
  always_comb begin
    stat_error_o = 1'b0;
    for (int unsigned set = 0; set < RB_RAM_DEPTH; set++) begin
      stat_error_o = stat_error_o || rb_line_stat_bad(stat_q[set]);
    end
  end

endmodule
