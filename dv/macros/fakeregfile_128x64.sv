// Simulation model of the ASAP7 fakeregfile_128x64 register file, written from its Liberty
// file. The Liberty file gives the pins, the timing to the rising edges of rclk and wclk and
// one mask bit per data bit, but not the polarity of the enables or the mask. We take
// ren_in, wen_in and wmask_in as active high: a mask bit of 1 writes its data bit.
//
// A read registers raddr_in at the rclk edge where ren_in is high and drives that word until
// the next read. A write at the same edge to the same address is not seen by that read, so
// it returns the old word. The 0.218 ns access time is not modelled.
module fakeregfile_128x64 #(
    localparam int unsigned DEPTH  = 128,
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = 7
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] read_word_q;

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) read_word_q <= memory[raddr_in];
    else if (ren_in !== 1'b0) read_word_q <= 'x;
  end

  assign rdata_out = read_word_q;

  // Write port, bit mask
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      memory[waddr_in] <= memory[waddr_in] ^ (wmask_in & 'x);
    end
  end

endmodule
