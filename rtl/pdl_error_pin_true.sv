// True-rail copy of the error pins. We OR the unit flags per core and class, spread them
// over the ports of the core's group and hold them per port until APB clears them. Compare
// pairs and the voter's flags come in unregistered, so a divergence reaches the pin register
// in the cycle the comparator or the voter shows it. pdl_error_pin_comp computes the
// complement rails from its own logic.
module pdl_error_pin_true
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
    output logic                                phase_o,
    output core_mask_t                          integrity_o,
    output core_mask_t                          availability_o,
    output core_mask_t                          integrity_rail_o,
    output core_mask_t                          availability_rail_o
);

  // Source classes
  localparam logic [NUM_ERR_SRC-1:0] GLOBAL_SOURCES = NUM_ERR_SRC'(1) << ERR_CTRL_COPY;
  localparam logic [NUM_ERR_SRC-1:0] AVAILABILITY_SOURCES = ERR_AVAILABILITY_MASK;
  localparam logic [NUM_ERR_SRC-1:0] INTEGRITY_SOURCES =
      ~(AVAILABILITY_SOURCES | GLOBAL_SOURCES | NUM_ERR_SRC'(1));

  // Unit flags per core and class
  core_mask_t integrity_core_d;
  core_mask_t availability_core_d;
  logic global_d;

  always_comb begin
    integrity_core_d = '0;
    availability_core_d = '0;
    global_d = 1'b0;
    for (int unsigned unit = 0; unit < NUM_INPUTS; unit++) begin
      for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
        if (INTEGRITY_SOURCES[source]) begin
          integrity_core_d = integrity_core_d | unit_flags_i[unit][source];
        end
        if (AVAILABILITY_SOURCES[source]) begin
          availability_core_d = availability_core_d | unit_flags_i[unit][source];
        end
        if (GLOBAL_SOURCES[source]) begin
          global_d = global_d | (|unit_flags_i[unit][source]);
        end
      end
    end
  end

  core_mask_t integrity_core_q;
  core_mask_t availability_core_q;
  logic global_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrity_core_q <= '0;
      availability_core_q <= '0;
      global_q <= 1'b0;
    end else begin
      integrity_core_q <= integrity_core_d;
      availability_core_q <= availability_core_d;
      global_q <= global_d;
    end
  end

  // Voter flags, unregistered
  core_mask_t integrity_fast;
  core_mask_t availability_fast;

  always_comb begin
    integrity_fast = '0;
    availability_fast = '0;
    for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
      if (INTEGRITY_SOURCES[source]) begin
        integrity_fast = integrity_fast | fast_flags_i[source];
      end
      if (AVAILABILITY_SOURCES[source]) begin
        availability_fast = availability_fast | fast_flags_i[source];
      end
    end
  end

  // Ports lit by each core
  // A flag naming the core whose port carries a group lights the whole group, because
  // port units report by port index and the owner may have been isolated.
  core_mask_t [NUM_CORES-1:0] core_ports;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_ports[core] = core_mask_t'(1) << core;
      if (table_i.core[core].member) begin
        core_ports[core] = core_ports[core] | table_i.group[table_i.core[core].group_id].members;
        core_ports[core][table_i.group[table_i.core[core].group_id].port] = 1'b1;
      end
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        if (table_i.group[group].state != GROUP_NONE
            && table_i.group[group].port == core_idx_t'(core)) begin
          core_ports[core] = core_ports[core] | table_i.group[group].members;
        end
      end
    end
  end

  // Ports lit by a voter flag
  // The voter judges outputs driven up to four cycles before, and the pins light on the ports
  // of every core the group had in the cycle before the judgment, so we register the ports
  // here. A member released by the exit tail has left the core table but stays in its group's
  // member mask until the group dissolves. Through that mask its flag finds the members the
  // group still holds, and the group's port while the owner is a member or isolated.
  core_mask_t [NUM_GROUPS-1:0] group_held;
  core_mask_t [NUM_CORES-1:0] held_ports;
  core_mask_t [NUM_CORES-1:0] voter_ports;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      core_idx_t owner;
      owner = table_i.group[group].port;
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        group_held[group][core] = table_i.core[core].member
            && table_i.core[core].group_id == 1'(group);
      end
      if (table_i.core[owner].member || table_i.core[owner].isolated) begin
        group_held[group][owner] = 1'b1;
      end
    end
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      held_ports[core] = core_mask_t'(1) << core;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        if ((table_i.group[group].state != GROUP_NONE && (table_i.group[group].members[core]
            || table_i.group[group].port == core_idx_t'(core)))
            || (table_i.core[core].member && table_i.core[core].group_id == 1'(group))) begin
          held_ports[core] = held_ports[core] | group_held[group];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voter_ports <= '0;
    end else begin
      voter_ports <= held_ports;
    end
  end

  // Entries of a triple, by the tables of the cycle their outputs entered the compare and
  // the cycle before
  core_mask_t  triple_cores;
  core_mask_t  triple_cores_q;
  entry_mask_t entry_voted_q;

  always_comb begin
    triple_cores = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (table_i.group[group].state != GROUP_NONE && table_i.group[group].size == 2'd3) begin
        triple_cores = triple_cores | table_i.group[group].members;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      triple_cores_q <= '0;
      entry_voted_q  <= '0;
    end else begin
      triple_cores_q <= triple_cores;
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        entry_voted_q[e] <= triple_cores[entry_first(e)] | triple_cores[entry_second(e)] |
            triple_cores_q[entry_first(e)] | triple_cores_q[entry_second(e)];
      end
    end
  end

  // Compare entries
  // A triple entry lights the pins on a code error only. Its mismatches are the voter's
  // to report, and ERR_NO_MAJORITY must leave the integrity pins alone.
  entry_mask_t entry_error;
  core_mask_t  compare_ports;

  always_comb begin
    compare_ports = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_error[entry] = cmp_enable_i[entry]
          & ((cmp_pair_i[entry][1] ^ cmp_expect_i) | ~(cmp_pair_i[entry][0] ^ cmp_expect_i))
          & ~(entry_voted_q[entry] & ~(cmp_pair_i[entry][1] ^ cmp_pair_i[entry][0]));
      if (entry_error[entry]) begin
        compare_ports = compare_ports | core_ports[entry_first(entry)] |
            core_ports[entry_second(entry)];
      end
    end
  end

  // New errors per port
  core_mask_t integrity_new;
  core_mask_t availability_new;

  always_comb begin
    integrity_new = compare_ports | {NUM_CORES{global_q}};
    availability_new = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (integrity_core_q[core]) integrity_new = integrity_new | core_ports[core];
      if (integrity_fast[core]) integrity_new = integrity_new | voter_ports[core];
      if (availability_core_q[core]) availability_new = availability_new | core_ports[core];
      if (availability_fast[core]) availability_new = availability_new | voter_ports[core];
    end
  end

  // Sticky errors and rails
  core_mask_t integrity_d;
  core_mask_t availability_d;
  core_mask_t integrity_q;
  core_mask_t availability_q;
  logic phase_q;
  core_mask_t integrity_rail_q;
  core_mask_t availability_rail_q;

  assign integrity_d = integrity_new | (integrity_q & ~integrity_clear_i);
  assign availability_d = availability_new | (availability_q & ~availability_clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrity_q <= '0;
      availability_q <= '0;
      phase_q <= 1'b0;
      integrity_rail_q <= '0;
      availability_rail_q <= '0;
    end else begin
      integrity_q <= integrity_d;
      availability_q <= availability_d;
      phase_q <= ~phase_q;
      integrity_rail_q <= {NUM_CORES{~phase_q}} & ~integrity_d;
      availability_rail_q <= {NUM_CORES{~phase_q}} & ~availability_d;
    end
  end

  assign phase_o = phase_q;
  assign integrity_o = integrity_q;
  assign availability_o = availability_q;
  assign integrity_rail_o = integrity_rail_q;
  assign availability_rail_o = availability_rail_q;

endmodule
