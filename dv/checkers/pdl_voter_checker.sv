// Assertions on the majority voter
// The checker takes the whole control bundle and uses a few fields
/* verilator lint_off UNUSEDSIGNAL */
module pdl_voter_checker
  import pdl_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input vote_ctrl_t                         ctrl_i,
    input logic        [NUM_ENTRIES-1:0][1:0] pair_i,
    input entry_mask_t                        enable_i,
    input logic                               expect_i,
    input logic                               push_i,
    input slot_t                              select_i,
    input logic        [  MAX_SLOTS-1:0]      named_i,
    input core_mask_t                         named_cores_i,
    input err_flags_t                         err_i
);
  /* verilator lint_on UNUSEDSIGNAL */
  timeunit 1ns;
  timeprecision 1ps;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned JUDGE_DELAY = 4;

  vote_ctrl_t [JUDGE_DELAY:1] ctrl_q;
  logic [MAX_SLOTS-1:0] judged_live;
  logic [MAX_SLOTS-1:0] judged_active;
  core_idx_t [MAX_SLOTS-1:0] judged_member;
  logic [MAX_SLOTS-1:0] masked_q;
  logic [MAX_SLOTS-1:0] voting;
  logic selected_backed;
  logic first_backed;
  int failures = 0;

  // Controls of the cycle each slot drove the judged outputs, 4 - k cycles back for slot k
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctrl_q <= '0;
    else ctrl_q <= {ctrl_q[JUDGE_DELAY-1:1], ctrl_i};
  end

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      judged_live[k]   = ctrl_q[JUDGE_DELAY-k].live[k];
      judged_active[k] = ctrl_q[JUDGE_DELAY-k].active;
      judged_member[k] = ctrl_q[JUDGE_DELAY-k].member[k];
    end
  end

  // Own record of named members
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) masked_q <= '0;
    else if (judged_active == '0) masked_q <= '0;
    else if (!ctrl_i.flush) masked_q <= masked_q | named_i;
  end

  // A flushed path is judged as any other, it only takes no push
  assign voting = judged_live & judged_active & ~masked_q;

  function automatic logic agree(int unsigned a, int unsigned b);
    int unsigned e;
    e = entry_index(32'(judged_member[a]), 32'(judged_member[b]));
    return enable_i[e] && (pair_i[e] == {expect_i, !expect_i});
  endfunction

  // Computed outside the properties so that the assertions see sampled values
  always_comb begin
    selected_backed = 1'b0;
    first_backed = 1'b0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (k != 32'(select_i) && select_i < 2'd3 && voting[k] && agree(32'(select_i), k)) begin
        selected_backed = 1'b1;
      end
      if (k != 0 && voting[0] && voting[k] && agree(0, k)) first_backed = 1'b1;
    end
  end

  a_push_majority :
  assert property (push_i |-> select_i < 2'd3 && voting[select_i] && selected_backed)
  else begin
    failures++;
    $error("push without a majority of voting members");
  end

  a_named_not_selected :
  assert property (push_i |-> !masked_q[select_i] && !named_i[select_i])
  else begin
    failures++;
    $error("a named member was selected");
  end

  a_named_voting :
  assert property ((named_i & ~voting) == '0)
  else begin
    failures++;
    $error("a member that does not vote was named");
  end

  a_named_only_with_push :
  assert property (named_i != '0 |-> push_i || ctrl_i.flush)
  else begin
    failures++;
    $error("member named without a vote");
  end

  a_no_push_flushed :
  assert property (ctrl_i.flush |-> !push_i)
  else begin
    failures++;
    $error("push into a flushed path");
  end

  a_outvote_flag :
  assert property (err_i[ERR_OUTVOTE] == named_cores_i)
  else begin
    failures++;
    $error("outvote flag does not name the named cores");
  end

  // Named slots map to the cores they had when they drove the judged outputs
  core_mask_t named_expected;

  always_comb begin
    named_expected = '0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (named_i[k]) named_expected[judged_member[k]] = 1'b1;
    end
  end

  a_named_cores :
  assert property (named_cores_i == named_expected)
  else begin
    failures++;
    $error("named cores are not the judged members of the named slots");
  end

  a_no_push_on_no_majority :
  assert property (err_i[ERR_NO_MAJORITY] != '0 |-> !push_i)
  else begin
    failures++;
    $error("push together with no majority");
  end

  a_first_in_slot_order :
  assert property (push_i && select_i != 2'd0 |-> !first_backed)
  else begin
    failures++;
    $error("a later slot was selected ahead of slot 0");
  end

  a_copies :
  assert property (err_i[ERR_CTRL_COPY] == '0)
  else begin
    failures++;
    $error("voter selection copies disagree");
  end

  c_outvote :
  cover property (named_i != '0);
  c_no_majority :
  cover property (err_i[ERR_NO_MAJORITY] != '0);

endmodule

bind pdl_voter pdl_voter_checker u_voter_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctrl_i       (seq_vote_ctrl_i),
    .pair_i       (cmp_vote_pair_i),
    .enable_i     (cmp_vote_enable_i),
    .expect_i     (cmp_vote_expect_i),
    .push_i       (voter_path_push_o),
    .select_i     (voter_path_select_o),
    .named_i      (named_a),
    .named_cores_i(voter_seq_named_o),
    .err_i        (voter_err_o)
);
