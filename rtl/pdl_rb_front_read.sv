// Read path of a locked port. The head of the AR input register is sorted in the cycle after
// its handshake: a read of modifiable memory is presented at the manager port straight from
// the register, while an irrevocable read, a window read or a read during a discard moves to
// the one read slot. The slot holds later reads until its answer has been handed over, so a
// local answer never overtakes an older read of the same ID.
module pdl_rb_front_read
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // AR input register
    input  logic           ar_valid_i,
    input  axi_ax_t        ar_i,
    output logic           ar_pop_o,
    // Controls
    input  logic           sink_i,
    input  logic           discard_i,
    input  logic           release_i,
    input  logic           stable_i,
    input  logic           ar_window_i,
    input  logic           ar_status_i,
    input  logic           ar_pass_i,
    input  rb_status_t     status_i,
    // Manager port AR
    output logic           port_ar_valid_o,
    output axi_ax_t        port_ar_o,
    input  logic           port_ar_ready_i,
    // Read tracker
    output rb_read_issue_t issue_o,
    input  logic           tracker_full_i,
    input  logic           outstanding_i,
    input  logic           answer_done_i,
    // Local answer
    output logic           local_r_valid_o,
    output axi_r_t         local_r_o,
    input  logic           local_r_ready_i,
    // State
    output logic           head_holds_o,
    output logic           block_o,
    output logic           pending_o,
    output logic           irrevocable_o,
    output logic           passed_o,
    output logic           presented_o,
    output logic           copy_error_o
);

  localparam int unsigned AGE_W = $clog2(CONFIRM_CYCLES + 2);
  localparam logic [AGE_W-1:0] AGE_START = AGE_W'(2);
  localparam logic [AGE_W-1:0] AGE_DONE = AGE_W'(CONFIRM_CYCLES + 1);

  typedef struct packed {
    logic valid;
    rb_sort_e kind;
    logic status;
    logic accepted;
    logic launched;
    logic [AGE_W-1:0] age;
    logic [7:0] beats_left;
    logic presented;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  axi_ax_t slot_ar_q;
  rb_status_t status_q;

  logic sinking;
  logic confirmed;

  assign sinking   = sink_i || discard_i;
  assign confirmed = control_q.age == AGE_DONE && release_i && !sinking;

  // Sort of the input head
  rb_sort_e head_kind;
  logic head_status;

  always_comb begin
    head_status = 1'b0;
    if (control_q.presented) begin
      head_kind = RB_SORT_PASS;
    end else if (sinking) begin
      head_kind = RB_SORT_LOCAL;
    end else if (ar_window_i) begin
      head_kind   = RB_SORT_LOCAL;
      head_status = ar_status_i;
    end else if (ar_pass_i) begin
      head_kind = RB_SORT_PASS;
    end else begin
      head_kind = RB_SORT_IRREVOCABLE;
    end
  end

  // Manager port AR, a passed head or the released slot. A read shown to the port stays
  // shown until it is taken, whatever the controls do meanwhile.
  logic pass_show;
  logic slot_show;
  logic slot_load;
  logic port_take;

  assign pass_show = ar_valid_i && !control_q.valid && head_kind == RB_SORT_PASS &&
      (control_q.presented || !tracker_full_i);
  assign slot_show = control_q.valid && control_q.kind == RB_SORT_IRREVOCABLE &&
      !control_q.accepted && (control_q.presented || (confirmed && !tracker_full_i));
  assign slot_load = ar_valid_i && !control_q.valid && head_kind != RB_SORT_PASS;

  assign port_ar_valid_o = pass_show || slot_show;
  assign port_ar_o = control_q.valid ? slot_ar_q : ar_i;
  assign port_take = port_ar_valid_o && port_ar_ready_i;
  assign ar_pop_o = slot_load || (pass_show && port_ar_ready_i);

  assign issue_o = '{valid: port_take, merge: !control_q.valid, ar: port_ar_o};

  // Local answer: STATUS or SLVERR beats, only with no read outstanding at the manager port
  logic launch;
  logic local_take;
  logic local_last;

  assign launch = control_q.valid && control_q.kind == RB_SORT_LOCAL && !control_q.launched &&
      !outstanding_i && (!control_q.status || stable_i);
  assign local_last = control_q.beats_left == '0;
  assign local_take = control_q.launched && local_r_ready_i;

  assign local_r_valid_o = control_q.launched;
  always_comb begin
    local_r_o = '0;
    local_r_o.id = slot_ar_q.id;
    local_r_o.last = local_last;
    if (control_q.status) local_r_o.data = {status_q, status_q};
    else local_r_o.resp = AXI_RESP_SLVERR;
  end

  // Slot
  always_comb begin
    control_d = control_q;
    control_d.presented = port_ar_valid_o && !port_ar_ready_i;
    if (control_q.valid && control_q.age != AGE_DONE) control_d.age = control_q.age + 1'b1;

    if (slot_load) begin
      control_d.valid = 1'b1;
      control_d.kind = head_kind;
      control_d.status = head_status;
      control_d.accepted = 1'b0;
      control_d.launched = 1'b0;
      control_d.age = AGE_START;
    end

    // An irrevocable read completes when its last beat is handed over to the group
    if (slot_show && port_ar_ready_i) control_d.accepted = 1'b1;
    if (control_q.valid && control_q.kind == RB_SORT_IRREVOCABLE && control_q.accepted &&
        answer_done_i) begin
      control_d.valid = 1'b0;
    end

    // A discard, and the sink of an unlock after an error event, answer a read that never
    // reached the port with SLVERR, and so a waiting STATUS read, which would otherwise wait
    // through the discard
    if (sinking && control_q.valid && !control_q.launched &&
        !control_q.accepted && !control_q.presented) begin
      control_d.kind   = RB_SORT_LOCAL;
      control_d.status = 1'b0;
    end

    if (launch) begin
      control_d.launched   = 1'b1;
      control_d.beats_left = control_q.status ? 8'd0 : slot_ar_q.len;
    end
    if (local_take) begin
      control_d.beats_left = control_q.beats_left - 1'b1;
      if (local_last) begin
        control_d.valid = 1'b0;
        control_d.launched = 1'b0;
      end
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

  always_ff @(posedge clk_i) begin
    if (slot_load) slot_ar_q <= ar_i;
    if (launch) status_q <= status_i;
  end

  // A head that goes to the slot holds the next read from the cycle after its handshake
  assign head_holds_o = ar_valid_i && head_kind != RB_SORT_PASS;
  assign block_o = control_d.valid;
  assign pending_o = control_q.valid;
  // Raised in the cycle of the sort, so the epoch controller acts on it in the next one
  assign irrevocable_o = (slot_load && head_kind == RB_SORT_IRREVOCABLE) ||
      (control_q.valid && control_q.kind == RB_SORT_IRREVOCABLE && !control_q.accepted &&
       !control_q.presented);
  assign passed_o = control_q.valid && control_q.kind == RB_SORT_IRREVOCABLE &&
      (control_q.accepted || control_q.presented);
  assign presented_o = control_q.presented;
  assign copy_error_o = control_q != ~control_c_q;

endmodule
