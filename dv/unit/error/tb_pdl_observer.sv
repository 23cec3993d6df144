// Unit testbench of the observer: state timers and heartbeat against a cycle model
module tb_pdl_observer;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = RUN_CYCLES + 1000;
  localparam int unsigned NUM_MACHINES = 1 + NUM_GROUPS;

  `include "pdl_unit_harness.svh"

  cfg_t cfg;
  seq_stat_t stat;
  obs_seq_t obs;
  err_flags_t obs_err;

  pdl_observer dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .regs_obs_cfg_i(cfg),
      .seq_obs_stat_i(stat),
      .obs_seq_o     (obs),
      .obs_err_o     (obs_err)
  );

  // Timed states and their limits, as listed for the sequencer's machines
  function automatic bit join_timed(join_state_e state, output int limit);
    limit = 0;
    if (state == JOIN_BARRIER) limit = cfg.timer_limit[TIMER_BARRIER];
    else if (state == JOIN_DRAIN) limit = cfg.timer_limit[TIMER_DRAIN];
    return state == JOIN_BARRIER || state == JOIN_DRAIN;
  endfunction

  function automatic bit group_timed(group_state_e state, output int limit);
    limit = 0;
    unique case (state)
      GROUP_RESET: limit = cfg.timer_limit[TIMER_RESET];
      GROUP_RELEASE: limit = cfg.timer_limit[TIMER_RELEASE];
      GROUP_EXIT: limit = cfg.timer_limit[TIMER_EXIT];
      GROUP_QUIESCE: limit = cfg.timer_limit[TIMER_QUIESCE];
      default: return 0;
    endcase
    return 1;
  endfunction

  // Model
  // A machine that has been in a timed state for limit cycles expires once, shown in the
  // next cycle and only if it is still there. The heartbeat restarts at every regroup, at
  // every HEARTBEAT write, at every expiry and while it is off, and expires when its setting
  // in cycles has passed since the last restart. It sees a new setting one cycle late.
  int model_state[NUM_MACHINES];
  int model_cycles[NUM_MACHINES];
  bit model_fired[NUM_MACHINES];
  bit model_due[NUM_MACHINES];
  int unsigned heartbeat_since;
  int unsigned heartbeat_setting = 0;
  bit heartbeat_due;
  int unsigned expiries[NUM_MACHINES];
  int unsigned heartbeats;
  bit started = 0;

  always @(posedge clk) begin
    if (rst_n && started) begin
      int state[NUM_MACHINES];
      bit timed[NUM_MACHINES];
      int limit[NUM_MACHINES];
      logic [NUM_MACHINES-1:0] expire;

      state[0] = stat.join_state;
      timed[0] = join_timed(stat.join_state, limit[0]);
      for (int group = 0; group < NUM_GROUPS; group++) begin
        state[1+group] = stat.table_q.group[group].state;
        timed[1+group] = group_timed(stat.table_q.group[group].state, limit[1+group]);
      end
      expire = {obs.group_expire, obs.join_expire};

      for (int machine = 0; machine < NUM_MACHINES; machine++) begin
        bit same;
        same = state[machine] == model_state[machine];
        check(expire[machine] == (model_due[machine] && same), $sformatf(
              "machine %0d expire %0d, model %0d",
              machine,
              expire[machine],
              model_due[machine] && same
              ));
        if (expire[machine]) expiries[machine]++;
        if (!same) begin
          model_cycles[machine] = 1;
          model_fired[machine]  = 0;
        end else begin
          model_cycles[machine]++;
        end
        model_state[machine] = state[machine];
        model_due[machine] = timed[machine] && !model_fired[machine]
            && model_cycles[machine] >= limit[machine];
        if (model_due[machine]) model_fired[machine] = 1;
      end

      check(
          obs_err == (heartbeat_due ? err_flags_t'({NUM_CORES{1'b1}}) << (NUM_CORES * ERR_HEARTBEAT)
                                        : err_flags_t'(0)),
          $sformatf("heartbeat %h, model %0d", obs_err, heartbeat_due));
      if (heartbeat_due) heartbeats++;
      heartbeat_due = 0;
      if (heartbeat_setting == 0 || stat.regroup || cfg.heartbeat_restart) begin
        heartbeat_since = cycle;
      end else if (cycle - heartbeat_since >= heartbeat_setting) begin
        heartbeat_due   = 1;
        heartbeat_since = cycle;
      end
      heartbeat_setting = cfg.heartbeat;
    end
  end

  // A new heartbeat setting is written after two cycles of 0, each write with its restart
  // pulse as the register block gives it
  task automatic write_heartbeat(input int unsigned value);
    cfg.heartbeat = value;
    cfg.heartbeat_restart = 1;
    @(negedge clk);
    cfg.heartbeat_restart = 0;
  endtask

  task automatic set_heartbeat(input int unsigned value);
    @(negedge clk);
    write_heartbeat(0);
    @(negedge clk);
    write_heartbeat(value);
  endtask

  // Stimulus: random walks of the three machines, regroup pulses, limit changes
  int unsigned dwell[NUM_MACHINES];

  function automatic int unsigned pick_dwell(int limit);
    unique case ($urandom_range(
        3
    ))
      0: return $urandom_range(1, 4);
      1: return $urandom_range(1, limit);
      2: return limit + $urandom_range(0, 2);
      default: return $urandom_range(limit, 3 * limit);
    endcase
  endfunction

  initial begin
    cfg  = '0;
    stat = '0;
    for (int timer = 0; timer < NUM_TIMERS; timer++)
    cfg.timer_limit[timer] = 16'($urandom_range(32, 60));
    for (int machine = 0; machine < NUM_MACHINES; machine++) begin
      model_state[machine] = 0;
      model_cycles[machine] = 0;
      model_fired[machine] = 0;
      model_due[machine] = 0;
      dwell[machine] = 1;
      expiries[machine] = 0;
    end
    heartbeat_since = 0;
    heartbeat_due = 0;
    heartbeats = 0;

    // No machine is in a timed state, so nothing may expire in or right after reset
    #1 rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(obs == '0 && obs_err == '0, "outputs in reset");
    end
    rst_n = 1'b1;
    #1 check(obs == '0 && obs_err == '0, "outputs in the first cycle after reset");
    @(negedge clk);
    started = 1;
    check(obs == '0 && obs_err == '0, "outputs after reset");
    cfg.heartbeat = 200;

    for (int step = 0; step < RUN_CYCLES; step++) begin
      @(negedge clk);
      stat.regroup = $urandom_range(400) == 0;

      // Join machine
      if (--dwell[0] == 0) begin
        unique case (stat.join_state)
          JOIN_IDLE: stat.join_state = JOIN_BARRIER;
          JOIN_BARRIER: stat.join_state = $urandom_range(1) ? JOIN_DRAIN : JOIN_IDLE;
          default: stat.join_state = JOIN_IDLE;
        endcase
        dwell[0] =
            pick_dwell(cfg.timer_limit[stat.join_state==JOIN_DRAIN?TIMER_DRAIN : TIMER_BARRIER]);
      end

      // Group machines
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (--dwell[1+group] == 0) begin
          group_state_e next;
          int limit;
          next = group_state_e'($urandom_range(6));
          if (!group_timed(next, limit)) limit = 40;
          stat.table_q.group[group].state = next;
          dwell[1+group] = pick_dwell(limit);
        end
      end

      // Limit changes, mostly while the machines are elsewhere
      if ($urandom_range(2000) == 0) begin
        cfg.timer_limit[$urandom_range(NUM_TIMERS-1)] = 16'($urandom_range(32, 80));
      end
      if ($urandom_range(5000) == 0) begin
        stat.regroup = 0;
        set_heartbeat($urandom_range(3) == 0 ? 0 : $urandom_range(64, 300));
      end else if ($urandom_range(1500) == 0) begin
        // Same window written again
        cfg.heartbeat_restart = 1;
      end else begin
        cfg.heartbeat_restart = 0;
      end
    end
    cfg.heartbeat_restart = 0;

    // A regroup in the cycle the heartbeat would expire wins
    stat.regroup = 0;
    set_heartbeat(100);
    @(negedge clk);
    stat.regroup = 1;
    @(negedge clk);
    stat.regroup = 0;
    repeat (99) @(negedge clk);
    stat.regroup = 1;
    @(negedge clk);
    stat.regroup = 0;
    begin
      int unsigned heartbeats_before;
      heartbeats_before = heartbeats;
      repeat (50) @(negedge clk);
      check(heartbeats == heartbeats_before, "heartbeat expired in the cycle of a regroup");
      repeat (60) @(negedge clk);
      check(heartbeats == heartbeats_before + 1, "heartbeat did not expire after the regroup");
    end

    // A write of the same window restarts the count, also in the cycle it would expire
    stat.regroup = 0;
    set_heartbeat(100);
    begin
      int unsigned heartbeats_before;
      heartbeats_before = heartbeats;
      repeat (60) @(negedge clk);
      write_heartbeat(100);
      repeat (99) @(negedge clk);
      write_heartbeat(100);
      repeat (98) @(negedge clk);
      check(heartbeats == heartbeats_before, "heartbeat expired after a HEARTBEAT write");
      repeat (5) @(negedge clk);
      check(heartbeats == heartbeats_before + 1, "heartbeat did not expire after the write");
    end

    repeat (5) @(negedge clk);
    for (int machine = 0; machine < NUM_MACHINES; machine++) begin
      check(expiries[machine] > 20, $sformatf(
            "machine %0d expired only %0d times", machine, expiries[machine]));
    end
    check(heartbeats > 10, $sformatf("heartbeat expired only %0d times", heartbeats));
    $display("tb_pdl_observer: expiries %0d %0d %0d, heartbeats %0d", expiries[0], expiries[1],
             expiries[2], heartbeats);
    finish_unit("tb_pdl_observer");
  end

endmodule
