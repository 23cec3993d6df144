// Random stimulus for the detection harness
module tb;
  import pdl_pkg::*;
  import tb_formal_pkg::*;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned EPISODE = 48;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  localparam int unsigned NUM_CHECKS = 2 * NUM_ENTRIES + 4;

  logic clk;
  logic rst_n;
  core_out_t [NUM_CORES-1:0] core_out;
  core_ctrl_t [NUM_CORES-1:0] core_ctrl;
  entry_mask_t cmp_enable;
  err_flags_t [6:0] unit_flags;
  core_mask_t voter_named;
  seq_stat_t seq_stat;
  cfg_t cfg;
  cmd_t cmd;
  win_req_t [NUM_CORES-1:0] port_win;
  logic [NUM_CORES-1:0][1:0] integrity;

  pdl_detect_harness u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .core_out_i   (core_out),
      .core_ctrl_i  (core_ctrl),
      .cmp_enable_i (cmp_enable),
      .unit_flags_i (unit_flags),
      .voter_named_i(voter_named),
      .seq_stat_i   (seq_stat),
      .cfg_i        (cfg),
      .cmd_i        (cmd),
      .port_win_i   (port_win),
      .integrity_o  (integrity)
  );

  tb_formal_clock #(
      .NAME           ("tb_detect"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .RESET_AT       (CYCLES / 2)
  ) u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Stream shared by the members and the cores playing each slot
  core_out_t stream[3];
  core_mask_t member;
  slot_t slot[NUM_CORES];
  int unsigned injected;

  task automatic new_episode();
    int unsigned first;
    int unsigned size;
    int unsigned picked;
    core_idx_t   order  [NUM_CORES];

    // Group of two or three cores in a random order, lowest index in slot 0
    size   = ($urandom_range(0, 2) == 0) ? 3 : 2;
    member = '0;
    picked = 0;
    while (picked < size) begin
      first = $urandom_range(0, NUM_CORES - 1);
      if (!member[first]) begin
        member[first] = 1'b1;
        picked++;
      end
    end
    picked = 0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      slot[core] = 2'd0;
      if (member[core]) begin
        order[picked] = core_idx_t'(core);
        picked++;
      end
    end
    if (size == 2) begin
      slot[order[0]] = 2'd0;
      slot[order[1]] = 2'd2;
    end else begin
      slot[order[0]] = 2'd0;
      slot[order[1]] = 2'd1;
      slot[order[2]] = 2'd2;
    end

    cmp_enable = '0;
    for (int unsigned a = 0; a < NUM_CORES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CORES; b++) begin
        if (member[a] && member[b]) cmp_enable[entry_index(a, b)] = 1'b1;
      end
    end

    // Table with the group, sometimes an unrelated one
    seq_stat = '0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      seq_stat.table_q.core[core].member = member[core];
      seq_stat.table_q.core[core].slot   = slot[core];
    end
    seq_stat.table_q.group[0].state = GROUP_LOCKED;
    seq_stat.table_q.group[0].members = member;
    seq_stat.table_q.group[0].port = order[0];
    if ($urandom_range(0, 7) == 0) begin
      logic [$bits(group_table_t)-1:0] bits;
      for (int unsigned i = 0; i < $bits(group_table_t); i += 32) bits[i+:32] = $urandom();
      seq_stat.table_q = group_table_t'(bits);
    end

    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_ctrl[core] = '0;
      core_ctrl[core].slot = slot[core];
      core_ctrl[core].source = order[0];
    end
  endtask

  // One cycle of core outputs: slot k replays the stream k cycles late
  task automatic drive_cycle();
    stream[2] = stream[1];
    stream[1] = stream[0];
    stream[0] = random_bundle();
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (member[core]) core_out[core] = stream[slot[core]];
      else core_out[core] = random_bundle();
    end

    // A single flipped bit, which may sit under a low valid and then is no divergence
    if ($urandom_range(0, 15) == 0) begin
      int unsigned core;

      core = $urandom_range(0, NUM_CORES - 1);
      core_out[core] = flip_bit(core_out[core]);
      injected++;
    end

    // Other error sources and pin clears, sparse
    unit_flags  = '0;
    voter_named = '0;
    if ($urandom_range(0, 31) == 0) begin
      unit_flags[$urandom_range(0, 6)][$urandom_range(1, NUM_ERR_SRC-1)] = 4'($urandom());
    end
    cmd = '0;
    if ($urandom_range(0, 3) == 0) cmd.integrity_clear = 4'($urandom());
    if ($urandom_range(0, 3) == 0) cmd.availability_clear = 4'($urandom());
  endtask

  initial begin
    core_out = '0;
    core_ctrl = '0;
    cmp_enable = '0;
    unit_flags = '0;
    voter_named = '0;
    seq_stat = '0;
    cfg = '0;
    cmd = '0;
    port_win = '0;
    stream[0] = '0;
    stream[1] = '0;
    stream[2] = '0;
    member = '0;
    injected = 0;
    for (int unsigned core = 0; core < NUM_CORES; core++) slot[core] = 2'd0;

    wait (rst_n);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (n % EPISODE == 0) new_episode();
      drive_cycle();
    end

    // Each check must have been triggered and never failed
    report("tb_detect", $sformatf("%0d bits flipped", injected), u_harness.u_detect_sva.hits,
           u_harness.u_detect_sva.failures, u_harness.u_detect_sva.assumption_failures);
    $finish;
  end

endmodule
