// Proof properties of one voted request buffer: the port sees the pushed beats in order
module pdl_vote_buffer_props
  import pdl_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = AX_BITS,
    parameter int unsigned PARITY_W  = AX_PAR_W,
    parameter bit          WINDOW_EN = 1'b0,
    parameter int unsigned ENTRY_W   = PAYLOAD_W + 1 + PARITY_W + VOTE_PTR_W + 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          clear_i,
    input logic                          push_i,
    input logic [         PAYLOAD_W-1:0] push_payload_i,
    input logic [          PARITY_W-1:0] push_parity_i,
    input logic                          push_window_i,
    input logic                          head_valid_i,
    input logic [         PAYLOAD_W-1:0] head_payload_i,
    input logic [          PARITY_W-1:0] head_parity_i,
    input logic                          head_window_i,
    input logic                          port_ready_i,
    // Buffer state, for the inductive step only
    input logic [          VOTE_PTR_W:0] write_i,
    input logic [          VOTE_PTR_W:0] read_i,
    input logic [          VOTE_PTR_W:0] occupancy_i,
    input logic [VOTE_DEPTH*ENTRY_W-1:0] entries_i,
    input logic [           ENTRY_W-1:0] head_entry_i,
    input logic [                   4:1] credit_stage_i,
    input logic [                   2:0] credit_inflight_i
);

  typedef logic [VOTE_PTR_W:0] pointer_t;

  // An entry stores the window bit folded into the parity of the payload's top byte
  function automatic logic [PARITY_W-1:0] window_parity(logic window);
    return WINDOW_EN ? PARITY_W'(window) << (PAYLOAD_W / 8) : '0;
  endfunction

  // Reference queue
  logic [VOTE_DEPTH-1:0][PAYLOAD_W-1:0] payload_q;
  logic [VOTE_DEPTH-1:0][PARITY_W-1:0] parity_q;
  logic [VOTE_DEPTH-1:0] window_q;
  pointer_t write_q;
  pointer_t read_q;
  pointer_t count;
  logic write;
  logic pop;

  assign write = push_i && !clear_i;
  assign pop   = head_valid_i && port_ready_i;
  assign count = write_q - read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
    end else if (clear_i) begin
      write_q <= '0;
      read_q  <= '0;
    end else begin
      write_q <= write_q + pointer_t'(write);
      read_q  <= read_q + pointer_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      payload_q[write_q[VOTE_PTR_W-1:0]] <= push_payload_i;
      parity_q[write_q[VOTE_PTR_W-1:0]]  <= push_parity_i;
      window_q[write_q[VOTE_PTR_W-1:0]]  <= WINDOW_EN && push_window_i;
    end
  end

  // The head is the oldest beat not yet taken, and nothing is pushed into a full buffer
  head_is_oldest_push :
  assert property (@(posedge clk_i) !rst_ni || !head_valid_i || (count != '0 &&
      head_payload_i == payload_q[read_q[VOTE_PTR_W-1:0]] &&
      head_parity_i == parity_q[read_q[VOTE_PTR_W-1:0]] &&
      head_window_i == window_q[read_q[VOTE_PTR_W-1:0]]));

  push_never_overflows :
  assert property (@(posedge clk_i) !rst_ni || !write || count < pointer_t'(VOTE_DEPTH));

  // Invariants tying the buffer to the reference queue
  logic [VOTE_DEPTH-1:0] entries_match;

  for (genvar i = 0; i < VOTE_DEPTH; i++) begin : g_entry
    pointer_t offset;
    logic [ENTRY_W-1:0] entry;
    logic [PARITY_W-1:0] stored_parity;

    assign offset = pointer_t'(i) - pointer_t'(read_q[VOTE_PTR_W-1:0]);
    assign entry = entries_i[i*ENTRY_W+:ENTRY_W];
    assign stored_parity = parity_q[i] ^ window_parity(window_q[i]);
    assign entries_match[i] = (offset & pointer_t'(VOTE_DEPTH - 1)) >= count ||
        entry[ENTRY_W-1-:PAYLOAD_W+1+PARITY_W] == {payload_q[i], window_q[i], stored_parity};
  end

  pointers_match :
  assert property (@(posedge clk_i) !rst_ni ||
      (write_i == write_q && read_i == read_q && occupancy_i == count &&
       count <= pointer_t'(VOTE_DEPTH) && head_valid_i == (count != '0)));

  stored_entries_match :
  assert property (@(posedge clk_i) !rst_ni || entries_match == '1);

  head_entry_matches :
  assert property (@(posedge clk_i) !rst_ni || !head_valid_i ||
      head_entry_i == entries_i[read_q[VOTE_PTR_W-1:0]*ENTRY_W+:ENTRY_W]);

  // Credits in flight cover every later push
  logic [2:0] stage_count;

  assign stage_count = 3'(credit_stage_i[1]) + 3'(credit_stage_i[2]) + 3'(credit_stage_i[3]) +
      3'(credit_stage_i[4]);

  credits_cover_pushes :
  assert property (@(posedge clk_i) !rst_ni || (credit_inflight_i == stage_count &&
      count + pointer_t'(stage_count) <= pointer_t'(VOTE_DEPTH)));

endmodule
