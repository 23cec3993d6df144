// Divergence detection in a triple as concurrent assertions, bound to the triple harness
module pdl_triple_sva
  import pdl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input core_out_t    [NUM_CORES-1:0]      core_out_i,
    input core_ctrl_t   [NUM_CORES-1:0]      core_ctrl_i,
    input core_cmp_t    [NUM_CORES-1:0]      desk_cmp_i,
    input entry_mask_t                       enable_i,
    input vote_ctrl_t                        vote_ctrl_i,
    input group_table_t                      table_i,
    input logic                              test_active_i,
    input logic         [          2:0]      test_entry_i,
    input logic         [MAX_SLOTS-1:0]      named_i,
    input logic         [MAX_SLOTS-1:0]      mask_i,
    input logic         [NUM_CORES-1:0][1:0] integrity_i,
    input logic         [NUM_CORES-1:0][1:0] availability_i
);

  localparam int unsigned NUM_PAIRS = 3;
  localparam int unsigned MASK_CHECK = 2 * NUM_PAIRS;
  localparam int unsigned NUM_CHECKS = 2 * NUM_PAIRS + 1;

  // Per check: cycles it was triggered and cycles it failed, read by the testbench
  int unsigned hits[NUM_CHECKS] = '{default: 0};
  int unsigned failures[NUM_CHECKS] = '{default: 0};
  int unsigned assumption_failures = 0;
  // Pair divergences judged with and without a member named, for the summary
  int unsigned outvotes = 0;
  int unsigned no_majorities = 0;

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
      for (int unsigned other = 0; other < NUM_CORES; other++) begin
        if (table_value.core[other].member
            && table_value.core[other].group_id == table_value.core[core].group_id) begin
          ports[other] = 1'b1;
        end
      end
    end
    return ports;
  endfunction

  function automatic logic all_in_error(logic [NUM_CORES-1:0][1:0] pins, core_mask_t ports);
    for (int unsigned port = 0; port < NUM_CORES; port++) begin
      if (ports[port] && pins[port] != 2'b00) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One of the two outvoted on the integrity pins, or both on the availability pins
  function automatic logic pair_shown(logic [NUM_CORES-1:0][1:0] integrity,
                                      logic [NUM_CORES-1:0][1:0] availability, core_mask_t first,
                                      core_mask_t second);
    return all_in_error(integrity, first) || all_in_error(integrity, second) ||
        (all_in_error(availability, first) && all_in_error(availability, second));
  endfunction

  function automatic int unsigned pair_first(int unsigned pair);
    return (pair == 2) ? 1 : 0;
  endfunction

  function automatic int unsigned pair_second(int unsigned pair);
    return (pair == 0) ? 1 : 2;
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking

  // Core outputs of the last two cycles, for the outputs at each core's slot tap
  logic [1:0] age_q;
  core_out_t [NUM_CORES-1:0] out_1_q;
  core_out_t [NUM_CORES-1:0] out_2_q;
  slot_t [NUM_CORES-1:0] slot_q;
  slot_t [NUM_CORES-1:0] tap;
  core_out_t [NUM_CORES-1:0] aligned;

  // Voted path controls of the last two cycles, the tables' lit ports of the last two, and
  // the activity of the last four
  vote_ctrl_t ctrl_1_q;
  vote_ctrl_t ctrl_2_q;
  logic active_3_q;
  logic active_4_q;
  core_mask_t [NUM_CORES-1:0] lit_now;
  core_mask_t [NUM_CORES-1:0] lit_1_q;
  core_mask_t [NUM_CORES-1:0] lit_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      out_1_q <= '0;
      out_2_q <= '0;
      slot_q <= '0;
      ctrl_1_q <= '0;
      ctrl_2_q <= '0;
      active_3_q <= 1'b0;
      active_4_q <= 1'b0;
      lit_1_q <= '0;
      lit_2_q <= '0;
    end else begin
      if (age_q != 2'd2) age_q <= age_q + 2'd1;
      out_1_q <= core_out_i;
      out_2_q <= out_1_q;
      for (int unsigned core = 0; core < NUM_CORES; core++) slot_q[core] <= core_ctrl_i[core].slot;
      ctrl_1_q <= vote_ctrl_i;
      ctrl_2_q <= ctrl_1_q;
      active_3_q <= ctrl_2_q.active;
      active_4_q <= active_3_q;
      lit_1_q <= lit_now;
      lit_2_q <= lit_1_q;
    end
  end

  // In the aligned cycle, slot k's core and its live and active bits come from the cycle it
  // drove its outputs, 2-k cycles earlier
  core_idx_t [MAX_SLOTS-1:0] drive_member;
  logic [MAX_SLOTS-1:0] drive_live;
  entry_mask_t matrix_diverge;
  entry_mask_t core_diverge;
  logic [NUM_PAIRS-1:0] matrix_pair;
  logic [NUM_PAIRS-1:0] core_pair;
  core_idx_t [NUM_PAIRS-1:0] first_core;
  core_idx_t [NUM_PAIRS-1:0] second_core;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      tap[core] = core_ctrl_i[core].slot;
      if (slot_q[core] == 2'd1 && core_ctrl_i[core].slot == 2'd0) tap[core] = 2'd1;
      case (tap[core])
        2'd0: aligned[core] = out_2_q[core];
        2'd1: aligned[core] = out_1_q[core];
        default: aligned[core] = core_out_i[core];
      endcase
      lit_now[core] = lit_ports(table_i, core);
    end
    drive_member = {vote_ctrl_i.member[2], ctrl_1_q.member[1], ctrl_2_q.member[0]};
    drive_live = {
      vote_ctrl_i.live[2] && vote_ctrl_i.active,
      ctrl_1_q.live[1] && ctrl_1_q.active,
      ctrl_2_q.live[0] && ctrl_2_q.active
    };
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      matrix_diverge[e] = enable_i[e] && desk_cmp_i[entry_first(e)] != desk_cmp_i[entry_second(e)];
      core_diverge[e] = age_q == 2'd2 && enable_i[e] &&
          bundles_differ(aligned[entry_first(e)], aligned[entry_second(e)]);
    end
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      int unsigned entry;
      first_core[pair] = drive_member[pair_first(pair)];
      second_core[pair] = drive_member[pair_second(pair)];
      entry = entry_index(first_core[pair], second_core[pair]);
      matrix_pair[pair] = drive_live[pair_first(pair)] && drive_live[pair_second(pair)] &&
          first_core[pair] != second_core[pair] && matrix_diverge[entry];
      core_pair[pair] = drive_live[pair_first(pair)] && drive_live[pair_second(pair)] &&
          first_core[pair] != second_core[pair] && core_diverge[entry];
    end
  end

  // Named slots stay out of the vote until the group's last judged cycle
  logic [MAX_SLOTS-1:0] judged_active;
  logic [MAX_SLOTS-1:0] named_mask_q;
  logic [NUM_PAIRS-1:0] still_voting;

  assign judged_active = {ctrl_2_q.active, active_3_q, active_4_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) named_mask_q <= '0;
    else
      named_mask_q <= (|judged_active) ?
          (named_mask_q | (named_i & {MAX_SLOTS{!vote_ctrl_i.flush}})) : '0;
  end

  always_comb begin
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      still_voting[pair] = !named_mask_q[pair_first(pair)] && !named_mask_q[pair_second(pair)];
    end
  end

  // Counts of triggers, taken in the judgment cycle
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
        if ($past(matrix_pair[pair], 2) && still_voting[pair]) begin
          hits[pair]++;
          if (named_i != '0) outvotes++;
          else no_majorities++;
        end
        if ($past(core_pair[pair], 2) && still_voting[pair]) hits[NUM_PAIRS+pair]++;
      end
      if (named_mask_q != '0) hits[MASK_CHECK]++;
    end
  end

  // Pins three cycles after the aligned cycle, on the ports the two cores lit in the table of
  // the cycle before the judgment
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    matrix_divergence_shown :
    assert property (disable iff (!rst_ni) matrix_pair[pair] ##2 still_voting[pair]
        |-> ##1 pair_shown(
        integrity_i,
        availability_i,
        lit_2_q[$past(
            first_core[pair], 3
        )],
        lit_2_q[$past(
            second_core[pair], 3)]
    ))
    else begin
      failures[pair]++;
      $error("slots %0d and %0d: matrix divergence not on the pins three cycles later", pair_first(
             pair), pair_second(pair));
    end

    core_divergence_shown :
    assert property (disable iff (!rst_ni) core_pair[pair] ##2 still_voting[pair]
        |-> ##1 pair_shown(
        integrity_i,
        availability_i,
        lit_2_q[$past(
            first_core[pair], 3
        )],
        lit_2_q[$past(
            second_core[pair], 3)]
    ))
    else begin
      failures[NUM_PAIRS+pair]++;
      $error("slots %0d and %0d: core divergence not on the pins five cycles after slot 0",
             pair_first(pair), pair_second(pair));
    end
  end

  named_slots_masked :
  assert property (disable iff (!rst_ni) mask_i == named_mask_q)
  else begin
    failures[MASK_CHECK]++;
    $error("the voter's mask %b differs from the slots it named %b", mask_i, named_mask_q);
  end

  // Environment of the proof
  members_distinct :
  assume property (disable iff (!rst_ni) !vote_ctrl_i.active || (
      vote_ctrl_i.member[0] != vote_ctrl_i.member[1] &&
      vote_ctrl_i.member[0] != vote_ctrl_i.member[2] &&
      vote_ctrl_i.member[1] != vote_ctrl_i.member[2]))
  else begin
    assumption_failures++;
    $error("voted path active with a core in two slots");
  end

  test_skips_enabled_entries :
  assume property (disable iff (!rst_ni)
      !(test_active_i && test_entry_i < 3'(NUM_ENTRIES) && enable_i[test_entry_i]))
  else begin
    assumption_failures++;
    $error("comparator self-test on an enabled entry");
  end

endmodule

bind pdl_triple_harness pdl_triple_sva u_triple_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .core_out_i    (core_out_i),
    .core_ctrl_i   (core_ctrl_i),
    .desk_cmp_i    (desk_cmp),
    .enable_i      (cmp_enable_i),
    .vote_ctrl_i   (vote_ctrl_i),
    .table_i       (seq_stat_i.table_q),
    .test_active_i (test_active),
    .test_entry_i  (test_entry),
    .named_i       (u_voter.u_select.named_o),
    .mask_i        (u_voter.u_select.mask_o),
    .integrity_i   (integrity_o),
    .availability_i(availability_o)
);
