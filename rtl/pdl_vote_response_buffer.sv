// Voted response buffer of one channel. Beats from the port are written in arrival order and
// every member reads them through its own read pointer: slot 0 sees a beat in its arrival
// cycle through a bypass, slots 1 and 2 see the write pointer one and two cycles later. An
// entry is freed once every live member has read past it.
module pdl_vote_response_buffer
  import pdl_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = R_BITS,
    parameter int unsigned PARITY_W  = R_PAR_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic                                sink_i,
    input  logic [MAX_SLOTS-1:0]                live_i,
    input  logic                                port_valid_i,
    input  logic [PAYLOAD_W-1:0]                port_payload_i,
    output logic                                port_ready_o,
    input  logic [MAX_SLOTS-1:0]                member_ready_i,
    output logic [MAX_SLOTS-1:0]                view_valid_o,
    output logic [MAX_SLOTS-1:0][PAYLOAD_W-1:0] view_payload_o,
    output logic [ VOTE_PTR_W:0]                occupancy_o,
    output logic                                parity_error_o,
    output logic                                index_error_o,
    output logic                                copy_error_o
);

  typedef logic [VOTE_PTR_W:0] pointer_t;

  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic [PARITY_W-1:0]  parity;
    pointer_t             index;
  } entry_t;

  function automatic logic [PARITY_W-1:0] byte_parity(logic [PAYLOAD_W-1:0] value);
    logic [PARITY_W*8-1:0] padded;
    logic [  PARITY_W-1:0] parity;
    padded = (PARITY_W * 8)'(value);
    for (int unsigned i = 0; i < PARITY_W; i++) parity[i] = ^padded[i*8+:8];
    return parity;
  endfunction

  function automatic pointer_t smallest(pointer_t a, pointer_t b, pointer_t c);
    pointer_t low;
    low = (a < b) ? a : b;
    return (low < c) ? low : c;
  endfunction

  entry_t [VOTE_DEPTH-1:0] entry_q;
  entry_t write_entry;
  entry_t [MAX_SLOTS-1:0] stored;
  logic write;
  logic [MAX_SLOTS-1:0] waiting;
  logic [MAX_SLOTS-1:0] take;
  logic [MAX_SLOTS-1:0] from_buffer;
  pointer_t [MAX_SLOTS-1:0] distance;
  pointer_t [MAX_SLOTS-1:0] distance_n;
  pointer_t advance;
  pointer_t advance_n;
  pointer_t write_q;
  pointer_t write_n_q;
  pointer_t write_late_q;
  pointer_t write_late_n_q;
  pointer_t free_q;
  pointer_t free_d;
  pointer_t free_n_q;
  pointer_t free_n_d;
  pointer_t occupancy_q;
  pointer_t occupancy_n_q;
  pointer_t [MAX_SLOTS-1:0] read_q;
  pointer_t [MAX_SLOTS-1:0] read_d;
  pointer_t [MAX_SLOTS-1:0] read_n_q;
  pointer_t [MAX_SLOTS-1:0] read_n_d;

  // Port side. While flushing, beats are accepted and dropped.
  assign port_ready_o = sink_i || (!clear_i && (occupancy_q < pointer_t'(VOTE_DEPTH)));
  assign write = port_valid_i && port_ready_o && !clear_i;
  assign write_entry = '{
          payload: port_payload_i,
          parity: byte_parity(port_payload_i),
          index: write_q
      };

  always_ff @(posedge clk_i) begin
    if (write) entry_q[write_q[VOTE_PTR_W-1:0]] <= write_entry;
  end

  // Member views
  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      stored[k] = entry_q[read_q[k][VOTE_PTR_W-1:0]];
    end
  end

  assign from_buffer[0] = read_q[0] != write_q;
  assign from_buffer[1] = 1'b1;
  assign from_buffer[2] = 1'b1;

  assign waiting[0] = from_buffer[0] || write;
  assign waiting[1] = read_q[1] != write_q;
  assign waiting[2] = read_q[2] != write_late_q;

  assign view_valid_o = clear_i ? '0 : (live_i & waiting);
  assign view_payload_o[0] = from_buffer[0] ? stored[0].payload : port_payload_i;
  assign view_payload_o[1] = stored[1].payload;
  assign view_payload_o[2] = stored[2].payload;

  assign take = view_valid_o & member_ready_i;

  // Free pointer, true copy. A member that is not live counts as having read everything.
  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      distance[k] = live_i[k] ? read_q[k] - free_q : write_q - free_q;
    end
    advance = smallest(distance[0], distance[1], distance[2]);
    free_d  = free_q + advance;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      read_d[k] = live_i[k] ? read_q[k] + pointer_t'(take[k]) : free_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= '0;
      write_late_q <= '0;
      free_q       <= '0;
      occupancy_q  <= '0;
      read_q       <= '0;
    end else if (clear_i) begin
      write_q      <= '0;
      write_late_q <= '0;
      free_q       <= '0;
      occupancy_q  <= '0;
      read_q       <= '0;
    end else begin
      write_q      <= write_q + pointer_t'(write);
      write_late_q <= write_q;
      free_q       <= free_d;
      occupancy_q  <= occupancy_q + pointer_t'(write) - advance;
      read_q       <= read_d;
    end
  end

  // Complement copy, with its own distances
  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      distance_n[k] = live_i[k] ? free_n_q - read_n_q[k] : free_n_q - write_n_q;
    end
    advance_n = smallest(distance_n[0], distance_n[1], distance_n[2]);
    free_n_d  = free_n_q - advance_n;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      read_n_d[k] = live_i[k] ? read_n_q[k] - pointer_t'(take[k]) : free_n_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_n_q      <= '1;
      write_late_n_q <= '1;
      free_n_q       <= '1;
      occupancy_n_q  <= '1;
      read_n_q       <= '1;
    end else if (clear_i) begin
      write_n_q      <= '1;
      write_late_n_q <= '1;
      free_n_q       <= '1;
      occupancy_n_q  <= '1;
      read_n_q       <= '1;
    end else begin
      write_n_q      <= write_n_q - pointer_t'(write);
      write_late_n_q <= write_n_q;
      free_n_q       <= free_n_d;
      occupancy_n_q  <= occupancy_n_q - pointer_t'(write) + advance_n;
      read_n_q       <= read_n_d;
    end
  end

  pdl_vote_rail #(
      .WIDTH((MAX_SLOTS + 4) * (VOTE_PTR_W + 1))
  ) u_rail (
      .true_i      ({write_q, write_late_q, free_q, occupancy_q, read_q}),
      .complement_i({write_n_q, write_late_n_q, free_n_q, occupancy_n_q, read_n_q}),
      .error_o     (copy_error_o)
  );

  // Checks where a member reads a stored entry
  always_comb begin
    parity_error_o = 1'b0;
    index_error_o  = 1'b0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (view_valid_o[k] && from_buffer[k]) begin
        if (byte_parity(stored[k].payload) != stored[k].parity) parity_error_o = 1'b1;
        if (stored[k].index != read_q[k]) index_error_o = 1'b1;
      end
    end
  end

  assign occupancy_o = occupancy_q;

endmodule
