// Observer: one timer for the join machine and one per group. A timer restarts whenever its
// machine changes state and pulses expire once, in the cycle after the machine has spent
// the state's limit in cycles there; the pulse is dropped if the machine has just left. The
// heartbeat raises ERR_HEARTBEAT on all cores when neither a regroup nor a HEARTBEAT write
// came for cfg.heartbeat cycles.
module pdl_observer
  import pdl_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Shared structs: we read the limits, the restart and regroup pulses and the states only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t       regs_obs_cfg_i,
    input  seq_stat_t  seq_obs_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output obs_seq_t   obs_seq_o,
    output err_flags_t obs_err_o
);

  localparam int unsigned NUM_MACHINES = 1 + NUM_GROUPS;

  // Machine states and limits, machine 0 is the join machine
  logic [NUM_MACHINES-1:0][2:0] machine_state;
  logic [NUM_MACHINES-1:0] machine_timed;
  logic [NUM_MACHINES-1:0][TIMER_W-1:0] machine_limit;

  always_comb begin
    machine_state[0] = {1'b0, seq_obs_stat_i.join_state};
    machine_timed[0] = 1'b1;
    machine_limit[0] = '0;
    unique case (seq_obs_stat_i.join_state)
      JOIN_BARRIER: machine_limit[0] = regs_obs_cfg_i.timer_limit[TIMER_BARRIER];
      JOIN_DRAIN:   machine_limit[0] = regs_obs_cfg_i.timer_limit[TIMER_DRAIN];
      default:      machine_timed[0] = 1'b0;
    endcase

    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      machine_state[1+group] = seq_obs_stat_i.table_q.group[group].state;
      machine_timed[1+group] = 1'b1;
      machine_limit[1+group] = '0;
      unique case (seq_obs_stat_i.table_q.group[group].state)
        GROUP_RESET:   machine_limit[1+group] = regs_obs_cfg_i.timer_limit[TIMER_RESET];
        GROUP_RELEASE: machine_limit[1+group] = regs_obs_cfg_i.timer_limit[TIMER_RELEASE];
        GROUP_EXIT:    machine_limit[1+group] = regs_obs_cfg_i.timer_limit[TIMER_EXIT];
        GROUP_QUIESCE: machine_limit[1+group] = regs_obs_cfg_i.timer_limit[TIMER_QUIESCE];
        default:       machine_timed[1+group] = 1'b0;
      endcase
    end
  end

  // State timers
  localparam logic [TIMER_W-1:0] COUNT_MAX = '1;

  logic [NUM_MACHINES-1:0][2:0] last_state_q;
  logic [NUM_MACHINES-1:0][TIMER_W-1:0] count_q;
  logic [NUM_MACHINES-1:0] fired_q;
  logic [NUM_MACHINES-1:0] expire_q;
  logic [NUM_MACHINES-1:0] changed;
  logic [NUM_MACHINES-1:0] expire;

  for (genvar machine = 0; machine < NUM_MACHINES; machine++) begin : g_timer
    logic [TIMER_W-1:0] elapsed;
    logic fired;
    logic expire_d;

    // elapsed counts the current cycle, so it is 1 in the first cycle of a state
    assign changed[machine] = machine_state[machine] != last_state_q[machine];
    assign elapsed = changed[machine] ? TIMER_W'(1) : count_q[machine];
    assign fired = fired_q[machine] && !changed[machine];
    assign expire_d = machine_timed[machine] && !fired && elapsed >= machine_limit[machine];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_state_q[machine] <= '0;
        count_q[machine] <= '0;
        fired_q[machine] <= 1'b0;
        expire_q[machine] <= 1'b0;
      end else begin
        last_state_q[machine] <= machine_state[machine];
        count_q[machine] <= (elapsed == COUNT_MAX) ? COUNT_MAX : elapsed + TIMER_W'(1);
        fired_q[machine] <= fired || expire_d;
        expire_q[machine] <= expire_d;
      end
    end

    assign expire[machine] = expire_q[machine] && !changed[machine];
  end

  assign obs_seq_o.join_expire  = expire[0];
  assign obs_seq_o.group_expire = expire[NUM_MACHINES-1:1];

  // Heartbeat
  // We compare against cfg.heartbeat - 1 from a register to keep the add and the compare
  // of the 32-bit counter in separate paths.
  logic heartbeat_on_q;
  logic [HEARTBEAT_W-1:0] heartbeat_last_q;
  logic [HEARTBEAT_W-1:0] heartbeat_count_q;
  logic heartbeat_fire;
  logic heartbeat_error_q;

  logic heartbeat_restart;

  assign heartbeat_restart = seq_obs_stat_i.regroup || regs_obs_cfg_i.heartbeat_restart;
  assign heartbeat_fire = heartbeat_on_q && heartbeat_count_q >= heartbeat_last_q
      && !heartbeat_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heartbeat_on_q <= 1'b0;
      heartbeat_last_q <= '0;
      heartbeat_count_q <= '0;
      heartbeat_error_q <= 1'b0;
    end else begin
      heartbeat_on_q   <= regs_obs_cfg_i.heartbeat != '0;
      heartbeat_last_q <= regs_obs_cfg_i.heartbeat - HEARTBEAT_W'(1);
      if (!heartbeat_on_q || heartbeat_restart || heartbeat_fire) begin
        heartbeat_count_q <= '0;
      end else begin
        heartbeat_count_q <= heartbeat_count_q + HEARTBEAT_W'(1);
      end
      heartbeat_error_q <= heartbeat_fire;
    end
  end

  always_comb begin
    obs_err_o = '0;
    obs_err_o[ERR_HEARTBEAT] = {NUM_CORES{heartbeat_error_q}};
  end

endmodule
