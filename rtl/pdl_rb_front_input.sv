// Two-entry register of one request channel of a locked port, and of the store requests to
// the epoch buffer. The ready is registered from the next fill level and the room the caller
// reports for the next cycle, so a request taken in the cycle a block arises still finds a
// free entry and waits there. A flush empties both entries, and the room output tells a
// register in front whether an entry will be free in the next cycle.
module pdl_rb_front_input #(
    parameter type entry_t = logic
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   push_i,
    input  entry_t entry_i,
    input  logic   room_i,
    output logic   ready_o,
    output logic   room_o,
    input  logic   pop_i,
    input  logic   flush_i,
    output logic   valid_o,
    output entry_t entry_o,
    output logic   copy_error_o
);

  localparam int unsigned DEPTH = 2;

  typedef struct packed {
    logic read;
    logic write;
    logic [1:0] count;
    logic ready;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  entry_t entry_q[DEPTH];

  // Pointers, fill level and ready
  always_comb begin
    control_d = control_q;
    if (push_i) control_d.write = !control_q.write;
    if (pop_i) control_d.read = !control_q.read;
    control_d.count = control_q.count + 2'(push_i) - 2'(pop_i);
    if (flush_i) begin
      control_d.read  = control_d.write;
      control_d.count = '0;
    end
    control_d.ready = control_d.count != 2'(DEPTH) && room_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q   <= '0;
      control_c_q <= '1;
    end else begin
      control_q   <= control_d;
      control_c_q <= control_t'(~control_d);
    end
  end

  // Entries
  always_ff @(posedge clk_i) begin
    if (push_i) entry_q[control_q.write] <= entry_i;
  end

  assign ready_o = control_q.ready;
  assign room_o = control_d.count != 2'(DEPTH);
  assign valid_o = control_q.count != '0;
  assign entry_o = entry_q[control_q.read];
  assign copy_error_o = control_q != ~control_c_q;

endmodule
