// Two-rail checker cell, rail [1] true and rail [0] complement
module pdl_two_rail_cell (
    input  logic [1:0] left_i,
    input  logic [1:0] right_i,
    output logic [1:0] pair_o
);

  // A codeword on both inputs gives a codeword whose true rail is the XNOR of the
  // input true rails. Any 00 or 11 input gives 00 or 11.
  assign pair_o[1] = (left_i[1] & right_i[1]) | (left_i[0] & right_i[0]);
  assign pair_o[0] = (left_i[1] & right_i[0]) | (left_i[0] & right_i[1]);

endmodule
