// Drain of the epoch buffer for commits, forced drains and unlocks. A pass reads one dirty
// line per cycle, writes it as one 16-byte beat with its byte mask as strobes under the
// unit's own ID, counts the B responses and records the first bus error. The pass control
// is held twice, the second copy in complement form with its own next-state logic, and the
// copies are compared in every cycle.
module pdl_rb_drain
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // Epoch controller
    // verilator lint_off UNUSEDSIGNAL
    // Every kind of pass drains the same way
    input  rb_drain_cmd_t  epoch_drain_cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    output rb_drain_stat_t drain_epoch_stat_o,
    // Epoch buffer
    output rb_drain_req_t  drain_buffer_req_o,
    input  logic           buffer_drain_ready_i,
    input  rb_drain_line_t buffer_drain_line_i,
    input  logic           buffer_drain_dirty_i,
    // Drain generations
    // verilator lint_off UNUSEDSIGNAL
    // Retires are the buffer's
    input  rb_gen_stat_t   merge_drain_gen_i,
    // verilator lint_on UNUSEDSIGNAL
    output rb_pass_t       drain_merge_pass_o,
    // Manager port write channel, through the front
    output rb_drain_port_t drain_front_port_o,
    input  rb_port_drain_t front_drain_port_i,
    input  logic           port_drain_b_valid_i,
    input  axi_b_t         port_drain_b_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only DRAIN_PROT concerns the drain
    input  rb_cfg_t        regs_drain_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output rb_bus_err_t    drain_regs_bus_err_o,
    output rb_err_vec_t    drain_regs_err_o
);

  // Lines wait in the output queue from the pick to their AW and W handshakes, and their
  // addresses in the B queue until the B, for the address of a bus error
  localparam int unsigned B_DEPTH = 16;
  localparam int unsigned QUEUE_INDEX_W = $clog2(RB_DRAIN_DEPTH);
  localparam int unsigned B_INDEX_W = $clog2(B_DEPTH);

  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [QUEUE_INDEX_W:0] queue_ptr_t;
  typedef logic [B_INDEX_W:0] b_ptr_t;

  typedef struct packed {
    logic busy;
    logic running;
    logic stop;
    logic presented;
    logic bus_error;
    logic finish;
    logic d1_pending;
    queue_index_t d1_index;
    queue_ptr_t pick_ptr;
    queue_ptr_t send_ptr;
    logic [RB_DRAIN_DEPTH-1:0] filled;
    logic [RB_DRAIN_DEPTH-1:0] void_line;
    logic aw_done;
    logic w_done;
    b_ptr_t b_push_ptr;
    b_ptr_t b_pop_ptr;
  } ctrl_t;

  // What happened in the cycle, the same for both copies
  typedef struct packed {
    logic start;
    logic next_free;
    logic dirty;
    logic take;
    logic line;
    logic line_bad;
    logic aw_fire;
    logic w_fire;
    logic b_fire;
    logic b_error;
  } event_t;

  // Decodes of one copy
  typedef struct packed {
    logic stopped;
    logic running;
    logic request;
    logic present;
    logic sent;
    logic skip;
    logic finish;
  } decode_t;

  // verilator lint_off UNUSEDSIGNAL
  // Each function and the outputs read only the fields and decodes they need
  function automatic decode_t drain_decode(ctrl_t ctrl, event_t events);
    decode_t decode;
    queue_ptr_t queued;
    b_ptr_t waiting;
    queue_index_t head;
    queued = ctrl.pick_ptr - ctrl.send_ptr;
    head = ctrl.send_ptr[QUEUE_INDEX_W-1:0];
    waiting = ctrl.b_push_ptr - ctrl.b_pop_ptr;
    // The stop flag of an ended pass stays for the controller and does not hold the next one
    decode.stopped = ctrl.busy && ctrl.stop;
    decode.running = ctrl.running || ((ctrl.busy || events.start) && events.next_free);
    decode.request = decode.running && !decode.stopped && queued != queue_ptr_t'(RB_DRAIN_DEPTH);
    decode.present = ctrl.filled[head] && !ctrl.void_line[head] && waiting != b_ptr_t'(B_DEPTH);
    decode.sent = decode.present && (ctrl.aw_done || events.aw_fire)
        && (ctrl.w_done || events.w_fire);
    decode.skip = ctrl.filled[head] && ctrl.void_line[head];

    decode.finish = decode.running && queued == '0 && !events.take
        && waiting == b_ptr_t'(events.b_fire) && (decode.stopped || !events.dirty);
    return decode;
  endfunction

  function automatic ctrl_t drain_next(ctrl_t ctrl, event_t events);
    ctrl_t next;
    decode_t decode;
    decode = drain_decode(ctrl, events);
    next = ctrl;

    // Start, then wait for a free generation
    next.finish = 1'b0;
    if (!ctrl.busy && events.start) begin
      next.busy      = 1'b1;
      next.stop      = 1'b0;
      next.presented = 1'b0;
      next.bus_error = 1'b0;
    end
    next.running = decode.running;

    // D0 pick and D1 line. An uncorrectable line stops the requests and takes a void entry,
    // which leaves the queue in its turn without a write. The line picked in the same cycle
    // is already clean, so it is written like the lines ahead.
    next.d1_pending = events.take;
    next.d1_index = ctrl.pick_ptr[QUEUE_INDEX_W-1:0];
    if (events.take) next.pick_ptr = ctrl.pick_ptr + 1'b1;
    if (ctrl.d1_pending && events.line) begin
      next.filled[ctrl.d1_index] = 1'b1;
      next.void_line[ctrl.d1_index] = events.line_bad;
      if (events.line_bad) next.stop = 1'b1;
    end

    // D2: AW and W of the queue head
    if (decode.present) next.presented = 1'b1;
    if (decode.sent) begin
      next.filled[ctrl.send_ptr[QUEUE_INDEX_W-1:0]] = 1'b0;
      next.send_ptr = ctrl.send_ptr + 1'b1;
      next.b_push_ptr = ctrl.b_push_ptr + 1'b1;
      next.aw_done = 1'b0;
      next.w_done = 1'b0;
    end else if (decode.skip) begin
      next.filled[ctrl.send_ptr[QUEUE_INDEX_W-1:0]] = 1'b0;
      next.void_line[ctrl.send_ptr[QUEUE_INDEX_W-1:0]] = 1'b0;
      next.send_ptr = ctrl.send_ptr + 1'b1;
    end else if (decode.present) begin
      next.aw_done = ctrl.aw_done || events.aw_fire;
      next.w_done = ctrl.w_done || events.w_fire;
    end

    // B responses
    if (events.b_fire) begin
      next.b_pop_ptr = ctrl.b_pop_ptr + 1'b1;
      if (events.b_error) next.bus_error = 1'b1;
    end

    // End of the pass: the queues restart empty, the pass flags stay until the next start
    if (decode.finish) begin
      next.busy = 1'b0;
      next.running = 1'b0;
      next.finish = 1'b1;
      next.d1_pending = 1'b0;
      next.pick_ptr = '0;
      next.send_ptr = '0;
      next.filled = '0;
      next.void_line = '0;
      next.aw_done = 1'b0;
      next.w_done = 1'b0;
      next.b_push_ptr = '0;
      next.b_pop_ptr = '0;
    end
    return next;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Control copies
  ctrl_t   ctrl_q;
  ctrl_t   ctrl_complement_q;
  event_t  events;
  // verilator lint_off UNUSEDSIGNAL
  decode_t decode;
  // verilator lint_on UNUSEDSIGNAL

  assign decode = drain_decode(ctrl_q, events);

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (ctrl_t),
      .COMPLEMENT(1'b0)
  ) u_ctrl_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (drain_next(ctrl_q, events)),
      .stored_o(ctrl_q)
  );

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (ctrl_t),
      .COMPLEMENT(1'b1)
  ) u_ctrl_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (drain_next(ctrl_t'(~ctrl_complement_q), events)),
      .stored_o(ctrl_complement_q)
  );

  // Output queue
  typedef struct packed {
    rb_line_addr_t line;
    axi_data_t data;
    axi_strb_t strb;
    rb_byte_par_t parity;
  } entry_t;

  entry_t        entry_q[RB_DRAIN_DEPTH];
  rb_line_addr_t b_line_q[B_DEPTH];
  entry_t        head;
  queue_index_t  head_index;
  logic          line_store;

  assign line_store = ctrl_q.d1_pending && buffer_drain_line_i.valid
      && !buffer_drain_line_i.uncorrectable;

  always_ff @(posedge clk_i) begin
    if (line_store) begin
      entry_q[ctrl_q.d1_index].line   <= buffer_drain_line_i.line;
      entry_q[ctrl_q.d1_index].data   <= buffer_drain_line_i.data;
      entry_q[ctrl_q.d1_index].strb   <= buffer_drain_line_i.strb;
      entry_q[ctrl_q.d1_index].parity <= buffer_drain_line_i.parity;
    end
    if (decode.sent) b_line_q[ctrl_q.b_push_ptr[B_INDEX_W-1:0]] <= head.line;
  end

  assign head_index = ctrl_q.send_ptr[QUEUE_INDEX_W-1:0];
  assign head       = entry_q[head_index];

  // Events
  logic b_ready;

  assign b_ready = ctrl_q.b_push_ptr != ctrl_q.b_pop_ptr;

  assign events.start     = epoch_drain_cmd_i.start;
  assign events.next_free = merge_drain_gen_i.next_free;
  assign events.dirty     = buffer_drain_dirty_i;
  assign events.take      = drain_buffer_req_o.valid && buffer_drain_ready_i;
  assign events.line      = buffer_drain_line_i.valid;
  assign events.line_bad  = buffer_drain_line_i.uncorrectable;
  assign events.aw_fire   = drain_front_port_o.aw_valid && front_drain_port_i.aw_ready;
  assign events.w_fire    = drain_front_port_o.w_valid && front_drain_port_i.w_ready;
  assign events.b_fire    = port_drain_b_valid_i && b_ready;
  assign events.b_error   = port_drain_b_i.resp == AXI_RESP_SLVERR
      || port_drain_b_i.resp == AXI_RESP_DECERR;

  // No group write is outstanding during a pass, so every B taken then must carry the drain's
  // ID. A stray one is still counted, so that the pass ends, and reported as a copy error,
  // because the B count no longer follows the drain's writes.
  logic b_stray;

  assign b_stray = events.b_fire && port_drain_b_i.id != RB_DRAIN_ID;

  // Buffer reads
  assign drain_buffer_req_o.valid = decode.request;
  assign drain_buffer_req_o.gen   = merge_drain_gen_i.current;

  // Manager port
  always_comb begin
    drain_front_port_o          = '0;
    drain_front_port_o.active   = ctrl_q.busy;
    drain_front_port_o.aw_valid = decode.present && !ctrl_q.aw_done;
    drain_front_port_o.aw.id    = RB_DRAIN_ID;
    drain_front_port_o.aw.addr  = {head.line, RB_OFFSET_W'(0)};
    drain_front_port_o.aw.size  = RB_DRAIN_SIZE;
    drain_front_port_o.aw.burst = AXI_BURST_INCR;
    drain_front_port_o.aw.cache = RB_DRAIN_CACHE;
    drain_front_port_o.aw.prot  = regs_drain_cfg_i.drain_prot;
    drain_front_port_o.w_valid  = decode.present && !ctrl_q.w_done;
    drain_front_port_o.w.data   = head.data;
    drain_front_port_o.w.strb   = head.strb;
    drain_front_port_o.w.last   = 1'b1;
    drain_front_port_o.b_ready  = b_ready;
  end

  // Pass state. The error flags of a pass show until its finish, so that the controller
  // never reads an old pass's flag in the first cycle of the next one.
  logic pass_shown;

  assign pass_shown = ctrl_q.busy || ctrl_q.finish;

  assign drain_epoch_stat_o.busy      = ctrl_q.busy;
  assign drain_epoch_stat_o.presented = ctrl_q.presented || decode.present;
  assign drain_epoch_stat_o.finish    = ctrl_q.finish;
  assign drain_epoch_stat_o.bus_error = ctrl_q.bus_error && pass_shown;
  assign drain_epoch_stat_o.ecc_stop  = ctrl_q.stop && pass_shown;

  assign drain_merge_pass_o.active = decode.running;
  assign drain_merge_pass_o.finish = ctrl_q.finish;

  // Bus errors, one pulse per SLVERR or DECERR with the address of its write
  assign drain_regs_bus_err_o.valid = events.b_fire && events.b_error;
  assign drain_regs_bus_err_o.addr  = {b_line_q[ctrl_q.b_pop_ptr[B_INDEX_W-1:0]], RB_OFFSET_W'(0)};
  assign drain_regs_bus_err_o.resp  = port_drain_b_i.resp;

  // Own errors, registered
  rb_err_vec_t err_d;
  rb_err_vec_t err_q;

  always_comb begin
    err_d = '0;
    err_d[RB_ERR_DRAIN_ECC] = ctrl_q.d1_pending && events.line && events.line_bad;
    err_d[RB_ERR_DATA_PARITY] = drain_front_port_o.w_valid
        && rb_data_parity(head.data) != head.parity;
    err_d[RB_ERR_CTRL_DRAIN] = ctrl_q != ~ctrl_complement_q || ctrl_q.d1_pending != events.line
        || b_stray;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign drain_regs_err_o = err_q;

endmodule
