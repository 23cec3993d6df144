// First-error record: source, lowest named core and cycle stamp of the first error after
// reset or re-arm. Errors of the same cycle go to the lowest source number, then the lowest
// core. The record stays frozen until software re-arms it, and a re-arm clears valid only.
module pdl_error_first
  import pdl_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  err_flags_t               flags_i,
    input  logic       [STAMP_W-1:0] cycle_i,
    input  logic                     rearm_i,
    output logic                     valid_o,
    output err_src_e                 source_o,
    output core_idx_t                core_o,
    output logic       [STAMP_W-1:0] stamp_o
);

  // Lowest source and core
  logic any;
  err_src_e source;
  core_idx_t core;

  always_comb begin
    any = 1'b0;
    source = ERR_NONE;
    core = '0;
    for (int source_index = NUM_ERR_SRC - 1; source_index > 0; source_index--) begin
      if (|flags_i[source_index]) begin
        any = 1'b1;
        source = err_src_e'(source_index);
        for (int core_index = NUM_CORES - 1; core_index >= 0; core_index--) begin
          if (flags_i[source_index][core_index]) core = core_idx_t'(core_index);
        end
      end
    end
  end

  // Record
  logic valid_q;
  err_src_e source_q;
  core_idx_t core_q;
  logic [STAMP_W-1:0] stamp_q;
  logic capture;
  logic clear;

  assign capture = any && (!valid_q || rearm_i);
  assign clear   = rearm_i && !any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      source_q <= ERR_NONE;
      core_q   <= '0;
      stamp_q  <= '0;
    end else if (capture) begin
      valid_q  <= 1'b1;
      source_q <= source;
      core_q   <= core;
      stamp_q  <= cycle_i;
    end else if (clear) begin
      valid_q <= 1'b0;
    end
  end

  assign valid_o  = valid_q;
  assign source_o = source_q;
  assign core_o   = core_q;
  assign stamp_o  = stamp_q;

endmodule
