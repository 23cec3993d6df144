// Lock indicator pins, one alternating dual-rail pair per port
module pdl_lock_pins
  import pdl_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      err_lock_phase_i,
    input  logic [NUM_CORES-1:0][1:0] seq_lock_rail_i,
    output logic [NUM_CORES-1:0][1:0] lock_sm_pair_o
);

  // Phase of the next cycle
  logic phase_next;

  assign phase_next = ~err_lock_phase_i;

  // One flop per rail, each fed by its own table copy
  for (genvar port = 0; port < NUM_CORES; port++) begin : gen_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_sm_pair_o[port] <= 2'b01;
      end else begin
        lock_sm_pair_o[port][1] <= phase_next ^ seq_lock_rail_i[port][1];
        lock_sm_pair_o[port][0] <= phase_next ^ seq_lock_rail_i[port][0];
      end
    end
  end

endmodule
