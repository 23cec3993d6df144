// One copy of the firewall write decision, in true or complement form
//
// Each copy keeps its own captured granule, bound comparisons and decision flop, so the
// two copies share only the stage enables and the active set. Instances are kept apart in
// synthesis. The comparisons of a fresh capture are also held, so an AW that waits in the
// capture slot moves on with the result against the set of the cycle after its handover.
module pdl_port_fw_decision
  import pdl_pkg::*;
#(
    parameter bit COMPLEMENT = 1'b0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     capture_i,
    input  logic     fresh_i,
    input  logic     compare_i,
    input  logic     decide_i,
    input  granule_t granule_i,
    // verilator lint_off UNUSEDSIGNAL
    // The active set parity is checked in the firewall unit
    input  fw_set_t  fw_active_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     fw_refuse_all_i,
    output logic     decision_o
);

  granule_t granule_q;
  logic [NUM_REGIONS-1:0] lower_held_q;
  logic [NUM_REGIONS-1:0] upper_held_q;
  logic [NUM_REGIONS-1:0] lower_q;
  logic [NUM_REGIONS-1:0] upper_q;
  logic [NUM_REGIONS-1:0] lower_d;
  logic [NUM_REGIONS-1:0] upper_d;
  logic decision_q;
  logic decision_d;

  if (!COMPLEMENT) begin : gen_true
    // lower: enabled and at or above base, upper: at or below limit
    always_comb begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        lower_d[r] = fw_active_i.region[r].enable && granule_q >= fw_active_i.region[r].base;
        upper_d[r] = granule_q <= fw_active_i.region[r].limit;
      end
    end

    assign decision_d = !(|(lower_q & upper_q)) && !fw_refuse_all_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) granule_q <= '0;
      else if (capture_i) granule_q <= granule_i;
    end
  end else begin : gen_complement
    // Granule held inverted: lower means disabled or below base, upper means above limit
    always_comb begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        lower_d[r] = !fw_active_i.region[r].enable || granule_q > ~fw_active_i.region[r].base;
        upper_d[r] = granule_q < ~fw_active_i.region[r].limit;
      end
    end

    assign decision_d = !(&(lower_q | upper_q)) || fw_refuse_all_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) granule_q <= '1;
      else if (capture_i) granule_q <= ~granule_i;
    end
  end

  // Comparison and decision registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_held_q <= {NUM_REGIONS{COMPLEMENT}};
      upper_held_q <= {NUM_REGIONS{COMPLEMENT}};
      lower_q      <= {NUM_REGIONS{COMPLEMENT}};
      upper_q      <= {NUM_REGIONS{COMPLEMENT}};
      decision_q   <= COMPLEMENT;
    end else begin
      if (fresh_i) begin
        lower_held_q <= lower_d;
        upper_held_q <= upper_d;
      end
      if (compare_i) begin
        lower_q <= fresh_i ? lower_d : lower_held_q;
        upper_q <= fresh_i ? upper_d : upper_held_q;
      end
      if (decide_i) decision_q <= decision_d;
    end
  end

  assign decision_o = decision_q;

endmodule
