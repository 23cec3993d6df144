// Two-stage two-rail equality checker with alternating inputs.
// Stage 1 XORs every bit of both sides with the phase, pairs first-side bits (true rail)
// with inverted second-side bits (complement rail) and reduces groups of GROUP_SIZE pairs
// into registers. Stage 2 reduces the group pairs to one pair, shown unregistered on
// pair_comb_o and registered on pair_q_o.
//
// We pad the vector with zero bits to an odd number of odd-sized groups. With an odd
// number of pairs, a healthy pair_comb_o[1] equals the phase stage 1 saw XOR the parity
// of first_i, so for a parity-closed vector it is exactly that phase and alternates.
// A mismatch gives 00 or 11.
(* keep_hierarchy = "yes" *)
module pdl_comparator #(
    parameter int unsigned WIDTH      = pdl_pkg::CMP_W,
    parameter int unsigned GROUP_SIZE = 15
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] first_i,
    input  logic [WIDTH-1:0] second_i,
    input  logic             phase_i,
    input  logic             enable_i,
    input  logic             test_same_i,
    input  logic [WIDTH-1:0] test_pattern_i,
    output logic [      1:0] pair_comb_o,
    output logic             enable_comb_o,
    output logic [      1:0] pair_q_o,
    output logic             enable_q_o
);

  localparam int unsigned RAW_GROUPS = (WIDTH + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned NUM_GROUPS = (RAW_GROUPS % 2 == 0) ? RAW_GROUPS + 1 : RAW_GROUPS;
  localparam int unsigned PADDED_W = NUM_GROUPS * GROUP_SIZE;

  if (GROUP_SIZE % 2 == 0) begin : g_bad_group_size
    $error("pdl_comparator: GROUP_SIZE must be odd");
  end

  // Second side and self-test
  logic [WIDTH-1:0] second_side;

  assign second_side = (test_same_i ? first_i : second_i) ^ test_pattern_i;

  // Leaf pairs
  logic [PADDED_W-1:0] phase_word;
  logic [PADDED_W-1:0] first_padded;
  logic [PADDED_W-1:0] second_padded;
  logic [PADDED_W-1:0] leaf_true;
  logic [PADDED_W-1:0] leaf_complement;

  assign phase_word = {PADDED_W{phase_i}};
  assign first_padded = PADDED_W'(first_i);
  assign second_padded = PADDED_W'(second_side);
  assign leaf_true = first_padded ^ phase_word;
  assign leaf_complement = ~(second_padded ^ phase_word);

  // Stage 1
  logic [NUM_GROUPS-1:0][1:0] group_pair_d;
  logic [NUM_GROUPS-1:0][1:0] group_pair_q;
  logic enable_stage1_q;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [GROUP_SIZE-1:0][1:0] leaves;

    for (genvar i = 0; i < GROUP_SIZE; i++) begin : g_leaf
      assign leaves[i] = {leaf_true[g*GROUP_SIZE+i], leaf_complement[g*GROUP_SIZE+i]};
    end

    pdl_two_rail_tree #(
        .NUM_PAIRS(GROUP_SIZE)
    ) u_tree (
        .pairs_i(leaves),
        .pair_o (group_pair_d[g])
    );
  end

  // Reset values are the healthy words of a phase register that is 0 in the first
  // cycle after reset, so the outputs are clean codewords from the start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_pair_q <= '{default: 2'b10};
      enable_stage1_q <= 1'b0;
    end else begin
      group_pair_q <= group_pair_d;
      enable_stage1_q <= enable_i;
    end
  end

  // Stage 2
  pdl_two_rail_tree #(
      .NUM_PAIRS(NUM_GROUPS)
  ) u_final_tree (
      .pairs_i(group_pair_q),
      .pair_o (pair_comb_o)
  );

  assign enable_comb_o = enable_stage1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q_o   <= 2'b01;
      enable_q_o <= 1'b0;
    end else begin
      pair_q_o   <= pair_comb_o;
      enable_q_o <= enable_stage1_q;
    end
  end

endmodule
