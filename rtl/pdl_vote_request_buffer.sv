// Voted request buffer of one channel with a registered head
module pdl_vote_request_buffer
  import pdl_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = AX_BITS,
    parameter int unsigned PARITY_W  = AX_PAR_W,
    parameter bit          WINDOW_EN = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 push_i,
    input  logic [PAYLOAD_W-1:0] push_payload_i,
    input  logic [ PARITY_W-1:0] push_parity_i,
    input  logic                 push_window_i,
    input  logic                 port_ready_i,
    output logic                 head_valid_o,
    output logic [PAYLOAD_W-1:0] head_payload_o,
    output logic [ PARITY_W-1:0] head_parity_o,
    output logic                 head_window_o,
    output logic [ VOTE_PTR_W:0] occupancy_o,
    output logic                 parity_error_o,
    output logic                 index_error_o,
    output logic                 copy_error_o
);

  // The window bit of an address channel joins the parity of the payload's top byte, which
  // must therefore be a partial byte
  localparam int unsigned WINDOW_BYTE = PAYLOAD_W / 8;

  if (WINDOW_EN && WINDOW_BYTE >= PARITY_W) begin : gen_bad_window
    $error("pdl_vote_request_buffer: the window bit needs a partial top byte");
  end

  // Pointers carry a lap bit above the address, so a stale entry shows a wrong index.
  typedef logic [VOTE_PTR_W:0] pointer_t;
  typedef logic [VOTE_PTR_W-1:0] address_t;

  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic                 window;
    logic [PARITY_W-1:0]  parity;
    pointer_t             index;
  } entry_t;

  function automatic logic [PARITY_W-1:0] window_parity(logic window);
    return WINDOW_EN ? PARITY_W'(window) << WINDOW_BYTE : '0;
  endfunction

  function automatic logic [PARITY_W-1:0] byte_parity(logic [PAYLOAD_W-1:0] value);
    logic [PARITY_W*8-1:0] padded;
    logic [  PARITY_W-1:0] parity;
    padded = (PARITY_W * 8)'(value);
    for (int unsigned i = 0; i < PARITY_W; i++) parity[i] = ^padded[i*8+:8];
    return parity;
  endfunction

  entry_t [VOTE_DEPTH-1:0] entry_q;
  entry_t push_entry;
  entry_t next_entry;
  entry_t head_q;
  entry_t head_d;
  logic head_valid_q;
  logic head_valid_d;
  logic head_load;
  logic write;
  logic pop;
  address_t next_address;
  pointer_t write_q;
  pointer_t write_n_q;
  pointer_t read_q;
  pointer_t read_n_q;
  pointer_t occupancy_q;
  pointer_t occupancy_n_q;

  assign write = push_i && !clear_i;
  assign pop = head_valid_q && port_ready_i;

  assign push_entry = '{
          payload: push_payload_i,
          window: WINDOW_EN && push_window_i,
          parity: push_parity_i ^ window_parity(push_window_i),
          index: write_q
      };

  // The entry behind the head is read ahead, so the pop only steers the last mux.
  assign next_address = read_q[VOTE_PTR_W-1:0] + 1'b1;
  assign next_entry = entry_q[next_address];

  // Head register
  always_comb begin
    head_d = head_q;
    head_valid_d = head_valid_q;
    head_load = 1'b0;
    if (clear_i) begin
      head_valid_d = 1'b0;
    end else if (!head_valid_q || pop) begin
      if (head_valid_q && (occupancy_q > pointer_t'(1))) begin
        head_d = next_entry;
        head_valid_d = 1'b1;
      end else begin
        head_d = push_entry;
        head_valid_d = write;
      end
      head_load = head_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) head_q <= head_d;
  end

  // Entry array
  always_ff @(posedge clk_i) begin
    if (write) entry_q[write_q[VOTE_PTR_W-1:0]] <= push_entry;
  end

  // Pointers and occupancy, true copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q     <= '0;
      read_q      <= '0;
      occupancy_q <= '0;
    end else if (clear_i) begin
      write_q     <= '0;
      read_q      <= '0;
      occupancy_q <= '0;
    end else begin
      write_q     <= write_q + pointer_t'(write);
      read_q      <= read_q + pointer_t'(pop);
      occupancy_q <= occupancy_q + pointer_t'(write) - pointer_t'(pop);
    end
  end

  // Complement copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_n_q     <= '1;
      read_n_q      <= '1;
      occupancy_n_q <= '1;
    end else if (clear_i) begin
      write_n_q     <= '1;
      read_n_q      <= '1;
      occupancy_n_q <= '1;
    end else begin
      write_n_q     <= write_n_q - pointer_t'(write);
      read_n_q      <= read_n_q - pointer_t'(pop);
      occupancy_n_q <= occupancy_n_q - pointer_t'(write) + pointer_t'(pop);
    end
  end

  pdl_vote_rail #(
      .WIDTH(3 * (VOTE_PTR_W + 1))
  ) u_rail (
      .true_i      ({write_q, read_q, occupancy_q}),
      .complement_i({write_n_q, read_n_q, occupancy_n_q}),
      .error_o     (copy_error_o)
  );

  // Checks where the head is read
  assign parity_error_o = head_valid_q && ((byte_parity(
      head_q.payload
  ) ^ window_parity(
      head_q.window
  )) != head_q.parity);
  assign index_error_o = head_valid_q && (head_q.index != read_q);

  assign head_valid_o = head_valid_q;
  assign head_payload_o = head_q.payload;
  assign head_parity_o = head_q.parity ^ window_parity(head_q.window);
  assign head_window_o = head_q.window;
  assign occupancy_o = occupancy_q;

endmodule
