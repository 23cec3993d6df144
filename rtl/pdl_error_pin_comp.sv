// Complement-rail copy of the error pins. It holds "no error" per port where the true copy
// holds "error", and every term is written as a product of complements, so the two copies
// share no logic beyond their inputs. Its phase register resets to 1.
module pdl_error_pin_comp
  import pdl_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  err_flags_t   [ NUM_INPUTS-1:0]      unit_flags_i,
    input  err_flags_t                          fast_flags_i,
    input  logic         [NUM_ENTRIES-1:0][1:0] cmp_pair_i,
    input  entry_mask_t                         cmp_enable_i,
    input  logic                                cmp_expect_i,
    input  group_table_t                        table_i,
    input  core_mask_t                          integrity_clear_i,
    input  core_mask_t                          availability_clear_i,
    output logic                                phase_n_o,
    output core_mask_t                          integrity_ok_o,
    output core_mask_t                          availability_ok_o,
    output core_mask_t                          integrity_rail_o,
    output core_mask_t                          availability_rail_o
);

  // Source classes
  localparam logic [NUM_ERR_SRC-1:0] QUIET_AVAILABILITY = ~ERR_AVAILABILITY_MASK;
  localparam logic [NUM_ERR_SRC-1:0] QUIET_INTEGRITY = ERR_AVAILABILITY_MASK
      | (NUM_ERR_SRC'(1) << ERR_CTRL_COPY) | NUM_ERR_SRC'(1);

  // Unit flags per core and class, as "quiet" masks
  core_mask_t integrity_quiet_d;
  core_mask_t availability_quiet_d;
  logic copy_quiet_d;

  always_comb begin
    integrity_quiet_d = '1;
    availability_quiet_d = '1;
    copy_quiet_d = 1'b1;
    for (int unsigned unit = 0; unit < NUM_INPUTS; unit++) begin
      for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
        integrity_quiet_d = integrity_quiet_d
            & (~unit_flags_i[unit][source] | {NUM_CORES{QUIET_INTEGRITY[source]}});
        availability_quiet_d = availability_quiet_d
            & (~unit_flags_i[unit][source] | {NUM_CORES{QUIET_AVAILABILITY[source]}});
      end
      copy_quiet_d = copy_quiet_d & ~(|unit_flags_i[unit][ERR_CTRL_COPY]);
    end
  end

  core_mask_t integrity_quiet_q;
  core_mask_t availability_quiet_q;
  logic copy_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrity_quiet_q <= '1;
      availability_quiet_q <= '1;
      copy_quiet_q <= 1'b1;
    end else begin
      integrity_quiet_q <= integrity_quiet_d;
      availability_quiet_q <= availability_quiet_d;
      copy_quiet_q <= copy_quiet_d;
    end
  end

  // Voter flags, unregistered
  core_mask_t integrity_fast_quiet;
  core_mask_t availability_fast_quiet;

  always_comb begin
    integrity_fast_quiet = '1;
    availability_fast_quiet = '1;
    for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
      integrity_fast_quiet = integrity_fast_quiet
          & (~fast_flags_i[source] | {NUM_CORES{QUIET_INTEGRITY[source]}});
      availability_fast_quiet = availability_fast_quiet
          & (~fast_flags_i[source] | {NUM_CORES{QUIET_AVAILABILITY[source]}});
    end
  end

  // Ports left dark by each core
  core_mask_t [NUM_CORES-1:0] core_dark;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_dark[core] = ~(core_mask_t'(1) << core);
      if (table_i.core[core].member) begin
        core_dark[core] = core_dark[core] & ~table_i.group[table_i.core[core].group_id].members;
        core_dark[core][table_i.group[table_i.core[core].group_id].port] = 1'b0;
      end
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        if (!(table_i.group[group].state == GROUP_NONE
              || table_i.group[group].port != core_idx_t'(core))) begin
          core_dark[core] = core_dark[core] & ~table_i.group[group].members;
        end
      end
    end
  end

  // Ports left dark by a voter flag
  // The voter judges outputs driven up to four cycles before, and the pins light on the ports
  // of every core the group had in the cycle before the judgment, so we register the ports
  // here. A member released by the exit tail has left the core table but stays in its group's
  // member mask until the group dissolves. Through that mask its flag finds the members the
  // group still holds, and the group's port while the owner is a member or isolated.
  core_mask_t [NUM_GROUPS-1:0] group_free;
  core_mask_t [NUM_CORES-1:0] held_dark;
  core_mask_t [NUM_CORES-1:0] voter_dark;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      core_idx_t owner;
      owner = table_i.group[group].port;
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        group_free[group][core] = ~table_i.core[core].member
            | (table_i.core[core].group_id ^ 1'(group));
      end
      group_free[group][owner] = group_free[group][owner] & ~table_i.core[owner].member
          & ~table_i.core[owner].isolated;
    end
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      held_dark[core] = ~(core_mask_t'(1) << core);
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        held_dark[core] = held_dark[core] & (group_free[group]
            | {NUM_CORES{(table_i.group[group].state == GROUP_NONE
                          | (~table_i.group[group].members[core]
                             & (table_i.group[group].port != core_idx_t'(core))))
                         & (~table_i.core[core].member
                            | (table_i.core[core].group_id ^ 1'(group)))}});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voter_dark <= '1;
    end else begin
      voter_dark <= held_dark;
    end
  end

  // Entries outside a triple, by the tables of the cycle their outputs entered the compare
  // and the cycle before
  core_mask_t  unvoted_cores;
  core_mask_t  unvoted_cores_q;
  entry_mask_t entry_unvoted_q;

  always_comb begin
    unvoted_cores = '1;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (table_i.group[group].state != GROUP_NONE && table_i.group[group].size == 2'd3) begin
        unvoted_cores = unvoted_cores & ~table_i.group[group].members;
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

  // Compare entries
  // A mismatch of a triple entry counts as quiet here, and only its code errors darken a port.
  entry_mask_t entry_ok;
  core_mask_t  compare_ok;

  always_comb begin
    compare_ok = '1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_ok[entry] = ~cmp_enable_i[entry]
          | (~(cmp_pair_i[entry][1] ^ cmp_expect_i) & (cmp_pair_i[entry][0] ^ cmp_expect_i))
          | (~entry_unvoted_q[entry] & ~(cmp_pair_i[entry][1] ^ cmp_pair_i[entry][0]));
      compare_ok = compare_ok & ({NUM_CORES{entry_ok[entry]}} |
                                 (core_dark[entry_first(entry)] & core_dark[entry_second(entry)]));
    end
  end

  // Quiet ports
  core_mask_t integrity_quiet;
  core_mask_t availability_quiet;

  always_comb begin
    integrity_quiet = compare_ok & {NUM_CORES{copy_quiet_q}};
    availability_quiet = '1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      integrity_quiet = integrity_quiet & ({NUM_CORES{integrity_quiet_q[core]}} | core_dark[core])
          & ({NUM_CORES{integrity_fast_quiet[core]}} | voter_dark[core]);
      availability_quiet = availability_quiet
          & ({NUM_CORES{availability_quiet_q[core]}} | core_dark[core])
          & ({NUM_CORES{availability_fast_quiet[core]}} | voter_dark[core]);
    end
  end

  // Sticky "no error" and rails
  core_mask_t integrity_ok_d;
  core_mask_t availability_ok_d;
  core_mask_t integrity_ok_q;
  core_mask_t availability_ok_q;
  logic phase_n_q;
  core_mask_t integrity_rail_q;
  core_mask_t availability_rail_q;

  assign integrity_ok_d = integrity_quiet & (integrity_ok_q | integrity_clear_i);
  assign availability_ok_d = availability_quiet & (availability_ok_q | availability_clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrity_ok_q <= '1;
      availability_ok_q <= '1;
      phase_n_q <= 1'b1;
      integrity_rail_q <= '1;
      availability_rail_q <= '1;
    end else begin
      integrity_ok_q <= integrity_ok_d;
      availability_ok_q <= availability_ok_d;
      phase_n_q <= ~phase_n_q;
      integrity_rail_q <= {NUM_CORES{~phase_n_q}} & integrity_ok_d;
      availability_rail_q <= {NUM_CORES{~phase_n_q}} & availability_ok_d;
    end
  end

  assign phase_n_o = phase_n_q;
  assign integrity_ok_o = integrity_ok_q;
  assign availability_ok_o = availability_ok_q;
  assign integrity_rail_o = integrity_rail_q;
  assign availability_rail_o = availability_rail_q;

endmodule
