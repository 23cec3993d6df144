// Comparator self-test. On START we claim the two cores of the entry for one cycle, then
// refuse if either is in a group or in the running join, else drive both comparator inputs
// from the first core and walk a one over all CMP_W positions with a clean cycle between
// injections. The entry's registered pair must match on clean cycles and mismatch on
// injected ones; it arrives two cycles after the pattern.
module pdl_error_cst
  import pdl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic        [            2:0]      entry_i,
    // Shared struct: we read the group table and the running join only
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_stat_t                          stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_ENTRIES-1:0][1:0] cmp_pair_q_i,
    input  entry_mask_t                        cmp_enable_i,
    input  entry_mask_t                        cmp_enable_q_i,
    input  logic                               cmp_expect_i,
    output logic                               test_active_o,
    output logic        [            2:0]      test_entry_o,
    output cmp_vec_t                           test_pattern_o,
    output core_mask_t                         busy_cores_o,
    output logic                               busy_o,
    output logic                               pass_o,
    output logic                               fail_o,
    output logic                               refused_o,
    output core_mask_t                         fail_cores_o
);

  localparam int unsigned POS_W = $clog2(CMP_W + 1);
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(CMP_W);

  typedef enum logic [1:0] {
    CST_IDLE  = 2'd0,
    CST_CLAIM = 2'd1,
    CST_RUN   = 2'd2,
    CST_DRAIN = 2'd3
  } cst_state_e;

  cst_state_e state_q;
  cst_state_e state_d;
  logic [2:0] entry_q;
  logic [POS_W-1:0] position_q;
  logic inject_q;
  logic drain_q;
  logic [1:0] check_q;
  logic [1:0] injected_q;
  logic expect_q;
  logic fail_seen_q;
  logic pass_q;
  logic fail_q;
  logic refused_q;
  core_mask_t fail_cores_q;

  // Cores of the entry
  core_mask_t entry_cores;

  always_comb begin
    entry_cores = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry_q == 3'(entry)) begin
        entry_cores[entry_first(entry)]  = 1'b1;
        entry_cores[entry_second(entry)] = 1'b1;
      end
    end
  end

  // Refusal on the claim cycle
  // The claim comes two cycles after the START write. An entry that compares a group's
  // outputs in the cycle before the write, the write's cycle or the next, such as the held
  // compare after a degraded triple dissolves, shows them at its two enable stages and one
  // register of ours, and is refused as well.
  logic conflict;
  core_mask_t in_group;
  core_mask_t in_join;
  entry_mask_t enable_q2;
  logic [7:0] entry_in_use;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      in_group[core] = stat_i.table_q.core[core].member;
    end
    in_join  = (stat_i.join_state != JOIN_IDLE) ? (stat_i.call | stat_i.accepted) : '0;
    entry_in_use = 8'(cmp_enable_i) | 8'(cmp_enable_q_i) | 8'(enable_q2);
    conflict = |(entry_cores & (in_group | in_join)) || entry_in_use[entry_q];
  end

  // Check of the registered pair
  logic [1:0] pair;
  logic check_bad;
  logic fail_seen_d;
  logic finish;

  // The entry register is three bits wide, so the matrix is read as eight entries
  logic [7:0][1:0] pair_all;
  logic [7:0] enable_all;

  assign pair_all = 16'(cmp_pair_q_i);
  assign enable_all = 8'(cmp_enable_q_i);

  assign pair = pair_all[entry_q];
  assign check_bad = enable_all[entry_q]
      || (injected_q[1] ? (pair[1] != pair[0]) : (pair != {expect_q, ~expect_q}));
  assign fail_seen_d = fail_seen_q || (check_q[1] && check_bad);
  assign finish = state_q == CST_DRAIN && drain_q;

  // Sequence
  logic start_accept;
  logic run_last;

  assign start_accept = start_i && state_q == CST_IDLE && entry_i < 3'(NUM_ENTRIES);
  assign run_last = !inject_q && position_q == LAST_POS;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CST_IDLE:  if (start_accept) state_d = CST_CLAIM;
      CST_CLAIM: state_d = conflict ? CST_IDLE : CST_RUN;
      CST_RUN:   if (run_last) state_d = CST_DRAIN;
      CST_DRAIN: if (drain_q) state_d = CST_IDLE;
      default:   state_d = CST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q2 <= '0;
    end else begin
      enable_q2 <= cmp_enable_q_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CST_IDLE;
      entry_q <= '0;
      position_q <= '0;
      inject_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_accept) entry_q <= entry_i;
      if (state_q == CST_RUN) begin
        inject_q <= ~inject_q;
        if (inject_q) position_q <= position_q + POS_W'(1);
      end else begin
        inject_q   <= 1'b0;
        position_q <= '0;
      end
      drain_q <= state_q == CST_DRAIN && !drain_q;
    end
  end

  // Check pipeline, two cycles behind the pattern
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      injected_q <= '0;
      expect_q <= 1'b0;
      fail_seen_q <= 1'b0;
    end else begin
      check_q <= {check_q[0], state_q == CST_RUN};
      injected_q <= {injected_q[0], state_q == CST_RUN && inject_q};
      expect_q <= cmp_expect_i;
      if (state_q == CST_CLAIM) fail_seen_q <= 1'b0;
      else fail_seen_q <= fail_seen_d;
    end
  end

  // Status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
      fail_q <= 1'b0;
      refused_q <= 1'b0;
      fail_cores_q <= '0;
    end else begin
      fail_cores_q <= '0;
      if (state_q == CST_CLAIM) begin
        refused_q <= conflict;
        if (!conflict) begin
          pass_q <= 1'b0;
          fail_q <= 1'b0;
        end
      end
      if (start_i && !start_accept) refused_q <= 1'b1;
      if (finish) begin
        pass_q <= !fail_seen_d;
        fail_q <= fail_seen_d;
        if (fail_seen_d) fail_cores_q <= entry_cores;
      end
    end
  end

  // Walking one
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < CMP_W; bit_index++) begin
      test_pattern_o[bit_index] = state_q == CST_RUN && inject_q && position_q == POS_W'(bit_index);
    end
  end

  assign test_active_o = state_q == CST_RUN;
  assign test_entry_o = entry_q;
  assign busy_cores_o = (state_q != CST_IDLE) ? entry_cores : '0;

  // Status seen by a read
  // A read's access phase can fall in the claim cycle, two cycles after the START write, so
  // the claim shows its outcome at once rather than from its registers a cycle later.
  logic claim;
  logic claim_accept;
  logic claim_refuse;

  assign claim = state_q == CST_CLAIM;
  assign claim_accept = claim && !conflict;
  assign claim_refuse = claim && conflict;

  assign busy_o = state_q != CST_IDLE && !claim_refuse;
  assign pass_o = pass_q && !claim_accept;
  assign fail_o = fail_q && !claim_accept;
  assign refused_o = claim ? conflict : refused_q;
  assign fail_cores_o = fail_cores_q;

endmodule
