// Input replication: every core takes the response bundle and platform signals of its
// source port, delayed by its slot. Each port feeds a two-register delay line in which
// the R and B payload carry byte parity and the single bits travel as a true and a
// complement rail. A slot-0 core gets the undelayed true rail, a later slot gets the
// delayed complement rail inverted back, and both payload parity and rail pairs are
// checked where the core takes them.
module pdl_replicate
  import pdl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  axi_rsp_t   [NUM_CORES-1:0]       port_repl_rsp_i,
    input  core_sig_t  [NUM_CORES-1:0]       plat_repl_sig_i,
    input  logic       [          2:0]       vote_repl_ready_i,
    input  core_mask_t                       port_win_ready_i,
    input  axi_rsp_t   [MAX_SLOTS-1:0]       vote_repl_view_i,
    input  core_ctrl_t [NUM_CORES-1:0]       seq_repl_ctrl_i,
    input  core_mask_t                       seq_repl_reset_i,
    input  axi_addr_t  [NUM_CORES-1:0]       plat_repl_vector_i,
    input  axi_addr_t                        regs_repl_restore_i,
    input  logic       [NUM_CORES-1:0][63:0] plat_repl_hart_id_i,
    output axi_rsp_t   [NUM_CORES-1:0]       repl_core_rsp_o,
    output core_sig_t  [NUM_CORES-1:0]       repl_core_sig_o,
    output axi_addr_t  [NUM_CORES-1:0]       repl_core_vector_o,
    output logic       [NUM_CORES-1:0][63:0] repl_core_hart_id_o,
    output core_mask_t                       repl_err_parity_o,
    output core_mask_t                       repl_err_rail_o,
    output core_mask_t                       repl_win_ready_o
);

  // A group's port belongs to its lowest core, so port 3 never leads a group and has
  // no delay line.
  localparam int unsigned DELAY_PORTS = NUM_CORES - 1;

  typedef struct packed {
    axi_r_t r;
    r_par_t r_par;
    axi_b_t b;
    b_par_t b_par;
  } payload_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic ar_ready;
    logic r_valid;
    logic b_valid;
    core_sig_t sig;
  } rail_t;

  typedef struct packed {
    payload_t payload;
    rail_t true_rail;
    rail_t complement_rail;
  } tap_t;

  localparam tap_t TAP_RESET = '{payload: '0, true_rail: '0, complement_rail: '1};

  // Voted port
  core_mask_t voted_port;

  always_comb begin
    voted_port = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (seq_repl_ctrl_i[c].voted) voted_port[seq_repl_ctrl_i[c].source] = 1'b1;
    end
  end

  // Taps
  tap_t [NUM_CORES-1:0] tap0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      tap0[p].payload.r = port_repl_rsp_i[p].r;
      tap0[p].payload.r_par = r_parity(port_repl_rsp_i[p].r);
      tap0[p].payload.b = port_repl_rsp_i[p].b;
      tap0[p].payload.b_par = b_parity(port_repl_rsp_i[p].b);
      if (voted_port[p]) begin
        {tap0[p].true_rail.aw_ready, tap0[p].true_rail.w_ready, tap0[p].true_rail.ar_ready} =
            vote_repl_ready_i;
      end else begin
        tap0[p].true_rail.aw_ready = port_repl_rsp_i[p].aw_ready;
        tap0[p].true_rail.w_ready  = port_repl_rsp_i[p].w_ready;
        tap0[p].true_rail.ar_ready = port_repl_rsp_i[p].ar_ready;
      end
      tap0[p].true_rail.r_valid = port_repl_rsp_i[p].r_valid;
      tap0[p].true_rail.b_valid = port_repl_rsp_i[p].b_valid;
      tap0[p].true_rail.sig = plat_repl_sig_i[p];
      tap0[p].complement_rail = ~tap0[p].true_rail;
    end
  end

  // Delay lines
  // Synthesis would join each complement-rail register with its true-rail twin, and the
  // parity register of a one-bit field with its data bit, which empties the checks. The
  // keep attribute holds every register of the lines apart.
  (* keep = "true" *)
  tap_t [DELAY_PORTS-1:0] tap1_q;
  (* keep = "true" *)
  tap_t [DELAY_PORTS-1:0] tap2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap1_q <= '{default: TAP_RESET};
      tap2_q <= '{default: TAP_RESET};
    end else begin
      tap1_q <= tap0[DELAY_PORTS-1:0];
      tap2_q <= tap1_q;
    end
  end

  // Per-core selection
  // An illegal slot or a delayed tap of port 3 selects nothing, which shows as a rail error.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    core_idx_t source;
    slot_t slot;
    logic voted;
    tap_t selected;
    rail_t delivered;
    rail_t checked;
    // Readys come through the delay line, not from the voted view.
    /* verilator lint_off UNUSEDSIGNAL */
    axi_rsp_t view;
    /* verilator lint_on UNUSEDSIGNAL */

    assign source = seq_repl_ctrl_i[c].source;
    assign slot   = seq_repl_ctrl_i[c].slot;
    assign voted  = seq_repl_ctrl_i[c].voted;

    always_comb begin
      selected = '0;
      case (slot)
        2'd0: selected = tap0[source];
        2'd1: if (source < core_idx_t'(DELAY_PORTS)) selected = tap1_q[source];
        2'd2: if (source < core_idx_t'(DELAY_PORTS)) selected = tap2_q[source];
        default: ;
      endcase
    end

    assign delivered = (slot == 2'd0) ? selected.true_rail : ~selected.complement_rail;
    assign view = (slot < slot_t'(MAX_SLOTS)) ? vote_repl_view_i[slot] : '0;

    // Response bundle
    // A member released from a triple runs on its own port while the rest of the group still
    // takes credit readys through that port's taps, so a core that is not voted reads the
    // readys of the port itself when it sits in slot 0.
    axi_rsp_t bundle;

    always_comb begin
      bundle.aw_ready = delivered.aw_ready;
      bundle.w_ready  = delivered.w_ready;
      bundle.ar_ready = delivered.ar_ready;
      if (!voted && slot == 2'd0) begin
        bundle.aw_ready = port_repl_rsp_i[source].aw_ready;
        bundle.w_ready  = port_repl_rsp_i[source].w_ready;
        bundle.ar_ready = port_repl_rsp_i[source].ar_ready;
      end
      if (voted) begin
        bundle.r_valid = view.r_valid;
        bundle.r = view.r;
        bundle.b_valid = view.b_valid;
        bundle.b = view.b;
      end else begin
        bundle.r_valid = delivered.r_valid;
        bundle.r = selected.payload.r;
        bundle.b_valid = delivered.b_valid;
        bundle.b = selected.payload.b;
      end
    end

    // No valid and no ready toward a core held in warm reset, nor toward an exit-tail member
    // whose delayed view has passed the EXIT answer and now shows the released leader's traffic
    logic open_core;

    assign open_core = !seq_repl_reset_i[c] && !seq_repl_ctrl_i[c].tail_hold;

    always_comb begin
      repl_core_rsp_o[c] = bundle;
      repl_core_rsp_o[c].aw_ready = bundle.aw_ready && open_core;
      repl_core_rsp_o[c].w_ready = bundle.w_ready && open_core;
      repl_core_rsp_o[c].ar_ready = bundle.ar_ready && open_core;
      repl_core_rsp_o[c].r_valid = bundle.r_valid && open_core;
      repl_core_rsp_o[c].b_valid = bundle.b_valid && open_core;
    end

    assign repl_core_sig_o[c] = delivered.sig;

    // AR ready as the core sees it for a window read. It takes the port's ready without the
    // address decode, which the exit arrivals repeat on the core's own request, so the
    // sequencer does not wait for the decode of the port's source.
    always_comb begin
      repl_win_ready_o[c] = 1'b1;
      case (slot)
        2'd0: repl_win_ready_o[c] = voted ? vote_repl_ready_i[0] : port_win_ready_i[source];
        2'd1:
        if (source < core_idx_t'(DELAY_PORTS))
          repl_win_ready_o[c] = ~tap1_q[source].complement_rail.ar_ready;
        2'd2:
        if (source < core_idx_t'(DELAY_PORTS))
          repl_win_ready_o[c] = ~tap2_q[source].complement_rail.ar_ready;
        default: ;
      endcase
    end

    // Checks on delayed taps
    // The undelayed tap is generated and checked on the same wires, so only the delay
    // lines are checked. Voted cores take R and B from the voted path, whose buffers check
    // their own parity, and the payload is checked only where the core takes a beat.
    logic delayed;
    logic r_par_error;
    logic b_par_error;

    assign delayed = slot != 2'd0;
    assign r_par_error = r_parity(selected.payload.r) != selected.payload.r_par;
    assign b_par_error = b_parity(selected.payload.b) != selected.payload.b_par;
    assign repl_err_parity_o[c] = delayed && !voted &&
        ((delivered.r_valid && r_par_error) || (delivered.b_valid && b_par_error));

    always_comb begin
      checked = '1;
      if (voted) begin
        checked.r_valid = 1'b0;
        checked.b_valid = 1'b0;
      end
    end

    assign repl_err_rail_o[c] =
        delayed && |(checked & ~(selected.true_rail ^ selected.complement_rail));

    // Quasi-static inputs
    assign repl_core_hart_id_o[c] = plat_repl_hart_id_i[source];

    always_comb begin
      case (seq_repl_ctrl_i[c].vector)
        VEC_RESTORE: repl_core_vector_o[c] = regs_repl_restore_i;
        VEC_OWNER: repl_core_vector_o[c] = plat_repl_vector_i[source];
        VEC_OWN: repl_core_vector_o[c] = plat_repl_vector_i[c];
        default: repl_core_vector_o[c] = plat_repl_vector_i[c];
      endcase
    end
  end

endmodule
