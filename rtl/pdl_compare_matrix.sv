// Six comparators, one per pair of cores, with their phase and self-test routing.
// Entries are ordered (0,1) (0,2) (0,3) (1,2) (1,3) (2,3), the first core of an entry
// drives the true rails and the second the complement rails.
//
// phase_q is 0 in the first cycle after reset and toggles every cycle. The bundles are
// parity-closed, so a healthy entry shows cmp_pair_comb_o[e] = {x, ~x} with x the phase
// its inputs saw one cycle earlier. We carry that phase beside the data as
// cmp_expect_comb_o (always ~phase_q) and cmp_expect_q_o (always phase_q). A complementary
// pair whose true rail differs from the expected value is a code error.
module pdl_compare_matrix
  import pdl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  core_cmp_t   [  NUM_CORES-1:0]      desk_cmp_i,
    input  entry_mask_t                        seq_cmp_enable_i,
    input  logic                               err_cmp_test_active_i,
    input  logic        [            2:0]      err_cmp_test_entry_i,
    input  cmp_vec_t                           err_cmp_test_pattern_i,
    output logic        [NUM_ENTRIES-1:0][1:0] cmp_pair_comb_o,
    output entry_mask_t                        cmp_enable_comb_o,
    output logic                               cmp_expect_comb_o,
    output logic        [NUM_ENTRIES-1:0][1:0] cmp_pair_q_o,
    output entry_mask_t                        cmp_enable_q_o,
    output logic                               cmp_expect_q_o
);

  // Phase and expected polarity
  logic phase_q;
  logic expect_comb_q;
  logic expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      expect_comb_q <= 1'b1;
      expect_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
      expect_comb_q <= phase_q;
      expect_q <= expect_comb_q;
    end
  end

  assign cmp_expect_comb_o = expect_comb_q;
  assign cmp_expect_q_o = expect_q;

  // Entries
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    localparam int unsigned FIRST = entry_first(e);
    localparam int unsigned SECOND = entry_second(e);
    localparam logic [2:0] ENTRY = 3'(e);

    logic selected;
    logic test_same;
    cmp_vec_t test_pattern;

    // An entry that is not enabled compares its first core with itself, so its code is
    // the healthy pair in every cycle and the error unit can check it in the background.
    // An enabled entry never takes both sides from one core, so a stuck test control
    // cannot hide a divergence of a group. The pattern still reaches it and shows as a
    // mismatch.
    assign selected = err_cmp_test_active_i && (err_cmp_test_entry_i == ENTRY);
    assign test_same = !seq_cmp_enable_i[e];
    assign test_pattern = selected ? err_cmp_test_pattern_i : '0;

    pdl_comparator #(
        .WIDTH(CMP_W)
    ) u_comparator (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .first_i       (desk_cmp_i[FIRST]),
        .second_i      (desk_cmp_i[SECOND]),
        .phase_i       (phase_q),
        .enable_i      (seq_cmp_enable_i[e]),
        .test_same_i   (test_same),
        .test_pattern_i(test_pattern),
        .pair_comb_o   (cmp_pair_comb_o[e]),
        .enable_comb_o (cmp_enable_comb_o[e]),
        .pair_q_o      (cmp_pair_q_o[e]),
        .enable_q_o    (cmp_enable_q_o[e])
    );
  end

endmodule
