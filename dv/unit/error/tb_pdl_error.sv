// Unit testbench of the error unit with a fake compare matrix and a small group model

module tb_pdl_error;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned NUM_UNITS = 7;
  localparam int unsigned UNIT_NAMED = NUM_UNITS;
  localparam int unsigned UNIT_VOTER = 2;
  localparam int unsigned PAIR_BOUND = 1;
  localparam int unsigned FLAG_BOUND = 3;
  localparam int unsigned REACTION_BOUND = 3;
  localparam int unsigned CST_CYCLES = 2 * CMP_W + 1;

  typedef enum int {
    KIND_FREE,
    KIND_PAIR,
    KIND_TWO_PAIRS,
    KIND_TRIPLE,
    KIND_DEGRADED,
    NUM_KINDS
  } table_kind_e;

  typedef enum int {
    PAIR_NONE,
    PAIR_HEALTHY,
    PAIR_ZERO,
    PAIR_ONE,
    PAIR_CODE
  } pair_kind_e;

  // Clock, reset, cycle count
  `include "pdl_unit_harness.svh"

  // DUT inputs
  logic [NUM_ENTRIES-1:0][1:0] pair_comb;
  entry_mask_t enable_comb;
  logic expect_comb;
  logic [NUM_ENTRIES-1:0][1:0] pair_q;
  logic [NUM_ENTRIES-1:0][1:0] pair_q_reg;
  entry_mask_t pair_q_bad;
  entry_mask_t enable_q;
  logic expect_q;
  err_flags_t [NUM_UNITS-1:0] unit_err;
  core_mask_t named;
  core_mask_t voting;
  seq_stat_t stat;
  cfg_t cfg;
  cmd_t cmd;
  win_req_t [NUM_CORES-1:0] win_req;
  voter_rail_t voter_rail_flip = '0;
  group_table_t table_n_flip = '0;

  // DUT outputs
  win_rsp_t [NUM_CORES-1:0] win_rsp;
  err_seq_t seq_req;
  core_mask_t port_hold;
  core_mask_t port_hold_n;
  core_mask_t seq_hold_n;
  logic test_active;
  logic [2:0] test_entry;
  cmp_vec_t test_pattern;
  logic [NUM_CORES-1:0][1:0] integrity_pins;
  logic [NUM_CORES-1:0][1:0] availability_pins;
  logic [1:0] phase_pins;
  logic phase;
  err_stat_t err_stat;

  pdl_error dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cmp_err_pair_i        (pair_comb),
      .cmp_err_enable_i      (enable_comb),
      .cmp_err_expect_i      (expect_comb),
      .cmp_err_pair_q_i      (pair_q),
      .cmp_err_enable_q_i    (enable_q),
      .cmp_err_expect_q_i    (expect_q),
      .repl_err_i            (unit_err[0]),
      .port_err_i            (unit_err[1]),
      .voter_err_i           (unit_err[2]),
      .vote_err_i            (unit_err[3]),
      .seq_err_i             (unit_err[4]),
      .obs_err_i             (unit_err[5]),
      .fw_err_i              (unit_err[6]),
      .voter_err_named_i     (named),
      .voter_err_live_i      (voting),
      .voter_err_n_i         (~{unit_err[2][ERR_OUTVOTE] | named,
                                unit_err[2][ERR_NO_MAJORITY],
                                voting} ^ voter_rail_flip),
      .seq_err_stat_i        (stat),
      .seq_err_table_n_i     (~stat.table_q ^ table_n_flip),
      .regs_err_cfg_i        (cfg),
      .regs_err_cmd_i        (cmd),
      .port_err_win_i        (win_req),
      .err_port_win_o        (win_rsp),
      .err_port_hold_o       (port_hold),
      .err_port_hold_n_o     (port_hold_n),
      .err_seq_o             (seq_req),
      .err_seq_hold_n_o      (seq_hold_n),
      .err_cmp_test_active_o (test_active),
      .err_cmp_test_entry_o  (test_entry),
      .err_cmp_test_pattern_o(test_pattern),
      .err_sm_integrity_o    (integrity_pins),
      .err_sm_availability_o (availability_pins),
      .err_sm_phase_o        (phase_pins),
      .err_phase_o           (phase),
      .err_stat_o            (err_stat)
  );

  // Fake compare matrix
  // A healthy pair is {expect, ~expect}; expect alternates and is 1 in the first cycle.
  pair_kind_e force_kind[NUM_ENTRIES];
  entry_mask_t cst_stage;
  entry_mask_t stuck_mismatch;
  logic [NUM_ENTRIES-1:0] stuck_equal;
  int unsigned stuck_position[NUM_ENTRIES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_comb <= 1'b1;
      expect_q <= 1'b0;
    end else begin
      expect_comb <= ~expect_comb;
      expect_q <= expect_comb;
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      unique case (force_kind[entry])
        PAIR_ZERO: pair_comb[entry] = 2'b00;
        PAIR_ONE: pair_comb[entry] = 2'b11;
        PAIR_CODE: pair_comb[entry] = {~expect_comb, expect_comb};
        PAIR_HEALTHY: pair_comb[entry] = {expect_comb, ~expect_comb};
        default:
        pair_comb[entry] = cst_stage[entry] ? {expect_comb, expect_comb}
                                              : {expect_comb, ~expect_comb};
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cst_stage  <= '0;
      pair_q_reg <= {NUM_ENTRIES{2'b01}};
      enable_q   <= '0;
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        logic selected;
        logic injected;
        selected = test_active && test_entry == 3'(entry);
        injected = test_pattern != '0;
        if (stuck_equal[entry] && test_pattern == (cmp_vec_t'(1) << stuck_position[entry])) begin
          injected = 1'b0;
        end
        cst_stage[entry] <= selected && (injected || stuck_mismatch[entry]);
      end
      pair_q_reg <= pair_comb;
      enable_q   <= enable_comb;
    end
  end

  // A registered pair can be spoiled on its own, as a fault after the comparator's last
  // register would
  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      pair_q[entry] = pair_q_bad[entry] ? {expect_q, expect_q} : pair_q_reg[entry];
    end
  end

  // Walking-one check on the pattern the matrix receives
  bit walk_running = 0;
  bit walk_last_injected = 0;
  int unsigned walk_count = 0;
  bit [CMP_W-1:0] walk_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (test_active) begin
        int unsigned ones;
        ones = $countones(test_pattern);
        if (!walk_running) begin
          walk_running = 1;
          walk_count = 0;
          walk_seen = '0;
          walk_last_injected = 0;
        end
        check(ones <= 1, "pattern has more than one bit");
        if (ones == 1) begin
          int position;
          position = -1;
          for (int bit_index = 0; bit_index < CMP_W; bit_index++) begin
            if (test_pattern[bit_index]) position = bit_index;
          end
          check(!walk_last_injected, "two injected cycles without a clean one between");
          check(!walk_seen[position], "position injected twice");
          walk_seen[position] = 1'b1;
          walk_count++;
        end
        walk_last_injected = ones == 1;
      end else begin
        check(test_pattern == '0, "pattern while no test runs");
        if (walk_running) begin
          check(walk_count == CMP_W && walk_seen == '1, "walk did not cover every position");
          walk_running = 0;
        end
      end
    end
  end

  // Sequencer stand-in: applies isolations and safe states to the table
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (seq_req.isolate[core]) begin
          for (int group = 0; group < NUM_GROUPS; group++) begin
            stat.table_q.group[group].members[core] <= 1'b0;
          end
          stat.table_q.core[core].member   <= 1'b0;
          stat.table_q.core[core].isolated <= 1'b1;
        end
      end
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (seq_req.safe[group]) stat.table_q.group[group].state <= GROUP_SAFE;
      end
    end
  end

  // Pin monitor
  bit owed[2][NUM_CORES];
  bit shown[2][NUM_CORES];
  int unsigned deadline[2][NUM_CORES];
  int unsigned grace_until[2][NUM_CORES];
  logic [1:0] last_phase_pins;
  bit monitor_on = 0;

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      check(phase_pins[1] != phase_pins[0], "phase pair not complementary");
      check(phase_pins != last_phase_pins, "phase pair did not alternate");
      check(phase == phase_pins[1], "err_phase_o differs from the phase pin");
      for (int class_index = 0; class_index < 2; class_index++) begin
        for (int port = 0; port < NUM_CORES; port++) begin
          logic [1:0] pin;
          bit healthy;
          bit error;
          pin = class_index == 0 ? integrity_pins[port] : availability_pins[port];
          healthy = pin == phase_pins;
          error = pin == 2'b00;
          check(healthy || error, $sformatf("class %0d port %0d shows %b", class_index, port, pin));
          if (owed[class_index][port]) begin
            if (error) shown[class_index][port] = 1;
            else if (shown[class_index][port]) begin
              check(0, $sformatf("class %0d port %0d left error before a clear", class_index, port
                    ));
            end else if (cycle >= deadline[class_index][port]) begin
              check(0, $sformatf("class %0d port %0d error late", class_index, port));
            end
          end else if (error && cycle > grace_until[class_index][port]) begin
            check(0, $sformatf("class %0d port %0d error without a cause", class_index, port));
          end
        end
      end
    end
    last_phase_pins = phase_pins;
  end

  // Answer gate rails in the sampled cycles
  bit gate_sample = 0;
  core_mask_t gate_hold_seen;
  core_mask_t gate_hold_n_seen;

  always @(posedge clk) begin
    if (rst_n && gate_sample) begin
      gate_hold_seen |= port_hold;
      gate_hold_n_seen |= ~port_hold_n;
    end
  end

  // Reaction monitor
  logic [NUM_GROUPS-1:0] seen_safe;
  core_mask_t seen_isolate;
  int unsigned last_request_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_safe |= seq_req.safe;
      seen_isolate |= seq_req.isolate;
      if (seq_req.safe != '0 || seq_req.isolate != '0) last_request_cycle = cycle;
    end
  end

  // Model: group membership and reaction
  function automatic core_mask_t ports_of(int core, group_table_t table_value);
    core_mask_t ports;
    ports = core_mask_t'(1 << core);
    if (table_value.core[core].member) begin
      ports |= table_value.group[table_value.core[core].group_id].members;
      ports[table_value.group[table_value.core[core].group_id].port] = 1'b1;
    end
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (table_value.group[group].state != GROUP_NONE && table_value.group[group].port == core) begin
        ports |= table_value.group[group].members;
      end
    end
    return ports;
  endfunction

  // A voter flag lights the ports of the cores its group held in the cycle before. A member
  // released in an exit tail has left the core table but stays in its group's member mask,
  // so it finds its group through the mask. The group's port counts while its owner is a
  // member or isolated.
  function automatic core_mask_t held_ports_of(int core, group_table_t table_value);
    core_mask_t ports;
    ports = core_mask_t'(1 << core);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      int owner;
      bit in_group;
      owner = table_value.group[group].port;
      in_group = (table_value.group[group].state != GROUP_NONE
          && (table_value.group[group].members[core] || owner == core))
          || (table_value.core[core].member && table_value.core[core].group_id == group[0]);
      if (!in_group) continue;
      for (int other = 0; other < NUM_CORES; other++) begin
        if (table_value.core[other].member && table_value.core[other].group_id == group[0]) begin
          ports[other] = 1'b1;
        end
      end
      if (table_value.core[owner].member || table_value.core[owner].isolated) ports[owner] = 1'b1;
    end
    return ports;
  endfunction

  function automatic core_mask_t voter_ports_of_mask(core_mask_t cores, group_table_t table_before);
    core_mask_t ports;
    ports = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (cores[core]) ports |= held_ports_of(core, table_before);
    end
    return ports;
  endfunction

  function automatic core_mask_t ports_of_mask(core_mask_t cores, group_table_t table_value);
    core_mask_t ports;
    ports = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (cores[core]) ports |= ports_of(core, table_value);
    end
    return ports;
  endfunction

  function automatic void model_reaction(input err_flags_t flags, input entry_mask_t mismatch,
                                         input entry_mask_t code, input group_table_t table_value,
                                         output logic [NUM_GROUPS-1:0] safe,
                                         output core_mask_t isolate);
    safe = '0;
    isolate = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      core_mask_t members;
      core_mask_t member_hit;
      core_mask_t code_cores;
      bit go_safe;
      bit any_mismatch;
      if (table_value.group[group].state == GROUP_NONE) continue;
      if (table_value.group[group].state == GROUP_SAFE) continue;
      members = table_value.group[group].members;
      go_safe = |flags[ERR_CTRL_COPY];
      go_safe |= |(members & (flags[ERR_NO_MAJORITY] | flags[ERR_TIMER_RESET]
          | flags[ERR_TIMER_RELEASE] | flags[ERR_TIMER_EXIT] | flags[ERR_TIMER_QUIESCE]));
      go_safe |= |(flags[ERR_PAR_PORT]
          & (members | core_mask_t'(1 << table_value.group[group].port)));
      member_hit = members & (flags[ERR_PAR_DELAY] | flags[ERR_PAR_BUFFER]
          | flags[ERR_BUF_INDEX] | flags[ERR_RAIL] | flags[ERR_OUTVOTE]);
      code_cores = '0;
      any_mismatch = 0;
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (members[entry_first(entry)] && members[entry_second(entry)]) begin
          if (code[entry]) begin
            code_cores[entry_first(entry)]  = 1'b1;
            code_cores[entry_second(entry)] = 1'b1;
          end
          if (mismatch[entry]) any_mismatch = 1;
        end
      end
      if ($countones(members) == 3) begin
        core_mask_t hit;
        hit = member_hit | code_cores;
        if ($countones(hit) > 1) go_safe = 1;
        else if (!go_safe) isolate |= hit;
      end else begin
        go_safe |= (member_hit != '0) || (code_cores != '0) || any_mismatch;
      end
      safe[group] = go_safe;
    end
  endfunction

  // Tables
  function automatic group_table_t free_table();
    group_table_t table_value;
    table_value = '0;
    return table_value;
  endfunction

  function automatic void add_group(inout group_table_t table_value, input int group,
                                    input core_mask_t members, input group_state_e state);
    int slot;
    int port;
    slot = 0;
    port = -1;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (members[core]) begin
        if (port < 0) port = core;
        table_value.core[core].member = 1'b1;
        table_value.core[core].group_id = group[0];
        table_value.core[core].slot = slot_t'(slot);
        slot += ($countones(members) == 2) ? 2 : 1;
      end
    end
    table_value.group[group].state = state;
    table_value.group[group].members = members;
    table_value.group[group].size = 2'($countones(members));
    table_value.group[group].port = core_idx_t'(port);
  endfunction

  function automatic group_state_e random_state();
    group_state_e states[5] = '{
        GROUP_LOCKED,
        GROUP_EXIT,
        GROUP_QUIESCE,
        GROUP_RESET,
        GROUP_RELEASE
    };
    return states[$urandom_range(4)];
  endfunction

  function automatic core_mask_t random_pair();
    core_mask_t mask;
    do mask = core_mask_t'($urandom_range(15)); while ($countones(mask) != 2);
    return mask;
  endfunction

  function automatic group_table_t make_table(table_kind_e kind);
    group_table_t table_value;
    core_mask_t members;
    int group;
    table_value = free_table();
    group = $urandom_range(1);
    unique case (kind)
      KIND_FREE: ;
      KIND_PAIR: add_group(table_value, group, random_pair(), random_state());
      KIND_TWO_PAIRS: begin
        members = random_pair();
        add_group(table_value, 0, members, random_state());
        add_group(table_value, 1, ~members, random_state());
      end
      KIND_TRIPLE, KIND_DEGRADED: begin
        do
        members = core_mask_t'($urandom_range(15));
        while ($countones(
            members
        ) != 3 || members[1:0] == 2'b00);
        add_group(table_value, group, members, random_state());
        if (kind == KIND_DEGRADED) begin
          int lost;
          do lost = $urandom_range(3); while (!members[lost]);
          table_value.group[group].members[lost] = 1'b0;
          table_value.core[lost].member = 1'b0;
          table_value.core[lost].isolated = 1'b1;
          table_value.core[lost].slot = '0;
        end
      end
      default:   ;
    endcase
    return table_value;
  endfunction

  function automatic entry_mask_t group_entries(group_table_t table_value);
    entry_mask_t entries;
    entries = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      int first;
      int second;
      first = entry_first(entry);
      second = entry_second(entry);
      entries[entry] = table_value.core[first].member && table_value.core[second].member
          && table_value.core[first].group_id == table_value.core[second].group_id;
    end
    return entries;
  endfunction

  // Disagreements in a triple, degraded or not, are the voter's to report. The table is the
  // one of the cycle the outputs entered the compare, where a member released in an exit tail
  // is still in its group's member mask.
  function automatic bit voted_entry(int entry, group_table_t table_value);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (table_value.group[group].state != GROUP_NONE && table_value.group[group].size == 2'd3
          && (table_value.group[group].members[entry_first(
              entry
          )] || table_value.group[group].members[entry_second(
              entry
          )])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Tables of the two previous cycles
  group_table_t table_prev;
  group_table_t table_prev2;

  always @(posedge clk) begin
    table_prev  <= stat.table_q;
    table_prev2 <= table_prev;
  end

  // The last member's answer-cycle outputs can enter the compare as its group dissolves
  function automatic bit voted_then(int entry);
    return voted_entry(entry, table_prev) || voted_entry(entry, table_prev2);
  endfunction

  // Stimulus state
  err_flags_t [NUM_UNITS:0] staged_flags;
  pair_kind_e staged_pairs[NUM_ENTRIES];
  entry_mask_t staged_enable;
  bit model_first_valid = 0;
  err_src_e model_first_source;
  core_idx_t model_first_core;
  longint unsigned model_first_stamp;
  logic [NUM_ERR_SRC-1:0] model_sticky = '0;
  core_mask_t model_outvoted = '0;
  logic [NUM_GROUPS-1:0] expect_safe;
  core_mask_t expect_isolate;

  // The voter's named mask carries ERR_OUTVOTE only
  task automatic stage_flag(input int unit, input err_src_e source, input core_mask_t cores);
    if (unit == UNIT_NAMED && source != ERR_OUTVOTE) unit = 0;
    staged_flags[unit][source] |= cores;
  endtask

  task automatic stage_pair(input int entry, input pair_kind_e kind, input bit enable);
    staged_pairs[entry]  = kind;
    staged_enable[entry] = enable;
  endtask

  task automatic clear_stage();
    staged_flags = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) staged_pairs[entry] = PAIR_NONE;
    staged_enable = group_entries(stat.table_q);
  endtask

  task automatic owe(input int class_index, input core_mask_t ports, input int unsigned bound);
    for (int port = 0; port < NUM_CORES; port++) begin
      if (ports[port] && !owed[class_index][port]) begin
        owed[class_index][port] = 1;
        shown[class_index][port] = 0;
        deadline[class_index][port] = cycle + bound;
      end
    end
  endtask

  // Applies the staged flags and pairs in the current cycle and updates the model; called at
  // a falling edge, returns at the next one
  int unsigned last_fire_cycle;

  task automatic fire();
    err_flags_t   total;
    entry_mask_t  mismatch;
    entry_mask_t  code;
    err_flags_t   fast;
    core_mask_t   idle_cores;
    group_table_t table_value;

    last_fire_cycle = cycle;
    table_value = stat.table_q;
    total = '0;
    for (int unit = 0; unit <= NUM_UNITS; unit++) total |= staged_flags[unit];
    for (int unit = 0; unit < NUM_UNITS; unit++) unit_err[unit] = staged_flags[unit];
    named  = staged_flags[UNIT_NAMED][ERR_OUTVOTE];
    voting = ~model_outvoted;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (table_value.core[core].isolated) voting[core] = 1'b0;
    end
    enable_comb = staged_enable;
    mismatch = '0;
    code = '0;
    fast = '0;
    idle_cores = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      force_kind[entry] = staged_pairs[entry];
      if (staged_enable[entry]) begin
        mismatch[entry] = staged_pairs[entry] == PAIR_ZERO || staged_pairs[entry] == PAIR_ONE;
        code[entry] = staged_pairs[entry] == PAIR_CODE;
      end else if (staged_pairs[entry] inside {PAIR_ZERO, PAIR_ONE, PAIR_CODE}) begin
        idle_cores[entry_first(entry)]  = 1'b1;
        idle_cores[entry_second(entry)] = 1'b1;
      end
      if (mismatch[entry] && !voted_then(entry)) begin
        fast[ERR_MISMATCH][entry_first(entry)]  = 1'b1;
        fast[ERR_MISMATCH][entry_second(entry)] = 1'b1;
      end
      if (code[entry]) begin
        fast[ERR_CMP_CODE][entry_first(entry)]  = 1'b1;
        fast[ERR_CMP_CODE][entry_second(entry)] = 1'b1;
      end
    end

    // Pins
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if ((mismatch[entry] && !voted_then(entry)) || code[entry]) begin
        owe(0, ports_of(entry_first(entry), table_value) | ports_of(entry_second(entry), table_value
            ), PAIR_BOUND);
      end
    end

    // The voter's outvote and no majority reach the pins as fast as a pair mismatch, on the
    // ports of the cores the previous cycle's groups held
    fast[ERR_OUTVOTE] = staged_flags[UNIT_VOTER][ERR_OUTVOTE]
        | staged_flags[UNIT_NAMED][ERR_OUTVOTE];
    fast[ERR_NO_MAJORITY] = staged_flags[UNIT_VOTER][ERR_NO_MAJORITY];
    for (int source = ERR_OUTVOTE; source <= ERR_NO_MAJORITY; source++) begin
      if (fast[source] != '0) begin
        owe(ERR_AVAILABILITY_MASK[source] ? 1 : 0, voter_ports_of_mask(fast[source], table_prev),
            PAIR_BOUND);
      end
    end
    // Other flags are registered once, and the voter's two go only the fast way
    for (int source = 1; source < NUM_ERR_SRC; source++) begin
      core_mask_t flag_cores;
      flag_cores = '0;
      for (int unit = 0; unit <= NUM_UNITS; unit++) begin
        if ((unit == UNIT_VOTER || unit == UNIT_NAMED)
            && (source == ERR_OUTVOTE || source == ERR_NO_MAJORITY)) begin
          continue;
        end
        flag_cores |= staged_flags[unit][source];
      end
      if (flag_cores == '0) continue;
      if (source == ERR_CTRL_COPY) owe(0, '1, FLAG_BOUND);
      else
        owe(ERR_AVAILABILITY_MASK[source] ? 1 : 0, ports_of_mask(flag_cores, table_value),
            FLAG_BOUND);
    end

    // A bad code of an entry not in use is registered once more than a unit flag
    if (idle_cores != '0) owe(0, ports_of_mask(idle_cores, table_value), FLAG_BOUND + 1);

    // Sticky status and first record
    // The fast flags (pair mismatch, code error and the voter's) show on the pins a cycle
    // before the registered ones, so they are recorded first, stamped with the fire cycle.
    // A no-majority is recorded on its lowest live core. Cores isolated in the table or
    // outvoted in an earlier cycle of this table are not live, unless no named core is.
    for (int source = 1; source < NUM_ERR_SRC; source++) begin
      if (fast[source] != '0) begin
        model_sticky[source] = 1'b1;
        if (!model_first_valid) begin
          core_mask_t record_cores;
          record_cores = fast[source];
          if (source == ERR_NO_MAJORITY) begin
            core_mask_t live;
            live = ~model_outvoted;
            for (int core = 0; core < NUM_CORES; core++) begin
              if (table_value.core[core].isolated) live[core] = 1'b0;
            end
            if ((record_cores & live) != '0) record_cores = record_cores & live;
          end
          model_first_valid  = 1;
          model_first_source = err_src_e'(source);
          model_first_stamp  = cycle;
          for (int core = NUM_CORES - 1; core >= 0; core--) begin
            if (record_cores[core]) model_first_core = core_idx_t'(core);
          end
        end
      end
    end
    model_outvoted |= fast[ERR_OUTVOTE];
    total[ERR_MISMATCH] |= fast[ERR_MISMATCH];
    for (int source = 1; source < NUM_ERR_SRC; source++) begin
      if (total[source] != '0) begin
        model_sticky[source] = 1'b1;
        if (!model_first_valid) begin
          model_first_valid  = 1;
          model_first_source = err_src_e'(source);
          model_first_stamp  = cycle + 1;
          for (int core = NUM_CORES - 1; core >= 0; core--) begin
            if (total[source][core]) model_first_core = core_idx_t'(core);
          end
        end
      end
    end

    if (idle_cores != '0) begin
      model_sticky[ERR_CMP_SELFTEST] = 1'b1;
      if (!model_first_valid) begin
        model_first_valid  = 1;
        model_first_source = ERR_CMP_SELFTEST;
        model_first_stamp  = cycle + 2;
        for (int core = NUM_CORES - 1; core >= 0; core--) begin
          if (idle_cores[core]) model_first_core = core_idx_t'(core);
        end
      end
    end

    // Reaction
    model_reaction(total, mismatch, code, table_value, expect_safe, expect_isolate);

    @(negedge clk);
    unit_err = '0;
    named = '0;
    voting = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) force_kind[entry] = PAIR_NONE;
    enable_comb = group_entries(stat.table_q);
  endtask

  task automatic pulse_cmd(input cmd_t value);
    @(negedge clk);
    cmd = value;
    @(negedge clk);
    cmd = '0;
  endtask

  // Clears every sticky bit, both pin classes and the first record
  task automatic clear_all();
    cmd_t value;
    value = '0;
    value.err_clear = '1;
    value.integrity_clear = '1;
    value.availability_clear = '1;
    value.first_clear = 1'b1;
    @(negedge clk);
    cmd = value;
    for (int class_index = 0; class_index < 2; class_index++) begin
      for (int port = 0; port < NUM_CORES; port++) begin
        owed[class_index][port] = 0;
        shown[class_index][port] = 0;
        grace_until[class_index][port] = cycle + 2;
      end
    end
    model_sticky = '0;
    model_first_valid = 0;
    @(negedge clk);
    cmd = '0;
    repeat (3) @(negedge clk);
    check(err_stat.sticky == '0, "sticky status not cleared");
    check(err_stat.integrity == '0 && err_stat.availability == '0, "ERR_PORT not cleared");
    check(!err_stat.first_valid, "first record not re-armed");
  endtask

  task automatic set_table(input group_table_t table_value);
    @(negedge clk);
    stat.table_q = free_table();
    model_outvoted = '0;
    repeat (2) @(negedge clk);
    stat.table_q = table_value;
    enable_comb  = group_entries(table_value);
    @(negedge clk);
  endtask

  // Checks after a fire: status, first record, reaction
  task automatic check_outcome(input string name);
    int unsigned fired_cycle;
    fired_cycle = cycle - 1;
    seen_safe = '0;
    seen_isolate = '0;
    last_request_cycle = 0;
    repeat (6) @(negedge clk);
    check(err_stat.sticky == model_sticky, $sformatf(
          "%s: sticky %h expected %h", name, err_stat.sticky, model_sticky));
    check(err_stat.first_valid == model_first_valid, $sformatf("%s: first valid", name));
    if (model_first_valid) begin
      check(err_stat.first_source == model_first_source, $sformatf(
            "%s: first source %0d expected %0d", name, err_stat.first_source, model_first_source));
      check(err_stat.first_core == model_first_core, $sformatf(
            "%s: first core %0d expected %0d", name, err_stat.first_core, model_first_core));
      check(err_stat.first_stamp == model_first_stamp, $sformatf(
            "%s: first stamp %0d expected %0d", name, err_stat.first_stamp, model_first_stamp));
    end
    check(seen_safe == expect_safe, $sformatf(
          "%s: safe %b expected %b", name, seen_safe, expect_safe));
    check(seen_isolate == expect_isolate, $sformatf(
          "%s: isolate %b expected %b", name, seen_isolate, expect_isolate));
    if (seen_safe != '0 || seen_isolate != '0) begin
      check(last_request_cycle <= fired_cycle + REACTION_BOUND, $sformatf("%s: reaction late", name
            ));
    end
  endtask

  // One random scenario for a given source
  task automatic source_scenario(input err_src_e source, input table_kind_e kind);
    group_table_t table_value;
    core_mask_t cores;
    int unit;
    table_value = make_table(kind);
    set_table(table_value);
    clear_stage();
    cores = core_mask_t'($urandom_range(1, 15));
    unit = (source == ERR_OUTVOTE && $urandom_range(1)) ? UNIT_NAMED :
        $urandom_range(NUM_UNITS - 1);
    stage_flag(unit, source, cores);
    fire();
    check_outcome($sformatf("source %s kind %0d cores %b", source.name(), kind, cores));
    clear_all();
  endtask

  // One compare injection
  task automatic pair_scenario(input int entry, input pair_kind_e kind,
                               input table_kind_e table_kind, input bit enable);
    set_table(make_table(table_kind));
    clear_stage();
    stage_pair(entry, kind, enable);
    fire();
    check_outcome($sformatf(
                  "entry %0d kind %0d enable %0d table %0d", entry, kind, enable, table_kind));
    clear_all();
  endtask

  // A SELFTEST write from one port, answered by the unit
  task automatic selftest_write(input int port, input logic [63:0] data, input bit untested);
    int unsigned presented;
    int unsigned answers;
    bit expect_match;
    bit tested_seen;
    @(negedge clk);
    stat.untested[port] = untested;
    win_req[port] = '{valid: 1'b1, op: WIN_SELFTEST, data: data};
    presented = cycle;
    answers = 0;
    tested_seen = 0;
    expect_match = data == cfg.selftest_expect;
    if (untested && !expect_match) owe(0, core_mask_t'(1 << port), FLAG_BOUND + 1);
    while (answers == 0) begin
      @(posedge clk);
      if (win_rsp[port].valid) begin
        answers++;
        check(!win_rsp[port].error, "SELFTEST answered with an error");
        check(cycle == presented + 1, $sformatf(
              "SELFTEST answer in cycle %0d, presented in %0d", cycle, presented));
      end
      if (seq_req.tested[port]) tested_seen = 1;
      check(cycle <= presented + 2, "SELFTEST not answered");
      @(negedge clk);
    end
    win_req[port] = '0;
    repeat (3) begin
      @(posedge clk);
      check(!win_rsp[port].valid, "SELFTEST answered twice");
      if (seq_req.tested[port]) tested_seen = 1;
    end
    check(tested_seen == (untested && expect_match), $sformatf(
          "port %0d tested pulse %0d", port, tested_seen));
    if (untested) begin
      check(err_stat.selftest_pass[port] == expect_match, "SELFTEST_STATUS pass bit");
      check(err_stat.selftest_fail[port] == !expect_match, "SELFTEST_STATUS fail bit");
    end
  endtask

  // Starts a comparator self-test and returns the outcome
  task automatic cst_run(input int entry, input bit expect_fail, output bit refused,
                         output bit pass, output bit fail);
    cmd_t value;
    int unsigned started;
    core_mask_t entry_cores;
    logic [3:0] first_read;
    entry_cores = '0;
    if (entry < NUM_ENTRIES) begin
      entry_cores[entry_first(entry)]  = 1'b1;
      entry_cores[entry_second(entry)] = 1'b1;
    end
    @(negedge clk);
    cfg.cst_entry = 3'(entry);
    value = '0;
    value.cst_start = 1'b1;
    pulse_cmd(value);
    started = cycle;

    // The first cycle a read can see, two cycles after the START write, shows the outcome
    first_read = {err_stat.cst_refused, err_stat.cst_fail, err_stat.cst_pass, err_stat.cst_busy};
    check(first_read == 4'b0001 || (first_read[3] && !first_read[0]), $sformatf(
          "CST_STATUS %b in the first read after START of entry %0d", first_read, entry));
    if (expect_fail) owe(0, entry_cores, CST_CYCLES + 8);
    repeat (3) @(negedge clk);
    if (err_stat.cst_busy) begin
      bit reported_before;
      reported_before = err_stat.sticky[ERR_CMP_SELFTEST];
      check(seq_req.cst_busy == entry_cores, "cst_busy does not name the entry's cores");
      while (err_stat.cst_busy) begin
        @(negedge clk);
        check(seq_req.safe == '0 && seq_req.isolate == '0, "self-test reached the reaction");
        check(reported_before || !err_stat.sticky[ERR_CMP_SELFTEST] || !err_stat.cst_busy,
              "entry under self-test reported by the idle check");
        check(cycle < started + CST_CYCLES + 12, "self-test does not end");
      end
      check(cycle >= started + CST_CYCLES, "self-test ended early");
    end
    check(seq_req.cst_busy == '0, "cst_busy left set");
    check(err_stat.cst_refused == first_read[3], $sformatf(
          "CST_STATUS refused %0d at the end, %0d in the first read after START of entry %0d",
          err_stat.cst_refused, first_read[3], entry));
    refused = err_stat.cst_refused;
    pass = err_stat.cst_pass;
    fail = err_stat.cst_fail;
  endtask

  task automatic cst_run_index(input int first, input int second, output bit refused,
                               output bit pass, output bit fail);
    cst_run(entry_index(first, second), 0, refused, pass, fail);
  endtask

  // Test sequence
  initial begin
    bit refused;
    bit pass;
    bit fail;
    static int pair_entries[3] = '{0, 1, 3};


    enable_comb = '0;
    unit_err = '0;
    named = '0;
    voting = '0;
    stat = '0;
    cfg = '0;
    cmd = '0;
    win_req = '0;
    stuck_mismatch = '0;
    stuck_equal = '0;
    pair_q_bad = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      force_kind[entry] = PAIR_NONE;
      stuck_position[entry] = 0;
    end
    for (int class_index = 0; class_index < 2; class_index++) begin
      for (int port = 0; port < NUM_CORES; port++) begin
        owed[class_index][port] = 0;
        grace_until[class_index][port] = 0;
      end
    end

    // Reset values of the pins
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(phase_pins == 2'b01, "phase pair in reset");
    check(integrity_pins == {NUM_CORES{2'b01}}, "integrity pairs in reset");
    check(availability_pins == {NUM_CORES{2'b01}}, "availability pairs in reset");
    rst_n = 1'b1;
    #1;
    check(phase_pins == 2'b01 && integrity_pins == {NUM_CORES{2'b01}}, "first cycle after reset");
    @(negedge clk);
    check(
        phase_pins == 2'b10 && integrity_pins == {NUM_CORES{2'b10}}
          && availability_pins == {NUM_CORES{2'b10}},
        "second cycle after reset");
    monitor_on = 1;
    repeat (4) @(negedge clk);
    check(err_stat.cycle == STAMP_W'(cycle), "cycle counter");

    // Every source, every kind of table
    for (int source = 1; source < NUM_ERR_SRC; source++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        repeat (2) source_scenario(err_src_e'(source), table_kind_e'(kind));
      end
    end

    // Compare entries: mismatch both ways, code error, disabled entry, healthy pair
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        pair_scenario(entry, PAIR_ZERO, table_kind_e'(kind), 1);
        pair_scenario(entry, PAIR_ONE, table_kind_e'(kind), 1);
        pair_scenario(entry, PAIR_CODE, table_kind_e'(kind), 1);
        pair_scenario(entry, PAIR_ZERO, table_kind_e'(kind), 0);
        pair_scenario(entry, PAIR_HEALTHY, table_kind_e'(kind), 1);
      end
    end

    // Entries not in use: a bad code of an idle entry beside a running pair names the
    // entry's cores with ERR_CMP_SELFTEST and leaves the pair running
    begin
      group_table_t table_value;
      table_value = free_table();
      add_group(table_value, 0, 4'b0011, GROUP_LOCKED);
      set_table(table_value);
      clear_stage();
      stage_pair(entry_index(0, 2), PAIR_CODE, 0);
      fire();
      check_outcome("bad code of an idle entry beside a pair");
      check(err_stat.sticky[ERR_CMP_SELFTEST] && !err_stat.sticky[ERR_CMP_CODE],
            "idle entry's bad code must raise ERR_CMP_SELFTEST only");
      check(seen_safe == '0 && seen_isolate == '0, "idle entry's bad code reached the reaction");
      check(err_stat.integrity == 4'b0111, $sformatf(
            "idle entry (0,2) lit ports %b, expected 0111", err_stat.integrity));
      clear_all();

      // The registered pair alone, as a fault behind the comparator's last register
      set_table(table_value);
      clear_stage();
      @(negedge clk);
      pair_q_bad[entry_index(2, 3)] = 1'b1;
      owe(0, 4'b1100, FLAG_BOUND + 1);
      model_sticky[ERR_CMP_SELFTEST] = 1'b1;
      model_first_valid = 1;
      model_first_source = ERR_CMP_SELFTEST;
      model_first_core = 2'd2;
      model_first_stamp = cycle + 2;
      expect_safe = '0;
      expect_isolate = '0;
      @(negedge clk);
      pair_q_bad = '0;
      check_outcome("bad registered code of an idle entry");
      clear_all();

      // Healthy idle entries while the table changes under them
      repeat (40) begin
        set_table(make_table(table_kind_e'($urandom_range(NUM_KINDS - 1))));
        repeat ($urandom_range(1, 5)) @(negedge clk);
      end
      check(err_stat.sticky == '0, "healthy idle entries raised an error");
    end

    // Several sources in one cycle
    repeat (150) begin
      set_table(make_table(table_kind_e'($urandom_range(NUM_KINDS - 1))));
      clear_stage();
      repeat ($urandom_range(
          2, 4
      )) begin
        if ($urandom_range(3) == 0) begin
          stage_pair($urandom_range(NUM_ENTRIES - 1), pair_kind_e'($urandom_range(2, 4)),
                     $urandom_range(1));
        end else begin
          stage_flag($urandom_range(NUM_UNITS), err_src_e'($urandom_range(1, NUM_ERR_SRC - 1)),
                     core_mask_t'($urandom_range(1, 15)));
        end
      end
      fire();
      check_outcome("several sources");
      clear_all();
    end

    // First record: same cycle, lowest source first, then lowest core
    set_table(free_table());
    clear_stage();
    stage_flag(0, ERR_RAIL, 4'b1010);
    stage_flag(4, ERR_TIMER_DRAIN, 4'b0001);
    stage_flag(2, ERR_PAR_DELAY, 4'b1100);
    fire();
    check_outcome("same cycle");
    check(err_stat.first_source == ERR_PAR_DELAY && err_stat.first_core == 2'd2,
          "same cycle: PAR_DELAY core 2 expected");
    clear_all();

    // First record: consecutive cycles keep the earlier one
    clear_stage();
    stage_flag(1, ERR_TIMER_EXIT, 4'b0100);
    fire();
    clear_stage();
    stage_flag(0, ERR_MISMATCH, 4'b0011);
    fire();
    check_outcome("consecutive");
    check(err_stat.first_source == ERR_TIMER_EXIT && err_stat.first_core == 2'd2,
          "consecutive: TIMER_EXIT core 2 expected");

    // Frozen while valid, then re-armed
    clear_stage();
    stage_flag(3, ERR_PAR_BUFFER, 4'b0001);
    fire();
    check_outcome("frozen");
    check(err_stat.first_source == ERR_TIMER_EXIT, "first record changed while valid");
    begin
      cmd_t value;
      value = '0;
      value.first_clear = 1'b1;
      pulse_cmd(value);
      model_first_valid = 0;
      repeat (2) @(negedge clk);
      check(!err_stat.first_valid, "re-arm did not clear the record");
      check(err_stat.first_source == ERR_TIMER_EXIT && err_stat.first_core == 2'd2
            && err_stat.first_stamp == model_first_stamp, $sformatf(
            "re-arm changed the record to source %0d core %0d stamp %0d, expected %0d %0d %0d",
            err_stat.first_source, err_stat.first_core, err_stat.first_stamp, ERR_TIMER_EXIT,
            2'd2, model_first_stamp));
      check(err_stat.sticky[ERR_TIMER_EXIT] && err_stat.sticky[ERR_PAR_BUFFER],
            "re-arm touched the sticky status");
    end
    clear_stage();
    stage_flag(5, ERR_HEARTBEAT, 4'b1111);
    fire();
    check_outcome("re-armed");
    check(err_stat.first_source == ERR_HEARTBEAT && err_stat.first_core == 2'd0,
          "re-armed: HEARTBEAT core 0 expected");
    clear_all();

    // Re-arm in the cycle the next error is registered: the new error is kept
    clear_stage();
    stage_flag(6, ERR_FW_PARITY, 4'b1000);
    fire();
    clear_stage();
    stage_flag(6, ERR_FW_COPY, 4'b0010);
    fork
      fire();
      begin
        cmd_t value;
        value = '0;
        value.first_clear = 1'b1;
        @(negedge clk);
        cmd = value;
        @(negedge clk);
        cmd = '0;
      end
    join
    model_first_valid  = 1;
    model_first_source = ERR_FW_COPY;
    model_first_core   = 2'd1;
    model_first_stamp  = last_fire_cycle + 1;
    check_outcome("re-arm with new error");
    clear_all();

    // W1C of single bits, and a set in the clear cycle wins
    clear_stage();
    stage_flag(0, ERR_RAIL, 4'b0001);
    stage_flag(5, ERR_HEARTBEAT, 4'b0010);
    fire();
    check_outcome("two for W1C");
    begin
      cmd_t value;
      value = '0;
      value.err_clear[ERR_RAIL] = 1'b1;
      value.integrity_clear = 4'b0001;
      pulse_cmd(value);
      owed[0][0] = 0;
      grace_until[0][0] = cycle + 2;
      model_sticky[ERR_RAIL] = 1'b0;
      repeat (3) @(negedge clk);
      check(err_stat.sticky == model_sticky, "single W1C of ERR_STATUS");
      check(err_stat.integrity == 4'b0000 && err_stat.availability == 4'b0010,
            "single W1C of ERR_PORT");
    end
    clear_stage();
    stage_flag(0, ERR_RAIL, 4'b0100);
    fork
      fire();
      begin
        cmd_t value;
        value = '0;
        value.err_clear[ERR_RAIL] = 1'b1;
        @(negedge clk);
        cmd = value;
        @(negedge clk);
        cmd = '0;
      end
    join
    repeat (3) @(negedge clk);
    check(err_stat.sticky[ERR_RAIL], "a set in the clear cycle must win");
    clear_all();

    // Reaction, directed: full triple, outvote, then the degraded triple
    begin
      group_table_t table_value;
      table_value = free_table();
      add_group(table_value, 0, 4'b0111, GROUP_LOCKED);
      set_table(table_value);
      clear_stage();
      stage_flag(UNIT_NAMED, ERR_OUTVOTE, 4'b0100);
      fire();
      check_outcome("outvote in a full triple");
      check(seen_isolate == 4'b0100 && seen_safe == '0, "outvote must isolate core 2 only");
      repeat (2) @(negedge clk);
      check(stat.table_q.group[0].members == 4'b0011, "stand-in did not isolate");
      clear_all();
      clear_stage();
      stage_pair(entry_index(1, 2), PAIR_ZERO, 1);
      fire();
      check_outcome("mismatch with the isolated core");
      check(seen_safe == '0, "mismatch naming the isolated core must not end the group");
      clear_all();
      clear_stage();
      stage_pair(entry_index(0, 1), PAIR_ONE, 1);
      fire();
      check_outcome("mismatch in the degraded triple");
      check(seen_safe == 2'b01, "mismatch in a degraded triple must reach the safe state");
      clear_all();
    end

    // No majority after an outvote: the record names the lowest live member, whether the
    // table shows the isolation yet or not
    for (int gap = 1; gap <= 6; gap += 5) begin
      group_table_t table_value;
      table_value = free_table();
      add_group(table_value, 0, 4'b0111, GROUP_LOCKED);
      set_table(table_value);
      clear_stage();
      stage_flag(UNIT_NAMED, ERR_OUTVOTE, 4'b0001);
      fire();
      repeat (gap - 1) @(negedge clk);
      if (gap > 1) begin
        check(stat.table_q.core[0].isolated, "stand-in did not isolate core 0");
      end
      clear_stage();
      stage_flag(UNIT_VOTER, ERR_NO_MAJORITY, 4'b0111);
      model_first_valid = 0;
      fork
        fire();
        begin
          cmd_t value;
          value = '0;
          value.first_clear = 1'b1;
          cmd = value;
          @(negedge clk);
          cmd = '0;
        end
      join
      // The outvote's isolation comes after this fire when the gap is one cycle
      if (gap == 1) expect_isolate |= 4'b0001;
      check_outcome($sformatf("no majority %0d cycles after an outvote", gap));
      check(err_stat.first_source == ERR_NO_MAJORITY && err_stat.first_core == 2'd1, $sformatf(
            "no majority %0d cycles after an outvote: first %0d core %0d, expected core 1", gap,
            err_stat.first_source, err_stat.first_core));
      clear_all();
    end

    // Exit tail: a triple dissolves in the cycle its last compared outputs show a mismatch,
    // which stays the voter's to report, and an outvote judged in the dissolve cycle still
    // lights the ports the group had
    begin
      group_table_t table_value;
      table_value = free_table();
      add_group(table_value, 0, 4'b0111, GROUP_EXIT);
      set_table(table_value);
      clear_stage();
      stage_pair(entry_index(0, 1), PAIR_ZERO, 1);
      stat.table_q = free_table();
      fire();
      check_outcome("mismatch of a triple in its dissolve cycle");
      check(!err_stat.sticky[ERR_MISMATCH], "a triple's mismatch reported as ERR_MISMATCH");
      clear_all();
      set_table(table_value);
      clear_stage();
      stage_flag(UNIT_NAMED, ERR_OUTVOTE, 4'b0001);
      stat.table_q = free_table();
      fire();
      check_outcome("outvote in the dissolve cycle of the triple");
      check(err_stat.integrity == 4'b0111, $sformatf(
            "outvote in the dissolve cycle lit ports %b, expected the group's 0111",
            err_stat.integrity
            ));
      clear_all();
    end

    // Exit tail: an outvote of core 1 lights its own port and those of the members the group
    // still held in the cycle before, with the group's port while its owner is one of them,
    // whether core 1 was released by then or not
    for (int variant = 0; variant < 3; variant++) begin
      group_table_t table_value;
      core_mask_t released;
      core_mask_t expected;
      released = (variant == 0) ? 4'b0011 : (variant == 1) ? 4'b0010 : 4'b0001;
      expected = (variant == 1) ? 4'b0111 : 4'b0110;
      table_value = free_table();
      add_group(table_value, 0, 4'b0111, GROUP_EXIT);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (released[core]) table_value.core[core] = '0;
      end
      set_table(table_value);
      clear_stage();
      stage_flag(UNIT_NAMED, ERR_OUTVOTE, 4'b0010);
      fire();
      check_outcome($sformatf("outvote of a released member, released cores %b", released));
      check(err_stat.integrity == expected, $sformatf(
            "outvote of released core 1 with cores %b released lit ports %b, expected %b",
            released, err_stat.integrity, expected));
      clear_all();
    end

    // Exit tail of a pair: a mismatch names both members, so it lights both ports and no
    // other after the release of either
    for (int variant = 0; variant < 2; variant++) begin
      group_table_t table_value;
      core_mask_t released;
      released = (variant == 0) ? 4'b0001 : 4'b0010;
      table_value = free_table();
      add_group(table_value, 0, 4'b0011, GROUP_EXIT);
      for (int core = 0; core < NUM_CORES; core++) begin
        if (released[core]) table_value.core[core] = '0;
      end
      set_table(table_value);
      clear_stage();
      stage_pair(entry_index(0, 1), PAIR_ZERO, 1);
      fire();
      check_outcome($sformatf("pair exit tail mismatch, released cores %b", released));
      check(err_stat.integrity == 4'b0011, $sformatf(
            "pair exit tail mismatch with cores %b released lit ports %b, expected 0011",
            released, err_stat.integrity));
      clear_all();
    end

    // Exit tail: a registered flag naming a member lights every core the group was formed
    // with until it dissolves, released ones included
    begin
      group_table_t table_value;
      table_value = free_table();
      add_group(table_value, 0, 4'b0111, GROUP_EXIT);
      table_value.core[0] = '0;
      set_table(table_value);
      clear_stage();
      stage_flag(0, ERR_PAR_DELAY, 4'b0010);
      fire();
      check_outcome("registered flag of a member after the owner's release");
      check(err_stat.integrity == 4'b0111, $sformatf(
            "registered flag of member 1 after core 0's release lit ports %b, expected 0111",
            err_stat.integrity));
      clear_all();
    end

    // Voter flag rails
    // Each complement bit of the outvote, no-majority and live masks flipped for one cycle
    // must raise ERR_CTRL_COPY on that core, as if a unit had flagged it. The model takes the
    // flag from the named slot, which drives no input for this source. The complement form of
    // the answer gate reads the flipped rails too, so its rail check is off meanwhile.
    $assertoff(0, dut.u_pdl_error_checker.a_answer_hold_rails);
    $assertoff(0, dut.u_pdl_error_checker.a_isolation_hold_rails);
    for (int rail_bit = 0; rail_bit < $bits(voter_rail_t); rail_bit++) begin
      table_kind_e kind;
      kind = rail_bit % 2 == 0 ? KIND_TRIPLE : KIND_DEGRADED;
      set_table(make_table(kind));
      clear_stage();
      staged_flags[UNIT_NAMED][ERR_CTRL_COPY] = core_mask_t'(1) << (rail_bit % NUM_CORES);
      voter_rail_flip = voter_rail_t'(1) << rail_bit;
      fire();
      voter_rail_flip = '0;
      check_outcome($sformatf("voter rail bit %0d", rail_bit));
      clear_all();
    end
    $asserton(0, dut.u_pdl_error_checker.a_answer_hold_rails);
    $asserton(0, dut.u_pdl_error_checker.a_isolation_hold_rails);

    // Answer gate rails
    // A pair error holds the group's port in both forms of the gate, in the judgment cycle of
    // a mismatch and in the cycle after a registered flag. With copy B's table showing no
    // group only the true form holds, and with the true form's flags and mismatches forced
    // quiet only the complement form holds, so each form judges from its own inputs.
    for (int variant = 0; variant < 6; variant++) begin
      group_table_t table_value;
      int group;
      int first;
      int second;
      core_mask_t port_mask;
      bit true_holds;
      bit complement_holds;
      table_value = make_table(KIND_PAIR);
      group = table_value.group[0].state != GROUP_NONE ? 0 : 1;
      first = -1;
      second = -1;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (table_value.group[group].members[core]) begin
          if (first < 0) first = core;
          else second = core;
        end
      end
      port_mask = core_mask_t'(1) << table_value.group[group].port;
      set_table(table_value);
      clear_stage();
      if (variant % 2 == 0) begin
        stage_pair(entry_index(first, second), PAIR_ZERO, 1'b1);
      end else begin
        stage_flag(0, ERR_PAR_DELAY, core_mask_t'(1) << second);
      end
      true_holds = variant / 2 != 2;
      complement_holds = variant / 2 != 1;
      if (variant / 2 != 0) $assertoff(0, dut.u_pdl_error_checker.a_answer_hold_rails);
      if (variant / 2 != 0) $assertoff(0, dut.u_pdl_error_checker.a_isolation_hold_rails);
      if (variant / 2 == 1) table_n_flip.group[group].state = table_value.group[group].state;
      if (variant / 2 == 2) begin
        force dut.u_gate.flags_i = '0;
        force dut.u_gate.cmp_mismatch_i = '0;
      end
      gate_hold_seen = '0;
      gate_hold_n_seen = '0;
      gate_sample = 1'b1;
      fire();
      @(negedge clk);
      gate_sample = 1'b0;
      table_n_flip = '0;
      release dut.u_gate.flags_i;
      release dut.u_gate.cmp_mismatch_i;
      check(gate_hold_seen == (true_holds ? port_mask : '0), $sformatf(
            "answer gate variant %0d: true rail held ports %b, expected %b", variant,
            gate_hold_seen, true_holds ? port_mask : '0));
      check(gate_hold_n_seen == (complement_holds ? port_mask : '0), $sformatf(
            "answer gate variant %0d: complement rail held ports %b, expected %b", variant,
            gate_hold_n_seen, complement_holds ? port_mask : '0));
      check_outcome($sformatf("answer gate variant %0d", variant));
      $asserton(0, dut.u_pdl_error_checker.a_answer_hold_rails);
      $asserton(0, dut.u_pdl_error_checker.a_isolation_hold_rails);
      clear_all();
    end

    // Command pass-through
    begin
      cmd_t value;
      value = '0;
      value.safe_release = 2'b10;
      value.iso_release = 4'b0101;
      @(negedge clk);
      cmd = value;
      #1;
      check(seq_req.safe_release == 2'b10 && seq_req.iso_release == 4'b0101,
            "release commands not passed on");
      @(negedge clk);
      cmd = '0;
      #1;
      check(seq_req.safe_release == '0 && seq_req.iso_release == '0, "release left set");
    end

    // SELFTEST window
    set_table(free_table());
    cfg.selftest_expect = 64'h0123_4567_89AB_CDEF;
    for (int port = 0; port < NUM_CORES; port++) begin
      selftest_write(port, cfg.selftest_expect, 1);
      selftest_write(port, cfg.selftest_expect ^ (64'h1 << $urandom_range(63)), 1);
      selftest_write(port, cfg.selftest_expect, 0);
      selftest_write(port, 64'h0, 0);
    end
    repeat (6) @(negedge clk);
    check(err_stat.sticky[ERR_SELFTEST], "ERR_SELFTEST not raised");
    model_sticky[ERR_SELFTEST] = 1'b1;
    clear_all();

    // ISO_RELEASE clears the SELFTEST_STATUS bits of the cores it releases only
    selftest_write(0, cfg.selftest_expect, 1);
    selftest_write(1, cfg.selftest_expect, 1);
    selftest_write(2, cfg.selftest_expect ^ 64'h10, 1);
    selftest_write(3, cfg.selftest_expect, 1);
    repeat (6) @(negedge clk);
    model_sticky[ERR_SELFTEST] = 1'b1;
    clear_all();
    check(err_stat.selftest_pass == 4'b1011 && err_stat.selftest_fail == 4'b0100, $sformatf(
          "SELFTEST_STATUS pass %b fail %b before the release", err_stat.selftest_pass,
          err_stat.selftest_fail));
    begin
      cmd_t value;
      value = '0;
      value.iso_release = 4'b0101;
      @(negedge clk);
      stat.table_q.core[0].isolated = 1'b1;
      stat.table_q.core[2].isolated = 1'b1;
      pulse_cmd(value);
      stat.table_q.core[0].isolated = 1'b0;
      stat.table_q.core[2].isolated = 1'b0;
      check(err_stat.selftest_pass == 4'b1010 && err_stat.selftest_fail == 4'b0000, $sformatf(
            "ISO_RELEASE of cores 0 and 2 left pass %b fail %b, expected 1010 and 0000",
            err_stat.selftest_pass, err_stat.selftest_fail));
    end
    selftest_write(2, cfg.selftest_expect ^ 64'h10, 1);
    check(err_stat.selftest_pass == 4'b1010 && err_stat.selftest_fail == 4'b0100, $sformatf(
          "wrong signature after ISO_RELEASE gave pass %b fail %b, expected 1010 and 0100",
          err_stat.selftest_pass, err_stat.selftest_fail));
    repeat (6) @(negedge clk);
    model_sticky[ERR_SELFTEST] = 1'b1;
    clear_all();
    stat.untested = '0;
    begin
      int unsigned start;
      @(negedge clk);
      win_req[2] = '{valid: 1'b1, op: WIN_JOIN, data: '0};
      start = cycle;
      repeat (4) begin
        @(posedge clk);
        check(!win_rsp[2].valid, "error unit answered a JOIN read");
      end
      @(negedge clk);
      win_req[2] = '0;
    end

    // Comparator self-test: pass on every entry
    set_table(free_table());
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      cst_run(entry, 0, refused, pass, fail);
      check(!refused && pass && !fail, $sformatf("self-test of entry %0d should pass", entry));
    end
    check(err_stat.sticky == '0, "a passing self-test raised an error");

    // Stuck cell: one position reads equal even when injected
    stuck_equal[4] = 1'b1;
    stuck_position[4] = $urandom_range(CMP_W - 1);
    cst_run(4, 1, refused, pass, fail);
    check(!refused && !pass && fail, "stuck-at-equal cell not detected");
    stuck_equal[4] = 1'b0;
    repeat (6) @(negedge clk);
    check(err_stat.sticky[ERR_CMP_SELFTEST], "ERR_CMP_SELFTEST not raised");
    model_sticky[ERR_CMP_SELFTEST] = 1'b1;
    clear_all();

    // Stuck mismatch: clean cycles fail
    stuck_mismatch[1] = 1'b1;
    cst_run(1, 1, refused, pass, fail);
    check(!refused && !pass && fail, "entry stuck at mismatch not detected");
    stuck_mismatch[1] = 1'b0;
    repeat (6) @(negedge clk);
    clear_all();

    // Refusals
    begin
      group_table_t table_value;
      table_value = free_table();
      add_group(table_value, 1, 4'b1001, GROUP_LOCKED);
      set_table(table_value);
      cst_run_index(0, 1, refused, pass, fail);
      check(refused, "self-test on a group member must be refused");
      cst_run_index(1, 2, refused, pass, fail);
      check(!refused && pass, "self-test on free cores beside a group should pass");
      set_table(free_table());
      stat.join_state = JOIN_BARRIER;
      stat.snapshot   = 4'b0100;
      stat.call       = 4'b0100;
      cst_run_index(2, 3, refused, pass, fail);
      check(refused, "self-test on a called core must be refused");
      stat.join_state = JOIN_DRAIN;
      stat.snapshot   = '0;
      stat.call       = '0;
      stat.accepted   = 4'b0001;
      cst_run_index(0, 3, refused, pass, fail);
      check(refused, "self-test on an accepted core must be refused");

      // The snapshot keeps the called cores through the drain, while the call has dropped
      stat.snapshot = 4'b1111;
      stat.accepted = 4'b1010;
      cst_run_index(0, 2, refused, pass, fail);
      check(!refused && pass, "self-test on cores called but not accepted, in the drain, should pass");
      stat.join_state = JOIN_IDLE;
      stat.snapshot   = 4'b1111;
      stat.call       = 4'b1111;
      stat.accepted   = 4'b1111;
      cst_run_index(0, 3, refused, pass, fail);
      check(!refused && pass, "masks of an idle join must not refuse");
      stat.snapshot = '0;
      stat.call = '0;
      stat.accepted = '0;

      // CST_STATUS in the first read after START: a refused start after a pass, then an
      // accepted start, then a start refused by the join's call
      cst_run(7, 0, refused, pass, fail);
      check(refused && pass, "entry 7 after a pass must be refused and keep the pass");
      cfg.cst_entry = 3'd1;
      pulse_cmd('{cst_start: 1'b1, default: '0});
      check({err_stat.cst_refused, err_stat.cst_fail, err_stat.cst_pass, err_stat.cst_busy}
            == 4'b0001, $sformatf("first read after an accepted START shows %b, expected 0001",
            {err_stat.cst_refused, err_stat.cst_fail, err_stat.cst_pass, err_stat.cst_busy}));
      while (err_stat.cst_busy) @(negedge clk);
      check(err_stat.cst_pass, "self-test of entry 1 should pass");
      stat.join_state = JOIN_BARRIER;
      stat.snapshot = 4'b0011;
      stat.call = 4'b0011;
      foreach (pair_entries[index]) begin
        cfg.cst_entry = 3'(pair_entries[index]);
        pulse_cmd('{cst_start: 1'b1, default: '0});
        check({err_stat.cst_refused, err_stat.cst_fail, err_stat.cst_pass, err_stat.cst_busy}
              == 4'b1010, $sformatf(
              "first read after START of entry %0d during a join shows %b, expected 1010",
              pair_entries[index],
              {err_stat.cst_refused, err_stat.cst_fail, err_stat.cst_pass, err_stat.cst_busy}));
        repeat (2) @(negedge clk);
      end
      stat.join_state = JOIN_IDLE;
      stat.snapshot = '0;
      stat.call = '0;
      cst_run(6, 0, refused, pass, fail);
      check(refused, "entry 6 must be refused");
      cst_run(7, 0, refused, pass, fail);
      check(refused, "entry 7 must be refused");

      // An entry still compared without a group, as the held compare of a degraded triple
      // is in the cycle after it dissolves
      enable_comb[entry_index(1, 2)] = 1'b1;
      cst_run_index(1, 2, refused, pass, fail);
      check(refused, "self-test on an entry that still compares must be refused");
      enable_comb = '0;
      repeat (2) @(negedge clk);
      cst_run_index(1, 2, refused, pass, fail);
      check(!refused && pass, "self-test once the entry is free should pass");
    end

    // A start while a test runs is refused and the running test completes
    begin
      cmd_t value;
      value = '0;
      value.cst_start = 1'b1;
      @(negedge clk);
      cfg.cst_entry = 3'd5;
      pulse_cmd(value);
      repeat (40) @(negedge clk);
      check(err_stat.cst_busy && test_active, "self-test not running");
      cfg.cst_entry = 3'd0;
      pulse_cmd(value);
      repeat (2) @(negedge clk);
      check(err_stat.cst_refused && err_stat.cst_busy && test_entry == 3'd5,
            "second start must be refused without stopping the test");
      while (err_stat.cst_busy) @(negedge clk);
      check(err_stat.cst_pass && !err_stat.cst_fail, "running test should still pass");
    end

    repeat (5) @(negedge clk);
    finish_unit("tb_pdl_error");
  end

endmodule
