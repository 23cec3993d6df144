// Drain pick of the epoch buffer: the first dirty line in set order, one per cycle. The
// sets are cut into groups of eight. A register holds the first group that still has a
// dirty line, and the pick searches only that group's lines, so no cycle sees more than one
// group's worth of priority logic. The next group is chosen from the live dirty bits with
// this cycle's take removed, so a run of lines never loses a cycle at a group boundary.
module pdl_rb_buffer_pick
  import pdl_rb_buffer_pkg::*;
#(
    parameter  int unsigned SETS  = 128,
    parameter  int unsigned WAYS  = 4,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [SETS-1:0][WAYS-1:0]  dirty_i,
    input  logic                       take_i,
    output logic                       found_o,
    output logic [   SET_W-1:0]        set_o,
    output logic [   WAY_W-1:0]        way_o
);

  localparam int unsigned GROUPS = SETS / RB_PICK_GROUP_SETS;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned LOW_W = $clog2(RB_PICK_GROUP_SETS);
  localparam int unsigned WAY_SLOTS = 1 << WAY_W;
  localparam int unsigned GROUP_BITS = RB_PICK_GROUP_SETS * WAY_SLOTS;
  localparam int unsigned INDEX_W = LOW_W + WAY_W;

  // Dirty bits per group, set-major, padded to a power of two ways
  logic [GROUPS-1:0][GROUP_BITS-1:0] group_dirty;
  logic [GROUPS-1:0]                 group_any;

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    for (genvar low = 0; low < RB_PICK_GROUP_SETS; low++) begin : gen_set
      for (genvar slot = 0; slot < WAY_SLOTS; slot++) begin : gen_slot
        if (slot < WAYS) begin : gen_way
          assign group_dirty[group][low*WAY_SLOTS+slot] =
              dirty_i[group*RB_PICK_GROUP_SETS+low][slot];
        end else begin : gen_pad
          assign group_dirty[group][low*WAY_SLOTS+slot] = 1'b0;
        end
      end
    end
    assign group_any[group] = |group_dirty[group];
  end

  // First line of the registered group
  logic [  GROUP_W-1:0] group_q;
  logic [GROUP_BITS-1:0] pick_bits;
  logic [   INDEX_W-1:0] pick_index;
  logic [GROUP_BITS-1:0] pick_onehot;

  assign pick_bits = group_dirty[group_q];

  pdl_rb_buffer_first #(
      .WIDTH(GROUP_BITS)
  ) u_line_first (
      .bits_i (pick_bits),
      .found_o(found_o),
      .index_o(pick_index)
  );

  assign set_o = SET_W'({group_q, pick_index[INDEX_W-1:WAY_W]});
  assign way_o = pick_index[WAY_W-1:0];
  assign pick_onehot = GROUP_BITS'(found_o) << pick_index;

  // Next group
  logic [ GROUPS-1:0] group_left;
  logic               next_found;
  logic [GROUP_W-1:0] next_group;

  always_comb begin
    group_left = group_any;
    group_left[group_q] = take_i ? |(pick_bits & ~pick_onehot) : group_any[group_q];
  end

  pdl_rb_buffer_first #(
      .WIDTH(GROUPS)
  ) u_group_first (
      .bits_i (group_left),
      .found_o(next_found),
      .index_o(next_group)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else if (next_found) begin
      group_q <= next_group;
    end
  end

endmodule
