// One comparator, inputs left free
module pdl_code_harness
  import pdl_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input core_cmp_t first_i,
    input core_cmp_t second_i,
    input logic      phase_i,
    input logic      enable_i,
    input logic      test_same_i,
    input cmp_vec_t  test_pattern_i
);

  logic [1:0] pair_comb;

  pdl_comparator #(
      .WIDTH(CMP_W)
  ) u_comparator (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_i       (first_i),
      .second_i      (second_i),
      .phase_i       (phase_i),
      .enable_i      (enable_i),
      .test_same_i   (test_same_i),
      .test_pattern_i(test_pattern_i),
      .pair_comb_o   (pair_comb),
      .enable_comb_o (),
      .pair_q_o      (),
      .enable_q_o    ()
  );

`ifdef FORMAL
  // Reset in the first step only
  logic formal_started_q = 1'b0;

  always_ff @(posedge clk_i) formal_started_q <= 1'b1;

  always_comb assume (rst_ni == formal_started_q);

  pdl_code_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_i       (first_i),
      .phase_i       (phase_i),
      .test_same_i   (test_same_i),
      .test_pattern_i(test_pattern_i),
      .pair_comb_i   (pair_comb)
  );
`endif

endmodule
