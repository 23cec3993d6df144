// Two-rail check of a register copy against its complement copy
(* keep_hierarchy *)
module pdl_vote_rail #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [WIDTH-1:0] true_i,
    input  logic [WIDTH-1:0] complement_i,
    output logic             error_o
);

  assign error_o = |(true_i ~^ complement_i);

endmodule
