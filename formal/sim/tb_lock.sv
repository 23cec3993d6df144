// Random stimulus for the sequencer harness
module tb;
  import pdl_pkg::*;
  import tb_formal_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  localparam int unsigned NUM_CHECKS = 3;

  logic clk;
  logic rst_n;
  win_req_t [NUM_CORES-1:0] port_win;
  port_stat_t [NUM_CORES-1:0] port_stat;
  logic vote_busy;
  core_mask_t core_exit;
  core_mask_t core_rfire;
  core_mask_t reset_req;
  logic trigger;
  cfg_t cfg;
  cmd_t cmd;
  obs_seq_t obs;
  err_seq_t err;
  win_rsp_t [NUM_CORES-1:0] win;
  logic [NUM_CORES-1:0][1:0] lock;
  seq_stat_t stat;

  pdl_lock_harness u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .port_win_i  (port_win),
      .port_stat_i (port_stat),
      .vote_busy_i (vote_busy),
      .core_exit_i (core_exit),
      .core_rfire_i(core_rfire),
      .reset_req_i (reset_req),
      .trigger_i   (trigger),
      .cfg_i       (cfg),
      .cmd_i       (cmd),
      .obs_i       (obs),
      .err_i       (err),
      .win_o       (win),
      .lock_o      (lock),
      .stat_o      (stat)
  );

  tb_formal_clock #(
      .NAME           ("tb_lock"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // One faulty core picked per run: its window, exit and fire inputs are random every cycle
  int unsigned faulty;
  logic [NUM_GROUPS-1:0] safe_pending;
  int unsigned rises;

  task automatic drive_cycle();
    core_mask_t member;
    core_mask_t owner;

    member = '0;
    owner  = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) member[c] = stat.table_q.core[c].member;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (stat.table_q.group[g].state != GROUP_NONE) owner[stat.table_q.group[g].port] = 1'b1;
    end

    // APB join requests, now and then
    cmd = '0;
    if (stat.join_state == JOIN_IDLE && $urandom_range(0, 39) == 0) begin
      cmd.join_start = 1'b1;
      cmd.join_size  = ($urandom_range(0, 2) == 0) ? 2'd3 : 2'd2;
    end

    // Cores: called ones read JOIN, members read EXIT and take the answer
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      port_win[c]   = '0;
      core_exit[c]  = 1'b0;
      core_rfire[c] = 1'b0;
      if (stat.call[c] && $urandom_range(0, 3) == 0) begin
        port_win[c].valid = 1'b1;
        port_win[c].op = WIN_JOIN;
      end
      if (member[c] && $urandom_range(0, 49) == 0) core_exit[c] = 1'b1;
      if (owner[c] && $urandom_range(0, 7) == 0) begin
        port_win[c].valid = 1'b1;
        port_win[c].op = WIN_EXIT;
      end
      core_rfire[c] = $urandom_range(0, 3) == 0;
      port_stat[c] = '0;
      port_stat[c].busy = $urandom_range(0, 7) == 0;
    end
    if (faulty < NUM_CORES) begin
      port_win[faulty].valid = 1'($urandom());
      port_win[faulty].op = win_op_e'($urandom_range(0, 5));
      port_win[faulty].data = {$urandom(), $urandom()};
      core_exit[faulty] = 1'($urandom());
      core_rfire[faulty] = 1'($urandom());
    end
    vote_busy = $urandom_range(0, 7) == 0;

    // Platform resets, observer expiries and error reactions, rare
    reset_req = '0;
    if ($urandom_range(0, 299) == 0) reset_req[$urandom_range(0, NUM_CORES-1)] = 1'b1;
    obs = '0;
    if ($urandom_range(0, 499) == 0) obs.join_expire = 1'b1;
    if ($urandom_range(0, 999) == 0) obs.group_expire[$urandom_range(0, 1)] = 1'b1;
    err = '0;
    if ($urandom_range(0, 299) == 0) err.isolate[$urandom_range(0, NUM_CORES-1)] = 1'b1;
    if ($urandom_range(0, 399) == 0) begin
      int unsigned g;
      g = $urandom_range(0, 1);
      err.safe[g] = 1'b1;
      safe_pending[g] = 1'b1;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (safe_pending[g] && $urandom_range(0, 29) == 0) begin
        err.safe_release[g] = 1'b1;
        safe_pending[g] = 1'b0;
      end
    end
    if ($urandom_range(0, 199) == 0) err.iso_release = 4'($urandom());
    if ($urandom_range(0, 99) == 0) err.tested = 4'($urandom());
  endtask

  // Directed case: a pair of cores 2 and 3 leaves by EXIT, and the error reaction asks for
  // the safe state in the cycle the checker is released
  task automatic safe_at_last_release();
    cmd = '0;
    cmd.join_start = 1'b1;
    cmd.join_size = 2'd2;
    @(negedge clk);
    cmd = '0;
    @(negedge clk);
    port_win[2] = '{valid: 1'b1, op: WIN_JOIN, data: '0};
    port_win[3] = '{valid: 1'b1, op: WIN_JOIN, data: '0};
    @(negedge clk);
    port_win = '0;
    repeat (30) @(negedge clk);
    core_exit = 4'b1100;
    @(negedge clk);
    core_exit   = '0;
    port_win[2] = '{valid: 1'b1, op: WIN_EXIT, data: '0};
    @(negedge clk);
    port_win   = '0;
    core_rfire = 4'b0100;
    @(negedge clk);
    core_rfire = '0;
    @(negedge clk);
    core_rfire = 4'b1000;
    err.safe   = 2'b01;
    @(negedge clk);
    core_rfire = '0;
    err = '0;
    repeat (20) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("faulty=%d", faulty)) faulty = $urandom_range(0, NUM_CORES - 1);
    port_win = '0;
    port_stat = '0;
    vote_busy = 1'b0;
    core_exit = '0;
    core_rfire = '0;
    reset_req = '0;
    trigger = 1'b0;
    cfg = '0;
    cfg.eligible = '1;
    cfg.trigger_size = 2'd2;
    cmd = '0;
    obs = '0;
    err = '0;
    safe_pending = '0;

    wait (rst_n);

    if ($test$plusargs("safe_at_last_release")) begin
      repeat (12) @(negedge clk);
      safe_at_last_release();
    end else begin
      for (int unsigned n = 0; n < CYCLES; n++) begin
        @(negedge clk);
        drive_cycle();
      end
    end

    report("tb_lock", $sformatf("faulty core %0d", faulty), u_harness.u_lock_sva.hits,
           u_harness.u_lock_sva.failures, 0);
    $finish;
  end

endmodule
