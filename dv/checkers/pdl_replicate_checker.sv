// Assertions of the input replication, bound to pdl_replicate
module pdl_replicate_checker
  import pdl_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input axi_rsp_t   [NUM_CORES-1:0]       port_repl_rsp_i,
    input core_sig_t  [NUM_CORES-1:0]       plat_repl_sig_i,
    input logic       [          2:0]       vote_repl_ready_i,
    input axi_rsp_t   [MAX_SLOTS-1:0]       vote_repl_view_i,
    input core_ctrl_t [NUM_CORES-1:0]       seq_repl_ctrl_i,
    input core_mask_t                       seq_repl_reset_i,
    input axi_addr_t  [NUM_CORES-1:0]       plat_repl_vector_i,
    input axi_addr_t                        regs_repl_restore_i,
    input logic       [NUM_CORES-1:0][63:0] plat_repl_hart_id_i,
    input axi_rsp_t   [NUM_CORES-1:0]       repl_core_rsp_o,
    input core_sig_t  [NUM_CORES-1:0]       repl_core_sig_o,
    input axi_addr_t  [NUM_CORES-1:0]       repl_core_vector_o,
    input logic       [NUM_CORES-1:0][63:0] repl_core_hart_id_o,
    input core_mask_t                       repl_err_parity_o,
    input core_mask_t                       repl_err_rail_o
);
  timeunit 1ns;
  timeprecision 1ps;

  // The properties start in the second cycle after reset, marked by armed_q. Using armed_q
  // rather than rst_ni keeps the reset a purely asynchronous net for lint.
  logic armed_q;

  // Reference bundles per port and delay
  core_in_t [NUM_CORES-1:0] port_bundle;
  core_in_t [NUM_CORES-1:0] port_bundle1_q;
  core_in_t [NUM_CORES-1:0] port_bundle2_q;

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      port_bundle[p].rsp = port_repl_rsp_i[p];
      port_bundle[p].sig = plat_repl_sig_i[p];
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (seq_repl_ctrl_i[c].voted && seq_repl_ctrl_i[c].source == core_idx_t'(p)) begin
          {port_bundle[p].rsp.aw_ready, port_bundle[p].rsp.w_ready, port_bundle[p].rsp.ar_ready} =
              vote_repl_ready_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      port_bundle1_q <= '0;
      port_bundle2_q <= '0;
    end else begin
      armed_q <= 1'b1;
      port_bundle1_q <= port_bundle;
      port_bundle2_q <= port_bundle1_q;
    end
  end

  // Per core
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    // The warm reset field and the view's readys play no part here
    /* verilator lint_off UNUSEDSIGNAL */
    core_ctrl_t ctrl;
    axi_rsp_t   view;
    /* verilator lint_on UNUSEDSIGNAL */
    core_in_t   expected;

    assign ctrl = seq_repl_ctrl_i[c];

    always_comb begin
      case (ctrl.slot)
        2'd0: expected = port_bundle[ctrl.source];
        2'd1: expected = port_bundle1_q[ctrl.source];
        default: expected = port_bundle2_q[ctrl.source];
      endcase

      // A core released from a triple sees its own port, whose taps still carry credits
      if (ctrl.slot == 2'd0 && !ctrl.voted) begin
        expected.rsp.aw_ready = port_repl_rsp_i[ctrl.source].aw_ready;
        expected.rsp.w_ready  = port_repl_rsp_i[ctrl.source].w_ready;
        expected.rsp.ar_ready = port_repl_rsp_i[ctrl.source].ar_ready;
      end
      view = (ctrl.slot == 2'd3) ? '0 : vote_repl_view_i[ctrl.slot];

      // Held in warm reset or in the exit tail
      if (seq_repl_reset_i[c] || ctrl.tail_hold) begin
        {expected.rsp.aw_ready, expected.rsp.w_ready, expected.rsp.ar_ready} = '0;
        {expected.rsp.r_valid, expected.rsp.b_valid} = '0;
        {view.r_valid, view.b_valid} = '0;
      end
    end

    quiet_in_warm_reset :
    assert property (@(posedge clk_i)
        armed_q && (seq_repl_reset_i[c] || ctrl.tail_hold) |-> !repl_core_rsp_o[c].aw_ready &&
        !repl_core_rsp_o[c].w_ready && !repl_core_rsp_o[c].ar_ready &&
        !repl_core_rsp_o[c].r_valid && !repl_core_rsp_o[c].b_valid);

    legal_slot :
    assert property (@(posedge clk_i) armed_q |-> ctrl.slot != 2'd3);

    delayed_source_has_line :
    assert property (@(posedge clk_i)
        armed_q && ctrl.slot != 2'd0 |-> ctrl.source != core_idx_t'(NUM_CORES - 1));

    readys_follow_source :
    assert property (@(posedge clk_i)
        armed_q |-> repl_core_rsp_o[c].aw_ready === expected.rsp.aw_ready &&
        repl_core_rsp_o[c].w_ready === expected.rsp.w_ready &&
        repl_core_rsp_o[c].ar_ready === expected.rsp.ar_ready);

    sig_follows_source :
    assert property (@(posedge clk_i) armed_q |-> repl_core_sig_o[c] === expected.sig);

    responses_follow_source :
    assert property (@(posedge clk_i)
        armed_q && !ctrl.voted |-> repl_core_rsp_o[c].r_valid === expected.rsp.r_valid &&
        repl_core_rsp_o[c].b_valid === expected.rsp.b_valid &&
        repl_core_rsp_o[c].r === expected.rsp.r && repl_core_rsp_o[c].b === expected.rsp.b);

    responses_follow_view :
    assert property (@(posedge clk_i)
        armed_q && ctrl.voted |-> repl_core_rsp_o[c].r_valid === view.r_valid &&
        repl_core_rsp_o[c].b_valid === view.b_valid &&
        repl_core_rsp_o[c].r === view.r && repl_core_rsp_o[c].b === view.b);

    hart_id_of_source :
    assert property (@(posedge clk_i) repl_core_hart_id_o[c] === plat_repl_hart_id_i[ctrl.source]);

    vector_by_select :
    assert property (@(posedge clk_i)
        repl_core_vector_o[c] === (ctrl.vector == VEC_RESTORE ? regs_repl_restore_i :
                                   ctrl.vector == VEC_OWNER ? plat_repl_vector_i[ctrl.source] :
                                   plat_repl_vector_i[c]));

    // Faults injected into the delay lines fire these, so a fault test turns this checker
    // off with $assertoff.
    no_rail_error :
    assert property (@(posedge clk_i) armed_q |-> repl_err_rail_o[c] !== 1'b1);

    no_parity_error :
    assert property (@(posedge clk_i) armed_q |-> repl_err_parity_o[c] !== 1'b1);
  end

endmodule

bind pdl_replicate pdl_replicate_checker u_replicate_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .port_repl_rsp_i    (port_repl_rsp_i),
    .plat_repl_sig_i    (plat_repl_sig_i),
    .vote_repl_ready_i  (vote_repl_ready_i),
    .vote_repl_view_i   (vote_repl_view_i),
    .seq_repl_ctrl_i    (seq_repl_ctrl_i),
    .seq_repl_reset_i   (seq_repl_reset_i),
    .plat_repl_vector_i (plat_repl_vector_i),
    .regs_repl_restore_i(regs_repl_restore_i),
    .plat_repl_hart_id_i(plat_repl_hart_id_i),
    .repl_core_rsp_o    (repl_core_rsp_o),
    .repl_core_sig_o    (repl_core_sig_o),
    .repl_core_vector_o (repl_core_vector_o),
    .repl_core_hart_id_o(repl_core_hart_id_o),
    .repl_err_parity_o  (repl_err_parity_o),
    .repl_err_rail_o    (repl_err_rail_o)
);
