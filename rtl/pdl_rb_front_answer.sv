// B queue of a locked port: one entry per sorted AW in AW order, ready once its beats are
// done and its response is known. A buffered write's beats are done when the store of its
// last beat completes, which a small queue of B entry numbers maps in store order. The head
// moves to the B register in the cycle it becomes ready. The marks of the W routing and the
// manager port's B are registered first, so those paths end in flops here.
module pdl_rb_front_answer
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned INDEX_W = $clog2(RB_BQUEUE_DEPTH)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // New entry at the sort
    input  logic                         push_i,
    input  axi_id_t                      push_id_i,
    input  rb_sort_e                     push_kind_i,
    input  logic                         push_commit_i,
    input  logic           [        1:0] push_resp_i,
    input  logic                         push_blocking_i,
    output logic           [INDEX_W-1:0] tail_o,
    // Completion marks
    input  logic                         beats_done_i,
    input  logic           [INDEX_W-1:0] beats_index_i,
    input  logic                         store_issue_i,
    input  logic                         store_last_i,
    input  logic           [INDEX_W-1:0] store_index_i,
    input  rb_store_done_t               store_done_i,
    input  logic                         resp_valid_i,
    input  logic           [INDEX_W-1:0] resp_index_i,
    input  logic           [        1:0] resp_i,
    input  logic                         commit_answer_i,
    input  logic                         commit_error_i,
    input  logic                         discard_i,
    // B toward the group
    output logic                         b_valid_o,
    output axi_b_t                       b_o,
    input  logic                         b_ready_i,
    output logic                         clear_o,
    // State
    output logic                         empty_o,
    output logic                         stores_open_o,
    output logic                         copy_error_o
);

  localparam int unsigned DEPTH = RB_BQUEUE_DEPTH;
  localparam int unsigned STORES_W = 3;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic beats;
    logic known;
    logic [1:0] resp;
    logic blocking;
  } entry_t;

  typedef struct packed {
    entry_t [DEPTH-1:0] entry;
    index_t head;
    index_t tail;
    logic [INDEX_W:0] count;
    logic commit_wait;
    index_t commit_index;
    index_t [DEPTH-1:0] store_entry;
    logic [DEPTH-1:0] store_valid;
    index_t store_head;
    index_t store_tail;
    logic [STORES_W-1:0] stores;
    logic b_valid;
    logic b_blocking;
    logic beats_mark;
    index_t beats_mark_index;
    logic resp_mark;
    index_t resp_mark_index;
    logic [1:0] resp_mark_value;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  axi_id_t id_q[DEPTH];
  axi_b_t b_q;

  logic store_done_last;
  logic store_done_counted;
  logic b_take;
  logic load;
  logic head_ready;

  assign store_done_last = store_done_i.valid && store_done_i.last &&
      control_q.store_valid[control_q.store_head];
  assign store_done_counted = store_done_i.valid && control_q.stores != '0;
  assign b_take = control_q.b_valid && b_ready_i;
  assign head_ready = control_q.entry[control_q.head].known &&
      (control_q.entry[control_q.head].beats ||
       (store_done_last && control_q.store_entry[control_q.store_head] == control_q.head));

  always_comb begin
    control_d = control_q;
    load = 1'b0;

    // New entry
    if (push_i) begin
      control_d.entry[control_q.tail] = '{
          beats: 1'b0,
          known: push_kind_i == RB_SORT_BUFFER || (push_kind_i == RB_SORT_LOCAL && !push_commit_i),
          resp: push_resp_i,
          blocking: push_blocking_i
      };
      control_d.tail = control_q.tail + 1'b1;
      if (push_commit_i) begin
        control_d.commit_wait  = 1'b1;
        control_d.commit_index = control_q.tail;
      end
    end

    // Completion marks, from the last cycle
    control_d.beats_mark = beats_done_i;
    control_d.resp_mark  = resp_valid_i;
    if (beats_done_i) control_d.beats_mark_index = beats_index_i;
    if (resp_valid_i) begin
      control_d.resp_mark_index = resp_index_i;
      control_d.resp_mark_value = resp_i;
    end
    if (control_q.beats_mark) control_d.entry[control_q.beats_mark_index].beats = 1'b1;
    if (control_q.resp_mark) begin
      control_d.entry[control_q.resp_mark_index].known = 1'b1;
      control_d.entry[control_q.resp_mark_index].resp  = control_q.resp_mark_value;
    end
    if (commit_answer_i && control_q.commit_wait) begin
      control_d.entry[control_q.commit_index].known = 1'b1;
      control_d.entry[control_q.commit_index].resp =
          commit_error_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      control_d.commit_wait = 1'b0;
    end

    // Stores of last beats, in store order
    if (store_last_i) begin
      control_d.store_entry[control_q.store_tail] = store_index_i;
      control_d.store_valid[control_q.store_tail] = 1'b1;
      control_d.store_tail = control_q.store_tail + 1'b1;
    end
    if (store_done_last) begin
      control_d.entry[control_q.store_entry[control_q.store_head]].beats = 1'b1;
      control_d.store_valid[control_q.store_head] = 1'b0;
      control_d.store_head = control_q.store_head + 1'b1;
    end
    control_d.stores = control_q.stores + STORES_W'(store_issue_i) - STORES_W'(store_done_counted);

    // A discard drops the stores in flight, and their writes are answered as if stored. A
    // COMMIT not yet answered gets SLVERR.
    if (discard_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (control_q.store_valid[i]) control_d.entry[control_q.store_entry[i]].beats = 1'b1;
      end
      control_d.store_valid = '0;
      control_d.store_head = control_q.store_tail;
      control_d.store_tail = control_q.store_tail;
      control_d.stores = '0;
      if (control_d.commit_wait) begin
        control_d.entry[control_d.commit_index].known = 1'b1;
        control_d.entry[control_d.commit_index].resp = AXI_RESP_SLVERR;
        control_d.commit_wait = 1'b0;
      end
    end

    // Head into the B register. Only a store completion counts in its own cycle, so a
    // buffered write's B follows its last store at once and the other marks stay off the path.
    if (control_q.count != '0 && head_ready && (!control_q.b_valid || b_ready_i)) begin
      load = 1'b1;
      control_d.head = control_q.head + 1'b1;
      control_d.b_blocking = control_q.entry[control_q.head].blocking;
    end
    control_d.count   = control_q.count + (INDEX_W + 1)'(push_i) - (INDEX_W + 1)'(load);
    control_d.b_valid = load || (control_q.b_valid && !b_ready_i);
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
    if (push_i) id_q[control_q.tail] <= push_id_i;
    if (load) b_q <= '{id: id_q[control_q.head], resp: control_q.entry[control_q.head].resp};
  end

  assign tail_o = control_q.tail;
  assign b_valid_o = control_q.b_valid;
  assign b_o = b_q;
  assign clear_o = b_take && control_q.b_blocking;
  assign empty_o = control_q.count == '0 && !control_q.b_valid;
  assign stores_open_o = control_q.stores != '0;
  assign copy_error_o = control_q != ~control_c_q;

endmodule
