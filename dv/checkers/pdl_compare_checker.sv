// Assertions of the compare matrix, bound to pdl_compare_matrix
module pdl_compare_checker
  import pdl_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input core_cmp_t   [  NUM_CORES-1:0]      desk_cmp_i,
    input entry_mask_t                        seq_cmp_enable_i,
    input logic                               err_cmp_test_active_i,
    input logic        [            2:0]      err_cmp_test_entry_i,
    input cmp_vec_t                           err_cmp_test_pattern_i,
    input logic        [NUM_ENTRIES-1:0][1:0] cmp_pair_comb_o,
    input entry_mask_t                        cmp_enable_comb_o,
    input logic                               cmp_expect_comb_o,
    input logic        [NUM_ENTRIES-1:0][1:0] cmp_pair_q_o,
    input entry_mask_t                        cmp_enable_q_o,
    input logic                               cmp_expect_q_o,
    input logic                               phase_q
);
  timeunit 1ns;
  timeprecision 1ps;

  // Every property looks at one cycle and keeps the previous one in helper registers,
  // because |=> on signals declared inside a generate block goes wrong in Verilator and
  // the proofs take single-cycle properties only. The properties start in the second cycle
  // after reset, marked by armed_q. Using armed_q rather than rst_ni keeps the reset a
  // purely asynchronous net for lint.
  logic armed_q;
  logic phase_prev_q;
  logic pattern_zero;

  assign pattern_zero = err_cmp_test_pattern_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      phase_prev_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      phase_prev_q <= phase_q;
    end
  end

  // Phase and expected polarity
  phase_toggles :
  assert property (@(posedge clk_i) armed_q |-> phase_q != phase_prev_q);

  expect_comb_follows_phase :
  assert property (@(posedge clk_i) cmp_expect_comb_o == !phase_q);

  expect_q_follows_phase :
  assert property (@(posedge clk_i) cmp_expect_q_o == phase_q);

  // Deskewed bundles
  // Faults injected into the deskew or the comparators fire the checks below, so a fault
  // test turns this checker off with $assertoff.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic known;

    assign known = !$isunknown(desk_cmp_i[c]);

    bundle_parity_closed :
    assert property (@(posedge clk_i) armed_q && known |-> (^desk_cmp_i[c]) == 1'b0);
  end

  // Entries
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    localparam int unsigned FIRST = entry_first(e);
    localparam int unsigned SECOND = entry_second(e);
    localparam logic [2:0] ENTRY = 3'(e);

    logic under_test;
    logic same_sides;
    logic healthy_comb;
    logic flagged_comb;
    logic healthy_q;
    logic enable_prev_q;
    logic enable_comb_prev_q;
    logic [1:0] pair_comb_prev_q;
    logic match_prev_q;
    logic mismatch_prev_q;
    logic idle_prev_q;
    logic test_clean_prev_q;
    logic test_injected_prev_q;
    logic enabled_test_prev_q;

    assign under_test = err_cmp_test_active_i && (err_cmp_test_entry_i == ENTRY);
    assign same_sides = desk_cmp_i[FIRST] == desk_cmp_i[SECOND];
    assign healthy_comb = cmp_pair_comb_o[e] == {cmp_expect_comb_o, !cmp_expect_comb_o};
    assign flagged_comb = cmp_pair_comb_o[e][1] == cmp_pair_comb_o[e][0];
    assign healthy_q = cmp_pair_q_o[e] == {cmp_expect_q_o, !cmp_expect_q_o};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_prev_q <= 1'b0;
        enable_comb_prev_q <= 1'b0;
        pair_comb_prev_q <= 2'b01;
        match_prev_q <= 1'b0;
        mismatch_prev_q <= 1'b0;
        idle_prev_q <= 1'b0;
        test_clean_prev_q <= 1'b0;
        test_injected_prev_q <= 1'b0;
        enabled_test_prev_q <= 1'b0;
      end else begin
        enable_prev_q <= seq_cmp_enable_i[e];
        enable_comb_prev_q <= cmp_enable_comb_o[e];
        pair_comb_prev_q <= cmp_pair_comb_o[e];
        match_prev_q <= !under_test && same_sides;
        mismatch_prev_q <= !under_test && seq_cmp_enable_i[e] && !same_sides;
        idle_prev_q <= !seq_cmp_enable_i[e] && (!under_test || pattern_zero);
        test_clean_prev_q <= under_test && !seq_cmp_enable_i[e] && pattern_zero;
        test_injected_prev_q <= under_test && !seq_cmp_enable_i[e] && !pattern_zero;
        enabled_test_prev_q <= under_test && seq_cmp_enable_i[e] && pattern_zero && !same_sides;
      end
    end

    enable_comb_aligned :
    assert property (@(posedge clk_i) armed_q |-> cmp_enable_comb_o[e] == enable_prev_q);

    enable_q_aligned :
    assert property (@(posedge clk_i) armed_q |-> cmp_enable_q_o[e] == enable_comb_prev_q);

    pair_q_follows_comb :
    assert property (@(posedge clk_i) armed_q |-> cmp_pair_q_o[e] == pair_comb_prev_q);

    match_is_healthy :
    assert property (@(posedge clk_i) armed_q && match_prev_q |-> healthy_comb);

    mismatch_is_flagged :
    assert property (@(posedge clk_i) armed_q && mismatch_prev_q |-> flagged_comb);

    // An entry not in use compares its first core with itself
    idle_is_healthy :
    assert property (@(posedge clk_i) armed_q && idle_prev_q |-> healthy_comb);

    test_clean_is_healthy :
    assert property (@(posedge clk_i) armed_q && test_clean_prev_q |-> healthy_comb);

    test_injected_is_flagged :
    assert property (@(posedge clk_i) armed_q && test_injected_prev_q |-> flagged_comb);

    // A test request on an enabled entry must not replace its second side
    enabled_entry_keeps_its_sides :
    assert property (@(posedge clk_i) armed_q && enabled_test_prev_q |-> flagged_comb);

    reset_is_healthy :
    assert property (@(posedge clk_i) !armed_q |-> healthy_comb && healthy_q);
  end

endmodule

bind pdl_compare_matrix pdl_compare_checker u_compare_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .desk_cmp_i            (desk_cmp_i),
    .seq_cmp_enable_i      (seq_cmp_enable_i),
    .err_cmp_test_active_i (err_cmp_test_active_i),
    .err_cmp_test_entry_i  (err_cmp_test_entry_i),
    .err_cmp_test_pattern_i(err_cmp_test_pattern_i),
    .cmp_pair_comb_o       (cmp_pair_comb_o),
    .cmp_enable_comb_o     (cmp_enable_comb_o),
    .cmp_expect_comb_o     (cmp_expect_comb_o),
    .cmp_pair_q_o          (cmp_pair_q_o),
    .cmp_enable_q_o        (cmp_enable_q_o),
    .cmp_expect_q_o        (cmp_expect_q_o),
    .phase_q               (phase_q)
);
