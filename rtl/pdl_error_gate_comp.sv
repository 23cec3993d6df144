// Complement form of the answer gate. It judges the same reaction as the true form and drives
// "no hold" per port and per core where the true form drives "hold". It reads the unit flags before the
// error unit registers them, the voter's complement flags, the compare pairs and the table
// of the sequencer's copy B, and every term is a product of complements, so the two forms
// share no logic and no input net.
module pdl_error_gate_comp
  import pdl_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  err_flags_t   [ NUM_INPUTS-1:0]      unit_flags_i,
    input  core_mask_t                          outvote_n_i,
    input  core_mask_t                          no_majority_n_i,
    input  logic         [NUM_ENTRIES-1:0][1:0] cmp_pair_i,
    input  entry_mask_t                         cmp_enable_i,
    input  logic                                cmp_expect_i,
    input  group_table_t                        table_n_i,
    output core_mask_t                          hold_n_o,
    output core_mask_t                          core_hold_n_o
);

  // Table of copy B in true form
  group_table_t table_b;

  assign table_b = ~table_n_i;

  // Quiet cores per class, registered as the error unit registers its flags
  core_mask_t member_quiet_d;
  core_mask_t group_quiet_d;
  core_mask_t port_quiet_d;
  logic copy_quiet_d;

  always_comb begin
    member_quiet_d = '1;
    group_quiet_d = '1;
    port_quiet_d = '1;
    copy_quiet_d = 1'b1;
    for (int unsigned unit = 0; unit < NUM_INPUTS; unit++) begin
      for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
        member_quiet_d = member_quiet_d
            & (~unit_flags_i[unit][source] | {NUM_CORES{~ERR_MEMBER_MASK[source]}});
        group_quiet_d = group_quiet_d
            & (~unit_flags_i[unit][source] | {NUM_CORES{~ERR_GROUP_MASK[source]}});
      end
      port_quiet_d = port_quiet_d & ~unit_flags_i[unit][ERR_PAR_PORT];
      copy_quiet_d = copy_quiet_d & ~(|unit_flags_i[unit][ERR_CTRL_COPY]);
    end
  end

  core_mask_t member_quiet_q;
  core_mask_t group_quiet_q;
  core_mask_t port_quiet_q;
  logic copy_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_quiet_q <= '1;
      group_quiet_q <= '1;
      port_quiet_q <= '1;
      copy_quiet_q <= 1'b1;
    end else begin
      member_quiet_q <= member_quiet_d;
      group_quiet_q <= group_quiet_d;
      port_quiet_q <= port_quiet_d;
      copy_quiet_q <= copy_quiet_d;
    end
  end

  // The voter's outvote and no-majority flags of this cycle, in complement form
  core_mask_t member_quiet;
  core_mask_t group_quiet;

  assign member_quiet = member_quiet_q & outvote_n_i;
  assign group_quiet = group_quiet_q & no_majority_n_i;

  // Entries outside a triple, by the tables of the cycle their outputs entered the compare
  // and the cycle before
  core_mask_t  unvoted_cores;
  core_mask_t  unvoted_cores_q;
  entry_mask_t entry_unvoted_q;

  always_comb begin
    unvoted_cores = '1;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (table_b.group[group].state != GROUP_NONE && table_b.group[group].size == 2'd3) begin
        unvoted_cores = unvoted_cores & ~table_b.group[group].members;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unvoted_cores_q <= '1;
      entry_unvoted_q <= '1;
    end else begin
      unvoted_cores_q <= unvoted_cores;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        entry_unvoted_q[entry] <= unvoted_cores[entry_first(entry)] &
            unvoted_cores[entry_second(entry)] & unvoted_cores_q[entry_first(entry)] &
            unvoted_cores_q[entry_second(entry)];
      end
    end
  end

  // Quiet compare entries
  // A triple's mismatches are left to the voter, as in the true form.
  entry_mask_t mismatch_quiet;
  entry_mask_t code_quiet;

  always_comb begin
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      mismatch_quiet[entry] = ~cmp_enable_i[entry]
          | (cmp_pair_i[entry][1] ^ cmp_pair_i[entry][0]) | ~entry_unvoted_q[entry];
      code_quiet[entry] = ~cmp_enable_i[entry]
          | ~(cmp_pair_i[entry][1] ^ cmp_pair_i[entry][0])
          | ~(cmp_pair_i[entry][1] ^ cmp_expect_i);
    end
  end

  // Calm groups and quiet isolations
  // A group is calm when the true form would not ask for its safe state. Cores whose
  // isolation this form has asked for are settled no more until they leave their group.
  core_mask_t settled_q;
  logic [NUM_GROUPS-1:0] calm_d;
  core_mask_t isolate_quiet;

  always_comb begin
    isolate_quiet = '1;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      logic idle;
      core_mask_t members;
      core_mask_t live;
      core_mask_t unnamed;
      core_mask_t quiet_named;
      logic agree;
      logic few;
      logic single;
      logic calm;

      idle = table_b.group[group].state == GROUP_NONE || table_b.group[group].state == GROUP_SAFE;
      members = table_b.group[group].members;
      live = members & settled_q;

      // At most two live members
      few = 1'b1;
      for (int unsigned skip = 0; skip < NUM_CORES; skip++) begin
        few = few & ~(&(live | (core_mask_t'(1) << skip)));
      end

      unnamed = '1;
      agree = 1'b1;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        logic apart;
        apart = ~live[entry_first(entry)] | ~live[entry_second(entry)];
        unnamed[entry_first(entry)] = unnamed[entry_first(entry)] & (apart | code_quiet[entry]);
        unnamed[entry_second(entry)] = unnamed[entry_second(entry)] & (apart | code_quiet[entry]);
        agree = agree & (apart | mismatch_quiet[entry]);
      end

      quiet_named = (member_quiet | ~live) & unnamed;

      // At most one named core
      single = 1'b1;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        single = single & (quiet_named[entry_first(entry)] | quiet_named[entry_second(entry)]);
      end

      calm = copy_quiet_q & (&(group_quiet | ~members));
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        calm = calm & (port_quiet_q[core]
            | ~(live[core] | table_b.group[group].port == core_idx_t'(core)));
      end
      calm = calm & (few | single) & (~few | ((&quiet_named) & agree));

      calm_d[group] = idle | calm;
      isolate_quiet = isolate_quiet & ({NUM_CORES{idle | ~calm | few}} | quiet_named);
    end
  end

  // Hold until the group's reaction shows in the table
  logic [NUM_GROUPS-1:0] calm_q;
  core_mask_t free_cores;
  core_mask_t unowned;
  core_mask_t isolate_quiet_q;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      free_cores[core] = ~table_b.core[core].isolated & (~table_b.core[core].member
          | table_b.group[table_b.core[core].group_id].state == GROUP_SAFE);
      unowned[core] = 1'b1;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        unowned[core] = unowned[core] & (table_b.group[group].state == GROUP_NONE
            | table_b.group[group].port != core_idx_t'(core));
      end
    end
    core_hold_n_o = free_cores | (isolate_quiet_q & (isolate_quiet | unowned));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '1;
      calm_q <= '1;
      isolate_quiet_q <= '1;
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        settled_q[core] <= isolate_quiet[core] & (settled_q[core] | ~table_b.core[core].member);
      end
      isolate_quiet_q <= free_cores | (isolate_quiet_q & isolate_quiet);
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        calm_q[group] <= (calm_d[group] & calm_q[group])
            | table_b.group[group].state == GROUP_NONE
            | table_b.group[group].state == GROUP_SAFE;
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_CORES; port++) begin
      hold_n_o[port] = 1'b1;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        hold_n_o[port] = hold_n_o[port] & (table_b.group[group].state == GROUP_NONE
            | table_b.group[group].port != core_idx_t'(port) | (calm_d[group] & calm_q[group]));
      end
    end
  end

endmodule
