// Confirmation delay line of the W beats of an irrevocable write. Each beat carries its age
// from its handshake, which we follow through the W input register, and the head is
// presented at the manager port once its AW has been shown there, its age is reached and the
// epoch controller releases writes. After a discard the beats of an AW already shown whose
// confirmation the event revokes leave with no strobes and no data.
module pdl_rb_front_hold
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // W input register handshakes
    input  logic         input_push_i,
    input  logic         input_pop_i,
    // Beats from the W routing
    input  logic         push_i,
    input  axi_w_t       push_w_i,
    input  rb_byte_par_t push_parity_i,
    input  logic         push_zero_i,
    output logic         ready_o,
    output logic         empty_o,
    // Irrevocable AW slot
    input  logic         open_i,
    input  logic         flush_i,
    input  logic         zero_i,
    // Controls
    input  logic         release_i,
    input  logic         sink_i,
    input  logic         discard_i,
    input  logic         drain_active_i,
    // Manager port W
    output logic         port_w_valid_o,
    output axi_w_t       port_w_o,
    input  logic         port_w_ready_i,
    output logic         parity_error_o,
    output logic         copy_error_o
);

  localparam int unsigned DEPTH = RB_HOLD_W_DEPTH;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned AGE_W = $clog2(CONFIRM_CYCLES + 3);
  localparam logic [AGE_W-1:0] AGE_TAKEN = AGE_W'(1);
  localparam logic [AGE_W-1:0] AGE_READY = AGE_W'(CONFIRM_CYCLES + 1);
  localparam logic [AGE_W-1:0] AGE_CONFIRMED = AGE_W'(CONFIRM_CYCLES + 2);

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    axi_w_t w;
    rb_byte_par_t parity;
  } beat_t;

  // The ages of the W input register's two entries, head first, follow its fill level. A
  // keep mark saves a beat that was confirmed at a discard from the zeroing of the beats
  // routed after it, and lets it leave once the epoch no longer releases writes.
  typedef struct packed {
    logic [DEPTH-1:0][AGE_W-1:0] age;
    logic [DEPTH-1:0] zero;
    logic [DEPTH-1:0] keep;
    index_t head;
    index_t tail;
    logic [INDEX_W:0] count;
    logic presented;
    logic [INPUT_DEPTH-1:0][AGE_W-1:0] input_age;
    logic [INPUT_DEPTH-1:0] input_keep;
    logic [1:0] input_count;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  beat_t beat_q[DEPTH];

  logic head_valid;
  logic head_zero;
  logic confirmed;
  logic pop;

  assign head_valid = control_q.count != '0;
  assign head_zero = control_q.zero[control_q.head];
  assign confirmed = control_q.age[control_q.head] >= AGE_READY && !discard_i &&
      ((release_i && !sink_i) || control_q.keep[control_q.head]);

  // Head at the manager port
  beat_t head;
  rb_byte_par_t head_parity;

  assign head = beat_q[control_q.head];
  assign port_w_valid_o = head_valid && open_i &&
      (control_q.presented || (!drain_active_i && (head_zero || confirmed)));

  always_comb begin
    port_w_o = head.w;
    head_parity = head.parity;
    if (head_zero) begin
      port_w_o.data = '0;
      port_w_o.strb = '0;
      head_parity   = '0;
    end
  end

  assign pop = port_w_valid_o && port_w_ready_i;
  assign parity_error_o = port_w_valid_o && rb_data_parity(port_w_o.data) != head_parity;

  // Ages saturate once the beat is confirmed
  function automatic logic [AGE_W-1:0] age_next(logic [AGE_W-1:0] age);
    return (age == AGE_CONFIRMED) ? age : age + 1'b1;
  endfunction

  // A routed beat leaves the W input register's head
  logic [AGE_W-1:0] push_age;
  logic push_keep;
  logic [1:0] input_slot;

  assign push_age = age_next(control_q.input_age[0]);
  assign push_keep = control_q.input_keep[0] || (zero_i && control_q.input_age[0] == AGE_CONFIRMED);
  assign input_slot = control_q.input_count - 2'(input_pop_i);

  // Ages, pointers and the marks of a discard
  always_comb begin
    control_d = control_q;
    for (int unsigned i = 0; i < DEPTH; i++) control_d.age[i] = age_next(control_q.age[i]);
    control_d.presented = port_w_valid_o && !port_w_ready_i;

    // The discard comes two cycles after the event, so the event falls in the confirmation
    // window of every beat not yet CONFIRM_CYCLES + 2 old. A beat already shown is older.
    if (zero_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (control_q.age[i] == AGE_CONFIRMED) control_d.keep[i] = 1'b1;
        else control_d.zero[i] = 1'b1;
      end
    end

    if (push_i) begin
      control_d.age[control_q.tail] = push_age;
      control_d.zero[control_q.tail] = push_zero_i && !push_keep;
      control_d.keep[control_q.tail] = push_keep;
      control_d.tail = control_q.tail + 1'b1;
    end
    if (pop) control_d.head = control_q.head + 1'b1;
    control_d.count = control_q.count + (INDEX_W + 1)'(push_i) - (INDEX_W + 1)'(pop);

    if (flush_i) begin
      control_d.head  = control_q.tail;
      control_d.tail  = control_q.tail;
      control_d.count = '0;
    end

    // W input register
    for (int unsigned i = 0; i < INPUT_DEPTH; i++) begin
      control_d.input_age[i] = age_next(control_q.input_age[i]);
      if (zero_i && control_q.input_age[i] == AGE_CONFIRMED) control_d.input_keep[i] = 1'b1;
    end
    if (input_pop_i) begin
      control_d.input_age[0] = age_next(control_q.input_age[1]);
      control_d.input_keep[0] = control_q.input_keep[1] ||
          (zero_i && control_q.input_age[1] == AGE_CONFIRMED);
    end
    if (input_push_i) begin
      control_d.input_age[input_slot[0]]  = AGE_TAKEN;
      control_d.input_keep[input_slot[0]] = 1'b0;
    end
    control_d.input_count = input_slot + 2'(input_push_i);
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

  always_ff @(posedge clk_i) begin
    if (push_i) beat_q[control_q.tail] <= '{w: push_w_i, parity: push_parity_i};
  end

  assign ready_o = control_q.count != (INDEX_W + 1)'(DEPTH);
  assign empty_o = control_q.count == '0;
  assign copy_error_o = control_q != ~control_c_q;

endmodule
