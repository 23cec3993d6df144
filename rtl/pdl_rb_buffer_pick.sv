// Drain pick of the epoch buffer: the first dirty line in set order, one per cycle. A
// register holds the candidate, so a take drives the clean mark and the read addresses
// from flops. In the same cycle the next candidate is found among the live dirty bits with
// the taken one left out: the first group of eight sets with a dirty line, then the first
// line of that group. Both searches are made with and without the candidate, and the take
// only selects between them at the end.
module pdl_rb_buffer_pick
  import pdl_rb_buffer_pkg::*;
#(
    parameter  int unsigned SETS  = 128,
    parameter  int unsigned WAYS  = 4,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [SETS-1:0][WAYS-1:0] dirty_i,
    input  logic                      take_i,
    output logic                      found_o,
    output logic [   SET_W-1:0]       set_o,
    output logic [   WAY_W-1:0]       way_o
);

  localparam int unsigned GROUPS = SETS / RB_PICK_GROUP_SETS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned WAY_SLOTS = 1 << WAY_W;
  localparam int unsigned GROUP_BITS = RB_PICK_GROUP_SETS * WAY_SLOTS;
  localparam int unsigned INDEX_W = $clog2(GROUP_BITS);

  // Candidate
  logic             cand_valid_q;
  logic [SET_W-1:0] cand_set_q;
  logic [WAY_W-1:0] cand_way_q;

  assign found_o = cand_valid_q && dirty_i[cand_set_q][cand_way_q];
  assign set_o   = cand_set_q;
  assign way_o   = cand_way_q;

  // Dirty bits per group, set-major and padded to a power of two ways, without and with the
  // candidate
  logic [GROUPS-1:0][GROUP_BITS-1:0] group_all;
  logic [GROUPS-1:0][GROUP_BITS-1:0] group_rest;
  logic [GROUPS-1:0]                 any_all;
  logic [GROUPS-1:0]                 any_rest;

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    for (genvar low = 0; low < RB_PICK_GROUP_SETS; low++) begin : gen_set
      for (genvar slot = 0; slot < WAY_SLOTS; slot++) begin : gen_slot
        localparam int unsigned SET = group * RB_PICK_GROUP_SETS + low;
        localparam int unsigned BIT = low * WAY_SLOTS + slot;

        if (slot < WAYS) begin : gen_way
          assign group_all[group][BIT] = dirty_i[SET][slot];
          assign group_rest[group][BIT] = dirty_i[SET][slot]
              && !(cand_valid_q && cand_set_q == SET_W'(SET) && cand_way_q == WAY_W'(slot));
        end else begin : gen_pad
          assign group_all[group][BIT]  = 1'b0;
          assign group_rest[group][BIT] = 1'b0;
        end
      end
    end
    assign any_all[group]  = |group_all[group];
    assign any_rest[group] = |group_rest[group];
  end

  // Next candidate
  logic                  next_group_found;
  logic [   GROUP_W-1:0] next_group;
  logic [GROUP_BITS-1:0] next_bits;
  logic                  next_found;
  logic [   INDEX_W-1:0] next_index;

  pdl_rb_buffer_first #(
      .WIDTH(GROUPS)
  ) u_group_first (
      .bits_i (take_i ? any_rest : any_all),
      .found_o(next_group_found),
      .index_o(next_group)
  );

  assign next_bits = take_i ? group_rest[next_group] : group_all[next_group];

  pdl_rb_buffer_first #(
      .WIDTH(GROUP_BITS)
  ) u_line_first (
      .bits_i (next_bits),
      .found_o(next_found),
      .index_o(next_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_set_q   <= '0;
      cand_way_q   <= '0;
    end else begin
      cand_valid_q <= next_group_found && next_found;
      cand_set_q   <= SET_W'({next_group, next_index[INDEX_W-1:WAY_W]});
      cand_way_q   <= next_index[WAY_W-1:0];
    end
  end

endmodule
