// Proof properties of divergence detection, in the single-expression form the prover takes
module pdl_detect_props
  import pdl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input core_out_t    [NUM_CORES-1:0]      core_out_i,
    input core_ctrl_t   [NUM_CORES-1:0]      core_ctrl_i,
    input core_cmp_t    [NUM_CORES-1:0]      desk_cmp_i,
    input entry_mask_t                       enable_i,
    input group_table_t                      table_i,
    input logic                              phase_i,
    input logic                              expect_comb_i,
    input logic                              expect_q_i,
    input core_cmp_t    [NUM_CORES-1:0]      desk_delay1_i,
    input core_cmp_t    [NUM_CORES-1:0]      desk_delay2_i,
    input entry_mask_t                       idle_bad_i,
    input core_mask_t                        idle_fail_i,
    input logic         [NUM_CORES-1:0][1:0] integrity_i
);

  // Payloads count only under their valid
  function automatic logic bundles_differ(core_out_t first, core_out_t second);
    return first.req.aw_valid != second.req.aw_valid
        || (first.req.aw_valid && first.req.aw != second.req.aw)
        || first.req.w_valid != second.req.w_valid
        || (first.req.w_valid && first.req.w != second.req.w)
        || first.req.ar_valid != second.req.ar_valid
        || (first.req.ar_valid && first.req.ar != second.req.ar)
        || first.req.r_ready != second.req.r_ready || first.req.b_ready != second.req.b_ready
        || first.halted != second.halted || first.wfi != second.wfi;
  endfunction

  // Members of a triple, whose disagreements the voter reports instead
  function automatic logic in_triple(group_table_t table_value, int unsigned core);
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (table_value.group[group].state != GROUP_NONE && table_value.group[group].size == 2'd3
          && table_value.group[group].members[core]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An error naming a core lights its own port and, for a member, every member's port
  function automatic core_mask_t lit_ports(group_table_t table_value, int unsigned core);
    core_mask_t ports;
    ports = core_mask_t'(1) << core;
    if (table_value.core[core].member) begin
      ports = ports | table_value.group[table_value.core[core].group_id].members;
    end
    return ports;
  endfunction

  // Core outputs of the last two cycles
  logic [1:0] age_q;
  core_out_t [NUM_CORES-1:0] out_1_q;
  core_out_t [NUM_CORES-1:0] out_2_q;
  slot_t [NUM_CORES-1:0] slot_q;
  slot_t [NUM_CORES-1:0] tap;
  core_out_t [NUM_CORES-1:0] aligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q   <= '0;
      out_1_q <= '0;
      out_2_q <= '0;
      slot_q  <= '0;
    end else begin
      if (age_q != 2'd2) age_q <= age_q + 2'd1;
      out_1_q <= core_out_i;
      out_2_q <= out_1_q;
      for (int unsigned core = 0; core < NUM_CORES; core++) slot_q[core] <= core_ctrl_i[core].slot;
    end
  end

  // Slot k runs k cycles behind slot 0
  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      // A core moving from slot 1 to slot 0 is read at its slot-1 tap for one more cycle
      tap[core] = core_ctrl_i[core].slot;
      if (slot_q[core] == 2'd1 && core_ctrl_i[core].slot == 2'd0) tap[core] = 2'd1;
      case (tap[core])
        2'd0: aligned[core] = out_2_q[core];
        2'd1: aligned[core] = out_1_q[core];
        default: aligned[core] = core_out_i[core];
      endcase
    end
  end

  // Divergences per entry and the ports they must light
  entry_mask_t matrix_diverge;
  entry_mask_t core_diverge;
  entry_mask_t matrix_1_q;
  entry_mask_t matrix_2_q;
  entry_mask_t core_1_q;
  entry_mask_t core_2_q;
  core_mask_t [NUM_ENTRIES-1:0] lit_now;
  core_mask_t [NUM_ENTRIES-1:0] lit_q;
  entry_mask_t triple_now;
  entry_mask_t triple_q;
  entry_mask_t paired_now;
  entry_mask_t paired_1_q;
  entry_mask_t paired_2_q;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    localparam int unsigned FIRST = entry_first(e);
    localparam int unsigned SECOND = entry_second(e);

    assign matrix_diverge[e] = enable_i[e] && desk_cmp_i[FIRST] != desk_cmp_i[SECOND];
    assign core_diverge[e] = age_q == 2'd2 && enable_i[e] && bundles_differ(
        aligned[FIRST], aligned[SECOND]
    );
    assign lit_now[e] = lit_ports(table_i, FIRST) | lit_ports(table_i, SECOND);
    assign triple_now[e] = in_triple(table_i, FIRST) || in_triple(table_i, SECOND);

    // A triple's outputs are judged with the members of the cycles they were driven in, so an
    // entry that reaches the compare in the cycle after its triple left the table is still
    // voted. This is the last compare of a degraded triple, one cycle after its dissolve.
    assign paired_now[e] = !triple_now[e] && !triple_q[e];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_1_q <= '0;
      matrix_2_q <= '0;
      core_1_q <= '0;
      core_2_q <= '0;
      lit_q <= '0;
      triple_q <= '0;
      paired_1_q <= '0;
      paired_2_q <= '0;
    end else begin
      matrix_1_q <= matrix_diverge;
      matrix_2_q <= matrix_1_q;
      core_1_q <= core_diverge;
      core_2_q <= core_1_q;
      lit_q <= lit_now;
      triple_q <= triple_now;
      paired_1_q <= paired_now;
      paired_2_q <= paired_1_q;
    end
  end

  core_mask_t matrix_want;
  core_mask_t core_want;

  always_comb begin
    matrix_want = '0;
    core_want   = '0;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      if (matrix_2_q[e] && paired_2_q[e]) matrix_want = matrix_want | lit_q[e];
      if (core_2_q[e] && paired_2_q[e]) core_want = core_want | lit_q[e];
    end
  end

`ifndef DETECT_IDLE
  // A divergence of the aligned core outputs is one at the matrix input
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_align
    core_divergence_reaches_matrix :
    assert property (@(posedge clk_i) !rst_ni || !core_diverge[e] || matrix_diverge[e]);
  end

  // Pins two cycles after the matrix input, four after the leading core, for entries outside
  // a triple in the compare cycle and the one before
  for (genvar port = 0; port < NUM_CORES; port++) begin : g_port
    matrix_divergence_shown :
    assert property (@(posedge clk_i) !rst_ni || !matrix_want[port] || integrity_i[port] == 2'b00);

    core_divergence_shown :
    assert property (@(posedge clk_i) !rst_ni || !core_want[port] || integrity_i[port] == 2'b00);
  end

  // Reachability of the checks above
  matrix_divergence_reached :
  cover property (@(posedge clk_i) rst_ni && matrix_want != '0);

  core_divergence_reached :
  cover property (@(posedge clk_i) rst_ni && core_want != '0);
`else
  // Entries not in use never report in a healthy matrix, whatever the enables and self-tests
  // do. The induction closes in one step with the assertions before the last (the phase
  // relations, the parity of the bundles held in the deskew and the check ahead of the error
  // unit's register) and with the comparators' healthy code taken from the code task. Without
  // that code the step had not finished after 25 minutes, as the solver then has to follow the
  // parity through every comparator's two-rail cells.
  expect_comb_against_phase :
  assert property (@(posedge clk_i) !rst_ni || expect_comb_i != phase_i);

  expect_q_with_phase :
  assert property (@(posedge clk_i) !rst_ni || expect_q_i == phase_i);

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    delay1_parity_closed :
    assert property (@(posedge clk_i) !rst_ni || desk_delay1_i[core].par == core_out_parity(
        desk_delay1_i[core].bundle
    ));

    delay2_parity_closed :
    assert property (@(posedge clk_i) !rst_ni || desk_delay2_i[core].par == core_out_parity(
        desk_delay2_i[core].bundle
    ));
  end

  idle_codes_healthy :
  assert property (@(posedge clk_i) !rst_ni || idle_bad_i == '0);

  idle_entries_quiet :
  assert property (@(posedge clk_i) !rst_ni || idle_fail_i == '0);
`endif

endmodule
