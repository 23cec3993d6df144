// Synchronous FIFO on a flop array, head read from storage
module pdl_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_i,
    input  T     data_i,
    input  logic pop_i,
    output T     data_o,
    output logic empty_o,
    output logic full_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  T entry_q[DEPTH];
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;

  logic push;
  logic pop;

  assign push = push_i && count_q != COUNT_W'(DEPTH);
  assign pop  = pop_i && count_q != '0;

  // Pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < DEPTH; i++) entry_q[i] <= T'(0);
    end else if (push) begin
      entry_q[write_ptr_q] <= data_i;
    end
  end

  // The pointer never passes the last entry, and the guard keeps reads defined at any depth
  assign data_o  = (read_ptr_q <= LAST_PTR) ? entry_q[read_ptr_q] : T'(0);
  assign empty_o = count_q == '0;
  assign full_o  = count_q == COUNT_W'(DEPTH);

endmodule
