// Unit testbench of the voted path and the voter

// The message is formatted only when the check fails
`define CHECK(condition, message) \
  begin \
    checks++; \
    if (!(condition)) begin \
      errors++; \
      if (errors <= 40) $display("%0t cycle %0d: FAIL %s", $time, cycle, message); \
    end \
  end

module tb;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import vote_tb_pkg::*;

  localparam int unsigned MAX_CYCLES = 100000;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned ISOLATE_DELAY = 2;
  localparam int unsigned LATENCY_LIMIT = 5;
  localparam int unsigned FLUSH_CYCLES = 6;
  localparam int unsigned CHANNEL_AR = 0;
  localparam int unsigned CHANNEL_W = 1;
  localparam int unsigned CHANNEL_AW = 2;

  typedef struct {
    logic [W_BITS-1:0]  payload;
    logic [W_PAR_W-1:0] parity;
    int unsigned        handover;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  // Sequence-owned controls
  logic seq_active = 1'b0;
  logic seq_port = 1'b0;
  core_idx_t [MAX_SLOTS-1:0] seq_member = '0;
  logic seq_hold_read = 1'b0;
  logic seq_hold_write = 1'b0;
  logic seq_flush = 1'b0;
  logic seq_port_free = 1'b0;
  logic [MAX_SLOTS-1:0] released = '0;
  logic port_override = 1'b0;
  axi_rsp_t override_rsp = '0;
  logic [1:0] seq_read_hold = '0;
  logic [1:0] seq_write_hold = '0;
  logic [MAX_SLOTS-1:0] member_hold = '1;
  member_cfg_t member_cfg = '0;
  logic [31:0] member_seed = 32'h1234_5678;
  fault_t [MAX_SLOTS-1:0] member_fault = '0;
  port_cfg_t port_cfg = '0;
  logic port_clear = 1'b1;
  logic measure = 1'b0;
  logic check_latency = 1'b0;
  logic credit_fault_planted = 1'b0;

  // Reaction-owned state: isolation of named members and the safe-state request
  logic [MAX_SLOTS-1:0] isolated = '0;
  logic safe_request = 1'b0;
  logic [ISOLATE_DELAY-1:0][MAX_SLOTS-1:0] named_pipe = '0;
  logic [ISOLATE_DELAY-1:0] no_majority_pipe = '0;

  vote_ctrl_t ctrl;
  port_stat_t [1:0] port_stat;

  // Members, by slot
  core_out_t [MAX_SLOTS-1:0] member_out;
  logic [MAX_SLOTS-1:0] member_running;
  logic [MAX_SLOTS-1:0][15:0] member_cycle;
  logic [MAX_SLOTS-1:0] member_idle;
  logic [MAX_SLOTS-1:0][2:0] member_ready;
  logic [2:0] ready_late_q = '0;
  logic [2:0] ready_later_q = '0;

  // Cores and the stand-ins for deskew and compare
  core_out_t [NUM_CORES-1:0] core_out;
  axi_req_t [NUM_CORES-1:0] core_req;
  logic [NUM_CORES-1:0] core_running;
  core_out_t stranger_q;
  core_cmp_t [NUM_CORES-1:0] desk_now;
  core_cmp_t [NUM_CORES-1:0] desk_late_q;
  core_cmp_t [NUM_CORES-1:0] desk_later_q;
  logic [NUM_CORES-1:0] run_late_q = '0;
  logic [NUM_CORES-1:0] run_later_q = '0;
  core_cmp_t [NUM_CORES-1:0] desk;
  logic [NUM_CORES-1:0] desk_running;
  logic phase_q = 1'b0;
  logic [NUM_ENTRIES-1:0] equal_s1_q = '0;
  entry_mask_t enable_s1_q = '0;
  logic [NUM_ENTRIES-1:0][1:0] cmp_pair_q = '0;
  entry_mask_t cmp_enable_q = '0;
  logic cmp_expect_q = 1'b0;

  // Port
  axi_rsp_t model_rsp;
  axi_rsp_t stranger_rsp_q;
  port_stat_t stranger_stat_q;
  axi_rsp_t [1:0] port_rsp;
  int port_errors;
  logic port_idle;

  // Units under test
  logic voter_push;
  slot_t voter_select;
  err_flags_t voter_err;
  core_mask_t voter_named;
  core_mask_t voter_live;
  logic voter_push_n;
  slot_t voter_select_n;
  voter_rail_t voter_err_n;

  // Bits flipped on the complement rails by the rail cases
  vote_ctrl_t ctrl_n_flip = '0;
  logic push_n_flip = 1'b0;
  slot_t select_n_flip = '0;
  logic rail_fault_planted = 1'b0;
  axi_req_t port_req;
  req_par_t port_par;
  logic port_ar_win;
  logic port_aw_win;
  logic [2:0] repl_ready;
  axi_rsp_t [MAX_SLOTS-1:0] view;
  logic busy;
  err_flags_t path_err;

  assign ctrl = '{
          active: seq_active,
          port: seq_port,
          member: seq_member,
          live: ~isolated & ~released,
          hold_write: seq_hold_write,
          hold_read: seq_hold_read,
          flush: seq_flush,
          port_free: seq_port_free
      };

  function automatic int unsigned slot_of(int unsigned core);
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (32'(seq_member[k]) == core) return k;
    end
    return MAX_SLOTS;
  endfunction

  // Member models. Every member sees the credit ready delayed by its slot.
  assign member_ready[0] = repl_ready;
  assign member_ready[1] = ready_late_q;
  assign member_ready[2] = ready_later_q;

  always @(posedge clk) begin
    ready_late_q  <= repl_ready;
    ready_later_q <= ready_late_q;
  end

  for (genvar k = 0; k < MAX_SLOTS; k++) begin : g_member
    vote_member u_member (
        .clk_i    (clk),
        .held_i   (member_hold[k] || isolated[k]),
        .seed_i   (member_seed),
        .cfg_i    (member_cfg),
        .fault_i  (member_fault[k]),
        .ready_i  (member_ready[k]),
        .out_o    (member_out[k]),
        .running_o(member_running[k]),
        .cycle_o  (member_cycle[k]),
        .idle_o   (member_idle[k])
    );
  end

  // The core outside the group drives noise
  always @(posedge clk) begin
    logic [319:0] noise;
    noise = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    stranger_q <= noise[$bits(core_out_t)-1:0];
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      int unsigned slot;
      slot = slot_of(c);
      if (slot < MAX_SLOTS) begin
        core_out[c] = member_out[slot];
        core_running[c] = member_running[slot];
      end else begin
        core_out[c] = stranger_q;
        core_running[c] = 1'b0;
      end
      core_req[c] = core_out[c].req;
    end
  end

  // Deskew stand-in: slot 0 through two registers, slot 2 straight
  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_out_t   gated;
      int unsigned slot;
      gated = gate_payload(core_out[c]);
      desk_now[c] = '{bundle: gated, par: core_out_parity(gated)};
      slot = slot_of(c);
      if (slot == 0) begin
        desk[c] = desk_later_q[c];
        desk_running[c] = run_later_q[c];
      end else if (slot == 1) begin
        desk[c] = desk_late_q[c];
        desk_running[c] = run_late_q[c];
      end else begin
        desk[c] = desk_now[c];
        desk_running[c] = core_running[c];
      end
    end
  end

  always @(posedge clk) begin
    desk_late_q  <= desk_now;
    desk_later_q <= desk_late_q;
    run_late_q   <= core_running;
    run_later_q  <= run_late_q;
  end

  // Compare stand-in: two register stages, healthy pair equal to {phase, ~phase}
  always @(posedge clk) begin
    phase_q <= !phase_q;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      int unsigned first;
      int unsigned second;
      first  = entry_first(e);
      second = entry_second(e);
      equal_s1_q[e] <= desk[first] == desk[second];
      enable_s1_q[e] <= seq_active && slot_of(
          first
      ) < MAX_SLOTS && slot_of(
          second
      ) < MAX_SLOTS && desk_running[first] && desk_running[second];
      cmp_pair_q[e] <= equal_s1_q[e] ? {phase_q, !phase_q} : {phase_q, phase_q};
      cmp_enable_q[e] <= enable_s1_q[e];
    end
    cmp_expect_q <= phase_q;
  end

  // Port: the voted index gets the model, the other index noise
  vote_port_model u_port (
      .clk_i        (clk),
      .clear_i      (port_clear),
      .cfg_i        (port_cfg),
      .req_i        (port_req),
      .rsp_o        (model_rsp),
      .error_count_o(port_errors),
      .idle_o       (port_idle)
  );

  always @(posedge clk) begin
    logic [159:0] noise;
    noise = {$urandom, $urandom, $urandom, $urandom, $urandom};
    stranger_rsp_q  <= noise[$bits(axi_rsp_t)-1:0];
    stranger_stat_q <= noise[$bits(port_stat_t)-1:0];
  end

  always_comb begin
    port_rsp[seq_port] = port_override ? override_rsp : model_rsp;
    port_rsp[!seq_port] = stranger_rsp_q;
    port_stat[seq_port] = '{
        busy: 1'b0,
        read_hold: seq_read_hold[seq_port],
        write_hold: seq_write_hold[seq_port],
        source_stalled: 1'b0
    };
    port_stat[!seq_port] = stranger_stat_q;
  end

  pdl_voter u_voter (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .seq_vote_ctrl_i      (ctrl),
      .seq_vote_ctrl_n_i    (~ctrl ^ ctrl_n_flip),
      .cmp_vote_pair_i      (cmp_pair_q),
      .cmp_vote_enable_i    (cmp_enable_q),
      .cmp_vote_expect_i    (cmp_expect_q),
      .voter_path_push_o    (voter_push),
      .voter_path_select_o  (voter_select),
      .voter_path_push_n_o  (voter_push_n),
      .voter_path_select_n_o(voter_select_n),
      .voter_err_o          (voter_err),
      .voter_err_live_o     (voter_live),
      .voter_seq_named_o    (voter_named),
      .voter_err_n_o        (voter_err_n)
  );

  pdl_vote_path u_path (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .seq_vote_ctrl_i      (ctrl),
      .desk_vote_cmp_i      (desk),
      .voter_path_push_i    (voter_push),
      .voter_path_select_i  (voter_select),
      .voter_path_push_n_i  (voter_push_n ^ push_n_flip),
      .voter_path_select_n_i(voter_select_n ^ select_n_flip),
      .core_vote_req_i      (core_req),
      .regs_vote_win_base_i (WIN_BASE_RESET),
      .vote_port_req_o      (port_req),
      .vote_port_par_o      (port_par),
      .vote_port_ar_win_o   (port_ar_win),
      .vote_port_aw_win_o   (port_aw_win),
      .port_vote_rsp_i      (port_rsp),
      .port_vote_stat_i     (port_stat),
      .vote_repl_ready_o    (repl_ready),
      .vote_repl_view_o     (view),
      .vote_seq_busy_o      (busy),
      .vote_err_o           (path_err)
  );

  // Error reaction stand-in: isolate a named member, go to the safe state on no majority
  always @(posedge clk) begin
    logic [MAX_SLOTS-1:0] named_slots;
    named_slots = '0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (voter_named[seq_member[k]]) named_slots[k] = 1'b1;
    end
    named_pipe <= {named_pipe[ISOLATE_DELAY-2:0], named_slots};
    no_majority_pipe <= {no_majority_pipe[ISOLATE_DELAY-2:0], voter_err[ERR_NO_MAJORITY] != '0};
    if (!seq_active) begin
      isolated <= '0;
      safe_request <= 1'b0;
    end else begin
      isolated <= isolated | named_pipe[ISOLATE_DELAY-1];
      if (no_majority_pipe[ISOLATE_DELAY-1]) safe_request <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Expectation model

  core_out_t hist_bundle[MAX_SLOTS][HISTORY];
  logic [2:0] hist_handshake[MAX_SLOTS][HISTORY];
  logic hist_running[MAX_SLOTS][HISTORY];
  logic [2:0] hist_ready[HISTORY];
  logic hist_active[HISTORY];
  logic [MAX_SLOTS-1:0] hist_live[HISTORY];
  int unsigned hist_delivered[2][HISTORY];

  logic [MAX_SLOTS-1:0] model_mask = '0;
  expected_t expected[3][$];
  int unsigned model_occupancy[3];
  logic [2:0] head_new = '1;
  logic [R_BITS-1:0] truth[2][$];
  int unsigned delivered[2];
  int unsigned consumed[2][MAX_SLOTS];
  int unsigned last_delivered[2];
  int unsigned last_consumed[2][MAX_SLOTS];
  logic [MAX_SLOTS-1:0] last_live = '0;
  logic last_lead = 1'b0;
  int unsigned open_cycles = 0;
  int unsigned pushed_aw_beats = 0;
  int unsigned pushed_w_beats = 0;

  // Results of the running case
  int errors = 0;
  int checks = 0;
  int latency_min;
  int latency_max;
  int latency_count;
  int latency_hist[16];
  int unsigned named_at[MAX_SLOTS];
  int unsigned no_majority_at;
  int unsigned fault_seen_at[MAX_SLOTS];
  int unsigned fires[3];
  int unsigned measured_cycles;
  int unsigned ready_cycles[3];
  int unsigned w_ahead_cycles;
  int unsigned busy_high_cycles;
  int unsigned hold_cycles;
  int unsigned pushes_seen;
  int unsigned credit_full_cycles;
  int port_errors_start;
  int port_errors_at_safe;
  int unsigned response_full_cycles;
  int unsigned response_fires[2];
  int unsigned response_ready_cycles[2];

  function automatic logic [2:0] valids(axi_req_t req);
    return {req.aw_valid, req.w_valid, req.ar_valid};
  endfunction

  function automatic logic two_or_more(logic [MAX_SLOTS-1:0] value);
    return (value[0] & value[1]) | (value[0] & value[2]) | (value[1] & value[2]);
  endfunction

  function automatic logic [W_BITS-1:0] channel_payload(axi_req_t req, int unsigned ch);
    if (ch == CHANNEL_AW) return W_BITS'(req.aw);
    if (ch == CHANNEL_W) return req.w;
    return W_BITS'(req.ar);
  endfunction

  function automatic logic [W_PAR_W-1:0] channel_parity(req_par_t par, int unsigned ch);
    if (ch == CHANNEL_AW) return W_PAR_W'(par.aw);
    if (ch == CHANNEL_W) return par.w;
    return W_PAR_W'(par.ar);
  endfunction

  function automatic logic [W_PAR_W-1:0] parity_of(axi_req_t req, int unsigned ch);
    if (ch == CHANNEL_AW) return W_PAR_W'(ax_parity(req.aw));
    if (ch == CHANNEL_W) return w_parity(req.w);
    return W_PAR_W'(ax_parity(req.ar));
  endfunction

  function automatic logic port_ready(int unsigned ch);
    if (ch == CHANNEL_AW) return port_rsp[seq_port].aw_ready;
    if (ch == CHANNEL_W) return port_rsp[seq_port].w_ready;
    return port_rsp[seq_port].ar_ready;
  endfunction

  function automatic core_mask_t cores_of(logic [MAX_SLOTS-1:0] slots);
    core_mask_t cores;
    cores = '0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) if (slots[k]) cores[seq_member[k]] = 1'b1;
    return cores;
  endfunction

  function automatic int unsigned past_index(int unsigned c, int unsigned back);
    return (c + HISTORY - back) % HISTORY;
  endfunction

  task automatic model_step();
    int unsigned c;
    int unsigned now;
    logic open;
    logic [2:0] hold;
    logic [2:0] expected_ready;
    logic [2:0] pops;
    logic [2:0] pushes;
    logic expected_busy;
    logic lead;
    expected_busy = 1'b0;
    c = cycle;
    now = c % HISTORY;
    open = ctrl.active && !ctrl.flush;
    pops = '0;
    pushes = '0;

    // History of what every member drove and saw
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      hist_bundle[k][now] = gate_payload(member_out[k]);
      hist_handshake[k][now] = valids(member_out[k].req) & member_ready[k];
      hist_running[k][now] = member_running[k];
      if (member_running[k] && member_fault[k].kind != FAULT_NONE &&
          member_cycle[k] == member_fault[k].cycle && fault_seen_at[k] == 0) begin
        fault_seen_at[k] = c;
      end
    end
    hist_active[now] = ctrl.active;
    hist_live[now]   = ctrl.live;

    // Credit readys
    hold[CHANNEL_AW] = port_stat[ctrl.port].write_hold || ctrl.hold_write;
    hold[CHANNEL_W]  = ctrl.hold_write;
    hold[CHANNEL_AR] = port_stat[ctrl.port].read_hold || ctrl.hold_read;
    for (int unsigned ch = 0; ch < 3; ch++) begin
      int unsigned in_flight;
      in_flight = 0;
      for (int unsigned back = 1; back <= 4; back++)
      in_flight += 32'(hist_ready[past_index(c, back)][ch]);
      expected_ready[ch] = open && !hold[ch] && (model_occupancy[ch] + in_flight < VOTE_DEPTH);
    end
    `CHECK(repl_ready == expected_ready, $sformatf(
           "credit readys %b, model %b (occupancy %0d %0d %0d)",
           repl_ready,
           expected_ready,
           model_occupancy[2],
           model_occupancy[1],
           model_occupancy[0]));
    hist_ready[now] = repl_ready;
    if (open && hold != '0) hold_cycles++;
    if (open && ((~hold & ~expected_ready) != '0)) credit_full_cycles++;

    // Port side: order, payload, parity and latency of the voted requests
    for (int unsigned ch = 0; ch < 3; ch++) begin
      logic valid;
      valid = valids(port_req) [ch];
      if (open && valid) begin
        logic [W_BITS-1:0] payload;
        payload = channel_payload(port_req, ch);
        `CHECK(channel_parity(port_par, ch) == parity_of(port_req, ch), $sformatf(
               "parity on the port, channel %0d", ch));
        if (expected[ch].size() == 0) begin
          `CHECK(1'b0, $sformatf("request on channel %0d that no majority pushed", ch));
        end else begin
          `CHECK(payload == expected[ch][0].payload, $sformatf(
                 "channel %0d payload %h, expected %h", ch, payload, expected[ch][0].payload));
          if (head_new[ch]) begin
            int latency;
            latency = int'(c) - int'(expected[ch][0].handover);
            latency_count++;
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
            latency_hist[latency>15?15 : latency]++;
            if (check_latency) begin
              `CHECK(latency <= int'(LATENCY_LIMIT), $sformatf(
                     "channel %0d added latency %0d above %0d", ch, latency, LATENCY_LIMIT));
            end
          end
          if (port_ready(ch)) begin
            void'(expected[ch].pop_front());
            pops[ch] = 1'b1;
          end
        end
        head_new[ch] = port_ready(ch);
      end else begin
        head_new[ch] = 1'b1;
      end
    end
    if (measure) begin
      measured_cycles++;
      for (int unsigned ch = 0; ch < 3; ch++) begin
        fires[ch] += 32'(pops[ch]);
        ready_cycles[ch] += 32'(repl_ready[ch]);
      end
    end

    // Vote on the bundles member 0 handed over four cycles ago
    if (c >= 4) begin
      int unsigned t;
      core_out_t bundle[MAX_SLOTS];
      logic [2:0] handshake[MAX_SLOTS];
      logic running[MAX_SLOTS];
      logic [MAX_SLOTS-1:0] voting;
      logic enabled_01, enabled_02, enabled_12;
      logic agree_01, agree_02, agree_12;
      logic [MAX_SLOTS-1:0] candidate;
      logic vote_on;
      logic majority;
      logic push;
      logic no_majority;
      int unsigned select;
      logic [MAX_SLOTS-1:0] named;
      logic active_then;
      logic [MAX_SLOTS-1:0] judged_active;
      t = c - 4;
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        bundle[k] = hist_bundle[k][past_index(c, 4-k)];
        handshake[k] = hist_handshake[k][past_index(c, 4-k)];
        running[k] = hist_running[k][past_index(c, 4-k)];
      end
      active_then = hist_active[past_index(c, 2)];
      enabled_01 = active_then && running[0] && running[1];
      enabled_02 = active_then && running[0] && running[2];
      enabled_12 = active_then && running[1] && running[2];
      agree_01 = enabled_01 && bundle[0] == bundle[1];
      agree_02 = enabled_02 && bundle[0] == bundle[2];
      agree_12 = enabled_12 && bundle[1] == bundle[2];
      // Each slot votes with the live bit it had when it drove the bundle
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        judged_active[k] = hist_active[past_index(c, 4-k)];
        voting[k] = hist_live[past_index(c, 4-k)][k] && judged_active[k] && !model_mask[k];
      end
      vote_on = (voting[0] && voting[1] && enabled_01) || (voting[0] && voting[2] && enabled_02) ||
          (voting[1] && voting[2] && enabled_12);
      candidate[0] = voting[0] && ((voting[1] && agree_01) || (voting[2] && agree_02));
      candidate[1] = voting[1] && ((voting[0] && agree_01) || (voting[2] && agree_12));
      candidate[2] = voting[2] && ((voting[0] && agree_02) || (voting[1] && agree_12));
      // A flushed path is judged as any other and takes no push
      majority = vote_on && candidate != '0;
      push = majority && !ctrl.flush;
      no_majority = vote_on && candidate == '0;
      select = candidate[0] ? 0 : candidate[1] ? 1 : 2;
      named = '0;
      if (majority) begin
        for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
          logic same;
          if (k == select) same = 1'b1;
          else if ((k == 0 && select == 1) || (k == 1 && select == 0)) same = agree_01;
          else if ((k == 0 && select == 2) || (k == 2 && select == 0)) same = agree_02;
          else same = agree_12;
          named[k] = voting[k] && !same;
        end
      end

      `CHECK(voter_push == push, $sformatf("voter push %b, model %b", voter_push, push));
      if (push)
        `CHECK(32'(voter_select) == select, $sformatf(
               "voter selected slot %0d, model slot %0d", voter_select, select));
      `CHECK(voter_named == cores_of(named), $sformatf(
             "named cores %b, model %b", voter_named, cores_of(named)));
      `CHECK(voter_err[ERR_OUTVOTE] == cores_of(named), "outvote flag");
      `CHECK(voter_err[ERR_NO_MAJORITY] == (no_majority ? cores_of('1) : '0), $sformatf(
             "no-majority flag %b, model %b", voter_err[ERR_NO_MAJORITY], no_majority));
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        if (named[k] && named_at[k] == 0) named_at[k] = c;
      end
      if (no_majority && no_majority_at == 0) begin
        no_majority_at = c;
        port_errors_at_safe = port_errors;
      end
      if (push) pushes_seen++;

      if (push && open) begin
        for (int unsigned ch = 0; ch < 3; ch++) begin
          if (handshake[select][ch] && hist_ready[past_index(c, 4)][ch]) begin
            expected_t item;
            item.payload  = channel_payload(bundle[select].req, ch);
            item.parity   = parity_of(bundle[select].req, ch);
            item.handover = t;
            expected[ch].push_back(item);
            pushes[ch] = 1'b1;
            if (ch == CHANNEL_AW) pushed_aw_beats += 32'(bundle[select].req.aw.len) + 1;
            if (ch == CHANNEL_W) pushed_w_beats++;
          end
        end
      end
      if (judged_active == '0) model_mask = '0;
      else if (!ctrl.flush) model_mask = model_mask | named;
    end
    if (pushed_w_beats > pushed_aw_beats) w_ahead_cycles++;

    // Responses: R is 0, B is 1
    for (int unsigned b = 0; b < 2; b++) begin
      logic valid;
      logic ready;
      logic [R_BITS-1:0] payload;
      int unsigned freed;
      logic expected_port_ready;
      valid   = (b == 0) ? port_rsp[ctrl.port].r_valid : port_rsp[ctrl.port].b_valid;
      ready   = (b == 0) ? port_req.r_ready : port_req.b_ready;
      payload = (b == 0) ? port_rsp[ctrl.port].r : R_BITS'(port_rsp[ctrl.port].b);

      // Entries freed as the live members stood at the start of the previous cycle
      freed   = last_delivered[b];
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        if (last_live[k] && last_consumed[b][k] < freed) freed = last_consumed[b][k];
      end
      if (open) expected_port_ready = (delivered[b] - freed) < VOTE_DEPTH;
      else expected_port_ready = ctrl.active && ctrl.flush;
      `CHECK(ready == expected_port_ready, $sformatf(
             "response %0d port ready %b, model %b (delivered %0d, freed %0d)",
             b,
             ready,
             expected_port_ready,
             delivered[b],
             freed
             ));
      if (open && (delivered[b] - freed) != 0) expected_busy = 1'b1;
      if (open && !ready) response_full_cycles++;
      if (measure) begin
        response_fires[b] += 32'(valid && ready);
        response_ready_cycles[b] += 32'(ready);
      end

      last_delivered[b] = delivered[b];
      for (int unsigned k = 0; k < MAX_SLOTS; k++) last_consumed[b][k] = consumed[b][k];

      if (open && !ctrl.port_free && valid && ready) begin
        truth[b].push_back(payload);
        delivered[b]++;
      end
      hist_delivered[b][now] = delivered[b];

      // Member k sees what arrived up to cycle c - k, through its own read pointer
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        logic seen_valid;
        logic [R_BITS-1:0] seen;
        logic taken;
        logic expected_valid;
        seen_valid = (b == 0) ? view[k].r_valid : view[k].b_valid;
        seen = (b == 0) ? view[k].r : R_BITS'(view[k].b);
        taken = (b == 0) ? member_out[k].req.r_ready : member_out[k].req.b_ready;
        expected_valid = open && ctrl.live[k] &&
            hist_delivered[b][past_index(c, k)] > consumed[b][k];
        `CHECK(seen_valid == expected_valid, $sformatf(
               "slot %0d response %0d view valid %b, model %b", k, b, seen_valid, expected_valid));
        if (expected_valid && seen_valid) begin
          `CHECK(seen == truth[b][consumed[b][k]], $sformatf(
                 "slot %0d response %0d view %h, expected %h", k, b, seen, truth[b][consumed[b][k]]
                 ));
          if (taken) consumed[b][k]++;
        end
      end
    end
    last_live = ctrl.live;

    // Outstanding work
    lead = ctrl.live[0] && (valids(member_out[0].req) & repl_ready) != '0;
    expected_busy = expected_busy || lead || last_lead ||
        (ctrl.live[1] && (valids(member_out[1].req) & hist_ready[past_index(c, 1)]) != '0);
    for (int unsigned s = 2; s <= 4; s++) begin
      for (int unsigned ch = 0; ch < 3; ch++) begin
        logic [MAX_SLOTS-1:0] shared;
        for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
          shared[k] = ctrl.live[k] && hist_handshake[k][past_index(c, s-k)][ch];
        end
        if (two_or_more(shared)) expected_busy = 1'b1;
      end
    end
    for (int unsigned ch = 0; ch < 3; ch++) if (model_occupancy[ch] != 0) expected_busy = 1'b1;
    expected_busy = expected_busy && open;
    last_lead = open && lead;
    if (open_cycles >= 5) begin
      `CHECK(busy == expected_busy, $sformatf("busy %b, model %b", busy, expected_busy));
    end else if (!open) begin
      `CHECK(!busy, "busy while the path is closed");
    end
    if (busy) busy_high_cycles++;

    // Nothing in these units may report a buffer, index or copy error, except the copy error
    // of a planted credit or rail fault
    if (credit_fault_planted || rail_fault_planted) begin
      err_flags_t others;
      others = path_err;
      others[ERR_CTRL_COPY] = '0;
      `CHECK(others == '0, "error flag of the voted path besides the planted copy error");
    end else begin
      `CHECK(path_err == '0, "error flag of the voted path");
    end
    if (!rail_fault_planted) begin
      `CHECK(voter_err[ERR_CTRL_COPY] == '0, "copy error of the voter");
      `CHECK(voter_push_n == !voter_push && voter_select_n == ~voter_select,
             "complement push and selection");
      `CHECK(voter_err_n == ~{voter_err[ERR_OUTVOTE], voter_err[ERR_NO_MAJORITY], voter_live},
             "complement error flags");
    end

    // Occupancies, and everything dropped when the path closes
    for (int unsigned ch = 0; ch < 3; ch++) begin
      model_occupancy[ch] = model_occupancy[ch] + 32'(pushes[ch]) - 32'(pops[ch]);
    end
    if (open) begin
      open_cycles++;
    end else begin
      open_cycles = 0;
      for (int unsigned ch = 0; ch < 3; ch++) begin
        model_occupancy[ch] = 0;
        expected[ch].delete();
        head_new[ch] = 1'b1;
      end
      for (int unsigned back = 0; back < 4; back++) hist_ready[past_index(c, back)] = '0;
      for (int unsigned b = 0; b < 2; b++) begin
        truth[b].delete();
        delivered[b] = 0;
        last_delivered[b] = 0;
        for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
          consumed[b][k] = 0;
          last_consumed[b][k] = 0;
        end
        for (int unsigned back = 0; back < 4; back++) hist_delivered[b][past_index(c, back)] = 0;
      end
      last_lead = 1'b0;
      pushed_aw_beats = 0;
      pushed_w_beats = 0;
    end
  endtask

  initial begin
    for (int i = 0; i < HISTORY; i++) begin
      hist_ready[i] = '0;
      hist_active[i] = 1'b0;
      hist_live[i] = '0;
      hist_delivered[0][i] = 0;
      hist_delivered[1][i] = 0;
      for (int k = 0; k < MAX_SLOTS; k++) begin
        hist_bundle[k][i] = '0;
        hist_handshake[k][i] = '0;
        hist_running[k][i] = 1'b0;
      end
    end
    for (int ch = 0; ch < 3; ch++) model_occupancy[ch] = 0;
    for (int b = 0; b < 2; b++) begin
      delivered[b] = 0;
      last_delivered[b] = 0;
      for (int k = 0; k < MAX_SLOTS; k++) begin
        consumed[b][k] = 0;
        last_consumed[b][k] = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) model_step();
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES)
      $fatal(1, "cycle watchdog: the run did not finish in %0d cycles", MAX_CYCLES);
  end

  // ------------------------------------------------------------------------------------------
  // Cases

  int passed = 0;
  int failed = 0;

  function automatic member_cfg_t traffic(int unsigned reads, int unsigned writes,
                                          int unsigned rate, int unsigned ready);
    member_cfg_t cfg;
    cfg = '0;
    cfg.reads = 16'(reads);
    cfg.writes = 16'(writes);
    cfg.ar_percent = 7'(rate);
    cfg.aw_percent = 7'(rate);
    cfg.valid_percent = 7'(rate);
    cfg.r_ready_percent = 7'(ready);
    cfg.b_ready_percent = 7'(ready);
    cfg.aw_delay = '0;
    cfg.max_len = 3'd3;
    return cfg;
  endfunction

  function automatic port_cfg_t port_mode(port_ready_e mode, int unsigned percent,
                                          int unsigned delay);
    port_cfg_t cfg;
    cfg.mode = mode;
    cfg.ready_percent = 7'(percent);
    cfg.stall_cycles = 8'd24;
    cfg.delay_max = 4'(delay);
    return cfg;
  endfunction

  task automatic reset_results();
    errors = 0;
    checks = 0;
    latency_min = 1000;
    latency_max = -1;
    latency_count = 0;
    for (int i = 0; i < 16; i++) latency_hist[i] = 0;
    for (int k = 0; k < MAX_SLOTS; k++) begin
      named_at[k] = 0;
      fault_seen_at[k] = 0;
    end
    no_majority_at = 0;
    for (int ch = 0; ch < 3; ch++) begin
      fires[ch] = 0;
      ready_cycles[ch] = 0;
    end
    measured_cycles = 0;
    port_errors_start = port_errors;
    port_errors_at_safe = port_errors;
    credit_full_cycles = 0;
    response_full_cycles = 0;
    for (int b = 0; b < 2; b++) begin
      response_fires[b] = 0;
      response_ready_cycles[b] = 0;
    end
    w_ahead_cycles = 0;
    busy_high_cycles = 0;
    hold_cycles = 0;
    pushes_seen = 0;
  endtask

  // Bring a group up on a port, staggered like the sequencer's release
  task automatic start_group(logic port, member_cfg_t cfg, port_cfg_t pcfg);
    reset_results();
    @(negedge clk);
    seq_active = 1'b0;
    seq_flush = 1'b0;
    member_hold = '1;
    port_clear = 1'b1;
    member_fault = '0;
    seq_hold_read = 1'b0;
    seq_hold_write = 1'b0;
    seq_read_hold = '0;
    seq_write_hold = '0;
    repeat (4) @(negedge clk);
    seq_port = port;
    seq_member = port ? {2'd3, 2'd2, 2'd1} : {2'd2, 2'd1, 2'd0};
    member_cfg = cfg;
    member_seed = $urandom;
    port_cfg = pcfg;
    port_clear = 1'b0;
    seq_active = 1'b1;
    repeat (2) @(negedge clk);
    for (int k = 0; k < MAX_SLOTS; k++) begin
      member_hold[k] = 1'b0;
      @(negedge clk);
    end
  endtask

  // Window decode at the port, under the fixed reset base
  always @(negedge clk) begin
    if (rst_n && port_req.ar_valid) begin
      `CHECK(port_ar_win == window_hit(port_req.ar.addr, WIN_BASE_RESET), "AR window decode");
    end
    if (rst_n && port_req.aw_valid) begin
      `CHECK(port_aw_win == window_hit(port_req.aw.addr, WIN_BASE_RESET), "AW window decode");
    end
  end

  // Safe state: members held in reset while the path is flushed, then the group is closed
  task automatic flush_group();
    seq_flush   = 1'b1;
    member_hold = '1;
    repeat (FLUSH_CYCLES) begin
      @(negedge clk);
      `CHECK(repl_ready == '0, "credit readys low while flushing");
      `CHECK(port_req.r_ready && port_req.b_ready, "responses sunk while flushing");
      `CHECK(!port_req.aw_valid && !port_req.w_valid && !port_req.ar_valid,
             "voted port idle while flushing");
      `CHECK(!busy, "not busy while flushing");
    end
    stop_group();
  endtask

  task automatic stop_group();
    seq_active = 1'b0;
    seq_flush = 1'b0;
    seq_port_free = 1'b0;
    released = '0;
    port_override = 1'b0;
    override_rsp = '0;
    member_hold = '1;
    port_clear = 1'b1;
    seq_hold_read = 1'b0;
    seq_hold_write = 1'b0;
    seq_read_hold = '0;
    seq_write_hold = '0;
    measure = 1'b0;
    check_latency = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // Run until the live members are done and everything has drained, or the case's watchdog
  task automatic drain(int unsigned limit, logic random_holds);
    int unsigned quiet;
    int unsigned spent;
    quiet = 0;
    spent = 0;
    while (quiet < 8) begin
      @(negedge clk);
      spent++;
      if (random_holds) begin
        if ($urandom % 6 == 0) seq_read_hold[seq_port] = ($urandom % 3) == 0;
        if ($urandom % 6 == 0) seq_write_hold[seq_port] = ($urandom % 3) == 0;
        if ($urandom % 9 == 0) seq_hold_read = ($urandom % 4) == 0;
        if ($urandom % 9 == 0) seq_hold_write = ($urandom % 4) == 0;
        if (spent > limit / 2) begin
          seq_read_hold  = '0;
          seq_write_hold = '0;
          seq_hold_read  = 1'b0;
          seq_hold_write = 1'b0;
        end
      end
      if (safe_request) return;
      if (((member_idle | isolated) == '1) && port_idle && !busy &&
          expected[0].size() == 0 && expected[1].size() == 0 && expected[2].size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (spent > limit) begin
        `CHECK(1'b0, $sformatf("case watchdog: not drained after %0d cycles", limit));
        return;
      end
    end
  endtask

  // Assertion failures of the bound checkers count against the running case
  int assertion_failures_seen = 0;

  task automatic finish_case(string name, string detail);
    int assertion_failures;
    assertion_failures = u_voter.u_voter_checker.failures + u_path.u_vote_checker.failures;
    `CHECK(assertion_failures == assertion_failures_seen, "bound checker assertions");
    assertion_failures_seen = assertion_failures;
    // A beat dropped for want of a majority leaves the port with a short burst before the
    // safe state, so the port model counts only up to that cycle.
    `CHECK((no_majority_at != 0 ? port_errors_at_safe : port_errors) == port_errors_start,
           "port model protocol errors");
    while (name.len() < 24) name = {name, " "};
    if (errors == 0) begin
      passed++;
      $display("PASS %s checks %0d %s", name, checks, detail);
    end else begin
      failed++;
      $display("FAIL %s errors %0d of %0d checks %s", name, errors, checks, detail);
    end
  endtask

  function automatic string latency_text();
    return $sformatf(
        "latency min %0d max %0d over %0d heads, credit full %0d, response full %0d",
        latency_min,
        latency_max,
        latency_count,
        credit_full_cycles,
        response_full_cycles
    );
  endfunction

  // Aligned cycle of a member's first faulty output
  function automatic int unsigned aligned_fault(int unsigned slot);
    return fault_seen_at[slot] - slot;
  endfunction

  task automatic case_voted_traffic(logic port);
    start_group(port, traffic(60, 60, 40, 70), port_mode(PORT_READY_RANDOM, 60, 6));
    drain(3000, 1'b0);
    `CHECK(pushes_seen > 0, "voted traffic reached the port");
    stop_group();
    finish_case(port ? "voted_traffic_port1" : "voted_traffic_port0", latency_text());
  endtask

  // The port stops every channel for 80 cycles at a time; the credits must close and reopen
  task automatic case_backpressure();
    port_cfg_t pcfg;
    pcfg = port_mode(PORT_READY_STALL, 0, 2);
    pcfg.stall_cycles = 8'd80;
    start_group(1'b1, traffic(120, 120, 90, 30), pcfg);
    drain(6000, 1'b0);
    `CHECK(credit_full_cycles > 100, "credits ran out under backpressure");
    `CHECK(response_full_cycles > 10, "response buffers filled under slow members");
    stop_group();
    finish_case("full_backpressure", latency_text());
  endtask

  task automatic case_latency();
    member_cfg_t cfg;
    cfg = traffic(40, 40, 15, 100);
    cfg.valid_percent = 7'd100;
    start_group(1'b0, cfg, port_mode(PORT_READY_ALWAYS, 100, 0));
    check_latency = 1'b1;
    drain(3000, 1'b0);
    `CHECK(latency_count > 0, "latency measured");
    `CHECK(latency_max == int'(LATENCY_LIMIT) && latency_min == int'(LATENCY_LIMIT),
           "every head appears exactly five cycles after the handover");
    stop_group();
    finish_case("latency", latency_text());
  endtask

  task automatic case_throughput();
    member_cfg_t cfg;
    cfg = traffic(400, 400, 100, 100);
    cfg.max_len = 3'd0;
    start_group(1'b1, cfg, port_mode(PORT_READY_ALWAYS, 100, 0));
    check_latency = 1'b1;
    repeat (40) @(negedge clk);
    measure = 1'b1;
    repeat (200) @(negedge clk);
    measure = 1'b0;
    for (int b = 0; b < 2; b++) begin
      `CHECK(response_ready_cycles[b] == measured_cycles, $sformatf(
             "response %0d: port ready low in %0d of %0d cycles",
             b,
             measured_cycles - response_ready_cycles[b],
             measured_cycles
             ));
    end
    for (int ch = 0; ch < 3; ch++) begin
      `CHECK(fires[ch] == measured_cycles, $sformatf(
             "channel %0d: %0d transfers in %0d cycles", ch, fires[ch], measured_cycles));
      `CHECK(ready_cycles[ch] == measured_cycles, $sformatf(
             "channel %0d: credit ready low in %0d of %0d cycles",
             ch,
             measured_cycles - ready_cycles[ch],
             measured_cycles
             ));
    end
    drain(4000, 1'b0);
    stop_group();
    finish_case("throughput", $sformatf(
                "AW %0d W %0d AR %0d R %0d B %0d transfers in %0d cycles, %s",
                fires[CHANNEL_AW],
                fires[CHANNEL_W],
                fires[CHANNEL_AR],
                response_fires[0],
                response_fires[1],
                measured_cycles,
                latency_text()
                ));
  endtask

  task automatic case_outvote(int unsigned slot);
    start_group(slot[0], traffic(40, 40, 50, 80), port_mode(PORT_READY_RANDOM, 70, 4));
    member_fault[slot] = '{kind: FAULT_CORRUPT, cycle: 16'd30, length: 8'd1, flip: 2'b01};
    drain(3000, 1'b0);
    `CHECK(fault_seen_at[slot] != 0, "fault injected");
    `CHECK(named_at[slot] == aligned_fault(slot) + 4, $sformatf(
           "slot %0d named at cycle %0d, fault handed over at %0d",
           slot,
           named_at[slot],
           aligned_fault(
               slot
           )));
    `CHECK(isolated == (3'b1 << slot), "only the outvoted member isolated");
    `CHECK(no_majority_at == 0, "no safe state");
    stop_group();
    finish_case($sformatf("outvote_slot%0d", slot), latency_text());
  endtask

  // Slot 2 diverges, slot 0 one aligned cycle later, inside slot 2's detection window
  task automatic case_second_divergence();
    start_group(1'b0, traffic(40, 40, 50, 80), port_mode(PORT_READY_RANDOM, 70, 4));
    member_fault[2] = '{kind: FAULT_CORRUPT, cycle: 16'd40, length: 8'd1, flip: 2'b01};
    member_fault[0] = '{kind: FAULT_CORRUPT, cycle: 16'd41, length: 8'd1, flip: 2'b10};
    drain(3000, 1'b0);
    `CHECK(named_at[2] == aligned_fault(2) + 4, "slot 2 named four cycles after its divergence");
    `CHECK(named_at[0] == 0, "slot 0 not named by a vote that counted slot 2");
    `CHECK(no_majority_at == aligned_fault(0) + 4, $sformatf(
           "no majority at %0d, slot 0 diverged at %0d", no_majority_at, aligned_fault(0)));
    `CHECK(safe_request, "safe state requested");
    flush_group();
    finish_case("second_divergence", "");
  endtask

  task automatic case_no_majority();
    start_group(1'b1, traffic(40, 40, 50, 80), port_mode(PORT_READY_RANDOM, 70, 4));
    member_fault[1] = '{kind: FAULT_CORRUPT, cycle: 16'd35, length: 8'd1, flip: 2'b01};
    member_fault[2] = '{kind: FAULT_CORRUPT, cycle: 16'd35, length: 8'd1, flip: 2'b10};
    drain(3000, 1'b0);
    `CHECK(no_majority_at == aligned_fault(1) + 4, "no majority four cycles after the divergence");
    `CHECK(named_at[0] == 0 && named_at[1] == 0 && named_at[2] == 0, "nobody named");
    `CHECK(safe_request, "safe state requested");
    flush_group();
    finish_case("no_majority", "");
  endtask

  task automatic case_w_before_aw();
    member_cfg_t cfg;
    cfg = traffic(10, 60, 60, 80);
    cfg.aw_delay = 4'd9;
    cfg.valid_percent = 7'd90;
    start_group(1'b0, cfg, port_mode(PORT_READY_RANDOM, 60, 3));
    drain(4000, 1'b0);
    `CHECK(w_ahead_cycles > 0, "W beats pushed ahead of their AW");
    stop_group();
    finish_case("w_before_aw", $sformatf("W ahead of AW in %0d cycles", w_ahead_cycles));
  endtask

  task automatic case_holds();
    start_group(1'b1, traffic(60, 60, 60, 80), port_mode(PORT_READY_RANDOM, 80, 3));
    drain(5000, 1'b1);
    `CHECK(hold_cycles > 50, "holds applied");
    stop_group();
    finish_case("holds", $sformatf("held in %0d cycles", hold_cycles));
  endtask

  task automatic case_flush();
    start_group(1'b0, traffic(200, 200, 70, 50), port_mode(PORT_READY_STALL, 0, 5));
    repeat (120) @(negedge clk);
    `CHECK(busy, "busy in mid-traffic");
    flush_group();
    finish_case("flush", "");
    // A fresh group on the same path must start clean
    start_group(1'b0, traffic(30, 30, 50, 80), port_mode(PORT_READY_RANDOM, 70, 4));
    drain(3000, 1'b0);
    stop_group();
    finish_case("after_flush", latency_text());
  endtask

  // Member 0 raises a stray ARVALID, is outvoted, and the remaining pair goes idle
  task automatic case_stray_lead();
    member_cfg_t cfg;
    cfg = traffic(0, 30, 40, 80);
    start_group(1'b0, cfg, port_mode(PORT_READY_RANDOM, 70, 4));
    member_fault[0] = '{kind: FAULT_STRAY, cycle: 16'd50, length: 8'd12, flip: 2'b00};
    drain(3000, 1'b0);
    `CHECK(named_at[0] == aligned_fault(0) + 4, "member 0 named four cycles after the stray valid");
    `CHECK(isolated == 3'b001, "member 0 isolated");
    `CHECK(!busy, "surviving pair idle");
    stop_group();
    finish_case("stray_lead_valid", $sformatf("busy in %0d cycles", busy_high_cycles));
  endtask

  // The complement copy of the AR credit claims a ready four cycles back that the true copy
  // never gave. A push needs both copies to agree, so the members' held AR must stay out of
  // the buffer while the copy error is raised.
  task automatic case_credit_copy();
    int unsigned shown;
    int unsigned waited;
    start_group(1'b0, traffic(60, 0, 100, 100), port_mode(PORT_READY_ALWAYS, 100, 0));
    seq_hold_read = 1'b1;

    // Wait until every member has shown its held AR for a while and the buffer is empty
    shown = 0;
    waited = 0;
    while (shown < 8 && waited < 200) begin
      @(negedge clk);
      waited++;
      if (member_out[0].req.ar_valid && member_out[1].req.ar_valid &&
          member_out[2].req.ar_valid && expected[CHANNEL_AR].size() == 0) begin
        shown++;
      end else begin
        shown = 0;
      end
    end
    `CHECK(shown == 8, "members never held an AR behind the read hold");

    // The bound checker would flag the disagreement we plant on purpose
    $assertoff(0, u_path.u_vote_checker.g_channel[0].a_credit_copy);
    credit_fault_planted = 1'b1;
    force u_path.g_credit[0].u_credit.stage_n_q = '0;
    for (int unsigned planted = 1; planted <= 6; planted++) begin
      @(negedge clk);
      if (planted >= 3) begin
        `CHECK(path_err[ERR_CTRL_COPY] != '0, "credit copy disagreement not flagged");
      end
      `CHECK(!port_req.ar_valid, "AR reached the port without a credit from both copies");
    end

    // The planted zeros take four more cycles to leave the complement stages
    release u_path.g_credit[0].u_credit.stage_n_q;
    repeat (6) begin
      @(negedge clk);
      `CHECK(!port_req.ar_valid, "AR reached the port without a credit from both copies");
    end

    // The copy error sends the group to the safe state, which resets both copies
    flush_group();
    credit_fault_planted = 1'b0;
    $asserton(0, u_path.u_vote_checker.g_channel[0].a_credit_copy);
    `CHECK(path_err == '0, "credit copy error after the group closed");
    finish_case("credit_copy", "");
  endtask

  // Rails into the voter and the voted path
  // Each bit of the complement control word, the complement push and the complement selection
  // is flipped for one cycle in turn under traffic. The voter must flag a control bit in that
  // very cycle, and the voted path the push or selection, with nothing pushed.
  localparam int unsigned CTRL_BITS = $bits(vote_ctrl_t);
  localparam int unsigned RAIL_BITS = CTRL_BITS + 1 + $bits(slot_t);

  task automatic case_rails();
    int unsigned flagged;
    int unsigned errors_before;
    flagged = 0;
    $assertoff(0, u_voter.u_voter_checker.a_copies);
    for (int unsigned rail_bit = 0; rail_bit < RAIL_BITS; rail_bit++) begin
      start_group(1'b0, traffic(40, 40, 60, 100), port_mode(PORT_READY_ALWAYS, 100, 0));
      repeat (20) @(negedge clk);
      // The push rail is broken in a cycle that pushes a request
      if (rail_bit == CTRL_BITS) begin
        int unsigned waited;
        waited = 0;
        #1;
        while (u_path.push == '0 && waited < 200) begin
          @(negedge clk);
          #1;
          waited++;
        end
        `CHECK(u_path.push != '0, "no request pushed to break the push rail on");
      end
      rail_fault_planted = 1'b1;
      errors_before = errors;
      if (rail_bit < CTRL_BITS) ctrl_n_flip[rail_bit] = 1'b1;
      else if (rail_bit == CTRL_BITS) push_n_flip = 1'b1;
      else select_n_flip[rail_bit-CTRL_BITS-1] = 1'b1;
      #1;
      if (rail_bit < CTRL_BITS) begin
        `CHECK(voter_err[ERR_CTRL_COPY] != '0, $sformatf(
               "complement control bit %0d flipped without a copy error", rail_bit));
      end else begin
        `CHECK(path_err[ERR_CTRL_COPY] != '0, $sformatf(
               "complement push or selection bit %0d flipped without a copy error", rail_bit));
        if (rail_bit == CTRL_BITS) `CHECK(u_path.push == '0, "push with the push rails apart");
      end
      if (errors == errors_before) flagged++;
      @(negedge clk);
      ctrl_n_flip = '0;
      push_n_flip = 1'b0;
      select_n_flip = '0;
      flush_group();
      rail_fault_planted = 1'b0;
    end
    $asserton(0, u_voter.u_voter_checker.a_copies);
    // Each start of the group clears the error count, so the cases are counted here
    `CHECK(flagged == RAIL_BITS, "a rail bit not flagged, or a push with the push rails apart");
    finish_case("rails", $sformatf("%0d of %0d rail bits flagged", flagged, RAIL_BITS));
  endtask

  // Exit tail of a triple. The EXIT answer reaches the members through the voted buffers, each
  // member is released in the cycle after it takes the answer, and from the owner's release the
  // port belongs to the free owner, whose reads and writes are answered at once. None of those
  // beats may enter the voted buffers. With a lag the members after the owner stay live longer
  // than the sequencer keeps them, so a beat taken from the free port would reach their views.
  logic tail_on = 1'b0;
  logic [MAX_SLOTS-1:0] tail_taken = '0;
  int unsigned tail_r_views[MAX_SLOTS];
  int unsigned tail_b_views[MAX_SLOTS];

  always @(posedge clk) begin
    if (!tail_on) begin
      tail_taken <= '0;
    end else begin
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        if (ctrl.live[k] && view[k].r_valid && member_out[k].req.r_ready) begin
          tail_taken[k] <= 1'b1;
          tail_r_views[k]++;
        end
        if (ctrl.live[k] && view[k].b_valid && member_out[k].req.b_ready) tail_b_views[k]++;
      end
    end
  end

  task automatic case_released_port(logic port, int unsigned lag);
    member_cfg_t cfg;
    int unsigned since[MAX_SLOTS];
    int unsigned spent;
    int unsigned free_beats;
    cfg = traffic(20, 20, 60, 100);
    start_group(port, cfg, port_mode(PORT_READY_ALWAYS, 100, 0));
    drain(3000, 1'b0);

    // Exit granted: the credits close and the EXIT answer arrives on the port
    seq_hold_read  = 1'b1;
    seq_hold_write = 1'b1;
    repeat (6) @(negedge clk);
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      since[k] = 0;
      tail_r_views[k] = 0;
      tail_b_views[k] = 0;
    end
    tail_on = 1'b1;
    override_rsp = '{aw_ready: 1'b1, w_ready: 1'b1, ar_ready: 1'b1, default: '0};
    override_rsp.r_valid = 1'b1;
    override_rsp.r = '{id: 6'h2A, data: '0, resp: AXI_RESP_OKAY, last: 1'b1};
    port_override = 1'b1;
    @(negedge clk);
    override_rsp.r_valid = 1'b0;

    // Releases as the sequencer makes them, each member after the owner late by the lag
    spent = 0;
    free_beats = 0;
    while (released != '1 && spent < 40) begin
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        if (tail_taken[k] && !released[k]) begin
          if (k == 0 || since[k] >= lag) released[k] = 1'b1;
          since[k]++;
        end
      end
      if (released[0]) begin
        seq_port_free = 1'b1;
        override_rsp.r_valid = 1'b1;
        override_rsp.r = '{
            id: 6'h15,
            data: 128'(free_beats) ^ 128'hF0F0,
            resp: AXI_RESP_OKAY,
            last: 1'b1
        };
        override_rsp.b_valid = 1'b1;
        override_rsp.b = '{id: 6'h16, resp: AXI_RESP_OKAY};
        free_beats++;
      end
      @(negedge clk);
      spent++;
    end
    `CHECK(released == '1, "every member took the EXIT answer and was released");
    `CHECK(free_beats > lag, "the free port answered while members were still live");
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      `CHECK(tail_r_views[k] == 1, $sformatf(
             "slot %0d took %0d R beats in the exit tail, only the EXIT answer expected",
             k,
             tail_r_views[k]
             ));
      `CHECK(tail_b_views[k] == 0, $sformatf(
             "slot %0d took %0d B beats in the exit tail", k, tail_b_views[k]));
    end
    `CHECK(u_path.u_r_buffer.occupancy_q == '0 && u_path.u_b_buffer.occupancy_q == '0,
           "voted response buffers empty after the last release");
    `CHECK(!busy, "voted path idle after the last release");
    tail_on = 1'b0;
    stop_group();
    finish_case($sformatf("released_port_lag%0d", lag), $sformatf(
                "%0d free beats on the port", free_beats));
  endtask

  task automatic case_random(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      member_cfg_t cfg;
      port_cfg_t   pcfg;
      int unsigned faulty;
      cfg = traffic(20 + $urandom % 80, 20 + $urandom % 80, 10 + $urandom % 90, 30 + $urandom % 71);
      cfg.valid_percent = 7'(30 + $urandom % 71);
      cfg.aw_delay = 4'($urandom % 6);
      cfg.max_len = 3'($urandom % 8);
      pcfg = port_mode(port_ready_e'($urandom % 3), 20 + $urandom % 81, $urandom % 10);
      start_group(1'($urandom % 2), cfg, pcfg);
      faulty = $urandom % 5;
      if (faulty < MAX_SLOTS) begin
        member_fault[faulty] = '{
            kind: FAULT_CORRUPT,
            cycle: 16'(20 + $urandom % 200),
            length: 8'd1,
            flip: 2'b01
        };
      end
      drain(8000, ($urandom % 2) == 1);
      if (safe_request) flush_group();
      else stop_group();
      finish_case($sformatf("random_%0d", round), latency_text());
    end
  endtask

  // Divergence in the exit tail. Each member is released in the cycle after it takes the EXIT
  // answer, in slot order, and the group closes at the last release. One member flips its WFI
  // output once, offset cycles from its answer. An output up to the answer cycle was driven
  // while locked and must be outvoted, a later one is a free core's and must not be.
  task automatic case_tail_divergence(int unsigned slot, int offset);
    int unsigned answer;
    int unsigned flip_at;
    int unsigned named_seen;
    int unsigned named_cycle;
    logic other_named;
    logic no_majority_seen;
    start_group(1'b0, traffic(10, 10, 50, 80), port_mode(PORT_READY_ALWAYS, 100, 0));
    drain(3000, 1'b0);
    seq_hold_read  = 1'b1;
    seq_hold_write = 1'b1;
    repeat (6) @(negedge clk);

    // Slot k takes the answer in answer + k
    answer = cycle + 8;
    flip_at = 32'(int'(answer + slot) + offset);
    member_fault[slot] = '{
        kind: FAULT_CORRUPT,
        cycle: member_cycle[slot] + 16'(flip_at - cycle),
        length: 8'd1,
        flip: 2'b10
    };
    named_seen = 0;
    named_cycle = 0;
    other_named = 1'b0;
    no_majority_seen = 1'b0;
    while (cycle < answer + 12) begin
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        if (cycle == answer + 1 + k) released[k] = 1'b1;
      end
      if (cycle == answer + 1) seq_port_free = 1'b1;
      if (cycle == answer + 3) seq_active = 1'b0;
      #0;
      if (voter_named[seq_member[slot]]) begin
        named_seen++;
        named_cycle = cycle;
      end
      if ((voter_named & ~(core_mask_t'(1) << seq_member[slot])) != '0) other_named = 1'b1;
      if (voter_err[ERR_NO_MAJORITY] != '0) no_majority_seen = 1'b1;
      @(negedge clk);
    end
    `CHECK(fault_seen_at[slot] == flip_at, $sformatf(
           "slot %0d flipped in %0d, meant %0d", slot, fault_seen_at[slot], flip_at));
    if (offset <= 0) begin
      `CHECK(named_seen == 1 && named_cycle == 32'(int'(answer) + offset + 4), $sformatf(
             "slot %0d named %0d times, last in %0d, expected once in %0d",
             slot,
             named_seen,
             named_cycle,
             int'(answer) + offset + 4
             ));
    end else begin
      `CHECK(named_seen == 0, $sformatf("slot %0d named for an output driven free", slot));
    end
    `CHECK(!other_named, "another member named");
    `CHECK(!no_majority_seen, "no majority in a full triple");
    stop_group();
    finish_case($sformatf("tail_slot%0d_offset%0d", slot, offset), "");
  endtask

  initial begin
    int unsigned rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case_voted_traffic(1'b0);
    case_voted_traffic(1'b1);
    case_latency();
    case_throughput();
    case_backpressure();
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) case_outvote(slot);
    case_second_divergence();
    case_no_majority();
    case_w_before_aw();
    case_holds();
    case_flush();
    case_stray_lead();
    case_credit_copy();
    case_rails();
    case_released_port(1'b0, 0);
    case_released_port(1'b1, 4);
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      for (int offset = -2; offset <= 2; offset++) case_tail_divergence(slot, offset);
    end
    case_random(rounds);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "voted path unit test failed");
    $finish;
  end

endmodule
