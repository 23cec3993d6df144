// Two-entry register of one request channel of a locked port, and of the store requests to
// the epoch buffer. The head entry always sits in the same register, so the consumer reads
// flops with no select, and a second register takes a request while the head waits. The
// ready is registered from the next fill level and the room the caller reports for the next
// cycle, so a request taken in the cycle a block arises still finds a free entry and waits
// there. A flush empties both entries, and the room output tells a register in front
// whether an entry will be free in the next cycle.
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

  localparam logic [1:0] DEPTH = 2'd2;

  typedef struct packed {
    logic [1:0] count;
    logic ready;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  entry_t head_q;
  entry_t spare_q;

  // Fill level and ready
  always_comb begin
    control_d = control_q;
    control_d.count = control_q.count + 2'(push_i) - 2'(pop_i);
    if (flush_i) control_d.count = '0;
    control_d.ready = control_d.count != DEPTH && room_i;
  end

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (control_t),
      .COMPLEMENT(1'b0)
  ) u_control_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (control_d),
      .stored_o(control_q)
  );

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (control_t),
      .COMPLEMENT(1'b1)
  ) u_control_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (control_d),
      .stored_o(control_c_q)
  );

  // Entries. A pop of a full register moves the second entry to the head, and a request
  // pushed into an empty one, or in the cycle its only entry leaves, goes to the head.
  logic head_from_spare;
  logic head_load;
  logic spare_load;

  assign head_from_spare = control_q.count == DEPTH;
  assign head_load = pop_i ? (head_from_spare || push_i) : (push_i && control_q.count == '0);
  assign spare_load = push_i && (pop_i ? head_from_spare : control_q.count == 2'd1);

  always_ff @(posedge clk_i) begin
    if (head_load) head_q <= head_from_spare ? spare_q : entry_i;
    if (spare_load) spare_q <= entry_i;
  end

  assign ready_o = control_q.ready;
  assign room_o = control_d.count != DEPTH;
  assign valid_o = control_q.count != '0;
  assign entry_o = head_q;
  assign copy_error_o = control_q != ~control_c_q;

endmodule
