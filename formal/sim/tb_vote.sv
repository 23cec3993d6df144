// Random stimulus for the vote harness
module tb;
  import pdl_pkg::*;
  import tb_formal_pkg::*;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned EPISODE = 120;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  localparam int unsigned NUM_CHECKS = 6;

  logic clk;
  logic rst_n;
  core_cmp_t [NUM_CORES-1:0] desk_cmp;
  entry_mask_t cmp_enable;
  logic test_active;
  logic [2:0] test_entry;
  cmp_vec_t test_pattern;
  vote_ctrl_t vote_ctrl;
  axi_req_t [NUM_CORES-1:0] core_req;
  axi_rsp_t [1:0] port_rsp;
  port_stat_t [1:0] port_stat;
  axi_req_t vote_req;
  req_par_t vote_par;

  pdl_vote_harness u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .desk_cmp_i    (desk_cmp),
      .cmp_enable_i  (cmp_enable),
      .test_active_i (test_active),
      .test_entry_i  (test_entry),
      .test_pattern_i(test_pattern),
      .vote_ctrl_i   (vote_ctrl),
      .core_req_i    (core_req),
      .port_rsp_i    (port_rsp),
      .port_stat_i   (port_stat),
      .vote_req_o    (vote_req),
      .vote_par_o    (vote_par)
  );

  tb_formal_clock #(
      .NAME           ("tb_vote"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .RESET_AT       (CYCLES / 2)
  ) u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // Deskewed bundle as the deskew makes it: gated payloads and their parity
  function automatic core_cmp_t protect(core_out_t value);
    core_cmp_t bundle;
    bundle.bundle = gate_payload(value);
    bundle.par = core_out_parity(bundle.bundle);
    return bundle;
  endfunction

  // Episode: a new triple on port 0 or 1, active for most of the episode
  int unsigned episode_cycle;
  int unsigned active_cycles;
  int unsigned divergences;

  task automatic new_episode();
    core_mask_t  taken;
    int unsigned picked;
    int unsigned core;

    vote_ctrl = '0;
    taken = '0;
    picked = 0;
    while (picked < MAX_SLOTS) begin
      core = $urandom_range(0, NUM_CORES - 1);
      if (!taken[core]) begin
        taken[core] = 1'b1;
        vote_ctrl.member[picked] = core_idx_t'(core);
        picked++;
      end
    end
    vote_ctrl.port = 1'($urandom());
    vote_ctrl.live = '1;
    cmp_enable = '0;
    for (int unsigned a = 0; a < NUM_CORES; a++) begin
      for (int unsigned b = a + 1; b < NUM_CORES; b++) begin
        if (taken[a] && taken[b]) cmp_enable[entry_index(a, b)] = 1'b1;
      end
    end
    active_cycles = $urandom_range(EPISODE / 2, EPISODE - 4);
    episode_cycle = 0;
  endtask

  task automatic drive_cycle();
    core_out_t common;
    logic busy_interconnect;

    vote_ctrl.active = episode_cycle >= 2 && episode_cycle < active_cycles;
    vote_ctrl.flush = vote_ctrl.active && ($urandom_range(0, 63) == 0);
    vote_ctrl.hold_write = $urandom_range(0, 15) == 0;
    vote_ctrl.hold_read = $urandom_range(0, 15) == 0;

    // The owner may leave its port in an exit tail, for the rest of the episode
    if (vote_ctrl.active && $urandom_range(0, 299) == 0) vote_ctrl.port_free = 1'b1;

    // A live member may leave while active, never come back
    if (vote_ctrl.active && $urandom_range(0, 199) == 0) begin
      vote_ctrl.live[$urandom_range(0, MAX_SLOTS-1)] = 1'b0;
    end

    // Common bundle with valids biased high, then divergences
    common = random_bundle();
    common.req.aw_valid = $urandom_range(0, 3) != 0;
    common.req.w_valid = $urandom_range(0, 3) != 0;
    common.req.ar_valid = $urandom_range(0, 3) != 0;
    for (int unsigned core = 0; core < NUM_CORES; core++) desk_cmp[core] = protect(common);
    if ($urandom_range(0, 19) == 0) begin
      desk_cmp[vote_ctrl.member[$urandom_range(0, MAX_SLOTS-1)]] = protect(flip_bit(common));
      divergences++;
    end
    if ($urandom_range(0, 79) == 0) begin
      desk_cmp[vote_ctrl.member[0]] = protect(flip_bit(common));
      desk_cmp[vote_ctrl.member[1]] = protect(flip_bit(common));
      divergences++;
    end

    // Interconnect and members
    busy_interconnect = $urandom_range(0, 3) == 0;
    for (int unsigned port = 0; port < 2; port++) begin
      port_rsp[port] = '0;
      port_rsp[port].aw_ready = !busy_interconnect && $urandom_range(0, 2) != 0;
      port_rsp[port].w_ready = !busy_interconnect && $urandom_range(0, 2) != 0;
      port_rsp[port].ar_ready = !busy_interconnect && $urandom_range(0, 2) != 0;
      port_stat[port] = '0;
      port_stat[port].read_hold = $urandom_range(0, 31) == 0;
      port_stat[port].write_hold = $urandom_range(0, 31) == 0;
    end
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_req[core] = '0;
      core_req[core].r_ready = 1'($urandom());
      core_req[core].b_ready = 1'($urandom());
    end
    episode_cycle++;
  endtask

  initial begin
    desk_cmp = '0;
    cmp_enable = '0;
    test_active = 1'b0;
    test_entry = '0;
    test_pattern = '0;
    vote_ctrl = '0;
    core_req = '0;
    port_rsp = '0;
    port_stat = '0;
    divergences = 0;
    episode_cycle = 0;
    active_cycles = 0;

    wait (rst_n);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (n % EPISODE == 0) new_episode();
      drive_cycle();
    end

    report("tb_vote", $sformatf("%0d divergences", divergences), u_harness.u_vote_sva.hits,
           u_harness.u_vote_sva.failures, u_harness.u_vote_sva.assumption_failures);
    $finish;
  end

endmodule
