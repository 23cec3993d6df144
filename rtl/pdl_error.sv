// Error unit: gathers the flags of every unit, drives the safety-manager pins, keeps the
// sticky status and the first-error record, and asks the sequencer for safe states and
// isolations. Compare pairs and the voter's decisions reach the pins without a register of
// ours, everything else is registered once on the way in. It also answers SELFTEST window
// writes and runs the comparator self-test.
module pdl_error
  import pdl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic        [NUM_ENTRIES-1:0][1:0] cmp_err_pair_i,
    input  entry_mask_t                        cmp_err_enable_i,
    input  logic                               cmp_err_expect_i,
    input  logic        [NUM_ENTRIES-1:0][1:0] cmp_err_pair_q_i,
    input  entry_mask_t                        cmp_err_enable_q_i,
    input  logic                               cmp_err_expect_q_i,
    input  err_flags_t                         repl_err_i,
    input  err_flags_t                         port_err_i,
    input  err_flags_t                         voter_err_i,
    input  err_flags_t                         vote_err_i,
    input  err_flags_t                         seq_err_i,
    input  err_flags_t                         obs_err_i,
    input  err_flags_t                         fw_err_i,
    input  core_mask_t                         voter_err_named_i,
    input  core_mask_t                         voter_err_live_i,
    input  voter_rail_t                        voter_err_n_i,
    input  seq_stat_t                          seq_err_stat_i,
    input  group_table_t                       seq_err_table_n_i,
    // Shared structs: we read the self-test settings and our own commands only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               regs_err_cfg_i,
    input  cmd_t                               regs_err_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  win_req_t    [  NUM_CORES-1:0]      port_err_win_i,
    output win_rsp_t    [  NUM_CORES-1:0]      err_port_win_o,
    output core_mask_t                         err_port_hold_o,
    output core_mask_t                         err_port_hold_n_o,
    output err_seq_t                           err_seq_o,
    output core_mask_t                         err_seq_hold_n_o,
    output logic                               err_cmp_test_active_o,
    output logic        [            2:0]      err_cmp_test_entry_o,
    output cmp_vec_t                           err_cmp_test_pattern_o,
    output logic        [  NUM_CORES-1:0][1:0] err_sm_integrity_o,
    output logic        [  NUM_CORES-1:0][1:0] err_sm_availability_o,
    output logic        [            1:0]      err_sm_phase_o,
    output logic                               err_phase_o,
    output err_stat_t                          err_stat_o
);

  localparam int unsigned NUM_INPUTS = 8;

  // Voter decisions
  // Outvote and no majority skip our input register, like the compare pairs, because the
  // voter decides one cycle after the comparator and the pins must still follow at t+5.
  err_flags_t voter_fast;
  err_flags_t voter_slow;

  always_comb begin
    voter_fast = '0;
    voter_fast[ERR_OUTVOTE] = voter_err_i[ERR_OUTVOTE] | voter_err_named_i;
    voter_fast[ERR_NO_MAJORITY] = voter_err_i[ERR_NO_MAJORITY];
    voter_slow = voter_err_i;
    voter_slow[ERR_OUTVOTE] = '0;
    voter_slow[ERR_NO_MAJORITY] = '0;
  end

  // Voter flag rails
  // Each flag must come with its complement from the voter's complement copy in every cycle.
  // A core whose rails agree is named for ERR_CTRL_COPY, which reaches the pins one cycle
  // after the flag would have.
  core_mask_t voter_rail_cores;

  assign voter_rail_cores = ~(voter_fast[ERR_OUTVOTE] ^ voter_err_n_i.outvote)
      | ~(voter_fast[ERR_NO_MAJORITY] ^ voter_err_n_i.no_majority)
      | ~(voter_err_live_i ^ voter_err_n_i.live);

  // Our own flags
  core_mask_t selftest_fail_q;
  core_mask_t cst_fail_cores;
  err_flags_t own_flags;

  core_mask_t idle_fail_q;

  always_comb begin
    own_flags = '0;
    own_flags[ERR_SELFTEST] = selftest_fail_q;
    own_flags[ERR_CMP_SELFTEST] = cst_fail_cores | idle_fail_q;
    own_flags[ERR_CTRL_COPY] = voter_rail_cores;
  end

  err_flags_t [NUM_INPUTS-1:0] unit_flags;

  assign unit_flags = {
    own_flags, fw_err_i, obs_err_i, seq_err_i, vote_err_i, voter_slow, port_err_i, repl_err_i
  };

  // Entries of a triple
  // The results come a cycle after their outputs entered the compare, so we classify each
  // entry by the table of that cycle. A member released in an exit tail stays in its group's
  // member mask until the group dissolves, and we also take the cycle before, since the
  // outputs of a last member's answer cycle can enter the compare as its group dissolves.
  core_mask_t  triple_cores;
  core_mask_t  triple_cores_q;
  entry_mask_t cmp_voted;

  always_comb begin
    triple_cores = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (seq_err_stat_i.table_q.group[group].state != GROUP_NONE
          && seq_err_stat_i.table_q.group[group].size == 2'd3) begin
        triple_cores = triple_cores | seq_err_stat_i.table_q.group[group].members;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      triple_cores_q <= '0;
      cmp_voted <= '0;
    end else begin
      triple_cores_q <= triple_cores;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        cmp_voted[entry] <= triple_cores[entry_first(entry)] || triple_cores[entry_second(entry)] ||
            triple_cores_q[entry_first(entry)] || triple_cores_q[entry_second(entry)];
      end
    end
  end

  // Compare entries
  // A disagreement inside a triple, degraded or not, belongs to the voter (ERR_OUTVOTE or
  // ERR_NO_MAJORITY), so only pair entries name cores for ERR_MISMATCH. The reaction still
  // sees every mismatch.
  entry_mask_t cmp_mismatch;
  entry_mask_t cmp_code;
  core_mask_t  mismatch_cores;
  core_mask_t  code_cores;

  always_comb begin
    mismatch_cores = '0;
    code_cores = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      cmp_mismatch[entry] = cmp_err_enable_i[entry]
          && cmp_err_pair_i[entry][1] == cmp_err_pair_i[entry][0];
      cmp_code[entry] = cmp_err_enable_i[entry]
          && cmp_err_pair_i[entry][1] != cmp_err_pair_i[entry][0]
          && cmp_err_pair_i[entry][1] != cmp_err_expect_i;
      if (cmp_mismatch[entry] && !cmp_voted[entry]) begin
        mismatch_cores[entry_first(entry)]  = 1'b1;
        mismatch_cores[entry_second(entry)] = 1'b1;
      end
      if (cmp_code[entry]) begin
        code_cores[entry_first(entry)]  = 1'b1;
        code_cores[entry_second(entry)] = 1'b1;
      end
    end
  end

  // Entries not in use
  // The matrix feeds an entry that is not enabled its first core on both sides, so both of
  // its outputs must show the healthy pair in every cycle. The enable travels with the
  // data through the comparator, so forming, degrading and dissolving need no masking. The
  // entry under a comparator self-test is skipped in the cycles its pattern reaches each
  // output, because the self-test judges and reports those cycles itself. We register the
  // result to keep it off the compare pairs' path to the pins.
  entry_mask_t cst_selected;
  entry_mask_t cst_selected_q;
  entry_mask_t cst_selected_q2;
  entry_mask_t idle_bad;
  core_mask_t  idle_cores;

  always_comb begin
    idle_cores = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      cst_selected[entry] = err_cmp_test_active_o && err_cmp_test_entry_o == 3'(entry);
      idle_bad[entry] = (!cmp_err_enable_i[entry] && !cst_selected_q[entry]
          && cmp_err_pair_i[entry] != {cmp_err_expect_i, !cmp_err_expect_i})
          || (!cmp_err_enable_q_i[entry] && !cst_selected_q2[entry]
          && cmp_err_pair_q_i[entry] != {cmp_err_expect_q_i, !cmp_err_expect_q_i});
      if (idle_bad[entry]) begin
        idle_cores[entry_first(entry)]  = 1'b1;
        idle_cores[entry_second(entry)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cst_selected_q <= '0;
      cst_selected_q2 <= '0;
      idle_fail_q <= '0;
    end else begin
      cst_selected_q <= cst_selected;
      cst_selected_q2 <= cst_selected_q;
      idle_fail_q <= idle_cores;
    end
  end

  // Flags that reach the pins one cycle after they are raised
  err_flags_t fast_flags;

  always_comb begin
    fast_flags = voter_fast;
    fast_flags[ERR_MISMATCH] = mismatch_cores;
    fast_flags[ERR_CMP_CODE] = code_cores;
  end

  // Other flags, registered once
  err_flags_t  flags_d;
  err_flags_t  flags_q;
  err_flags_t  fast_flags_q;
  entry_mask_t cmp_mismatch_q;
  entry_mask_t cmp_code_q;

  always_comb begin
    flags_d = '0;
    for (int unsigned unit = 0; unit < NUM_INPUTS; unit++) begin
      flags_d = flags_d | unit_flags[unit];
    end
    flags_d[ERR_NONE] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
      fast_flags_q <= '0;
      cmp_mismatch_q <= '0;
      cmp_code_q <= '0;
    end else begin
      flags_q <= flags_d;
      fast_flags_q <= fast_flags;
      cmp_mismatch_q <= cmp_mismatch;
      cmp_code_q <= cmp_code;
    end
  end

  // Live members for the first record
  // The voter names a no-majority on every core its group was formed with, so that the
  // isolated members' ports light. The record names the lowest member still voting, which
  // the voter gives us for the judged cycle. A fault that leaves no voting core named keeps
  // the voter's cores, so the error is still recorded.
  core_mask_t majority_live;

  assign majority_live = ((voter_fast[ERR_NO_MAJORITY] & voter_err_live_i) != '0)
      ? voter_fast[ERR_NO_MAJORITY] & voter_err_live_i : voter_fast[ERR_NO_MAJORITY];

  // Flags for the status and the first record
  // The first record takes the fast flags in the cycle they are raised, so every stamp is
  // the cycle before the pins show the error.
  err_flags_t status_flags;
  err_flags_t first_flags;

  assign status_flags = flags_q | fast_flags_q;

  always_comb begin
    first_flags = flags_q | fast_flags;
    first_flags[ERR_NO_MAJORITY] = flags_q[ERR_NO_MAJORITY] | majority_live;
  end

  // Cycle counter
  // The low half reports its wrap one cycle ahead, so the two 24-bit halves count
  // without a 48-bit carry chain.
  localparam int unsigned HALF_W = STAMP_W / 2;

  logic [HALF_W-1:0] cycle_low_q;
  logic [HALF_W-1:0] cycle_high_q;
  logic cycle_wrap_q;
  logic [STAMP_W-1:0] cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_low_q  <= '0;
      cycle_high_q <= '0;
      cycle_wrap_q <= 1'b0;
    end else begin
      cycle_low_q <= cycle_low_q + HALF_W'(1);
      if (cycle_wrap_q) cycle_high_q <= cycle_high_q + HALF_W'(1);
      cycle_wrap_q <= cycle_low_q == {{(HALF_W - 1) {1'b1}}, 1'b0};
    end
  end

  assign cycle = {cycle_high_q, cycle_low_q};

  // Sticky status per source
  logic [NUM_ERR_SRC-1:0] sticky_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= '0;
    end else begin
      for (int unsigned source = 1; source < NUM_ERR_SRC; source++) begin
        sticky_q[source] <= (|status_flags[source])
            || (sticky_q[source] && !regs_err_cmd_i.err_clear[source]);
      end
    end
  end

  // First error
  logic first_valid;
  err_src_e first_source;
  core_idx_t first_core;
  logic [STAMP_W-1:0] first_stamp;

  pdl_error_first u_first (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flags_i (first_flags),
      .cycle_i (cycle),
      .rearm_i (regs_err_cmd_i.first_clear),
      .valid_o (first_valid),
      .source_o(first_source),
      .core_o  (first_core),
      .stamp_o (first_stamp)
  );

  // Pin copies
  logic phase;
  logic phase_n;
  core_mask_t port_integrity;
  core_mask_t port_availability;
  core_mask_t port_integrity_ok;
  core_mask_t port_availability_ok;
  core_mask_t integrity_true;
  core_mask_t availability_true;
  core_mask_t integrity_comp;
  core_mask_t availability_comp;

  (* keep_hierarchy = "yes" *)
  pdl_error_pin_true #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_pin_true (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .unit_flags_i        (unit_flags),
      .fast_flags_i        (voter_fast),
      .cmp_pair_i          (cmp_err_pair_i),
      .cmp_enable_i        (cmp_err_enable_i),
      .cmp_expect_i        (cmp_err_expect_i),
      .table_i             (seq_err_stat_i.table_q),
      .integrity_clear_i   (regs_err_cmd_i.integrity_clear),
      .availability_clear_i(regs_err_cmd_i.availability_clear),
      .phase_o             (phase),
      .integrity_o         (port_integrity),
      .availability_o      (port_availability),
      .integrity_rail_o    (integrity_true),
      .availability_rail_o (availability_true)
  );

  (* keep_hierarchy = "yes" *)
  pdl_error_pin_comp #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_pin_comp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .unit_flags_i        (unit_flags),
      .fast_flags_i        (voter_fast),
      .cmp_pair_i          (cmp_err_pair_i),
      .cmp_enable_i        (cmp_err_enable_i),
      .cmp_expect_i        (cmp_err_expect_i),
      .table_i             (seq_err_stat_i.table_q),
      .integrity_clear_i   (regs_err_cmd_i.integrity_clear),
      .availability_clear_i(regs_err_cmd_i.availability_clear),
      .phase_n_o           (phase_n),
      .integrity_ok_o      (port_integrity_ok),
      .availability_ok_o   (port_availability_ok),
      .integrity_rail_o    (integrity_comp),
      .availability_rail_o (availability_comp)
  );

  for (genvar port = 0; port < NUM_CORES; port++) begin : g_pins
    assign err_sm_integrity_o[port] = {integrity_true[port], integrity_comp[port]};
    assign err_sm_availability_o[port] = {availability_true[port], availability_comp[port]};
  end

  assign err_sm_phase_o = {phase, phase_n};
  assign err_phase_o = phase;

  // SELFTEST window writes, and their status cleared by ISO_RELEASE
  core_mask_t answer_q;
  core_mask_t tested_q;
  core_mask_t selftest_pass_q;
  core_mask_t selftest_mismatch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= '0;
      tested_q <= '0;
      selftest_fail_q <= '0;
      selftest_pass_q <= '0;
      selftest_mismatch_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_CORES; port++) begin
        logic request;
        logic match;

        request = port_err_win_i[port].valid && port_err_win_i[port].op == WIN_SELFTEST
            && !answer_q[port];
        match = port_err_win_i[port].data == regs_err_cfg_i.selftest_expect;
        answer_q[port] <= request;
        tested_q[port] <= request && seq_err_stat_i.untested[port] && match;
        selftest_fail_q[port] <= request && seq_err_stat_i.untested[port] && !match;
        if (request && seq_err_stat_i.untested[port]) begin
          selftest_pass_q[port] <= match;
          selftest_mismatch_q[port] <= !match;
        end else if (regs_err_cmd_i.iso_release[port]
                     && seq_err_stat_i.table_q.core[port].isolated) begin
          selftest_pass_q[port] <= 1'b0;
          selftest_mismatch_q[port] <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_CORES; port++) begin : g_answer
    assign err_port_win_o[port] = '{valid: answer_q[port], error: 1'b0, data: '0};
  end

  // Comparator self-test
  core_mask_t cst_busy_cores;
  logic cst_busy;
  logic cst_pass;
  logic cst_fail;
  logic cst_refused;

  pdl_error_cst u_cst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (regs_err_cmd_i.cst_start),
      .entry_i       (regs_err_cfg_i.cst_entry),
      .stat_i        (seq_err_stat_i),
      .cmp_pair_q_i  (cmp_err_pair_q_i),
      .cmp_enable_i  (cmp_err_enable_i),
      .cmp_enable_q_i(cmp_err_enable_q_i),
      .cmp_expect_i  (cmp_err_expect_i),
      .test_active_o (err_cmp_test_active_o),
      .test_entry_o  (err_cmp_test_entry_o),
      .test_pattern_o(err_cmp_test_pattern_o),
      .busy_cores_o  (cst_busy_cores),
      .busy_o        (cst_busy),
      .pass_o        (cst_pass),
      .fail_o        (cst_fail),
      .refused_o     (cst_refused),
      .fail_cores_o  (cst_fail_cores)
  );

  // Reaction
  logic [NUM_GROUPS-1:0] react_safe;
  core_mask_t react_isolate;

  pdl_error_react u_react (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flags_i       (status_flags),
      .cmp_mismatch_i(cmp_mismatch_q),
      .cmp_code_i    (cmp_code_q),
      .table_i       (seq_err_stat_i.table_q),
      .safe_o        (react_safe),
      .isolate_o     (react_isolate),
      // verilator lint_off PINCONNECTEMPTY
      .safe_now_o    (),
      .isolate_now_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Answer gate
  core_mask_t core_hold;

  (* keep_hierarchy = "yes" *)
  pdl_error_gate #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flags_i        (flags_q | fast_flags),
      .cmp_mismatch_i (cmp_mismatch & ~cmp_voted),
      .cmp_code_i     (cmp_code),
      .table_i        (seq_err_stat_i.table_q),
      .unit_flags_i   (unit_flags),
      .outvote_n_i    (voter_err_n_i.outvote),
      .no_majority_n_i(voter_err_n_i.no_majority),
      .cmp_pair_i     (cmp_err_pair_i),
      .cmp_enable_i   (cmp_err_enable_i),
      .cmp_expect_i   (cmp_err_expect_i),
      .table_n_i      (seq_err_table_n_i),
      .hold_o         (err_port_hold_o),
      .hold_n_o       (err_port_hold_n_o),
      .core_hold_o    (core_hold),
      .core_hold_n_o  (err_seq_hold_n_o)
  );

  assign err_seq_o = '{
          safe: react_safe,
          isolate: react_isolate,
          safe_release: regs_err_cmd_i.safe_release,
          iso_release: regs_err_cmd_i.iso_release,
          tested: tested_q,
          cst_busy: cst_busy_cores,
          hold: core_hold
      };

  // Status
  assign err_stat_o = '{
          sticky: sticky_q,
          integrity: port_integrity | ~port_integrity_ok,
          availability: port_availability | ~port_availability_ok,
          first_valid: first_valid,
          first_source: first_source,
          first_core: first_core,
          first_stamp: first_stamp,
          cycle: cycle,
          cst_busy: cst_busy,
          cst_pass: cst_pass,
          cst_fail: cst_fail,
          cst_refused: cst_refused,
          selftest_pass: selftest_pass_q,
          selftest_fail: selftest_mismatch_q
      };

endmodule
