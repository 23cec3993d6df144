// Proof property of the comparator's healthy code. The code task proves it on one comparator,
// and the idle-entry task takes it as given for each comparator of the matrix (ASSUME set).
module pdl_code_props
  import pdl_pkg::*;
#(
    parameter bit ASSUME = 1'b0
) (
    input logic            clk_i,
    input logic            rst_ni,
    input core_cmp_t       first_i,
    input logic            phase_i,
    input logic            test_same_i,
    input cmp_vec_t        test_pattern_i,
    input logic      [1:0] pair_comb_i
);

  // A comparator that compares a parity-closed bundle with itself shows the phase it saw
  logic compared_self_q;
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_self_q <= 1'b0;
      phase_q <= 1'b0;
    end else begin
      compared_self_q <= test_same_i && test_pattern_i == '0 && first_i.par == core_out_parity(
          first_i.bundle
      );
      phase_q <= phase_i;
    end
  end

  if (ASSUME) begin : g_assume
    self_compare_healthy :
    assume property (@(posedge clk_i) !rst_ni || !compared_self_q ||
        pair_comb_i == {phase_q, !phase_q});
  end else begin : g_assert
    self_compare_healthy :
    assert property (@(posedge clk_i) !rst_ni || !compared_self_q ||
        pair_comb_i == {phase_q, !phase_q});
  end

endmodule
