// Cover points of the test plan, sampled from the frame's pins and the reference model
module pdl_cover
  import pdl_pkg::*;
  import pdl_tb_pkg::*;
  import pdl_ref_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input axi_req_t   [NUM_CORES-1:0]       core_req_i,
    input axi_rsp_t   [NUM_CORES-1:0]       core_rsp_i,
    input core_mask_t                       core_reset_i,
    input core_mask_t                       core_meip_i,
    input core_mask_t                       core_mtip_i,
    input core_mask_t                       core_msip_i,
    input axi_req_t   [NUM_CORES-1:0]       port_req_i,
    input axi_rsp_t   [NUM_CORES-1:0]       port_rsp_i,
    input core_mask_t                       plat_reset_req_i,
    input logic       [NUM_CORES-1:0][1:0] integrity_i,
    input logic       [NUM_CORES-1:0][1:0] availability_i,
    input logic       [NUM_CORES-1:0][1:0] lock_i,
    input logic       [          1:0]       phase_i,
    input apb_req_t                         apb_req_i,
    input apb_rsp_t                         apb_rsp_i,
    input var pdl_ref_model                 model
);
  timeunit 1ns;
  timeprecision 1ps;

  // Event codes
  typedef enum int {
    BARRIER_ACCEPTED,
    BARRIER_OVERSUBSCRIBED,
    BARRIER_TIMED_OUT,
    BARRIER_DRAIN_TIMED_OUT,
    BARRIER_ABANDONED
  } barrier_e;

  typedef enum int {
    DRAIN_EMPTY,
    DRAIN_OLD_TRAFFIC,
    DRAIN_R_BEAT,
    DRAIN_B_BEAT
  } drain_e;

  typedef enum int {
    ACCESS_JOIN,
    ACCESS_EXIT,
    ACCESS_STATUS,
    ACCESS_REQUEST,
    ACCESS_SELFTEST,
    ACCESS_BURST,
    ACCESS_WIDE,
    ACCESS_UNKNOWN,
    ACCESS_READ_OF_WRITE,
    ACCESS_WRITE_OF_READ
  } access_e;

  typedef enum int {
    ANSWER_JOIN_REJECT,
    ANSWER_EXIT_SUCCESS,
    ANSWER_EXIT_BUSY,
    ANSWER_EXIT_REJECT,
    ANSWER_REQUEST_OKAY,
    ANSWER_REQUEST_REFUSED,
    ANSWER_STATUS,
    ANSWER_SELFTEST,
    ANSWER_WINDOW_ERROR
  } answer_e;

  typedef enum int {
    REACT_SAFE_INTEGRITY,
    REACT_SAFE_NO_MAJORITY,
    REACT_SAFE_TIMER,
    REACT_SAFE_ALL,
    REACT_ISOLATE,
    REACT_JOIN_ENDED,
    REACT_FREE_REPORTED,
    REACT_FW_REFUSAL,
    REACT_HEARTBEAT
  } reaction_e;

  typedef enum int {
    CORNER_LONE_JOIN,
    CORNER_STRAY_EXIT_PAIR,
    CORNER_STRAY_EXIT_TRIPLE,
    CORNER_RELEASE_IRQ_EDGE,
    CORNER_DRAIN_READ_STALLED,
    CORNER_SECOND_DIVERGENCE,
    CORNER_RELEASE_WRITE,
    CORNER_DISSOLVE_WRITE
  } corner_e;

  typedef enum int {
    RACE_SAFE_BEFORE_ANSWER,
    RACE_SAFE_AFTER_ANSWER,
    RACE_OUTVOTE_AFTER_ARRIVAL,
    RACE_SAFE_RELEASE_WAITING
  } race_e;

  typedef enum int {
    READY_ANSWER_STALLED,
    READY_SUCCESS_HELD
  } exit_ready_e;

  typedef enum int {
    RESET_FRAME_BUSY,
    RESET_FREE_BUSY,
    RESET_GROUP_WARM,
    RESET_SAFE_RELEASE,
    RESET_ISO_RELEASE
  } reset_e;

  typedef enum int {
    SELFTEST_CMP_PASS,
    SELFTEST_CMP_REFUSED,
    SELFTEST_CORE_PASS,
    SELFTEST_CORE_FAIL,
    SELFTEST_CMP_IDLE
  } selftest_e;

  typedef enum int {
    COMMIT_NO_GROUP,
    COMMIT_BOUNDARY,
    COMMIT_REGION_LOCKED
  } commit_e;

  typedef enum int {
    CHANNEL_AW,
    CHANNEL_W,
    CHANNEL_AR,
    CHANNEL_R,
    CHANNEL_B
  } channel_e;

  // Covergroups
  covergroup cg_join with function sample (int source_value, int size_value);
    source: coverpoint source_value {
      bins apb = {SRC_APB};
      bins request = {SRC_REQUEST};
      bins trigger = {SRC_TRIGGER};
    }
    size: coverpoint size_value {
      bins pair = {2};
      bins triple = {3};
    }
    source_size: cross source, size;
  endgroup

  covergroup cg_group with function sample (int members_value, int group_value);
    members: coverpoint members_value {
      bins pair_01 = {4'b0011};
      bins pair_02 = {4'b0101};
      bins pair_03 = {4'b1001};
      bins pair_12 = {4'b0110};
      bins pair_13 = {4'b1010};
      bins pair_23 = {4'b1100};
      bins triple_012 = {4'b0111};
      bins triple_013 = {4'b1011};
      bins triple_023 = {4'b1101};
      bins triple_123 = {4'b1110};
    }
    group: coverpoint group_value {
      bins first = {0};
      bins second = {1};
    }
  endgroup

  covergroup cg_barrier with function sample (int outcome_value);
    outcome: coverpoint outcome_value {
      bins accepted = {BARRIER_ACCEPTED};
      bins oversubscribed = {BARRIER_OVERSUBSCRIBED};
      bins timed_out = {BARRIER_TIMED_OUT};
      bins drain_timed_out = {BARRIER_DRAIN_TIMED_OUT};
      bins abandoned = {BARRIER_ABANDONED};
    }
  endgroup

  covergroup cg_drain with function sample (int event_code_value);
    drain: coverpoint event_code_value {
      bins empty = {DRAIN_EMPTY};
      bins old_traffic = {DRAIN_OLD_TRAFFIC};
      bins r_beat = {DRAIN_R_BEAT};
      bins b_beat = {DRAIN_B_BEAT};
    }
  endgroup

  covergroup cg_window with function sample (int access_value);
    access: coverpoint access_value {
      bins join_read = {ACCESS_JOIN};
      bins exit_read = {ACCESS_EXIT};
      bins status_read = {ACCESS_STATUS};
      bins request_write = {ACCESS_REQUEST};
      bins selftest_write = {ACCESS_SELFTEST};
      bins burst = {ACCESS_BURST};
      bins wide = {ACCESS_WIDE};
      bins unknown_offset = {ACCESS_UNKNOWN};
      bins read_of_write = {ACCESS_READ_OF_WRITE};
      bins write_of_read = {ACCESS_WRITE_OF_READ};
    }
  endgroup

  covergroup cg_answer with function sample (int answer_value);
    answer: coverpoint answer_value {
      bins join_reject = {ANSWER_JOIN_REJECT};
      bins exit_success = {ANSWER_EXIT_SUCCESS};
      bins exit_busy = {ANSWER_EXIT_BUSY};
      bins exit_reject = {ANSWER_EXIT_REJECT};
      bins request_okay = {ANSWER_REQUEST_OKAY};
      bins request_refused = {ANSWER_REQUEST_REFUSED};
      bins status = {ANSWER_STATUS};
      bins selftest = {ANSWER_SELFTEST};
      bins window_error = {ANSWER_WINDOW_ERROR};
    }
  endgroup

  covergroup cg_error with function sample (int source_value);
    source: coverpoint source_value {
      bins mismatch = {ERR_MISMATCH};
      bins outvote = {ERR_OUTVOTE};
      bins no_majority = {ERR_NO_MAJORITY};
      bins par_delay = {ERR_PAR_DELAY};
      bins par_buffer = {ERR_PAR_BUFFER};
      bins par_port = {ERR_PAR_PORT};
      bins buf_index = {ERR_BUF_INDEX};
      bins rail = {ERR_RAIL};
      bins cmp_code = {ERR_CMP_CODE};
      bins ctrl_copy = {ERR_CTRL_COPY};
      bins fw_parity = {ERR_FW_PARITY};
      bins fw_copy = {ERR_FW_COPY};
      bins selftest = {ERR_SELFTEST};
      bins cmp_selftest = {ERR_CMP_SELFTEST};
      bins timer_barrier = {ERR_TIMER_BARRIER};
      bins timer_drain = {ERR_TIMER_DRAIN};
      bins timer_reset = {ERR_TIMER_RESET};
      bins timer_release = {ERR_TIMER_RELEASE};
      bins timer_exit = {ERR_TIMER_EXIT};
      bins timer_quiesce = {ERR_TIMER_QUIESCE};
      bins heartbeat = {ERR_HEARTBEAT};
      bins join_abandon = {ERR_JOIN_ABANDON};
    }
  endgroup

  covergroup cg_pin with function sample (int port_value, int kind_value);
    port: coverpoint port_value {
      bins port0 = {0};
      bins port1 = {1};
      bins port2 = {2};
      bins port3 = {3};
    }
    kind: coverpoint kind_value {
      bins integrity = {0};
      bins availability = {1};
    }
    port_kind: cross port, kind;
  endgroup

  covergroup cg_reaction with function sample (int reaction_value);
    reaction: coverpoint reaction_value {
      bins safe_integrity = {REACT_SAFE_INTEGRITY};
      bins safe_no_majority = {REACT_SAFE_NO_MAJORITY};
      bins safe_timer = {REACT_SAFE_TIMER};
      bins safe_all_groups = {REACT_SAFE_ALL};
      bins isolate = {REACT_ISOLATE};
      bins join_ended = {REACT_JOIN_ENDED};
      bins free_reported = {REACT_FREE_REPORTED};
      bins fw_refusal = {REACT_FW_REFUSAL};
      bins heartbeat = {REACT_HEARTBEAT};
    }
  endgroup

  covergroup cg_firewall with function sample (int locked_value, int in_region_value);
    port: coverpoint locked_value {
      bins free = {0};
      bins locked = {1};
    }
    region: coverpoint in_region_value {
      bins miss = {0};
      bins hit = {1};
    }
    port_region: cross port, region;
  endgroup

  covergroup cg_commit with function sample (int commit_value);
    commit: coverpoint commit_value {
      bins no_group = {COMMIT_NO_GROUP};
      bins boundary = {COMMIT_BOUNDARY};
      bins region_locked = {COMMIT_REGION_LOCKED};
    }
  endgroup

  covergroup cg_stall with function sample (int channel_value, int port_side_value);
    channel: coverpoint channel_value {
      bins aw = {CHANNEL_AW};
      bins w = {CHANNEL_W};
      bins ar = {CHANNEL_AR};
      bins r = {CHANNEL_R};
      bins b = {CHANNEL_B};
    }
    side: coverpoint port_side_value {
      bins core = {0};
      bins port = {1};
    }
    channel_side: cross channel, side;
  endgroup

  covergroup cg_burst with function sample (int read_value, int burst_value);
    channel: coverpoint read_value {
      bins aw = {0};
      bins ar = {1};
    }
    burst: coverpoint burst_value {
      bins fixed = {0};
      bins incr = {1};
      bins wrap = {2};
    }
    channel_burst: cross channel, burst;
  endgroup

  covergroup cg_triple with function sample (int slot_value);
    outvoted_slot: coverpoint slot_value {
      bins slot0 = {0};
      bins slot1 = {1};
      bins slot2 = {2};
    }
  endgroup

  covergroup cg_reset with function sample (int kind_value);
    reset: coverpoint kind_value {
      bins frame_busy = {RESET_FRAME_BUSY};
      bins free_busy = {RESET_FREE_BUSY};
      bins group_warm = {RESET_GROUP_WARM};
      bins safe_release = {RESET_SAFE_RELEASE};
      bins iso_release = {RESET_ISO_RELEASE};
    }
  endgroup

  covergroup cg_selftest with function sample (int kind_value);
    selftest: coverpoint kind_value {
      bins cmp_pass = {SELFTEST_CMP_PASS};
      bins cmp_refused = {SELFTEST_CMP_REFUSED};
      bins core_pass = {SELFTEST_CORE_PASS};
      bins core_fail = {SELFTEST_CORE_FAIL};
      bins cmp_idle = {SELFTEST_CMP_IDLE};
    }
  endgroup

  covergroup cg_corner with function sample (int corner_value);
    corner: coverpoint corner_value {
      bins lone_join = {CORNER_LONE_JOIN};
      bins stray_exit_pair = {CORNER_STRAY_EXIT_PAIR};
      bins stray_exit_triple = {CORNER_STRAY_EXIT_TRIPLE};
      bins release_irq_edge = {CORNER_RELEASE_IRQ_EDGE};
      bins drain_read_stalled = {CORNER_DRAIN_READ_STALLED};
      bins second_divergence = {CORNER_SECOND_DIVERGENCE};
      bins release_write = {CORNER_RELEASE_WRITE};
      bins dissolve_write = {CORNER_DISSOLVE_WRITE};
    }
  endgroup

  covergroup cg_exit_race with function sample (int race_value);
    race: coverpoint race_value {
      bins safe_before_answer = {RACE_SAFE_BEFORE_ANSWER};
      bins safe_after_answer = {RACE_SAFE_AFTER_ANSWER};
      bins outvote_after_arrival = {RACE_OUTVOTE_AFTER_ARRIVAL};
      bins safe_release_waiting = {RACE_SAFE_RELEASE_WAITING};
    }
  endgroup

  // A member's RREADY against its EXIT answer: low in a cycle the answer is shown, and a SUCCESS
  // beat held for at least three cycles before the member takes it
  covergroup cg_exit_ready with function sample (int ready_value);
    ready: coverpoint ready_value {
      bins answer_stalled = {READY_ANSWER_STALLED};
      bins success_held = {READY_SUCCESS_HELD};
    }
  endgroup

  // Divergence at an offset from the slot-0 EXIT answer, reported by the race tests once the
  // flip has landed in its cycle
  covergroup cg_exit_offset with function sample (int kind_value, int offset_value);
    kind: coverpoint kind_value {
      bins pair_leader = {0};
      bins pair_checker = {1};
      bins outvote = {2};
      bins degraded = {3};
    }
    offset: coverpoint offset_value {
      bins before8 = {-8};
      bins before7 = {-7};
      bins before6 = {-6};
      bins before5 = {-5};
      bins before4 = {-4};
      bins before3 = {-3};
      bins before2 = {-2};
      bins before1 = {-1};
      bins answer = {0};
      bins after1 = {1};
      bins after2 = {2};
    }
    kind_offset: cross kind, offset;
  endgroup

  // Races that the random test draws together, as the model meets them
  covergroup cg_random_race with function sample (int race_value);
    race: coverpoint race_value {
      bins cst_start = {RANDOM_RACE_CST_START};
      bins cst_end = {RANDOM_RACE_CST_END};
      bins safe_forming = {RANDOM_RACE_SAFE_FORMING};
      bins trigger_exit = {RANDOM_RACE_TRIGGER_EXIT};
      bins trigger_warm = {RANDOM_RACE_TRIGGER_WARM};
      bins trigger_request = {RANDOM_RACE_TRIGGER_REQUEST};
      bins warm_request = {RANDOM_RACE_WARM_REQUEST};
      bins isolated_owner = {RANDOM_RACE_ISOLATED_OWNER};
      bins short_reset = {RANDOM_RACE_SHORT_RESET};
    }
  endgroup

  cg_join join_cover = new();
  cg_group group_cover = new();
  cg_barrier barrier_cover = new();
  cg_drain drain_cover = new();
  cg_window window_cover = new();
  cg_answer answer_cover = new();
  cg_error error_cover = new();
  cg_pin pin_cover = new();
  cg_reaction reaction_cover = new();
  cg_firewall firewall_cover = new();
  cg_commit commit_cover = new();
  cg_stall stall_cover = new();
  cg_burst burst_cover = new();
  cg_triple triple_cover = new();
  cg_reset reset_cover = new();
  cg_selftest selftest_cover = new();
  cg_corner corner_cover = new();
  cg_exit_race race_cover = new();
  cg_exit_offset offset_cover = new();
  cg_exit_ready ready_cover = new();
  cg_random_race random_race_cover = new();

  function automatic void exit_offset(int kind, int offset);
    offset_cover.sample(kind, offset);
  endfunction

  // Helpers
  function automatic bit in_active_region(axi_addr_t addr);
    for (int n = 0; n < NUM_REGIONS; n++)
      if (model.active[n].enable && addr[39:12] >= model.active[n].base &&
          addr[39:12] <= model.active[n].limit)
        return 1;
    return 0;
  endfunction

  // A core whose requests reach a port: free, or slot 0 of its group
  function automatic bit forwards(int c);
    return !model.member[c] || model.released[c] || model.core_slot[c] == 0;
  endfunction

  function automatic access_e classify(axi_ax_t ax, bit is_write);
    logic [11:0] offset;
    offset = {ax.addr[11:3], 3'b000};
    if (ax.len != 0) return ACCESS_BURST;
    if (ax.size > 3) return ACCESS_WIDE;
    case (offset)
      WIN_OFS_JOIN: return is_write ? ACCESS_WRITE_OF_READ : ACCESS_JOIN;
      WIN_OFS_EXIT: return is_write ? ACCESS_WRITE_OF_READ : ACCESS_EXIT;
      WIN_OFS_STATUS: return is_write ? ACCESS_WRITE_OF_READ : ACCESS_STATUS;
      WIN_OFS_REQUEST: return is_write ? ACCESS_REQUEST : ACCESS_READ_OF_WRITE;
      WIN_OFS_SELFTEST: return is_write ? ACCESS_SELFTEST : ACCESS_READ_OF_WRITE;
      default: return ACCESS_UNKNOWN;
    endcase
  endfunction

  // Previous cycle
  join_state_e join_state_q;
  core_mask_t join_arrived_q;
  int join_size_q;
  group_state_e group_state_q[NUM_GROUPS];
  int group_size_q[NUM_GROUPS];
  core_mask_t exit_arrived_q[NUM_GROUPS];
  core_mask_t group_live_q[NUM_GROUPS];
  core_mask_t group_members_q[NUM_GROUPS];
  bit exit_deciding_q[NUM_GROUPS];
  bit exit_success_q[NUM_GROUPS];
  bit safe_from_exit[NUM_GROUPS];
  logic [NUM_ERR_SRC-1:0] sticky_q;
  bit isolated_q[NUM_CORES];
  bit member_q[NUM_CORES];
  bit released_q[NUM_CORES];
  core_mask_t selftest_pass_q;
  core_mask_t selftest_fail_q;
  bit cst_pass_q;
  bit cst_refused_q;
  longint unsigned fw_changed_q;
  bit group_exists_q;
  core_mask_t core_reset_q;
  core_mask_t irq_q[3];
  core_mask_t integrity_q;
  core_mask_t availability_q;
  core_mask_t plat_reset_q;
  int unsigned answers_seen[NUM_CORES];
  longint unsigned outvote_at;
  longint unsigned release_at[NUM_CORES];
  longint unsigned dissolve_at[NUM_CORES];
  int unsigned sticky_age[NUM_ERR_SRC];
  bit exit_open[NUM_CORES];
  axi_id_t exit_id[NUM_CORES];
  int unsigned success_wait[NUM_CORES];
  int unsigned race_count_q[NUM_RANDOM_RACES];
  bit started;

  // Model state is read at the falling edge, after the scoreboard has fed the model the rising
  // edge's pins, so the two never race. The pins seen here are the ones the next rising edge
  // samples.
  always @(negedge clk_i) begin
    if (model != null && cores[NUM_CORES-1] != null) begin
      if (started) sample_cycle();
      remember();
      started = 1;
    end
  end

  // The cores drop their transfers at the first edge in reset, so a frame reset under
  // traffic is seen where rst_ni falls
  always @(negedge rst_ni) begin
    if (model != null && cores[NUM_CORES-1] != null && started && busy_cores() != 0)
      reset_cover.sample(RESET_FRAME_BUSY);
  end

  task automatic sample_cycle();
    logic [NUM_ERR_SRC-1:0] raised;
    bit formed;
    bit locked[NUM_CORES];
    core_mask_t integrity_now;
    core_mask_t availability_now;

    for (int k = 0; k < NUM_RANDOM_RACES; k++) begin
      if (model.race_count[k] != race_count_q[k]) random_race_cover.sample(k);
      race_count_q[k] = model.race_count[k];
    end

    raised = model.sticky & ~sticky_q;
    for (int s = 1; s < NUM_ERR_SRC; s++) begin
      if (raised[s]) begin
        error_cover.sample(s);
        sticky_age[s] = 0;
      end else if (sticky_age[s] < 1000) sticky_age[s]++;
    end

    // Join opening and ending
    if (join_state_q == JOIN_IDLE && model.join_state != JOIN_IDLE)
      join_cover.sample(model.join_source, model.join_size);
    formed = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_state_q[g] == GROUP_NONE && model.group_state[g] != GROUP_NONE) begin
        formed = 1;
        group_cover.sample(int'(model.group_members[g]), g);
      end
    end
    if (join_state_q == JOIN_BARRIER && model.join_state != JOIN_BARRIER) begin
      if (model.join_state == JOIN_DRAIN || formed) begin
        barrier_cover.sample(BARRIER_ACCEPTED);
        if ($countones(model.join_arrived | join_arrived_q) > join_size_q)
          barrier_cover.sample(BARRIER_OVERSUBSCRIBED);
        if (model.join_state == JOIN_DRAIN && old_traffic(model.join_accepted))
          drain_cover.sample(DRAIN_OLD_TRAFFIC);
        else drain_cover.sample(DRAIN_EMPTY);
      end else begin
        barrier_cover.sample(BARRIER_TIMED_OUT);
        if ($countones(join_arrived_q) == 1) corner_cover.sample(CORNER_LONE_JOIN);
      end
    end
    if (join_state_q != JOIN_IDLE && model.join_state == JOIN_IDLE && !formed)
      reaction_cover.sample(REACT_JOIN_ENDED);
    if (join_state_q == JOIN_DRAIN && model.join_state == JOIN_IDLE && !formed) begin
      if (raised[ERR_JOIN_ABANDON]) barrier_cover.sample(BARRIER_ABANDONED);
      else barrier_cover.sample(BARRIER_DRAIN_TIMED_OUT);
    end

    // Old transactions answered during the drain
    if (model.join_state == JOIN_DRAIN) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (!model.join_accepted[c]) continue;
        if (core_rsp_i[c].r_valid && core_req_i[c].r_ready) drain_cover.sample(DRAIN_R_BEAT);
        if (core_rsp_i[c].b_valid && core_req_i[c].b_ready) drain_cover.sample(DRAIN_B_BEAT);
        if (core_rsp_i[c].r_valid && !core_req_i[c].r_ready)
          corner_cover.sample(CORNER_DRAIN_READ_STALLED);
      end
    end

    // Groups
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_state_q[g] != GROUP_SAFE && model.group_state[g] == GROUP_SAFE) begin
        if (raised[ERR_CTRL_COPY] || sticky_age[ERR_CTRL_COPY] < 16)
          reaction_cover.sample(REACT_SAFE_ALL);
        else if (sticky_age[ERR_NO_MAJORITY] < 16)
          reaction_cover.sample(REACT_SAFE_NO_MAJORITY);
        else if (recent_timer()) reaction_cover.sample(REACT_SAFE_TIMER);
        else reaction_cover.sample(REACT_SAFE_INTEGRITY);
        if (group_state_q[g] == GROUP_EXIT && group_size_q[g] == 2 &&
            $countones(exit_arrived_q[g] & group_live_q[g]) == 1)
          corner_cover.sample(CORNER_STRAY_EXIT_PAIR);
        if (exit_success_q[g]) race_cover.sample(RACE_SAFE_AFTER_ANSWER);
        else if (exit_deciding_q[g]) race_cover.sample(RACE_SAFE_BEFORE_ANSWER);
        safe_from_exit[g] = group_state_q[g] == GROUP_EXIT;
      end
      if (group_state_q[g] == GROUP_SAFE && model.group_state[g] == GROUP_NONE) begin
        reset_cover.sample(RESET_SAFE_RELEASE);
        if (safe_from_exit[g]) race_cover.sample(RACE_SAFE_RELEASE_WAITING);
      end
      if (group_state_q[g] != GROUP_QUIESCE && model.group_state[g] == GROUP_QUIESCE)
        reset_cover.sample(RESET_GROUP_WARM);
    end

    // Outvotes and isolation
    for (int c = 0; c < NUM_CORES; c++) begin
      int g;
      g = model.core_group[c];
      if (!isolated_q[c] && model.isolated[c] && member_q[c] && g >= 0 &&
          model.group_state[g] != GROUP_SAFE && model.group_size[g] == 3) begin
        reaction_cover.sample(REACT_ISOLATE);
        triple_cover.sample(model.core_slot[c]);
        if (group_state_q[g] == GROUP_EXIT && exit_arrived_q[g] == core_mask_t'(1 << c))
          corner_cover.sample(CORNER_STRAY_EXIT_TRIPLE);
        if (exit_deciding_q[g] || exit_success_q[g]) race_cover.sample(RACE_OUTVOTE_AFTER_ARRIVAL);
      end
      if (isolated_q[c] && !model.isolated[c]) reset_cover.sample(RESET_ISO_RELEASE);
    end
    if (raised[ERR_OUTVOTE]) outvote_at = cycle;
    if (raised[ERR_NO_MAJORITY] && outvote_at != 0 && cycle - outvote_at <= 8)
      corner_cover.sample(CORNER_SECOND_DIVERGENCE);

    // Reactions that leave the groups alone
    if (raised[ERR_FW_PARITY] || raised[ERR_FW_COPY]) reaction_cover.sample(REACT_FW_REFUSAL);
    if (raised[ERR_HEARTBEAT]) reaction_cover.sample(REACT_HEARTBEAT);

    // Safety-manager pins
    for (int p = 0; p < NUM_CORES; p++) begin
      integrity_now[p] = rst_ni && integrity_i[p] == 2'b00;
      availability_now[p] = rst_ni && availability_i[p] == 2'b00;
      locked[p] = rst_ni && lock_i[p] == ~phase_i;
      if (integrity_now[p] && !integrity_q[p]) pin_cover.sample(p, 0);
      if (availability_now[p] && !availability_q[p]) pin_cover.sample(p, 1);
      if (((integrity_now[p] && !integrity_q[p]) || (availability_now[p] && !availability_q[p]))
          && !model.member[p] && !member_q[p] && model.port_group(p) < 0)
        reaction_cover.sample(REACT_FREE_REPORTED);
    end
    integrity_q = integrity_now;
    availability_q = availability_now;

    // Self-tests
    if (model.cst_pass && !cst_pass_q) selftest_cover.sample(SELFTEST_CMP_PASS);
    if (model.cst_refused && !cst_refused_q) selftest_cover.sample(SELFTEST_CMP_REFUSED);
    if ((model.selftest_pass & ~selftest_pass_q) != 0) selftest_cover.sample(SELFTEST_CORE_PASS);
    if ((model.selftest_fail & ~selftest_fail_q) != 0) selftest_cover.sample(SELFTEST_CORE_FAIL);
    if (raised[ERR_CMP_SELFTEST] && !model.cst_fail) selftest_cover.sample(SELFTEST_CMP_IDLE);

    // Firewall commits
    // A copy moves the model's change stamp. Without a group the model copies in the cycle
    // of the write, and the last release of an exit dissolves the group before it copies.
    if (fw_changed != fw_changed_q)
      commit_cover.sample((model.group_exists() || group_exists_q) ? COMMIT_BOUNDARY :
                                                                    COMMIT_NO_GROUP);
    if (apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite && apb_rsp_i.pslverr &&
        apb_req_i.paddr >= 12'h100 && apb_req_i.paddr < 12'h200)
      commit_cover.sample(COMMIT_REGION_LOCKED);

    // Exit releases. The model marks a member released in the cycle it consumes the answer, and
    // the member is free from the next cycle, which is the cycle the pins below belong to. The
    // last member's release dissolves the group.
    for (int c = 0; c < NUM_CORES; c++) begin
      if (model.released[c] && !released_q[c]) release_at[c] = cycle;
      if (member_q[c] && !model.member[c] && !released_q[c] && !model.isolated[c])
        release_at[c] = cycle;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_state_q[g] inside {GROUP_LOCKED, GROUP_EXIT} && model.group_state[g] == GROUP_NONE)
        for (int c = 0; c < NUM_CORES; c++) if (group_members_q[g][c]) dissolve_at[c] = cycle;
    end

    // Core side
    for (int c = 0; c < NUM_CORES; c++) begin
      axi_req_t req;
      axi_rsp_t rsp;
      req = core_req_i[c];
      rsp = core_rsp_i[c];
      if (core_reset_i[c]) continue;
      if (req.aw_valid && !rsp.aw_ready) stall_cover.sample(CHANNEL_AW, 0);
      if (req.w_valid && !rsp.w_ready) stall_cover.sample(CHANNEL_W, 0);
      if (req.ar_valid && !rsp.ar_ready) stall_cover.sample(CHANNEL_AR, 0);
      if (rsp.r_valid && !req.r_ready) stall_cover.sample(CHANNEL_R, 0);
      if (rsp.b_valid && !req.b_ready) stall_cover.sample(CHANNEL_B, 0);
      if (!forwards(c)) continue;
      if (req.ar_valid && rsp.ar_ready && req.ar.addr[39:12] == model.win_base)
        window_cover.sample(classify(req.ar, 0));
      if (req.aw_valid && rsp.aw_ready) begin
        if (req.aw.addr[39:12] == model.win_base) window_cover.sample(classify(req.aw, 1));
        else begin
          firewall_cover.sample(int'(locked[c]), int'(in_active_region(req.aw.addr)));
          if (in_active_region(req.aw.addr) && release_at[c] == cycle)
            corner_cover.sample(CORNER_RELEASE_WRITE);
          if (in_active_region(req.aw.addr) && dissolve_at[c] == cycle)
            corner_cover.sample(CORNER_DISSOLVE_WRITE);
        end
      end
    end

    // Port side
    for (int p = 0; p < NUM_CORES; p++) begin
      axi_req_t req;
      axi_rsp_t rsp;
      req = port_req_i[p];
      rsp = port_rsp_i[p];
      if (req.aw_valid && !rsp.aw_ready) stall_cover.sample(CHANNEL_AW, 1);
      if (req.w_valid && !rsp.w_ready) stall_cover.sample(CHANNEL_W, 1);
      if (req.ar_valid && !rsp.ar_ready) stall_cover.sample(CHANNEL_AR, 1);
      if (rsp.r_valid && !req.r_ready) stall_cover.sample(CHANNEL_R, 1);
      if (rsp.b_valid && !req.b_ready) stall_cover.sample(CHANNEL_B, 1);
      if (req.aw_valid && rsp.aw_ready) burst_cover.sample(0, int'(req.aw.burst));
      if (req.ar_valid && rsp.ar_ready) burst_cover.sample(1, int'(req.ar.burst));
    end

    // EXIT answers against the members' RREADY. Every core's EXIT read counts, also one a
    // member hands over without forwarding it, because each member sees the answer itself.
    for (int c = 0; c < NUM_CORES; c++) begin
      axi_req_t req;
      axi_rsp_t rsp;
      req = core_req_i[c];
      rsp = core_rsp_i[c];
      if (core_reset_i[c]) begin
        exit_open[c] = 0;
        continue;
      end
      if (exit_open[c] && model.member[c] && rsp.r_valid && rsp.r.id == exit_id[c]) begin
        if (!req.r_ready) begin
          ready_cover.sample(READY_ANSWER_STALLED);
          if (rsp.r.data[63:0] == WIN_CODE_SUCCESS) success_wait[c]++;
        end else begin
          if (rsp.r.data[63:0] == WIN_CODE_SUCCESS && success_wait[c] >= 3)
            ready_cover.sample(READY_SUCCESS_HELD);
          exit_open[c] = 0;
        end
      end
      if (req.ar_valid && rsp.ar_ready &&
          model.sb.window_at(req.ar.addr, model.sb.group_handover(c, cycle)) &&
          classify(req.ar, 0) == ACCESS_EXIT) begin
        exit_open[c] = 1;
        exit_id[c] = req.ar.id;
        success_wait[c] = 0;
      end
    end

    // Window answers as the cores record them
    for (int c = 0; c < NUM_CORES; c++) begin
      while (answers_seen[c] < cores[c].answers.size()) begin
        answer_t answer;
        answer = cores[c].answers[answers_seen[c]];
        answers_seen[c]++;
        case (answer.tag)
          TAG_JOIN: answer_cover.sample(ANSWER_JOIN_REJECT);
          TAG_EXIT:
          if (answer.data[63:0] == WIN_CODE_SUCCESS) answer_cover.sample(ANSWER_EXIT_SUCCESS);
          else if (answer.data[63:0] == WIN_CODE_BUSY) answer_cover.sample(ANSWER_EXIT_BUSY);
          else answer_cover.sample(ANSWER_EXIT_REJECT);
          TAG_REQUEST:
          answer_cover.sample(answer.resp == AXI_RESP_OKAY ? ANSWER_REQUEST_OKAY :
                                                             ANSWER_REQUEST_REFUSED);
          TAG_STATUS: answer_cover.sample(ANSWER_STATUS);
          TAG_SELFTEST: answer_cover.sample(ANSWER_SELFTEST);
          TAG_WINDOW: answer_cover.sample(ANSWER_WINDOW_ERROR);
          default: ;
        endcase
      end
      if (cores[c].answers.size() < answers_seen[c]) answers_seen[c] = cores[c].answers.size();
    end

    // Platform resets under traffic and interrupt edges at a release
    for (int c = 0; c < NUM_CORES; c++) begin
      if (plat_reset_req_i[c] && !plat_reset_q[c] && !model.member[c] && !core_reset_i[c] &&
          cores[c].outstanding() != 0)
        reset_cover.sample(RESET_FREE_BUSY);
      if (core_reset_q[c] && !core_reset_i[c] &&
          (core_meip_i[c] != irq_q[0][c] || core_mtip_i[c] != irq_q[1][c] ||
           core_msip_i[c] != irq_q[2][c]))
        corner_cover.sample(CORNER_RELEASE_IRQ_EDGE);
    end
  endtask

  function automatic bit old_traffic(core_mask_t accepted);
    for (int c = 0; c < NUM_CORES; c++)
      if (accepted[c] && cores[c].outstanding() > 1) return 1;
    return 0;
  endfunction

  function automatic core_mask_t busy_cores();
    core_mask_t busy;
    busy = 0;
    for (int c = 0; c < NUM_CORES; c++) busy[c] = cores[c].outstanding() != 0;
    return busy;
  endfunction

  function automatic bit recent_timer();
    for (int s = int'(ERR_TIMER_RESET); s <= int'(ERR_TIMER_QUIESCE); s++) if (sticky_age[s] < 16) return 1;
    return 0;
  endfunction

  function automatic void remember();
    join_state_q = model.join_state;
    join_arrived_q = model.join_arrived;
    join_size_q = model.join_size;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_state_q[g] = model.group_state[g];
      group_size_q[g] = model.group_size[g];
      exit_arrived_q[g] = model.exit_arrived[g];
      group_live_q[g] = model.group_live[g];
      group_members_q[g] = model.group_members[g];
      exit_deciding_q[g] = model.exit_deciding[g];
      exit_success_q[g] = model.exit_success[g];
    end
    sticky_q = model.sticky;
    for (int c = 0; c < NUM_CORES; c++) begin
      isolated_q[c] = model.isolated[c];
      member_q[c] = model.member[c];
      released_q[c] = model.released[c];
    end
    selftest_pass_q = model.selftest_pass;
    selftest_fail_q = model.selftest_fail;
    cst_pass_q = model.cst_pass;
    cst_refused_q = model.cst_refused;
    fw_changed_q = fw_changed;
    group_exists_q = model.group_exists();
    core_reset_q = core_reset_i;
    irq_q[0] = core_meip_i;
    irq_q[1] = core_mtip_i;
    irq_q[2] = core_msip_i;
    plat_reset_q = plat_reset_req_i;
  endfunction

endmodule
