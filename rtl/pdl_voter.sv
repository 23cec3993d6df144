// Majority voter of the voted triple. It reads the stage-2 compare entries of the three
// members and selects the first live member, in slot order, that agrees with at least one
// other live member, following the majority voter of "Dynamic Lockstep Processors for
// Applications with Functional Safety Relevance" (section III). A member counts as live if it
// was live when it drove the outputs being judged. Live members disagreeing with the selected
// one are named and masked from the next cycle by the voter's own register. The selection is
// computed twice, the second copy in complement form from the controls of the sequencer's copy
// B, and checked two-rail. The push, the selection and the error flags leave in both forms, and
// the voted path and the error unit check each pair where they use it.
module pdl_voter
  import pdl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  vote_ctrl_t                         seq_vote_ctrl_i,
    input  vote_ctrl_t                         seq_vote_ctrl_n_i,
    input  logic        [NUM_ENTRIES-1:0][1:0] cmp_vote_pair_i,
    input  entry_mask_t                        cmp_vote_enable_i,
    input  logic                               cmp_vote_expect_i,
    output logic                               voter_path_push_o,
    output slot_t                              voter_path_select_o,
    output logic                               voter_path_push_n_o,
    output slot_t                              voter_path_select_n_o,
    output err_flags_t                         voter_err_o,
    output core_mask_t                         voter_err_live_o,
    output core_mask_t                         voter_seq_named_o,
    output voter_rail_t                        voter_err_n_o
);

  localparam int unsigned CTRL_W = $bits(vote_ctrl_t);
  localparam int unsigned RAIL_W = 3 * MAX_SLOTS + 4 + MAX_SLOTS * (CORE_IDX_W + 1) + CTRL_W;

  logic                       push_a;
  slot_t                      select_a;
  logic       [MAX_SLOTS-1:0] named_a;
  logic                       no_majority_a;
  logic       [MAX_SLOTS-1:0] mask_a;
  core_idx_t  [MAX_SLOTS-1:0] member_a;
  logic       [MAX_SLOTS-1:0] active_a;
  logic       [MAX_SLOTS-1:0] voting_a;
  logic                       push_n;
  slot_t                      select_n;
  logic       [MAX_SLOTS-1:0] named_n;
  logic                       no_majority_n;
  logic       [MAX_SLOTS-1:0] mask_n;
  core_idx_t  [MAX_SLOTS-1:0] member_n;
  logic       [MAX_SLOTS-1:0] active_n;
  logic       [MAX_SLOTS-1:0] silent_n;
  logic                       copy_error;
  core_mask_t                 group_cores;
  // The port and the holds are compared in the rail only
  /* verilator lint_off UNUSEDSIGNAL */
  vote_ctrl_t                 ctrl_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_b = ~seq_vote_ctrl_n_i;

  // Selection copies
  pdl_vote_select u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (seq_vote_ctrl_i.active),
      .flush_i        (seq_vote_ctrl_i.flush),
      .member_i       (seq_vote_ctrl_i.member),
      .live_i         (seq_vote_ctrl_i.live),
      .pair_i         (cmp_vote_pair_i),
      .enable_i       (cmp_vote_enable_i),
      .expect_i       (cmp_vote_expect_i),
      .push_o         (push_a),
      .select_o       (select_a),
      .named_o        (named_a),
      .no_majority_o  (no_majority_a),
      .mask_o         (mask_a),
      .judged_member_o(member_a),
      .judged_active_o(active_a),
      .voting_o       (voting_a)
  );

  pdl_vote_select_n u_select_n (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (ctrl_b.active),
      .flush_i          (ctrl_b.flush),
      .member_i         (ctrl_b.member),
      .live_i           (ctrl_b.live),
      .pair_i           (cmp_vote_pair_i),
      .enable_i         (cmp_vote_enable_i),
      .expect_i         (cmp_vote_expect_i),
      .push_n_o         (push_n),
      .select_n_o       (select_n),
      .named_n_o        (named_n),
      .no_majority_n_o  (no_majority_n),
      .mask_n_o         (mask_n),
      .judged_member_n_o(member_n),
      .judged_active_n_o(active_n),
      .silent_o         (silent_n)
  );

  pdl_vote_rail #(
      .WIDTH(RAIL_W)
  ) u_rail (
      .true_i({
        push_a,
        select_a,
        named_a,
        no_majority_a,
        mask_a,
        member_a,
        active_a,
        voting_a,
        seq_vote_ctrl_i
      }),
      .complement_i({
        push_n,
        select_n,
        named_n,
        no_majority_n,
        mask_n,
        member_n,
        active_n,
        silent_n,
        seq_vote_ctrl_n_i
      }),
      .error_o(copy_error)
  );

  // The voted path pushes only when both copies agree on it
  assign voter_path_push_o     = push_a;
  assign voter_path_select_o   = select_a;
  assign voter_path_push_n_o   = push_n;
  assign voter_path_select_n_o = select_n;

  // Group as the compare pairs saw it, a cycle before we judge their results
  logic group_seen_q;
  logic group_unseen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_seen_q   <= 1'b0;
      group_unseen_q <= 1'b1;
    end else begin
      group_seen_q   <= seq_vote_ctrl_i.active;
      group_unseen_q <= seq_vote_ctrl_n_i.active;
    end
  end

  // Cores behind the slots in the judged cycle
  // A no-majority names the live members, and while the group stands its isolated members
  // too, so that their ports light until the group dissolves.
  core_mask_t voting_cores;
  core_mask_t majority_cores;

  always_comb begin
    group_cores       = '0;
    voting_cores      = '0;
    voter_seq_named_o = '0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (active_a[k]) group_cores[member_a[k]] = 1'b1;
      if (voting_a[k]) voting_cores[member_a[k]] = 1'b1;
      if (named_a[k]) voter_seq_named_o[member_a[k]] = 1'b1;
    end
    majority_cores = group_seen_q ? group_cores : voting_cores;
  end

  // Members still voting, for the error unit's first record of a no-majority
  assign voter_err_live_o = voting_cores;

  // Error flags
  always_comb begin
    voter_err_o = '0;
    voter_err_o[ERR_OUTVOTE] = voter_seq_named_o;
    voter_err_o[ERR_NO_MAJORITY] = no_majority_a ? majority_cores : '0;
    if (copy_error) begin
      voter_err_o[ERR_CTRL_COPY] = (|active_a) ? group_cores : '1;
    end
  end

  // Complement flags, from the complement copy alone
  core_mask_t group_cores_n;
  core_mask_t voting_cores_n;
  core_mask_t named_cores_n;
  core_mask_t majority_cores_n;

  always_comb begin
    group_cores_n  = '1;
    voting_cores_n = '1;
    named_cores_n  = '1;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (!active_n[k]) group_cores_n[~member_n[k]] = 1'b0;
      if (!silent_n[k]) voting_cores_n[~member_n[k]] = 1'b0;
      if (!named_n[k]) named_cores_n[~member_n[k]] = 1'b0;
    end
    majority_cores_n = group_unseen_q ? voting_cores_n : group_cores_n;
  end

  assign voter_err_n_o = '{
          outvote: named_cores_n,
          no_majority: no_majority_n ? '1 : majority_cores_n,
          live: voting_cores_n
      };

endmodule
