// Random stimulus for the triple harness
module tb;
  import pdl_pkg::*;
  import tb_formal_pkg::*;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned EPISODE = 64;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  // Cycles from a naming to the isolation that takes the member out of the table
  localparam int unsigned ISOLATE_DELAY = 3;

  logic clk;
  logic rst_n;
  core_out_t [NUM_CORES-1:0] core_out;
  core_ctrl_t [NUM_CORES-1:0] core_ctrl;
  entry_mask_t cmp_enable;
  vote_ctrl_t vote_ctrl;
  err_flags_t [5:0] unit_flags;
  seq_stat_t seq_stat;
  cfg_t cfg;
  cmd_t cmd;
  win_req_t [NUM_CORES-1:0] port_win;
  logic [NUM_CORES-1:0][1:0] integrity;
  logic [NUM_CORES-1:0][1:0] availability;

  pdl_triple_harness u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .core_out_i    (core_out),
      .core_ctrl_i   (core_ctrl),
      .cmp_enable_i  (cmp_enable),
      .vote_ctrl_i   (vote_ctrl),
      .unit_flags_i  (unit_flags),
      .seq_stat_i    (seq_stat),
      .cfg_i         (cfg),
      .cmd_i         (cmd),
      .port_win_i    (port_win),
      .integrity_o   (integrity),
      .availability_o(availability)
  );

  tb_formal_clock #(
      .NAME           ("tb_triple"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .RESET_AT       (CYCLES / 2)
  ) u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Stream shared by the members, slot k replaying it k cycles late
  core_out_t stream[MAX_SLOTS];
  core_mask_t member;
  int unsigned episode_cycle;
  int unsigned active_cycles;
  int unsigned injected;
  int unsigned degraded;
  int unsigned isolate_wait[MAX_SLOTS];

  // Compare entries of the live members
  function automatic entry_mask_t live_entries(vote_ctrl_t ctrl);
    entry_mask_t entries;
    entries = '0;
    for (int unsigned j = 0; j < MAX_SLOTS; j++) begin
      for (int unsigned k = j + 1; k < MAX_SLOTS; k++) begin
        if (ctrl.live[j] && ctrl.live[k]) begin
          entries[entry_index(ctrl.member[j], ctrl.member[k])] = 1'b1;
        end
      end
    end
    return entries;
  endfunction

  // A member leaves the group's table and the vote
  task automatic isolate(int unsigned slot);
    core_idx_t core;
    core = vote_ctrl.member[slot];
    vote_ctrl.live[slot] = 1'b0;
    member[core] = 1'b0;
    seq_stat.table_q.core[core].member = 1'b0;
    seq_stat.table_q.core[core].isolated = 1'b1;
    seq_stat.table_q.group[0].members[core] = 1'b0;
  endtask

  // Episode: three cores in core-index order, sometimes degraded from the start, and now and
  // then a random table
  task automatic new_episode();
    int unsigned picked;
    int unsigned core;

    member = '0;
    picked = 0;
    while (picked < MAX_SLOTS) begin
      core = $urandom_range(0, NUM_CORES - 1);
      if (!member[core]) begin
        member[core] = 1'b1;
        picked++;
      end
    end
    vote_ctrl = '0;
    picked = 0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_ctrl[c] = '0;
      core_ctrl[c].source = core_idx_t'(c);
      if (member[c]) begin
        vote_ctrl.member[picked] = core_idx_t'(c);
        core_ctrl[c].slot = slot_t'(picked);
        core_ctrl[c].voted = 1'b1;
        picked++;
      end
    end
    vote_ctrl.live = '1;
    vote_ctrl.port = vote_ctrl.member[0][0];

    seq_stat = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      seq_stat.table_q.core[c].member = member[c];
      seq_stat.table_q.core[c].slot   = core_ctrl[c].slot;
    end
    seq_stat.table_q.group[0].state = GROUP_LOCKED;
    seq_stat.table_q.group[0].members = member;
    seq_stat.table_q.group[0].size = 2'd3;
    seq_stat.table_q.group[0].port = vote_ctrl.member[0];
    if ($urandom_range(0, 3) == 0) begin
      isolate($urandom_range(0, MAX_SLOTS - 1));
      degraded++;
    end
    if ($urandom_range(0, 7) == 0) begin
      logic [$bits(group_table_t)-1:0] bits;
      for (int unsigned i = 0; i < $bits(group_table_t); i += 32) bits[i+:32] = $urandom();
      seq_stat.table_q = group_table_t'(bits);
    end

    for (int unsigned k = 0; k < MAX_SLOTS; k++) isolate_wait[k] = 0;
    active_cycles = $urandom_range(EPISODE / 2, EPISODE - 4);
    episode_cycle = 0;
  endtask

  task automatic drive_cycle();
    logic [MAX_SLOTS-1:0] named;

    // Isolation of the members the voter named
    named = u_harness.u_voter.u_select.named_o;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (named[k] && isolate_wait[k] == 0) isolate_wait[k] = ISOLATE_DELAY;
      if (isolate_wait[k] != 0) begin
        isolate_wait[k]--;
        if (isolate_wait[k] == 0 && vote_ctrl.live[k]) isolate(k);
      end
    end

    vote_ctrl.active = episode_cycle >= 2 && episode_cycle < active_cycles;
    vote_ctrl.flush = vote_ctrl.active && $urandom_range(0, 63) == 0;
    cmp_enable = vote_ctrl.active ? live_entries(vote_ctrl) : '0;

    stream[2] = stream[1];
    stream[1] = stream[0];
    stream[0] = random_bundle();
    stream[0].req.aw_valid = $urandom_range(0, 3) != 0;
    stream[0].req.w_valid = $urandom_range(0, 3) != 0;
    stream[0].req.ar_valid = $urandom_range(0, 3) != 0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_out[c] = random_bundle();
    end
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      core_out[vote_ctrl.member[k]] = stream[k];
    end

    // One flipped bit in a member, sometimes two members at once, which may sit under a low
    // valid and then is no divergence
    if ($urandom_range(0, 15) == 0) begin
      int unsigned core;
      core = vote_ctrl.member[$urandom_range(0, MAX_SLOTS-1)];
      core_out[core] = flip_bit(core_out[core]);
      injected++;
      if ($urandom_range(0, 3) == 0) begin
        core = vote_ctrl.member[$urandom_range(0, MAX_SLOTS-1)];
        core_out[core] = flip_bit(core_out[core]);
        injected++;
      end
    end

    // Other error sources and pin clears, sparse
    unit_flags = '0;
    if ($urandom_range(0, 31) == 0) begin
      unit_flags[$urandom_range(0, 5)][$urandom_range(1, NUM_ERR_SRC-1)] = 4'($urandom());
    end
    cmd = '0;
    if ($urandom_range(0, 3) == 0) cmd.integrity_clear = 4'($urandom());
    if ($urandom_range(0, 3) == 0) cmd.availability_clear = 4'($urandom());
    episode_cycle++;
  endtask

  initial begin
    core_out = '0;
    core_ctrl = '0;
    cmp_enable = '0;
    vote_ctrl = '0;
    unit_flags = '0;
    seq_stat = '0;
    cfg = '0;
    cmd = '0;
    port_win = '0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      stream[k] = '0;
      isolate_wait[k] = 0;
    end
    member = '0;
    injected = 0;
    degraded = 0;
    episode_cycle = 0;
    active_cycles = 0;

    wait (rst_n);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (n % EPISODE == 0) new_episode();
      drive_cycle();
    end

    // Each check must have been triggered and never failed
    report("tb_triple", $sformatf(
           "%0d bits flipped, %0d degraded starts, pair divergences judged %0d with an outvote and %0d without",
           injected,
           degraded,
           u_harness.u_triple_sva.outvotes,
           u_harness.u_triple_sva.no_majorities
           ), u_harness.u_triple_sva.hits, u_harness.u_triple_sva.failures,
           u_harness.u_triple_sva.assumption_failures);
    $finish;
  end

endmodule
