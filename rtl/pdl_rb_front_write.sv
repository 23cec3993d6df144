// Write path of a locked port. Each AW is sorted from its input register into buffered,
// irrevocable, window or sunk, and its destination is queued in AW order. W beats are routed
// by the queue head, or by the AW sorted in the same cycle, to the store queue of the epoch
// buffer, to the confirmation delay line or nowhere. An irrevocable AW waits in its slot until it is
// confirmed and released, and a window or irrevocable write holds later AWs until its B has
// been handed over.
module pdl_rb_front_write
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES,
    parameter int unsigned INDEX_W        = $clog2(RB_BQUEUE_DEPTH)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Input registers
    input  logic                        aw_valid_i,
    input  axi_ax_t                     aw_i,
    output logic                        aw_pop_o,
    input  logic                        w_valid_i,
    input  axi_w_t                      w_i,
    input  rb_byte_par_t                w_parity_i,
    output logic                        w_pop_o,
    // Controls
    input  logic                        sink_i,
    input  logic                        discard_i,
    input  logic                        release_i,
    input  logic                        aw_window_i,
    input  logic                        aw_commit_i,
    input  logic                        aw_buffer_i,
    input  rb_beat_step_t               aw_step_i,
    input  logic                        drain_active_i,
    // Store queue of the epoch buffer
    output rb_store_req_t               store_push_o,
    input  logic                        store_room_i,
    // B queue
    output logic                        answer_push_o,
    output axi_id_t                     answer_id_o,
    output rb_sort_e                    answer_kind_o,
    output logic                        answer_commit_o,
    output logic          [        1:0] answer_resp_o,
    output logic                        answer_blocking_o,
    input  logic          [INDEX_W-1:0] answer_tail_i,
    output logic                        beats_done_o,
    output logic          [INDEX_W-1:0] beats_index_o,
    output logic                        store_last_o,
    output logic          [INDEX_W-1:0] store_index_o,
    output logic                        resp_valid_o,
    output logic          [INDEX_W-1:0] resp_index_o,
    output logic          [        1:0] resp_o,
    input  logic                        answer_clear_i,
    // Confirmation delay line of W beats
    output logic                        hold_push_o,
    output logic                        hold_zero_beat_o,
    input  logic                        hold_ready_i,
    input  logic                        hold_empty_i,
    output logic                        hold_flush_o,
    output logic                        hold_zero_o,
    output logic                        hold_open_o,
    // Manager port AW and B
    output logic                        port_aw_valid_o,
    output axi_ax_t                     port_aw_o,
    input  logic                        port_aw_ready_i,
    input  logic                        port_b_valid_i,
    input  logic          [        1:0] port_b_resp_i,
    output logic                        port_b_ready_o,
    // State
    output logic                        commit_o,
    output logic                        head_holds_o,
    output logic                        block_o,
    output logic                        pending_o,
    output logic                        irrevocable_o,
    output logic                        passed_o,
    output logic                        older_owed_o,
    output logic                        beats_owed_o,
    output logic                        route_empty_o,
    output logic                        copy_error_o
);

  localparam int unsigned ROUTE_IDX_W = $clog2(RB_ROUTE_DEPTH);
  localparam int unsigned AGE_W = $clog2(CONFIRM_CYCLES + 2);
  localparam logic [AGE_W-1:0] AGE_START = AGE_W'(2);
  localparam logic [AGE_W-1:0] AGE_DONE = AGE_W'(CONFIRM_CYCLES + 1);

  typedef logic [INDEX_W-1:0] answer_index_t;
  typedef logic [ROUTE_IDX_W-1:0] route_index_t;

  // Destination of one AW; a discard marks the queued ones dropped
  typedef struct packed {
    rb_sort_e dest;
    logic commit;
    logic dropped;
  } route_kind_t;

  typedef struct packed {
    answer_index_t answer;
    rb_line_addr_t line;
    rb_beat_step_t step;
    logic [11:0]   second;
  } route_t;

  typedef struct packed {
    route_kind_t [RB_ROUTE_DEPTH-1:0] kind;
    route_index_t head;
    route_index_t tail;
    logic [ROUTE_IDX_W:0] count;
    logic started;
    logic pending;
    logic slot_valid;
    logic slot_presented;
    logic slot_accepted;
    logic slot_zero;
    logic slot_last_in;
    logic [AGE_W-1:0] slot_age;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  route_t route_q[RB_ROUTE_DEPTH];
  axi_addr_t beat_addr_q;
  rb_beat_step_t beat_step_q;
  route_t sorted;
  axi_ax_t slot_aw_q;
  answer_index_t slot_answer_q;

  logic sinking;

  assign sinking = sink_i || discard_i;

  // Sort of the input head
  route_kind_t sort_kind;
  logic [1:0] sort_resp;
  logic sort_blocking;
  logic sort_fire;

  always_comb begin
    sort_kind = '{dest: RB_SORT_LOCAL, commit: 1'b0, dropped: 1'b0};
    sort_resp = AXI_RESP_OKAY;
    sort_blocking = 1'b0;
    if (sinking) begin
      sort_kind.dest = RB_SORT_LOCAL;
    end else if (aw_window_i) begin
      sort_kind.commit = aw_commit_i;
      sort_resp = aw_commit_i ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      sort_blocking = 1'b1;
    end else if (aw_buffer_i) begin
      sort_kind.dest = RB_SORT_BUFFER;
    end else begin
      sort_kind.dest = RB_SORT_IRREVOCABLE;
      sort_blocking  = 1'b1;
    end
  end

  assign sort_fire = aw_valid_i && !control_q.pending;
  assign aw_pop_o = sort_fire;

  assign answer_push_o = sort_fire;
  assign answer_id_o = aw_i.id;
  assign answer_kind_o = sort_kind.dest;
  assign answer_commit_o = sort_kind.commit;
  assign answer_resp_o = sort_resp;
  assign answer_blocking_o = sort_blocking;

  // The second beat's address is formed at the sort, so the running address adds from flops
  // verilator lint_off UNUSEDSIGNAL
  // Bits 39:12 of the second beat are the first beat's
  axi_addr_t sorted_second;
  // verilator lint_on UNUSEDSIGNAL

  assign sorted_second = rb_next_beat(aw_i.addr, aw_step_i);
  assign sorted = '{
          answer: answer_tail_i,
          line: aw_i.addr[AXI_ADDR_W-1:RB_OFFSET_W],
          step: aw_step_i,
          second: sorted_second[11:0]
      };

  // Route source: the queue head, or the AW sorted in this cycle when the queue is empty.
  // An irrevocable AW is not bypassed, its slot is loaded only at the end of the cycle.
  logic bypass;
  logic source_valid;
  route_kind_t source_kind;
  route_t source;
  rb_line_addr_t beat_line;

  assign bypass = control_q.count == '0 && sort_fire && sort_kind.dest != RB_SORT_IRREVOCABLE;
  assign source_valid = control_q.count != '0 || bypass;

  always_comb begin
    if (control_q.count != '0) begin
      source_kind = control_q.kind[control_q.head];
      source = route_q[control_q.head];
    end else begin
      source_kind = sort_kind;
      source = sorted;
    end
  end

  assign beat_line = control_q.started ? beat_addr_q[AXI_ADDR_W-1:RB_OFFSET_W] : source.line;

  // W routing
  logic beat;
  logic last;
  logic buffer_drop;
  logic slot_void;
  logic slot_open;
  logic store_valid;
  logic advance;

  assign beat = w_valid_i && source_valid;
  assign last = w_i.last;
  assign buffer_drop = source_kind.dropped || sinking;
  assign slot_void = discard_i && control_q.slot_valid && !control_q.slot_accepted &&
      !control_q.slot_presented;
  assign slot_open = control_q.slot_valid && !slot_void;

  // A beat with no strobe goes to the store queue as well. The buffer takes it without storing
  // or allocating, so it never passes a store that waits, and a last beat completes its
  // write in store order.
  always_comb begin
    store_valid = 1'b0;
    hold_push_o = 1'b0;
    advance = beat;
    unique case (source_kind.dest)
      RB_SORT_BUFFER: begin
        if (!buffer_drop) begin
          store_valid = beat;
          advance = beat && store_room_i;
        end
      end
      RB_SORT_IRREVOCABLE: begin
        hold_push_o = beat && slot_open && hold_ready_i;
        advance = beat && (!slot_open || hold_ready_i);
      end
      default: ;
    endcase
  end

  assign store_push_o = '{
          valid: store_valid,
          last: last,
          line: beat_line,
          data: w_i.data,
          strb: w_i.strb,
          parity: w_parity_i
      };

  assign w_pop_o = advance;
  assign hold_zero_beat_o = control_q.slot_zero || hold_zero_o;

  assign commit_o = advance && last && source_kind.dest == RB_SORT_LOCAL && source_kind.commit &&
      !buffer_drop;
  assign beats_done_o = advance && last && !store_valid;
  assign beats_index_o = source.answer;
  assign store_last_o = store_valid && store_room_i && last;
  assign store_index_o = source.answer;

  // Irrevocable AW slot
  logic slot_load;
  logic confirmed;
  logic aw_take;
  logic b_take;

  assign slot_load = sort_fire && sort_kind.dest == RB_SORT_IRREVOCABLE;
  assign confirmed = control_q.slot_age == AGE_DONE && release_i && !sinking && !drain_active_i;

  assign port_aw_valid_o = control_q.slot_valid && !control_q.slot_accepted &&
      (control_q.slot_presented || confirmed);
  assign port_aw_o = slot_aw_q;
  assign aw_take = port_aw_valid_o && port_aw_ready_i;

  assign port_b_ready_o = control_q.slot_valid && control_q.slot_accepted;
  assign b_take = port_b_valid_i && port_b_ready_o;

  assign resp_valid_o = b_take || slot_void;
  assign resp_index_o = slot_answer_q;
  assign resp_o = slot_void ? AXI_RESP_SLVERR : port_b_resp_i;

  // An AW already shown completes: its later beats leave with no strobes
  assign hold_flush_o = slot_void;
  assign hold_zero_o = discard_i && control_q.slot_valid &&
      (control_q.slot_accepted || control_q.slot_presented);
  // A subordinate may wait for WVALID before it takes the AW, so the beats follow the AW as
  // soon as it is shown
  assign hold_open_o = control_q.slot_valid && (control_q.slot_accepted || port_aw_valid_o);

  // Route queue, slot and holds
  logic route_pop;

  assign route_pop = advance && last;

  always_comb begin
    control_d = control_q;

    if (sort_fire) begin
      control_d.kind[control_q.tail] = sort_kind;
      control_d.tail = control_q.tail + 1'b1;
    end
    if (route_pop) control_d.head = control_q.head + 1'b1;
    control_d.count = control_q.count + (ROUTE_IDX_W + 1)'(sort_fire) -
        (ROUTE_IDX_W + 1)'(route_pop);
    if (discard_i) begin
      for (int unsigned i = 0; i < RB_ROUTE_DEPTH; i++) control_d.kind[i].dropped = 1'b1;
    end
    if (advance) control_d.started = !last;

    if (sort_fire && sort_blocking) control_d.pending = 1'b1;
    if (answer_clear_i) control_d.pending = 1'b0;

    if (control_q.slot_valid && control_q.slot_age != AGE_DONE) begin
      control_d.slot_age = control_q.slot_age + 1'b1;
    end
    control_d.slot_presented = port_aw_valid_o && !port_aw_ready_i;
    if (aw_take) control_d.slot_accepted = 1'b1;
    if (hold_push_o && last) control_d.slot_last_in = 1'b1;
    if (hold_zero_o) control_d.slot_zero = 1'b1;
    if (b_take || slot_void) control_d.slot_valid = 1'b0;
    if (slot_load) begin
      control_d.slot_valid = 1'b1;
      control_d.slot_accepted = 1'b0;
      control_d.slot_zero = 1'b0;
      control_d.slot_last_in = 1'b0;
      control_d.slot_age = AGE_START;
    end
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

  // Queued AWs, running beat address and slot payload
  always_ff @(posedge clk_i) begin
    if (sort_fire) begin
      route_q[control_q.tail] <= sorted;
    end
    if (advance && !last) begin
      beat_addr_q <= control_q.started ? rb_next_beat(
          beat_addr_q, beat_step_q
      ) : {source.line[RB_LINE_ADDR_W-1:12-RB_OFFSET_W], source.second};
      if (!control_q.started) beat_step_q <= source.step;
    end
    if (slot_load) begin
      slot_aw_q <= aw_i;
      slot_answer_q <= answer_tail_i;
    end
  end

  // A head that holds later AWs does so from the cycle after its handshake
  assign head_holds_o = aw_valid_i && sort_blocking;
  assign block_o = control_d.pending;
  assign pending_o = control_q.pending;
  // Raised in the cycle of the sort, so the epoch controller acts on it in the next one
  assign irrevocable_o = slot_load || (control_q.slot_valid &&
      !(control_q.slot_accepted && control_q.slot_last_in && hold_empty_i));
  assign passed_o = control_q.slot_valid && (control_q.slot_accepted || control_q.slot_presented);
  assign beats_owed_o = passed_o && !control_q.slot_last_in;
  // Every queued AW ahead of the slot's own is older, because later AWs wait for its B
  assign older_owed_o = (slot_load || control_q.slot_valid) && control_q.count != '0 &&
      control_q.kind[control_q.head].dest != RB_SORT_IRREVOCABLE;
  assign route_empty_o = control_q.count == '0;
  assign copy_error_o = control_q != ~control_c_q;

endmodule
