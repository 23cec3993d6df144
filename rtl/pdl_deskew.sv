// Gates, protects and aligns the output bundles of all four cores.
// Each channel's payload is gated by its valid before parity, identically for every core,
// because a warm reset need not clear a core's payload registers. Core c is then delayed
// by 2 minus its slot, so the slot-0 core passes two registers and the slot-2 core goes
// straight to the comparators.
module pdl_deskew
  import pdl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  core_out_t  [NUM_CORES-1:0] core_desk_out_i,
    input  core_ctrl_t [NUM_CORES-1:0] seq_desk_ctrl_i,
    output req_par_t   [NUM_CORES-1:0] desk_port_par_o,
    output core_cmp_t  [NUM_CORES-1:0] desk_cmp_o
);

  // Gating and parity
  core_cmp_t [NUM_CORES-1:0] bundle;

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign bundle[c].bundle = gate_payload(core_desk_out_i[c]);
    assign bundle[c].par = core_out_parity(bundle[c].bundle);
    assign desk_port_par_o[c] = bundle[c].par.payload;
  end

  // Delay line
  // The all-zero bundle is parity-closed, so the reset value compares clean.
  core_cmp_t [NUM_CORES-1:0] delay1_q;
  core_cmp_t [NUM_CORES-1:0] delay2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay1_q <= '0;
      delay2_q <= '0;
    end else begin
      delay1_q <= bundle;
      delay2_q <= delay1_q;
    end
  end

  // Alignment
  // A core that leaves slot 1 for slot 0 keeps its slot-1 tap for one cycle. In a triple's
  // exit tail that cycle is the member's release, and the tap then holds its output of the
  // cycle it took the EXIT answer, its last one under lock. Elsewhere the core's entries are
  // off in that cycle.
  slot_t [NUM_CORES-1:0] slot_q;
  slot_t [NUM_CORES-1:0] tap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) slot_q[c] <= seq_desk_ctrl_i[c].slot;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      tap[c] = seq_desk_ctrl_i[c].slot;
      if (slot_q[c] == 2'd1 && seq_desk_ctrl_i[c].slot == 2'd0) tap[c] = 2'd1;
      case (tap[c])
        2'd0: desk_cmp_o[c] = delay2_q[c];
        2'd1: desk_cmp_o[c] = delay1_q[c];
        default: desk_cmp_o[c] = bundle[c];
      endcase
    end
  end

endmodule
