// Majority selection of the voted triple, complement copy
(* keep_hierarchy *)
module pdl_vote_select_n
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
    output logic                               push_n_o,
    output slot_t                              select_n_o,
    output logic        [  MAX_SLOTS-1:0]      named_n_o,
    output logic                               no_majority_n_o,
    output logic        [  MAX_SLOTS-1:0]      mask_n_o,
    output core_idx_t   [  MAX_SLOTS-1:0]      judged_member_n_o,
    output logic        [  MAX_SLOTS-1:0]      judged_active_n_o,
    output logic        [  MAX_SLOTS-1:0]      silent_o
);

  // Cycles from a slot-0 output to its stage-2 compare result
  localparam int unsigned JUDGE_DELAY = 4;

  typedef struct packed {
    logic      active_n;
    core_idx_t member_n;
    logic      live_n;
  } slot_ctrl_n_t;

  logic [NUM_ENTRIES-1:0] entry_differ;
  logic [2:0] entry_01;
  logic [2:0] entry_02;
  logic [2:0] entry_12;
  slot_ctrl_n_t [MAX_SLOTS-1:0] judged_n;
  core_idx_t [MAX_SLOTS-1:0] member;
  logic [MAX_SLOTS-1:0] live_n;
  logic [MAX_SLOTS-1:0] slot_active_n;
  logic [MAX_SLOTS-1:0] silent;
  logic differ_01;
  logic differ_02;
  logic differ_12;
  logic vote_off;
  logic [MAX_SLOTS-1:0] rejected;
  logic no_candidate;
  logic minority_n;
  logic [MAX_SLOTS-1:0] differ_selected;
  logic [MAX_SLOTS-1:0] learned_n;
  logic [MAX_SLOTS-1:0] mask_n_q;
  logic [MAX_SLOTS-1:0] mask_n_d;
  logic mask_enable;

  // Controls of the judged cycle, complement form
  // The results we judge now come from outputs slot k drove JUDGE_DELAY - k cycles ago, so
  // each slot's live bit and core are delayed by as much. A member released in the exit tail
  // is then still judged on what it drove while locked.
  for (genvar k = 0; k < MAX_SLOTS; k++) begin : g_judged
    localparam int unsigned DEPTH = JUDGE_DELAY - k;

    slot_ctrl_n_t [DEPTH-1:0] pipe_n_q;
    slot_ctrl_n_t             current_n;

    assign current_n = '{active_n: !active_i, member_n: ~member_i[k], live_n: !live_i[k]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_n_q <= '1;
      end else begin
        pipe_n_q <= {pipe_n_q[DEPTH-2:0], current_n};
      end
    end

    assign judged_n[k] = pipe_n_q[DEPTH-1];
  end

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      member[k] = ~judged_n[k].member_n;
      live_n[k] = judged_n[k].live_n;
      slot_active_n[k] = judged_n[k].active_n;
    end
  end

  // Entry results, failing side
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      entry_differ[e] = !enable_i[e] || (pair_i[e][1] == pair_i[e][0]) ||
          (pair_i[e][1] != expect_i);
    end
  end

  assign entry_01 = 3'(entry_index(member[1], member[0]));
  assign entry_02 = 3'(entry_index(member[2], member[0]));
  assign entry_12 = 3'(entry_index(member[2], member[1]));

  // Entry indexes are three bits wide, so both vectors are read as eight entries
  logic [7:0] differ_all;
  logic [7:0] enable_all;

  assign differ_all = {2'b11, entry_differ};
  assign enable_all = 8'(enable_i);

  assign differ_01 = differ_all[entry_01];
  assign differ_02 = differ_all[entry_02];
  assign differ_12 = differ_all[entry_12];

  // Members left out: not live, masked or path inactive. The flush stops the push only.
  assign silent = live_n | slot_active_n | ~mask_n_q;

  assign vote_off = (silent[0] || silent[1] || !enable_all[entry_01]) &&
                    (silent[0] || silent[2] || !enable_all[entry_02]) &&
                    (silent[1] || silent[2] || !enable_all[entry_12]);

  assign rejected[0] = silent[0] || ((silent[1] || differ_01) && (silent[2] || differ_02));
  assign rejected[1] = silent[1] || ((silent[0] || differ_01) && (silent[2] || differ_12));
  assign rejected[2] = silent[2] || ((silent[0] || differ_02) && (silent[1] || differ_12));
  assign no_candidate = &rejected;

  // Slot 0 gives 2'b11, slot 1 gives 2'b10, otherwise 2'b01
  assign select_n_o[1] = !rejected[0] || !rejected[1];
  assign select_n_o[0] = !rejected[0] || rejected[1];

  assign minority_n = vote_off || no_candidate;
  assign push_n_o = minority_n || flush_i;
  assign no_majority_n_o = vote_off || !no_candidate;

  always_comb begin
    differ_selected[0] = (select_n_o != 2'b11) && ((select_n_o == 2'b10) ? differ_01 : differ_02);
    differ_selected[1] = (select_n_o != 2'b10) && ((select_n_o == 2'b11) ? differ_01 : differ_12);
    differ_selected[2] = (select_n_o != 2'b01) && ((select_n_o == 2'b11) ? differ_02 : differ_12);
  end

  assign named_n_o = {MAX_SLOTS{minority_n}} | silent | ~differ_selected;

  // Own mask, complement form, kept until the group's last judged cycle
  assign learned_n = named_n_o | {MAX_SLOTS{flush_i}};
  assign mask_n_d = (&slot_active_n) ? '1 : (mask_n_q & learned_n);
  assign mask_enable = (&slot_active_n) || !(&learned_n);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_n_q <= '1;
    end else if (mask_enable) begin
      mask_n_q <= mask_n_d;
    end
  end

  assign mask_n_o = mask_n_q;
  assign judged_member_n_o = ~member;
  assign judged_active_n_o = slot_active_n;
  assign silent_o = silent;

endmodule
