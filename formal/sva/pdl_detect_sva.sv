// Divergence detection as concurrent assertions, bound to the detection harness
module pdl_detect_sva
  import pdl_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input core_out_t    [  NUM_CORES-1:0]      core_out_i,
    input core_ctrl_t   [  NUM_CORES-1:0]      core_ctrl_i,
    input core_cmp_t    [  NUM_CORES-1:0]      desk_cmp_i,
    input entry_mask_t                         enable_i,
    input group_table_t                        table_i,
    input logic                                test_active_i,
    input logic         [            2:0]      test_entry_i,
    input core_cmp_t    [  NUM_CORES-1:0]      desk_delay1_i,
    input core_cmp_t    [  NUM_CORES-1:0]      desk_delay2_i,
    input logic                                phase_i,
    input entry_mask_t                         test_same_i,
    input entry_mask_t                         test_clean_i,
    input logic         [NUM_ENTRIES-1:0][1:0] pair_comb_i,
    input entry_mask_t                         idle_bad_i,
    input core_mask_t                          idle_fail_i,
    input logic         [  NUM_CORES-1:0][1:0] integrity_i
);

  localparam int unsigned NUM_CHECKS = 2 * NUM_ENTRIES + 4;
  localparam int unsigned IDLE_CHECK = 2 * NUM_ENTRIES;
  localparam int unsigned PARITY_CHECK = IDLE_CHECK + 1;
  localparam int unsigned CODE_CHECK = IDLE_CHECK + 2;
  localparam int unsigned SELF_CHECK = IDLE_CHECK + 3;

  // Per check: cycles it was triggered and cycles it failed, read by the testbench
  int unsigned hits[NUM_CHECKS] = '{default: 0};
  int unsigned failures[NUM_CHECKS] = '{default: 0};
  int unsigned assumption_failures = 0;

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

  function automatic core_mask_t lit_ports(group_table_t table_value, int unsigned core);
    core_mask_t ports;
    ports = core_mask_t'(1) << core;
    if (table_value.core[core].member) begin
      ports = ports | table_value.group[table_value.core[core].group_id].members;
    end
    return ports;
  endfunction

  function automatic logic in_triple(group_table_t table_value, int unsigned core);
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (table_value.group[group].state != GROUP_NONE && table_value.group[group].size == 2'd3
          && table_value.group[group].members[core]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic all_in_error(logic [NUM_CORES-1:0][1:0] pins, core_mask_t ports);
    for (int unsigned port = 0; port < NUM_CORES; port++) begin
      if (ports[port] && pins[port] != 2'b00) return 1'b0;
    end
    return 1'b1;
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking

  // Two cycles of history before the core-level checks start
  logic [1:0] age_q;
  core_out_t [NUM_CORES-1:0] out_1_q;
  core_out_t [NUM_CORES-1:0] out_2_q;
  slot_t [NUM_CORES-1:0] slot_q;
  slot_t [NUM_CORES-1:0] tap;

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

  core_mask_t [NUM_ENTRIES-1:0] lit_now;
  entry_mask_t triple_now;
  entry_mask_t triple_q;
  entry_mask_t paired_now;
  entry_mask_t matrix_diverge;
  entry_mask_t core_diverge;
  core_out_t [NUM_CORES-1:0] aligned;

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
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      lit_now[e] = lit_ports(table_i, entry_first(e)) | lit_ports(table_i, entry_second(e));
      triple_now[e] = in_triple(table_i, entry_first(e)) || in_triple(table_i, entry_second(e));
      // Still voted in the cycle after its triple left the table (last compare of a degraded
      // triple after its dissolve)
      paired_now[e] = !triple_now[e] && !triple_q[e];
      matrix_diverge[e] = enable_i[e] && desk_cmp_i[entry_first(e)] != desk_cmp_i[entry_second(e)];
      core_diverge[e] = age_q == 2'd2 && enable_i[e] &&
          bundles_differ(aligned[entry_first(e)], aligned[entry_second(e)]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) triple_q <= '0;
    else triple_q <= triple_now;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (matrix_diverge[e] && paired_now[e]) hits[e]++;
        if (core_diverge[e] && paired_now[e]) hits[NUM_ENTRIES+e]++;
      end
      if (enable_i != '1) hits[IDLE_CHECK]++;
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    matrix_divergence_shown :
    assert property (@(posedge clk_i) disable iff (!rst_ni) matrix_diverge[e] && paired_now[e]
        |-> ##2 all_in_error(integrity_i, $past(lit_now[e])))
    else begin
      failures[e]++;
      $error("entry %0d: matrix divergence not on the pins two cycles later", e);
    end

    core_divergence_shown :
    assert property (@(posedge clk_i) disable iff (!rst_ni) core_diverge[e] && paired_now[e]
        |-> ##2 all_in_error(integrity_i, $past(lit_now[e])))
    else begin
      failures[NUM_ENTRIES+e]++;
      $error("entry %0d: core divergence not on the pins four cycles after the leader", e);
    end
  end

  // Entries not in use never report in a healthy matrix
  idle_entries_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_fail_i == '0)
  else begin
    failures[IDLE_CHECK]++;
    $error("an entry not in use reported a bad code");
  end

  // Invariants of the idle-entry proof: the deskew holds parity-closed bundles, and no entry
  // that is not in use shows a bad code before the error unit's register
  logic delay_closed;

  always_comb begin
    delay_closed = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (desk_delay1_i[core].par != core_out_parity(desk_delay1_i[core].bundle)) begin
        delay_closed = 1'b0;
      end
      if (desk_delay2_i[core].par != core_out_parity(desk_delay2_i[core].bundle)) begin
        delay_closed = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (desk_delay1_i != '0 || desk_delay2_i != '0) hits[PARITY_CHECK]++;
      if (enable_i != '1) hits[CODE_CHECK]++;
    end
  end

  delay_parity_closed :
  assert property (disable iff (!rst_ni) delay_closed)
  else begin
    failures[PARITY_CHECK]++;
    $error("a deskew register holds a bundle that is not parity-closed");
  end

  idle_codes_healthy :
  assert property (disable iff (!rst_ni) idle_bad_i == '0)
  else begin
    failures[CODE_CHECK]++;
    $error("an entry not in use shows a bad code at the error unit's input");
  end

  // A comparator that compares a parity-closed bundle with itself shows the phase it saw, one
  // cycle later. The code task proves this on one comparator, and the idle task takes it as
  // given.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_code
    logic compared_self;

    assign compared_self = test_same_i[e] && test_clean_i[e] &&
        desk_cmp_i[entry_first(e)].par == core_out_parity(desk_cmp_i[entry_first(e)].bundle);

    always @(posedge clk_i) begin
      if (rst_ni && compared_self) hits[SELF_CHECK]++;
    end

    self_compare_healthy :
    assert property (disable iff (!rst_ni) compared_self
        |=> pair_comb_i[e] == {$past(phase_i), !$past(phase_i)})
    else begin
      failures[SELF_CHECK]++;
      $error("entry %0d: a bundle compared with itself gave a bad code", e);
    end
  end

  // Environment of the proof
  test_skips_enabled_entries :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(test_active_i && test_entry_i < 3'(NUM_ENTRIES) && enable_i[test_entry_i]))
  else begin
    assumption_failures++;
    $error("comparator self-test on an enabled entry");
  end

endmodule

bind pdl_detect_harness pdl_detect_sva u_detect_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_out_i   (core_out_i),
    .core_ctrl_i  (core_ctrl_i),
    .desk_cmp_i   (desk_cmp),
    .enable_i     (cmp_enable_i),
    .table_i      (seq_stat_i.table_q),
    .test_active_i(test_active),
    .test_entry_i (test_entry),
    .desk_delay1_i(u_deskew.delay1_q),
    .desk_delay2_i(u_deskew.delay2_q),
    .phase_i      (u_matrix.phase_q),
    .test_same_i  ({
      u_matrix.g_entry[5].u_comparator.test_same_i,
      u_matrix.g_entry[4].u_comparator.test_same_i,
      u_matrix.g_entry[3].u_comparator.test_same_i,
      u_matrix.g_entry[2].u_comparator.test_same_i,
      u_matrix.g_entry[1].u_comparator.test_same_i,
      u_matrix.g_entry[0].u_comparator.test_same_i
    }),
    .test_clean_i ({
      u_matrix.g_entry[5].u_comparator.test_pattern_i == '0,
      u_matrix.g_entry[4].u_comparator.test_pattern_i == '0,
      u_matrix.g_entry[3].u_comparator.test_pattern_i == '0,
      u_matrix.g_entry[2].u_comparator.test_pattern_i == '0,
      u_matrix.g_entry[1].u_comparator.test_pattern_i == '0,
      u_matrix.g_entry[0].u_comparator.test_pattern_i == '0
    }),
    .pair_comb_i  (pair_comb),
    .idle_bad_i   (u_error.idle_bad),
    .idle_fail_i  (u_error.idle_fail_q),
    .integrity_i  (integrity_o)
);
