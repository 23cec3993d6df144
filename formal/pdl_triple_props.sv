// Proof properties of divergence detection in a triple, in the single-expression form the
// prover takes
module pdl_triple_props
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
    input logic         [MAX_SLOTS-1:0]      named_i,
    input logic         [MAX_SLOTS-1:0]      mask_i,
    input logic         [NUM_CORES-1:0][1:0] integrity_i,
    input logic         [NUM_CORES-1:0][1:0] availability_i
);

  localparam int unsigned NUM_PAIRS = 3;
  // Cycles from a slot-0 output to its judgment, and from the aligned cycle to the judgment
  localparam int unsigned JUDGE_DELAY = 4;
  localparam int unsigned ALIGN_DELAY = 2;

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

  // An error naming a core lights its own port and, for a member, the port of every core
  // its group still holds. A member released by the exit tail stays in the group's member
  // mask but is no longer held.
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

  function automatic int unsigned pair_first(int unsigned pair);
    return (pair == 2) ? 1 : 0;
  endfunction

  function automatic int unsigned pair_second(int unsigned pair);
    return (pair == 0) ? 1 : 2;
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

  // Divergences per entry in the aligned cycle, judged two cycles later
  entry_mask_t matrix_diverge;
  entry_mask_t core_diverge;
  entry_mask_t matrix_1_q;
  entry_mask_t matrix_2_q;
  entry_mask_t core_1_q;
  entry_mask_t core_2_q;

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    localparam int unsigned FIRST = entry_first(e);
    localparam int unsigned SECOND = entry_second(e);

    assign matrix_diverge[e] = enable_i[e] && desk_cmp_i[FIRST] != desk_cmp_i[SECOND];
    assign core_diverge[e] = age_q == 2'd2 && enable_i[e] && bundles_differ(
        aligned[FIRST], aligned[SECOND]
    );
  end

  // Voted path controls of the last four cycles, newest first, and the ports each core lit
  // in the table of the last cycle
  logic [JUDGE_DELAY:1] active_q;
  core_idx_t [JUDGE_DELAY:1][MAX_SLOTS-1:0] member_q;
  logic [JUDGE_DELAY:1][MAX_SLOTS-1:0] live_q;
  core_mask_t [NUM_CORES-1:0] lit_now;
  core_mask_t [NUM_CORES-1:0] lit_q;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) lit_now[core] = lit_ports(table_i, core);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_1_q <= '0;
      matrix_2_q <= '0;
      core_1_q <= '0;
      core_2_q <= '0;
      active_q <= '0;
      member_q <= '0;
      live_q <= '0;
      lit_q <= '0;
    end else begin
      matrix_1_q <= matrix_diverge;
      matrix_2_q <= matrix_1_q;
      core_1_q <= core_diverge;
      core_2_q <= core_1_q;
      active_q <= {active_q[JUDGE_DELAY-1:1], vote_ctrl_i.active};
      member_q <= {member_q[JUDGE_DELAY-1:1], vote_ctrl_i.member};
      live_q <= {live_q[JUDGE_DELAY-1:1], vote_ctrl_i.live};
      lit_q <= lit_now;
    end
  end

  // Slot k is judged with its core, activity and live bit of the cycle it drove the outputs,
  // JUDGE_DELAY - k cycles ago
  core_idx_t [MAX_SLOTS-1:0] judged_member;
  logic [MAX_SLOTS-1:0] judged_active;
  logic [MAX_SLOTS-1:0] judged_live;

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      judged_member[k] = member_q[JUDGE_DELAY-k][k];
      judged_active[k] = active_q[JUDGE_DELAY-k];
      judged_live[k]   = live_q[JUDGE_DELAY-k][k];
    end
  end

  // Slots the voter has named leave the vote from the next cycle until the group's last
  // judged cycle
  logic [MAX_SLOTS-1:0] named_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      named_mask_q <= '0;
    end else begin
      named_mask_q <= (|judged_active) ?
          (named_mask_q | (named_i & {MAX_SLOTS{!vote_ctrl_i.flush}})) : '0;
    end
  end

  // Members taking part in the vote. A flushed path is judged as any other.
  logic [MAX_SLOTS-1:0] voting;

  assign voting = judged_live & judged_active & ~named_mask_q;

  // Two voting slots of different cores that diverged in the aligned cycle, and the ports each
  // of them lights. The slots are judged with the controls of different cycles, so without
  // the sequencer's rule that members stay fixed one core could fill two of them.
  logic [NUM_PAIRS-1:0] matrix_pair;
  logic [NUM_PAIRS-1:0] core_pair;
  core_mask_t [NUM_PAIRS-1:0] lit_first;
  core_mask_t [NUM_PAIRS-1:0] lit_second;

  always_comb begin
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      int unsigned first;
      int unsigned second;
      int unsigned entry;
      logic distinct;
      first = pair_first(pair);
      second = pair_second(pair);
      entry = entry_index(judged_member[first], judged_member[second]);
      distinct = judged_member[first] != judged_member[second];
      matrix_pair[pair] = voting[first] && voting[second] && distinct && matrix_2_q[entry];
      core_pair[pair] = voting[first] && voting[second] && distinct && core_2_q[entry];
      lit_first[pair] = lit_q[judged_member[first]];
      lit_second[pair] = lit_q[judged_member[second]];
    end
  end

  logic [NUM_PAIRS-1:0] matrix_pair_q;
  logic [NUM_PAIRS-1:0] core_pair_q;
  core_mask_t [NUM_PAIRS-1:0] lit_first_q;
  core_mask_t [NUM_PAIRS-1:0] lit_second_q;
  logic [MAX_SLOTS-1:0] named_q;
  logic [MAX_SLOTS-1:0] voting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matrix_pair_q <= '0;
      core_pair_q <= '0;
      lit_first_q <= '0;
      lit_second_q <= '0;
      named_q <= '0;
      voting_q <= '0;
    end else begin
      matrix_pair_q <= matrix_pair;
      core_pair_q <= core_pair;
      lit_first_q <= lit_first;
      lit_second_q <= lit_second;
      named_q <= named_i;
      voting_q <= voting;
    end
  end

  // One of the two is outvoted and lights its ports' integrity pins, or neither has a
  // majority and both light their ports' availability pins
  logic [NUM_PAIRS-1:0] shown_integrity;
  logic [NUM_PAIRS-1:0] shown_availability;
  logic [NUM_PAIRS-1:0] shown;

  always_comb begin
    for (int unsigned pair = 0; pair < NUM_PAIRS; pair++) begin
      shown_integrity[pair] = all_in_error(integrity_i, lit_first_q[pair]) ||
          all_in_error(integrity_i, lit_second_q[pair]);
      shown_availability[pair] = all_in_error(availability_i, lit_first_q[pair]) &&
          all_in_error(availability_i, lit_second_q[pair]);
      shown[pair] = shown_integrity[pair] || shown_availability[pair];
    end
  end

  // Pins three cycles after the aligned cycle, five after slot 0 drove it
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    matrix_divergence_shown :
    assert property (@(posedge clk_i) !rst_ni || !matrix_pair_q[pair] || shown[pair]);

    core_divergence_shown :
    assert property (@(posedge clk_i) !rst_ni || !core_pair_q[pair] || shown[pair]);
  end

  // The voter leaves out exactly the slots it has named
  named_slots_masked :
  assert property (@(posedge clk_i) !rst_ni || mask_i == named_mask_q);

  // Reachability: each slot outvoted on a core divergence with its ports lit, and a
  // degraded triple's disagreement on the availability pins
  for (genvar k = 0; k < MAX_SLOTS; k++) begin : g_slot
    logic involved;
    core_mask_t lit;

    assign involved = k == 0 ? core_pair_q[0] || core_pair_q[1]
        : k == 1 ? core_pair_q[0] || core_pair_q[2] : core_pair_q[1] || core_pair_q[2];
    assign lit = (k == 2) ? lit_second_q[1] : (k == 0) ? lit_first_q[0] : lit_second_q[0];

    slot_outvote_reached :
    cover property (@(posedge clk_i) rst_ni && involved && named_q[k] && voting_q == '1
        && all_in_error(
        integrity_i, lit
    ));
  end

  degraded_disagreement_reached :
  cover property (@(posedge clk_i) rst_ni && (core_pair_q & shown_availability) != '0
      && voting_q != '1);

endmodule
