// Store queue between the W routing and the epoch buffer. The buffer takes its requests from
// the queue's registers, because its store stage spends most of the cycle on the tag read and
// compare, and its ready reaches only the queue's read side. The queue also counts the stores
// with strobes that are queued or in the buffer's S2, for the epoch controller.
module pdl_rb_front_store
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // W routing
    input  rb_store_req_t push_i,
    output logic          room_o,
    output logic          room_next_o,
    input  logic          discard_i,
    // Epoch buffer
    output rb_store_req_t buffer_o,
    input  logic          buffer_ready_i,
    // State
    output logic          pending_o,
    output logic          copy_error_o
);

  // Queue. A discard empties it and keeps its head from the buffer in that cycle, as a beat
  // routed then is dropped.
  logic push;
  logic pop;
  logic valid;
  rb_store_req_t head;
  logic queue_error;

  assign push = push_i.valid && room_o;

  pdl_rb_front_input #(
      .entry_t(rb_store_req_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .entry_i     (push_i),
      .room_i      (1'b1),
      .ready_o     (room_o),
      .room_o      (room_next_o),
      .pop_i       (pop),
      .flush_i     (discard_i),
      .valid_o     (valid),
      .entry_o     (head),
      .copy_error_o(queue_error)
  );

  always_comb begin
    buffer_o = head;
    buffer_o.valid = valid && !discard_i;
  end

  assign pop = buffer_o.valid && buffer_ready_i;

  // Stores with strobes in the queue and in S2. Beats without strobes pass through the queue
  // too, so they keep their place behind a store that waits, but they store nothing and do
  // not count as pending.
  typedef struct packed {
    logic [1:0] queued;
    logic stored;
  } strobed_t;

  strobed_t strobed_q;
  strobed_t strobed_c_q;
  strobed_t strobed_d;

  always_comb begin
    strobed_d.queued = strobed_q.queued + 2'(push && push_i.strb != '0) -
        2'(pop && head.strb != '0);
    if (discard_i) strobed_d.queued = '0;
    strobed_d.stored = pop && head.strb != '0;
  end

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (strobed_t),
      .COMPLEMENT(1'b0)
  ) u_strobed_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (strobed_d),
      .stored_o(strobed_q)
  );

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (strobed_t),
      .COMPLEMENT(1'b1)
  ) u_strobed_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (strobed_d),
      .stored_o(strobed_c_q)
  );

  assign pending_o = (push_i.valid && push_i.strb != '0) || strobed_q.queued != '0 ||
      strobed_q.stored;
  assign copy_error_o = queue_error || strobed_q != ~strobed_c_q;

endmodule
