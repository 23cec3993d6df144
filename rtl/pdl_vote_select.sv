// Majority selection of the voted triple, true copy
(* keep_hierarchy *)
module pdl_vote_select
  import pdl_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               active_i,
    input  logic                               flush_i,
    input  core_idx_t   [  MAX_SLOTS-1:0]      member_i,
    input  logic        [  MAX_SLOTS-1:0]      live_i,
    input  logic        [NUM_ENTRIES-1:0][1:0] pair_i,
    input  entry_mask_t                        enable_i,
    input  logic                               expect_i,
    output logic                               push_o,
    output slot_t                              select_o,
    output logic        [  MAX_SLOTS-1:0]      named_o,
    output logic                               no_majority_o,
    output logic        [  MAX_SLOTS-1:0]      mask_o,
    output core_idx_t   [  MAX_SLOTS-1:0]      judged_member_o,
    output logic        [  MAX_SLOTS-1:0]      judged_active_o,
    output logic        [  MAX_SLOTS-1:0]      voting_o
);

  // Cycles from a slot-0 output to its stage-2 compare result
  localparam int unsigned JUDGE_DELAY = 4;

  typedef struct packed {
    logic      active;
    core_idx_t member;
    logic      live;
  } slot_ctrl_t;

  logic [NUM_ENTRIES-1:0] entry_agree;
  logic [2:0] entry_01;
  logic [2:0] entry_02;
  logic [2:0] entry_12;
  slot_ctrl_t [MAX_SLOTS-1:0] judged;
  core_idx_t [MAX_SLOTS-1:0] member;
  logic [MAX_SLOTS-1:0] live;
  logic [MAX_SLOTS-1:0] slot_active;
  logic [MAX_SLOTS-1:0] voting;
  logic agree_01;
  logic agree_02;
  logic agree_12;
  logic vote_on;
  logic majority;
  logic [MAX_SLOTS-1:0] candidate;
  logic [MAX_SLOTS-1:0] agree_selected;
  logic [MAX_SLOTS-1:0] learned;
  logic [MAX_SLOTS-1:0] mask_q;
  logic [MAX_SLOTS-1:0] mask_d;
  logic mask_enable;

  // Controls of the judged cycle
  // The results we judge now come from outputs slot k drove JUDGE_DELAY - k cycles ago, so
  // each slot's live bit and core are delayed by as much. A member released in the exit tail
  // is then still judged on what it drove while locked.
  for (genvar k = 0; k < MAX_SLOTS; k++) begin : g_judged
    localparam int unsigned DEPTH = JUDGE_DELAY - k;

    slot_ctrl_t [DEPTH-1:0] pipe_q;
    slot_ctrl_t             current;

    assign current = '{active: active_i, member: member_i[k], live: live_i[k]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_q <= '0;
      end else begin
        pipe_q <= {pipe_q[DEPTH-2:0], current};
      end
    end

    assign judged[k] = pipe_q[DEPTH-1];
  end

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      member[k] = judged[k].member;
      live[k] = judged[k].live;
      slot_active[k] = judged[k].active;
    end
  end

  // Entry results
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      entry_agree[e] = enable_i[e] & (pair_i[e][1] ^ pair_i[e][0]) & (pair_i[e][1] ~^ expect_i);
    end
  end

  assign entry_01 = 3'(entry_index(member[0], member[1]));
  assign entry_02 = 3'(entry_index(member[0], member[2]));
  assign entry_12 = 3'(entry_index(member[1], member[2]));

  // Entry indexes are three bits wide, so both vectors are read as eight entries
  logic [7:0] agree_all;
  logic [7:0] enable_all;

  assign agree_all = 8'(entry_agree);
  assign enable_all = 8'(enable_i);

  assign agree_01 = agree_all[entry_01];
  assign agree_02 = agree_all[entry_02];
  assign agree_12 = agree_all[entry_12];

  // Members taking part. The path's flush stops the push only, so outputs driven before a
  // quiesce or safe state are still judged and named.
  assign voting = live & slot_active & ~mask_q;

  // While the entries of the voting members are disabled (reset, release) there is no vote.
  assign vote_on = (voting[0] & voting[1] & enable_all[entry_01]) |
                   (voting[0] & voting[2] & enable_all[entry_02]) |
                   (voting[1] & voting[2] & enable_all[entry_12]);

  // First member in slot order agreeing with another
  assign candidate[0] = voting[0] & ((voting[1] & agree_01) | (voting[2] & agree_02));
  assign candidate[1] = voting[1] & ((voting[0] & agree_01) | (voting[2] & agree_12));
  assign candidate[2] = voting[2] & ((voting[0] & agree_02) | (voting[1] & agree_12));

  always_comb begin
    if (candidate[0]) select_o = 2'd0;
    else if (candidate[1]) select_o = 2'd1;
    else select_o = 2'd2;
  end

  assign majority = vote_on & (|candidate);
  assign push_o = majority & ~flush_i;
  assign no_majority_o = vote_on & ~(|candidate);

  // Outvoted members
  always_comb begin
    agree_selected[0] = (select_o == 2'd0) | ((select_o == 2'd1) ? agree_01 : agree_02);
    agree_selected[1] = (select_o == 2'd1) | ((select_o == 2'd0) ? agree_01 : agree_12);
    agree_selected[2] = (select_o == 2'd2) | ((select_o == 2'd0) ? agree_02 : agree_12);
  end

  assign named_o = {MAX_SLOTS{majority}} & voting & ~agree_selected;

  // Own mask of named members, kept until the group's last judged cycle
  // Members named under a flush stay out of it. The judgments then still come from outputs
  // of before the flush, and a complement control the copy check has just flagged would
  // otherwise leave the two copies' masks apart until the group dissolves.
  assign learned = named_o & {MAX_SLOTS{~flush_i}};
  assign mask_d = (|slot_active) ? (mask_q | learned) : '0;
  assign mask_enable = !(|slot_active) || (|learned);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (mask_enable) begin
      mask_q <= mask_d;
    end
  end

  assign mask_o = mask_q;
  assign judged_member_o = member;
  assign judged_active_o = slot_active;
  assign voting_o = voting;

endmodule
