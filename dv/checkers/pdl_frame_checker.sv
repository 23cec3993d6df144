// Assertions of the frame's own glue between the units, bound to pdl_frame
module pdl_frame_checker
  import pdl_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    // The properties read the AR of each request and the slot of each control
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_req_t   [NUM_CORES-1:0]   core_frame_req_i,
    input core_ctrl_t [NUM_CORES-1:0]   seq_core_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input granule_t                     regs_win_base_i,
    input core_mask_t                   repl_seq_win_ready_i,
    input core_mask_t                   core_seq_exit_i
);
  timeunit 1ns;
  timeprecision 1ps;

  // The properties start in the second cycle after reset, marked by armed_q, which keeps the
  // reset a purely asynchronous net for lint
  logic armed_q;

  // Window base of this cycle and of the two cycles before
  granule_t [MAX_SLOTS-1:1] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      base_q  <= '{default: WIN_BASE_RESET};
    end else begin
      armed_q <= 1'b1;
      base_q  <= {base_q[MAX_SLOTS-2:1], regs_win_base_i};
    end
  end

  // EXIT arrivals
  // A group's access is decoded with the base of its slot-0 handover, so a member in slot k
  // decodes its own copy with the base of k cycles before. A free core is in slot 0.
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    granule_t base;
    logic     exit_decoded;

    always_comb begin
      unique case (seq_core_ctrl_i[c].slot)
        2'd1: base = base_q[1];
        2'd2: base = base_q[2];
        default: base = regs_win_base_i;
      endcase
    end

    assign exit_decoded = window_hit(core_frame_req_i[c].ar.addr, base) && win_decode(
        core_frame_req_i[c].ar.addr[11:3], core_frame_req_i[c].ar.len, core_frame_req_i[c].ar.size,
        1'b0
    ) == WIN_EXIT;

    exit_arrival_decoded :
    assert property (@(posedge clk_i)
        armed_q && core_seq_exit_i[c] |-> core_frame_req_i[c].ar_valid && exit_decoded)
    else $error("core %0d counted as an EXIT arrival without an EXIT read at the base of slot %0d",
                c, seq_core_ctrl_i[c].slot);

    exit_arrival_counted :
    assert property (@(posedge clk_i)
        armed_q && core_frame_req_i[c].ar_valid && repl_seq_win_ready_i[c] && exit_decoded |->
        core_seq_exit_i[c])
    else $error("EXIT read of core %0d in slot %0d handed over but not counted as an arrival",
                c, seq_core_ctrl_i[c].slot);
  end

endmodule

// A netlist run has no unit boundaries to reach into
`ifndef PDL_NETLIST
bind pdl_frame pdl_frame_checker u_frame_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .core_frame_req_i    (core_frame_req_i),
    .seq_core_ctrl_i     (seq_core_ctrl),
    .regs_win_base_i     (regs_cfg.win_base),
    .repl_seq_win_ready_i(repl_seq_win_ready),
    .core_seq_exit_i     (core_seq_exit)
);
`endif
