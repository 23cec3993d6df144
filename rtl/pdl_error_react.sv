// Error reaction: turns the registered error flags into safe-state and isolation requests
// per group. A pair or a triple that has lost a member goes to the safe state on any
// integrity error of its members. A full triple isolates a single member named by the voter
// or by a member-level source and leaves plain mismatches to the voter.
module pdl_error_react
  import pdl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  err_flags_t                    flags_i,
    input  entry_mask_t                   cmp_mismatch_i,
    input  entry_mask_t                   cmp_code_i,
    input  group_table_t                  table_i,
    output logic         [NUM_GROUPS-1:0] safe_o,
    output core_mask_t                    isolate_o,
    output logic         [NUM_GROUPS-1:0] safe_now_o,
    output core_mask_t                    isolate_now_o
);

  function automatic logic [1:0] count_cores(core_mask_t mask);
    logic [1:0] count;
    count = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (mask[core] && count != 2'd3) count = count + 2'd1;
    end
    return count;
  endfunction

  // Named cores per class
  core_mask_t member_named;
  core_mask_t group_named;
  core_mask_t port_named;
  logic copy_error;

  always_comb begin
    member_named = '0;
    group_named  = '0;
    for (int unsigned source = 0; source < NUM_ERR_SRC; source++) begin
      if (ERR_MEMBER_MASK[source]) member_named = member_named | flags_i[source];
      if (ERR_GROUP_MASK[source]) group_named = group_named | flags_i[source];
    end
    port_named = flags_i[ERR_PAR_PORT];
    copy_error = |flags_i[ERR_CTRL_COPY];
  end

  // Cores whose isolation we asked for and the table does not show yet
  core_mask_t isolating_q;

  // Requests per group
  logic [NUM_GROUPS-1:0] safe_d;
  core_mask_t isolate_d;

  always_comb begin
    safe_d = '0;
    isolate_d = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      logic active;
      core_mask_t members;
      core_mask_t live;
      core_mask_t port;
      core_mask_t entry_named;
      core_mask_t named;
      logic entry_mismatch;
      logic full;
      logic safe;

      active = table_i.group[group].state != GROUP_NONE && table_i.group[group].state != GROUP_SAFE;
      members = table_i.group[group].members;
      live = members & ~isolating_q;
      port = core_mask_t'(1) << table_i.group[group].port;
      full = count_cores(live) == 2'd3;

      entry_named = '0;
      entry_mismatch = 1'b0;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (live[entry_first(entry)] && live[entry_second(entry)]) begin
          if (cmp_code_i[entry]) begin
            entry_named[entry_first(entry)]  = 1'b1;
            entry_named[entry_second(entry)] = 1'b1;
          end
          entry_mismatch = entry_mismatch | cmp_mismatch_i[entry];
        end
      end

      named = (member_named & live) | entry_named;
      safe  = copy_error || |(group_named & members) || |(port_named & (live | port));
      if (full) begin
        safe = safe || count_cores(named) > 2'd1;
      end else begin
        safe = safe || |named || entry_mismatch;
      end

      safe_d[group] = active && safe;
      if (active && !safe && full) isolate_d = isolate_d | named;
    end
  end

  assign safe_now_o = safe_d;
  assign isolate_now_o = isolate_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolating_q <= '0;
      safe_o <= '0;
      isolate_o <= '0;
    end else begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        isolating_q[core] <= isolate_d[core] || (isolating_q[core] && table_i.core[core].member);
      end
      safe_o <= safe_d;
      isolate_o <= isolate_d;
    end
  end

endmodule
