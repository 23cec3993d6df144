// One copy of a control register, reset to zero in true form. The complement copy stores the
// inverted value. Each copy is instantiated as a kept module, so that synthesis cannot join
// a flop of one copy with its complement in the other and leave the compare with one flop.
module pdl_rb_control_copy #(
    parameter type value_t = logic,
    parameter bit  COMPLEMENT = 1'b0
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  value_t value_i,
    output value_t stored_o
);

  localparam value_t RESET = COMPLEMENT ? value_t'('1) : value_t'('0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_o <= RESET;
    end else begin
      stored_o <= COMPLEMENT ? value_t'(~value_i) : value_i;
    end
  end

endmodule
