// Answer gate: a second reaction judges the flags of this cycle as the pins will show them, so
// an error judged in the cycle a group's EXIT answer would leave still holds the answer back.
// Both holds are formed twice, here from the error unit's own flags and the table of the
// sequencer's copy A, and in complement form by pdl_error_gate_comp from independent inputs.
// Each port reads both port hold rails and holds if either asks for it, and the sequencer's
// two copies read one rail of the isolation hold each.
module pdl_error_gate
  import pdl_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  err_flags_t                          flags_i,
    input  entry_mask_t                         cmp_mismatch_i,
    input  entry_mask_t                         cmp_code_i,
    input  group_table_t                        table_i,
    input  err_flags_t   [ NUM_INPUTS-1:0]      unit_flags_i,
    input  core_mask_t                          outvote_n_i,
    input  core_mask_t                          no_majority_n_i,
    input  logic         [NUM_ENTRIES-1:0][1:0] cmp_pair_i,
    input  entry_mask_t                         cmp_enable_i,
    input  logic                                cmp_expect_i,
    input  group_table_t                        table_n_i,
    output core_mask_t                          hold_o,
    output core_mask_t                          hold_n_o,
    output core_mask_t                          core_hold_o,
    output core_mask_t                          core_hold_n_o
);

  // True form
  // We keep each request until the group's reaction shows in the table. A safe request holds
  // the group's local read answer at its port. An isolation keeps the member from being
  // released by the exit, from the next cycle on, and a port owner already in the judgment
  // cycle, because the owner takes the answer first. A group in the safe state releases no
  // member, so its members drop their isolation hold, which also ends a disagreement of the
  // two forms that a fault on one form's inputs left behind.
  logic [NUM_GROUPS-1:0] gate_safe;
  core_mask_t gate_isolate;
  logic [NUM_GROUPS-1:0] gate_safe_q;
  core_mask_t gate_isolate_q;
  core_mask_t gate_owner;
  core_mask_t core_kept;

  pdl_error_react u_react_now (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flags_i       (flags_i),
      .cmp_mismatch_i(cmp_mismatch_i),
      .cmp_code_i    (cmp_code_i),
      .table_i       (table_i),
      // verilator lint_off PINCONNECTEMPTY
      .safe_o        (),
      .isolate_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .safe_now_o    (gate_safe),
      .isolate_now_o (gate_isolate)
  );

  always_comb begin
    hold_o = '0;
    gate_owner = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      core_idx_t port;
      port = table_i.group[group].port;
      if (table_i.group[group].state != GROUP_NONE) begin
        if (gate_safe[group] || gate_safe_q[group]) hold_o[port] = 1'b1;
        gate_owner[port] = 1'b1;
      end
    end
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_kept[core] = table_i.core[core].isolated || (table_i.core[core].member &&
          table_i.group[table_i.core[core].group_id].state != GROUP_SAFE);
    end
    core_hold_o = core_kept & (gate_isolate_q | (gate_isolate & gate_owner));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_safe_q <= '0;
      gate_isolate_q <= '0;
    end else begin
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        gate_safe_q[group] <= (gate_safe[group] || gate_safe_q[group]) &&
            table_i.group[group].state != GROUP_NONE &&
            table_i.group[group].state != GROUP_SAFE;
      end
      gate_isolate_q <= core_kept & (gate_isolate_q | gate_isolate);
    end
  end

  // Complement form
  (* keep_hierarchy = "yes" *)
  pdl_error_gate_comp #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_comp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .unit_flags_i   (unit_flags_i),
      .outvote_n_i    (outvote_n_i),
      .no_majority_n_i(no_majority_n_i),
      .cmp_pair_i     (cmp_pair_i),
      .cmp_enable_i   (cmp_enable_i),
      .cmp_expect_i   (cmp_expect_i),
      .table_n_i      (table_n_i),
      .hold_n_o       (hold_n_o),
      .core_hold_n_o  (core_hold_n_o)
  );

endmodule
