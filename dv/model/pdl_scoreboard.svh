// Pins of the frame in one cycle, filled by the testbench top
class pdl_obs;
  logic rst_ni;
  axi_req_t core_req[NUM_CORES];
  axi_rsp_t core_rsp[NUM_CORES];
  logic halted[NUM_CORES];
  logic wfi[NUM_CORES];
  logic core_reset[NUM_CORES];
  logic halt_req[NUM_CORES];
  logic meip[NUM_CORES];
  logic mtip[NUM_CORES];
  logic msip[NUM_CORES];
  axi_addr_t vector[NUM_CORES];
  logic [63:0] hart[NUM_CORES];
  axi_req_t port_req[NUM_CORES];
  axi_rsp_t port_rsp[NUM_CORES];
  logic plat_meip[NUM_CORES];
  logic plat_mtip[NUM_CORES];
  logic plat_msip[NUM_CORES];
  logic plat_halt[NUM_CORES];
  logic plat_reset[NUM_CORES];
  axi_addr_t plat_vector[NUM_CORES];
  logic [63:0] plat_hart[NUM_CORES];
  logic trigger;
  logic [1:0] integrity[NUM_CORES];
  logic [1:0] availability[NUM_CORES];
  logic [1:0] lock[NUM_CORES];
  logic [1:0] phase;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
endclass

// Where a transfer seen at a core goes
typedef enum int {
  KIND_PORT,
  KIND_LOCAL,
  KIND_REFUSED,
  KIND_ANY,
  KIND_DECIDE
} kind_e;

typedef struct packed {
  axi_id_t id;
  int beats;
  kind_e kind;
  tag_e tag;
  longint unsigned hs;
} core_read_t;

typedef struct packed {
  axi_ax_t aw;
  int beats;
  kind_e kind;
  tag_e tag;
  logic [127:0] data;
  longint unsigned hs;
  bit aw_pending;
} core_write_t;

typedef struct packed {
  axi_ax_t ax;
  longint unsigned hs;
  bit sink;
} expect_ax_t;

typedef struct packed {
  axi_w_t w;
  bit fill;
  longint unsigned hs;
} expect_w_t;

typedef struct packed {
  axi_id_t id;
  int beats;
  bit sink;
} port_read_t;

typedef struct packed {
  axi_id_t id;
  bit sink;
} port_write_t;

typedef struct packed {
  axi_r_t r;
  longint unsigned at;
  longint unsigned shown;
  bit first;
} deliver_r_t;

typedef struct packed {
  axi_b_t b;
  longint unsigned at;
} deliver_b_t;

typedef struct packed {
  axi_id_t id;
  logic [127:0] data;
  logic [1:0] resp;
  int beats;
  tag_e tag;
  int group;
  bit either;
  int serial;
  longint unsigned at;
} local_t;

typedef struct packed {
  longint unsigned at;
  int beats;
} voted_aw_t;

typedef struct packed {
  axi_ax_t ax;
  bit local_only;
  int beats;
  logic [127:0] data;
} vote_aw_t;

// One voted transfer, filled by each member in its own time
typedef struct packed {
  logic [AX_BITS-1:0] value0;
  logic [AX_BITS-1:0] value1;
  logic [AX_BITS-1:0] value2;
  logic [2:0] filled;
  longint unsigned first_hs;
  longint unsigned hs0;
  longint unsigned hs1;
  longint unsigned hs2;
  logic [2:0][1:0] core;
  bit at_port;
  bit local_only;
  bit decoded;
} vote_entry_t;

class pdl_scoreboard;
  pdl_ref_model model;
  pdl_targets targets;
  pdl_obs obs;

  // Core side
  core_read_t core_reads[NUM_CORES][$];
  core_write_t core_writes[NUM_CORES][$];

  // Port side
  expect_ax_t expect_ar[NUM_CORES][$];
  expect_ax_t expect_aw[NUM_CORES][$];
  expect_w_t expect_w[NUM_CORES][$];
  port_read_t port_reads[NUM_CORES][$];
  port_write_t port_writes[NUM_CORES][$];
  deliver_r_t deliver_r[NUM_CORES][$];
  deliver_b_t deliver_b[NUM_CORES][$];
  local_t local_r[NUM_CORES][$];
  local_t local_b[NUM_CORES][$];
  bit port_loose[NUM_CORES];
  longint unsigned aw_shown[NUM_CORES];
  longint unsigned ar_shown[NUM_CORES];
  longint unsigned w_shown[NUM_CORES];

  // Voted path, per port and channel (0 AR, 1 AW, 2 W)
  vote_entry_t votes[NUM_CORES][3][$];
  int vote_count[NUM_CORES][3][MAX_SLOTS];
  int vote_base[NUM_CORES][3];
  vote_aw_t vote_aws[NUM_CORES][$];
  int vote_w_waiting[NUM_CORES][$];
  axi_r_t recent_r[NUM_CORES][$];
  axi_b_t recent_b[NUM_CORES][$];
  bit resync[NUM_CORES];
  axi_r_t recent_local_r[NUM_CORES][$];
  axi_b_t recent_local_b[NUM_CORES][$];
  voted_aw_t voted_aw[NUM_CORES][$];
  int pending_w_beats[NUM_CORES];
  int w_either[NUM_CORES];
  axi_ax_t either_aw[NUM_CORES][$];

  // History for replication and comparison
  localparam int HIST = 8;
  axi_rsp_t rsp_hist[NUM_CORES][HIST];
  core_out_t out_hist[NUM_CORES][HIST];
  logic [3:0] irq_hist[NUM_CORES][HIST];
  logic [3:0] plat_hist[NUM_CORES][HIST];
  logic reset_hist[NUM_CORES][HIST];
  axi_addr_t vector_prev[NUM_CORES];
  axi_addr_t plat_vector_prev[NUM_CORES];
  logic [63:0] hart_prev[NUM_CORES];
  axi_req_t port_req_prev[NUM_CORES];
  axi_rsp_t port_rsp_prev[NUM_CORES];
  axi_req_t core_req_prev[NUM_CORES];
  axi_rsp_t core_rsp_prev[NUM_CORES];
  logic trigger_prev;
  logic plat_reset_prev[NUM_CORES];
  // The frame registers the warm reset requests at its boundary, so the model acts on the
  // value sampled one cycle earlier (0 in the first cycle after rst_ni)
  logic plat_reset_q[NUM_CORES];
  int plat_msip_quiet[NUM_CORES];
  longint unsigned member_until[NUM_CORES];
  logic rst_prev;
  bit started;
  bit started_once;
  int unsigned reset_edges;

  // Groups as seen by the comparison
  longint unsigned running_since[NUM_CORES];
  // Last slot-0 cycle in which an outvoted member still takes part in the vote
  longint unsigned outvoted_after[NUM_CORES];
  longint unsigned locked_until[NUM_CORES];
  bit diverged[NUM_GROUPS];
  longint unsigned drain_seen;
  longint unsigned last_arrival;
  longint unsigned exit_last_read[NUM_GROUPS];
  bit exit_measure[NUM_GROUPS];

  // Members of a dissolved group whose last locked outputs are still to be compared
  core_mask_t tail_live[NUM_GROUPS];
  int tail_size[NUM_GROUPS];
  int tail_slot[NUM_CORES];

  // Divergence injected by the test
  int injected_core;
  longint unsigned injected_at;
  longint unsigned divergence_seen;
  int divergence_slot;
  bit divergence_pending;
  string divergence_target;

  longint unsigned last_response[NUM_CORES];
  int early_beats[NUM_CORES];
  bit abandoned[NUM_CORES];
  longint unsigned local_r_done[NUM_CORES];
  longint unsigned exit_done;
  longint unsigned exit_shown[NUM_CORES];
  longint unsigned hold_from[NUM_CORES];
  longint unsigned last_accept[NUM_CORES][3];

  int unsigned transfers;
  int unsigned local_answers;
  int unsigned register_reads;

  function new(pdl_ref_model model, pdl_targets targets);
    this.model = model;
    this.targets = targets;
    model.sb = this;
    injected_core = -1;
    clear_all();
    for (int c = 0; c < NUM_CORES; c++) plat_reset_q[c] = 0;
  endfunction

  function void clear_all();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_reads[c].delete();
      core_writes[c].delete();
      expect_ar[c].delete();
      expect_aw[c].delete();
      expect_w[c].delete();
      port_reads[c].delete();
      port_writes[c].delete();
      deliver_r[c].delete();
      deliver_b[c].delete();
      local_r[c].delete();
      local_b[c].delete();
      port_loose[c] = 0;
      w_either[c] = 0;
      either_aw[c].delete();
      resync[c] = 0;
      recent_r[c].delete();
      recent_local_r[c].delete();
      recent_local_b[c].delete();
      recent_b[c].delete();
      running_since[c] = 0;
      outvoted_after[c] = '1;
      locked_until[c] = '1;
      last_response[c] = 0;
      hold_from[c] = '1;
      early_beats[c] = 0;
      plat_msip_quiet[c] = 0;
      for (int ch = 0; ch < 3; ch++) clear_votes(c, ch);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      diverged[g] = 0;
      exit_measure[g] = 0;
      tail_live[g] = '0;
    end
    exit_group = -1;
    divergence_pending = 0;
  endfunction

  function void clear_votes(int p, int ch);
    if (ch == 1) vote_aws[p].delete();
    if (ch == 2) vote_w_waiting[p].delete();
    if (ch == 1) voted_aw[p].delete();
    if (ch == 1) pending_w_beats[p] = 0;
    votes[p][ch].delete();
    vote_base[p][ch] = 0;
    for (int s = 0; s < MAX_SLOTS; s++) vote_count[p][ch][s] = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Calls from the model

  function void push_local_r(int p, axi_id_t id, logic [127:0] data, logic [1:0] resp, int beats,
                             tag_e tag, int group = -1);
    local_t item;
    item = '0;
    item.id = id;
    item.data = data;
    item.resp = resp;
    item.beats = beats;
    item.tag = tag;
    item.group = group;
    item.at = cycle;
    local_r[p].push_back(item);
  endfunction

  function void push_local_b(int p, axi_id_t id, logic [1:0] resp, tag_e tag, bit either = 0,
                             int serial = 0);
    local_t item;
    item = '0;
    item.id = id;
    item.resp = resp;
    item.beats = 1;
    item.tag = tag;
    item.group = -1;
    item.either = either;
    item.serial = serial;
    item.at = cycle;
    local_b[p].push_back(item);
  endfunction

  function void drop_local(int p);
    local_r[p].delete();
    local_b[p].delete();
  endfunction

  // A core goes to warm reset: what it had outstanding is sunk, and the port it drives is flushed
  // unless the core alone is isolated from a group that goes on
  function void member_reset(int c, longint unsigned now);
    int g;
    core_reads[c].delete();
    core_writes[c].delete();
    early_beats[c] = 0;
    g = model.core_group[c];
    if (!model.member[c] || g < 0 || model.released[c]) begin
      flush_port(c);
      return;
    end
    if (model.reaction_pending[c] && model.group_state[g] != GROUP_SAFE) model.outvote_landed(c, now);
    if (model.isolated[c]) return;

    // After the SUCCESS answer the released owner's port is free and is not flushed
    if (model.exit_released[g][model.group_port[g]]) return;
    flush_port(model.group_port[g]);
  endfunction

  function void flush_port(int p);
    w_either[p] = 0;
    either_aw[p].delete();
    for (int i = 0; i < port_reads[p].size(); i++) port_reads[p][i].sink = 1;
    for (int i = 0; i < port_writes[p].size(); i++) port_writes[p][i].sink = 1;
    for (int i = 0; i < expect_aw[p].size(); i++) expect_aw[p][i].sink = 1;
    expect_ar[p].delete();
    deliver_r[p].delete();
    deliver_b[p].delete();
    local_r[p].delete();
    local_b[p].delete();
    for (int ch = 0; ch < 3; ch++) clear_votes(p, ch);
    port_loose[p] = 1;
  endfunction

  // In a join's drain a local write answer still owed to its core, with every W beat taken,
  // waits for nothing at the interconnect, and the reset step drops it
  function bit port_idle(int p, bit drain = 0);
    int g;
    if (core_reads[p].size() != 0 || core_writes[p].size() != 0) begin
      // a held JOIN read does not keep the port busy
      foreach (core_reads[p][i]) if (core_reads[p][i].tag != TAG_JOIN) return 0;
      foreach (core_writes[p][i])
        if (!drain || core_writes[p][i].kind != KIND_LOCAL || core_writes[p][i].aw_pending ||
            core_writes[p][i].beats <= int'(core_writes[p][i].aw.len))
          return 0;
    end
    if (port_reads[p].size() != 0 || port_writes[p].size() != 0) return 0;
    if (expect_aw[p].size() != 0 || expect_w[p].size() != 0 || expect_ar[p].size() != 0) return 0;

    // A voted request presented at the port and not yet taken is outstanding too
    if (obs.port_req[p].ar_valid || obs.port_req[p].aw_valid || obs.port_req[p].w_valid) return 0;
    g = model.port_group(p);
    if (g >= 0) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (!model.group_members[g][c] || c == p) continue;
        foreach (core_reads[c][i]) if (core_reads[c][i].tag != TAG_JOIN) return 0;
        if (core_writes[c].size() != 0) return 0;
      end
    end
    return 1;
  endfunction

  // The group's EXIT answer is presented to the first live member in this cycle
  function bit exit_answer_presented(int g);
    int p;
    int c;
    p = model.group_port[g];
    if (!model.exit_deciding[g] || local_r[p].size() == 0 || local_r[p][0].tag != TAG_EXIT) return 0;
    c = port_core(p);
    return obs.core_rsp[c].r_valid === 1'b1 && obs.core_rsp[c].r.id == local_r[p][0].id;
  endfunction

  // Every live member has arrived and the group's EXIT read is next to be answered at its port,
  // with no read at the interconnect, on its way there or still to reach the core, and no answer
  // shown yet. The specification lets nothing else hold the answer.
  function bit exit_answer_free(int g);
    int p;
    int c;
    p = model.group_port[g];
    c = port_core(p);
    if (!model.exit_deciding[g] || model.exit_success[g] || port_loose[p]) return 0;
    if (local_r[p].size() == 0 || local_r[p][0].tag != TAG_EXIT || local_r[p][0].group != g)
      return 0;
    if (core_reads[c].size() == 0 || core_reads[c][0].tag != TAG_EXIT) return 0;
    if (port_reads[p].size() != 0 || expect_ar[p].size() != 0 || deliver_r[p].size() != 0 ||
        obs.port_req[p].ar_valid)
      return 0;
    foreach (votes[p][0][i]) if (!votes[p][0][i].at_port && !votes[p][0][i].local_only) return 0;
    return !exit_answer_presented(g);
  endfunction

  // Transfers of a group other than its own EXIT reads
  function int group_outstanding(int g);
    int count;
    int p;
    count = 0;
    p = model.group_port[g];
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!model.group_members[g][c]) continue;
      foreach (core_reads[c][i]) if (core_reads[c][i].tag != TAG_EXIT) count++;
      count += core_writes[c].size();
    end
    count += port_reads[p].size() + port_writes[p].size();
    count += int'(obs.port_req[p].aw_valid) + int'(obs.port_req[p].ar_valid) +
        int'(obs.port_req[p].w_valid);
    return count;
  endfunction

  function void note_drain(longint unsigned now, longint unsigned arrival);
    drain_seen = now;
    last_arrival = arrival;
  endfunction

  function void note_reset_step(int g, longint unsigned now);
    tb_info($sformatf("group %0d reset step %0d cycles after the drain", g, now - drain_seen));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Helpers

  function int hist_index(longint unsigned when);
    return int'(when % HIST);
  endfunction

  // A group's access decodes with the base in force at its handover in slot-0 time, which a
  // WIN_BASE write may have changed before a later member's copy or the vote. One previous base
  // is enough because slot time lags by two cycles at most and APB access phases are at least
  // two cycles apart, so only the latest write can fall between the two.
  function granule_t base_at(longint unsigned handed);
    return (handed <= win_changed) ? win_base_previous : model.win_base;
  endfunction

  function bit window_at(axi_addr_t addr, longint unsigned handed);
    return addr[AXI_ADDR_W-1:12] == base_at(handed);
  endfunction

  // Slot-0 time of a core's own handover: a member hands its copy over one cycle per slot late
  function longint unsigned group_handover(int c, longint unsigned now);
    if (!model.member[c] || model.released[c] || model.core_group[c] < 0) return now;
    return now - longint'(model.core_slot[c]);
  endfunction

  function longint unsigned vote_handed(int p, int ch, int index);
    vote_entry_t e;
    longint unsigned handed;
    e = votes[p][ch][index];
    handed = '1;
    if (e.filled[0] && e.hs0 < handed) handed = e.hs0;
    if (e.filled[1] && e.hs1 < handed) handed = e.hs1;
    if (e.filled[2] && e.hs2 < handed) handed = e.hs2;
    return handed;
  endfunction

  function tag_e window_tag(axi_ax_t ax, bit write);
    logic [11:0] offset;
    offset = {ax.addr[11:3], 3'b000};
    if (ax.len != 0 || ax.size > 3) return TAG_WINDOW;
    if (!write && offset == WIN_OFS_JOIN) return TAG_JOIN;
    if (!write && offset == WIN_OFS_EXIT) return TAG_EXIT;
    if (!write && offset == WIN_OFS_STATUS) return TAG_STATUS;
    if (write && offset == WIN_OFS_REQUEST) return TAG_REQUEST;
    if (write && offset == WIN_OFS_SELFTEST) return TAG_SELFTEST;
    return TAG_WINDOW;
  endfunction

  // The core whose view the port answers: the free owner or the group's lowest live slot
  function int port_core(int p);
    int g;
    int best;
    g = model.port_group(p);
    if (g < 0 || !model.port_is_group(p)) return p;
    best = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!model.group_members[g][c] || !model.group_live[g][c] || model.released[c]) continue;
      if (best < 0 || model.core_slot[c] < model.core_slot[best]) best = c;
    end
    return best < 0 ? p : best;
  endfunction

  // Port a core's own transfers reach, or -1 when they are only compared
  function int drives_port(int c);
    int g;
    if (!model.member[c] || model.released[c]) return c;
    g = model.core_group[c];
    if (g < 0) return c;
    if (model.group_size[g] == 3) return -1;
    return (port_core(model.group_port[g]) == c) ? model.group_port[g] : -1;
  endfunction

  // A pair checker whose outputs differ from the leader's of two cycles before, seen here
  // ahead of the comparison of the same cycle
  function bit checker_diverging(int c, longint unsigned now);
    int g;
    int leader;
    g = model.core_group[c];
    if (!model.member[c] || g < 0 || model.released[c] || model.group_size[g] != 2 ||
        model.core_slot[c] != 2 || !(model.group_state[g] inside {GROUP_LOCKED, GROUP_EXIT}))
      return 0;
    leader = port_core(model.group_port[g]);
    if (leader == c || !running(c, now) || !running(leader, now - 2)) return 0;
    return gated(c) != out_hist[leader][hist_index(now-2)];
  endfunction

  function bit outvoted_member(int c);
    int g;
    g = model.core_group[c];
    return model.member[c] && g >= 0 && !model.released[c] && !model.group_live[g][c];
  endfunction

  function bit voted_member(int c);
    int g;
    g = model.core_group[c];
    return model.member[c] && g >= 0 && model.group_size[g] == 3 && !model.released[c] &&
        model.group_live[g][c];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Every cycle

  function void sample(pdl_obs o, longint unsigned now);
    obs = o;
    if (o.rst_ni !== 1'b1) begin
      reset_cycle(now);
      return;
    end
    if (!started || rst_prev !== 1'b1) begin
      if (started_once && reset_edges == 1) model.race_seen(RANDOM_RACE_SHORT_RESET);
      started = 1;
      started_once = 1;
      reset_edges = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        model.platform_request[c] = plat_reset_q[c];
        plat_reset_prev[c] = plat_reset_q[c];
      end
      model.frame_released(now);
    end

    platform_events(now);
    for (int c = 0; c < NUM_CORES; c++)
      if (obs.core_reset[c] === 1'b1 && reset_hist[c][hist_index(now-1)] === 1'b0)
        member_reset(c, now);
    for (int c = 0; c < NUM_CORES; c++) firewall_decisions(c, now);
    for (int c = 0; c < NUM_CORES; c++) core_requests(c, now);
    for (int p = 0; p < NUM_CORES; p++) port_requests(p, now);
    for (int p = 0; p < NUM_CORES; p++) port_responses(p, now);
    for (int c = 0; c < NUM_CORES; c++) core_responses(c, now);
    for (int p = 0; p < NUM_CORES; p++) same_cycle_check(p, now);
    apb_monitor(now);
    replication(now);
    rules(now);
    model.tick(now);
    pins(now);
    remember(now);
    for (int c = 0; c < NUM_CORES; c++) plat_reset_q[c] = obs.plat_reset[c];
  endfunction

  function void reset_cycle(longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (obs.core_rsp[c].aw_ready || obs.core_rsp[c].w_ready || obs.core_rsp[c].ar_ready ||
          obs.core_rsp[c].r_valid || obs.core_rsp[c].b_valid)
        tb_error($sformatf("core %0d side valid or ready high during rst_ni", c));
      if (obs.port_req[c].aw_valid || obs.port_req[c].w_valid || obs.port_req[c].ar_valid ||
          obs.port_req[c].r_ready || obs.port_req[c].b_ready)
        tb_error($sformatf("port %0d valid or ready high during rst_ni", c));
      if (obs.core_reset[c] !== 1'b1)
        tb_error($sformatf("core %0d not held in warm reset during rst_ni", c));
    end
    model.power_reset(now);
    reset_edges++;
    clear_all();
    for (int c = 0; c < NUM_CORES; c++) abandoned[c] = 1;
    rst_prev = 0;
    started = 0;
    remember(now);
    for (int c = 0; c < NUM_CORES; c++) plat_reset_q[c] = 0;
  endfunction

  function void platform_events(longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      model.platform_request[c] = plat_reset_q[c];
      if (plat_reset_q[c] !== plat_reset_prev[c]) model.platform_reset(c, plat_reset_q[c], now);
      plat_msip_quiet[c] = obs.plat_msip[c] ? 0 : plat_msip_quiet[c] + 1;
    end
    // The edge is first sampled high in this cycle, and the second synchronizer flop makes the
    // request in the next
    if (obs.trigger === 1'b1 && trigger_prev !== 1'b1 && model.trigger_enable)
      model.queue_request(SRC_TRIGGER, model.trigger_size, -1, 0, now + 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APB

  function void apb_monitor(longint unsigned now);
    reg_predict_t p;
    bit slverr;
    bit slverr_free;
    logic [11:0] addr;
    if (!(obs.apb_req.psel && obs.apb_req.penable && obs.apb_rsp.pready)) return;
    addr = {obs.apb_req.paddr[11:2], 2'b00};
    if (!obs.apb_req.pwrite) begin
      register_reads++;

      // Reads that tell the model what the specification leaves open
      if (addr inside {12'h0C0, 12'h0C4}) model.fw_read(obs.apb_rsp.prdata[0], now);
      if (addr inside {12'h024, 12'h028, 12'h02C}) model.group_number_read(addr, obs.apb_rsp.prdata);
      if (addr == 12'h0A4) model.cst_read(obs.apb_rsp.prdata, now);
      p = model.read_register(addr, now);
      if (addr == 12'h0A4) p = cst_status(p, now);
      if (!p.slverr_free && obs.apb_rsp.pslverr !== p.slverr)
        tb_error($sformatf("APB read %h: PSLVERR %b, expected %b", obs.apb_req.paddr,
                           obs.apb_rsp.pslverr, p.slverr));
      if (p.use_range) begin
        if (obs.apb_rsp.prdata < p.low || obs.apb_rsp.prdata > p.high)
          tb_error($sformatf("APB read %h: %0d outside %0d..%0d", obs.apb_req.paddr,
                             obs.apb_rsp.prdata, p.low, p.high));
      end else if (((obs.apb_rsp.prdata ^ p.value) & p.mask) != 0) begin
        tb_error($sformatf("APB read %h: %h, expected %h (mask %h)", obs.apb_req.paddr,
                           obs.apb_rsp.prdata, p.value, p.mask));
      end
    end else begin
      slverr = model.write_register(addr, obs.apb_req.pwdata, obs.apb_req.pstrb, now,
                                    slverr_free);
      if (!slverr_free && obs.apb_rsp.pslverr !== slverr)
        tb_error($sformatf("APB write %h = %h: PSLVERR %b, expected %b", obs.apb_req.paddr,
                           obs.apb_req.pwdata, obs.apb_rsp.pslverr, slverr));
    end
  endfunction

  // The self-test runs two cycles per compared bit; its end is read from the register
  function reg_predict_t cst_status(reg_predict_t p, longint unsigned now);
    if (!model.cst_busy) return p;
    if (!obs.apb_rsp.prdata[0]) begin
      if (now - model.cst_start_at < 2 * CMP_W - 4)
        tb_error($sformatf("comparator self-test finished after %0d cycles, %0d bits to walk",
                           now - model.cst_start_at, CMP_W));
      model.cst_finished(obs.apb_rsp.prdata[1], obs.apb_rsp.prdata[2], now);
      p.value = {28'h0, model.cst_refused, 1'b0, 1'b1, 1'b0};
      p.mask = '1;
    end else begin
      if (now > model.cst_start_at + 701)
        tb_error($sformatf("comparator self-test still busy %0d cycles after its start",
                           now - model.cst_start_at));
      p.value = {28'h0, model.cst_refused, 1'b0, 1'b0, 1'b1};
      p.mask = '1;
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Requests at the cores

  function void core_requests(int c, longint unsigned now);
    axi_req_t req;
    axi_rsp_t rsp;
    int p;
    bit voted;
    req = obs.core_req[c];
    rsp = obs.core_rsp[c];
    if (now >= hold_from[c] && ((req.ar_valid && rsp.ar_ready) || (req.aw_valid && rsp.aw_ready) ||
                                (req.w_valid && rsp.w_ready)))
      tb_error($sformatf("core %0d: request taken after the drain completed", c));
    p = drives_port(c);
    voted = voted_member(c);

    // An outvoted member, or one of a group that diverged, runs on until its warm reset, and
    // what it hands over in the meantime follows inputs that no longer match its own requests
    if (outvoted_member(c) || (model.member[c] && model.core_group[c] >= 0 && !model.released[c] &&
                               diverged[model.core_group[c]] && drives_port(c) < 0) ||
        checker_diverging(c, now))
      return;

    if (req.ar_valid && rsp.ar_ready) begin
      core_read_t item;
      item = '0;
      item.id = req.ar.id;
      item.beats = int'(req.ar.len) + 1;
      item.hs = now;
      if (window_at(req.ar.addr, group_handover(c, now))) begin
        item.kind = KIND_LOCAL;
        item.tag = window_tag(req.ar, 0);
        if (p >= 0) model.window_access(p, req.ar, 0, 0, now);
        if (item.tag == TAG_EXIT && model.member[c]) begin
          model.exit_arrival(c, now);
          if (model.core_group[c] >= 0) exit_last_read[model.core_group[c]] = now;
        end
      end else begin
        item.kind = KIND_PORT;
        if (p >= 0) begin
          expect_ax_t e;
          e = '0;
          e.ax = req.ar;
          e.hs = now;
          expect_ar[p].push_back(e);
        end
      end
      if (voted) vote_fill(model.group_port[model.core_group[c]], 0, model.core_slot[c],
                           AX_BITS'(req.ar), now, c);
      if (model.member[c] && model.core_group[c] >= 0 && !model.released[c] &&
          diverged[model.core_group[c]])
        item.kind = KIND_ANY;
      core_reads[c].push_back(item);
      transfers++;
    end

    if (req.aw_valid && rsp.aw_ready) begin
      core_write_t item;
      int pending_index;
      item = '0;
      item.aw = req.aw;
      item.hs = now;
      pending_index = -1;
      foreach (core_writes[c][i]) if (core_writes[c][i].aw_pending) begin
        pending_index = i;
        break;
      end
      if (pending_index >= 0) begin
        item.beats = core_writes[c][pending_index].beats;
        item.data = core_writes[c][pending_index].data;
      end else if (early_beats[c] > 0) begin
        item.beats = (early_beats[c] > int'(req.aw.len) + 1) ? int'(req.aw.len) + 1 : early_beats[c];
        early_beats[c] -= item.beats;
      end
      if (window_at(req.aw.addr, group_handover(c, now))) begin
        item.kind = KIND_LOCAL;
        item.tag = window_tag(req.aw, 1);
      end else if (p >= 0 && !model.port_is_group(p)) begin
        item.kind = KIND_DECIDE;
      end else if (p >= 0) begin
        expect_ax_t e;
        item.kind = KIND_PORT;
        e = '0;
        e.ax = req.aw;
        e.hs = now;
        expect_aw[p].push_back(e);
      end else item.kind = KIND_PORT;
      if (voted) vote_fill(model.group_port[model.core_group[c]], 1, model.core_slot[c],
                           AX_BITS'(req.aw), now, c);
      if (pending_index >= 0) core_writes[c][pending_index] = item;
      else core_writes[c].push_back(item);
      transfers++;
    end

    if (req.w_valid && rsp.w_ready) begin
      int k;
      k = -1;
      for (int i = 0; i < core_writes[c].size(); i++) begin
        if (core_writes[c][i].beats <= int'(core_writes[c][i].aw.len)) begin
          k = i;
          break;
        end
      end
      if (voted) vote_fill(model.group_port[model.core_group[c]], 2, model.core_slot[c],
                           AX_BITS'(req.w), now, c);

      // A W beat ahead of its AW: taken only while that AW is presented, except by the credits
      // of the voted path
      if (k < 0 && voted) begin
        early_beats[c]++;
      end else if (k < 0 && req.aw_valid && (p != c || model.port_is_group(p))) begin
        core_write_t item;
        item = '0;
        item.aw = req.aw;
        item.hs = now;
        item.aw_pending = 1;
        if (window_at(req.aw.addr, group_handover(c, now))) begin
          item.kind = KIND_LOCAL;
          item.tag = window_tag(req.aw, 1);
        end else item.kind = KIND_PORT;
        core_writes[c].push_back(item);
        k = core_writes[c].size() - 1;
      end
      if (k < 0 && !voted) begin
        tb_error($sformatf("core %0d: W beat taken before its AW was accepted or presented", c));
      end else if (k >= 0) begin
        if (p >= 0 && !model.port_is_group(p) && !voted &&
            (core_writes[c][k].kind == KIND_DECIDE ||
             (core_writes[c][k].kind == KIND_PORT && now < core_writes[c][k].hs + 3)))
          tb_error($sformatf("core %0d: W beat taken %0d cycles after its AW, inside the firewall stage",
                             c, now - core_writes[c][k].hs));
        if (core_writes[c][k].beats == 0) core_writes[c][k].data = req.w.data;
        core_writes[c][k].beats++;
        if (req.w.last != (core_writes[c][k].beats == int'(core_writes[c][k].aw.len) + 1))
          tb_info($sformatf("core %0d: WLAST %b on beat %0d", c, req.w.last,
                            core_writes[c][k].beats));
        if (core_writes[c][k].kind == KIND_PORT && p >= 0 && !voted) begin
          expect_w_t e;
          e = '0;
          e.w = req.w;
          e.hs = now;
          expect_w[p].push_back(e);
        end
        if (core_writes[c][k].beats == int'(core_writes[c][k].aw.len) + 1 && p >= 0 && !voted) begin
          if (core_writes[c][k].kind == KIND_LOCAL)
            model.window_access(p, core_writes[c][k].aw, 1, core_writes[c][k].data, now);
          else if (core_writes[c][k].kind == KIND_REFUSED)
            push_local_b(p, core_writes[c][k].aw.id, AXI_RESP_SLVERR, TAG_NONE);
        end
      end
    end
  endfunction

  // A free port decides an AW in the third cycle of its firewall stage. The set in force is
  // the one of the handshake cycle, or either set when a copy fell in the two cycles after it.
  function void firewall_decisions(int c, longint unsigned now);
    for (int i = 0; i < core_writes[c].size(); i++) begin
      core_write_t item;
      item = core_writes[c][i];
      if (item.kind != KIND_DECIDE || item.hs + 2 > now) continue;
      case (model.firewall(c, item.aw.addr, item.hs))
        pdl_ref_model::FW_REFUSE: core_writes[c][i].kind = KIND_REFUSED;
        pdl_ref_model::FW_EITHER: begin
          // Either decision is right: the AW may show at the port or be answered locally
          expect_ax_t e;
          core_writes[c][i].kind = KIND_ANY;
          e = '0;
          e.ax = item.aw;
          e.hs = item.hs;
          e.sink = 1;
          expect_aw[c].push_back(e);
          either_aw[c].push_back(item.aw);
          w_either[c] += int'(item.aw.len) + 1;
        end
        default: begin
          expect_ax_t e;
          core_writes[c][i].kind = KIND_PORT;
          e = '0;
          e.ax = item.aw;
          e.hs = item.hs;
          expect_aw[c].push_back(e);
        end
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Voted path

  function void vote_fill(int p, int ch, int slot, logic [AX_BITS-1:0] value, longint unsigned now,
                          int core);
    int index;
    vote_entry_t entry;
    index = vote_count[p][ch][slot] - vote_base[p][ch];
    vote_count[p][ch][slot]++;
    while (votes[p][ch].size() <= index) begin
      entry = '0;
      votes[p][ch].push_back(entry);
    end
    if (index < 0) return;
    case (slot)
      0: begin
        votes[p][ch][index].value0 = value;
        votes[p][ch][index].hs0 = now;
      end
      1: begin
        votes[p][ch][index].value1 = value;
        votes[p][ch][index].hs1 = now - 1;
      end
      default: begin
        votes[p][ch][index].value2 = value;
        votes[p][ch][index].hs2 = now - 2;
      end
    endcase
    if (votes[p][ch][index].filled == 0) votes[p][ch][index].first_hs = now;
    votes[p][ch][index].filled[slot] = 1;
    votes[p][ch][index].core[slot] = 2'(core);
    vote_decode(p, ch, index, now);
  endfunction

  function bit vote_value(int p, int ch, int index, output logic [AX_BITS-1:0] value);
    vote_entry_t e;
    e = votes[p][ch][index];
    if (e.filled[0] && e.filled[1] && e.value0 == e.value1) value = e.value0;
    else if (e.filled[0] && e.filled[2] && e.value0 == e.value2) value = e.value0;
    else if (e.filled[1] && e.filled[2] && e.value1 == e.value2) value = e.value1;
    else return 0;
    return 1;
  endfunction

  // Once two members agree, a window access is decoded from the voted value. W beats belong to
  // the voted AWs in order, so beats of a window write are known to stay local.
  function void vote_decode(int p, int ch, int index, longint unsigned now);
    logic [AX_BITS-1:0] value;
    axi_ax_t ax;
    vote_aw_t owner;
    if (votes[p][ch].size() <= index || votes[p][ch][index].decoded ||
        !vote_value(p, ch, index, value))
      return;
    votes[p][ch][index].decoded = 1;
    if (ch == 2) begin
      axi_w_t w;
      w = axi_w_t'(value);
      if (vote_aws[p].size() == 0) begin
        vote_w_waiting[p].push_back(vote_base[p][ch] + index);
        return;
      end
      if (vote_aws[p][0].beats == 0) vote_aws[p][0].data = w.data;
      vote_aws[p][0].beats++;
      if (vote_aws[p][0].local_only) votes[p][ch][index].local_only = 1;
      if (vote_aws[p][0].beats == int'(vote_aws[p][0].ax.len) + 1) begin
        owner = vote_aws[p].pop_front();
        if (owner.local_only) model.window_access(p, owner.ax, 1, owner.data, now);
      end
      vote_trim(p, ch);
      return;
    end
    ax = axi_ax_t'(value);
    if (ch == 1) begin
      owner = '0;
      owner.ax = ax;
      owner.local_only = window_at(ax.addr, vote_handed(p, ch, index));
      vote_aws[p].push_back(owner);

      // W beats that were voted before this AW belong to it
      while (vote_w_waiting[p].size() > 0 && vote_aws[p].size() > 0) begin
        int w_index;
        axi_w_t w;
        logic [AX_BITS-1:0] w_value;
        w_index = vote_w_waiting[p].pop_front() - vote_base[p][2];
        if (w_index < 0 || w_index >= votes[p][2].size()) continue;
        void'(vote_value(p, 2, w_index, w_value));
        w = axi_w_t'(w_value);
        if (vote_aws[p][0].beats == 0) vote_aws[p][0].data = w.data;
        vote_aws[p][0].beats++;
        if (vote_aws[p][0].local_only) votes[p][2][w_index].local_only = 1;
        if (vote_aws[p][0].beats == int'(vote_aws[p][0].ax.len) + 1) begin
          vote_aw_t done;
          done = vote_aws[p].pop_front();
          if (done.local_only) model.window_access(p, done.ax, 1, done.data, now);
        end
      end
      vote_trim(p, 2);
    end
    if (!window_at(ax.addr, vote_handed(p, ch, index))) return;
    votes[p][ch][index].local_only = 1;
    if (ch == 0) model.window_access(p, ax, 0, 0, now);
    vote_trim(p, ch);
  endfunction

  // A port handshake on the voted path: the next entry that leaves through the port
  function void vote_port(int p, int ch, logic [AX_BITS-1:0] seen, longint unsigned shown,
                          longint unsigned now);
    logic [AX_BITS-1:0] value;

    // After a flush the port only completes what it had presented
    if (port_loose[p]) return;
    for (int i = 0; i < votes[p][ch].size(); i++) begin
      if (votes[p][ch][i].at_port || votes[p][ch][i].local_only) continue;
      if (!vote_value(p, ch, i, value)) begin
        tb_error($sformatf("port %0d: voted %s left without two agreeing members (filled %b)", p,
                           ch == 0 ? "AR" : ch == 1 ? "AW" : "W", votes[p][ch][i].filled));
        votes[p][ch][i].at_port = 1;
        return;
      end
      if (value != seen)
        tb_error($sformatf("port %0d: voted %s differs from the majority", p,
                           ch == 0 ? "AR" : ch == 1 ? "AW" : "W"));
      votes[p][ch][i].at_port = 1;
      begin
        longint unsigned ready_at;
        longint unsigned handed;
        vote_entry_t e;

        // Handover in the time of slot 0, by the members that agree on the voted value and
        // still take part in the vote (a member is masked from the cycle after it is named)
        e = votes[p][ch][i];
        handed = '1;
        if (e.filled[0] && e.value0 == value && e.hs0 < handed && e.hs0 <= outvoted_after[e.core[0]])
          handed = e.hs0;
        if (e.filled[1] && e.value1 == value && e.hs1 < handed && e.hs1 <= outvoted_after[e.core[1]])
          handed = e.hs1;
        if (e.filled[2] && e.value2 == value && e.hs2 < handed && e.hs2 <= outvoted_after[e.core[2]])
          handed = e.hs2;
        votes[p][ch][i].first_hs = handed;
        ready_at = handed + 5;

        // A W beat also waits until its AW is presented at the port
        if (ch == 2) begin
          longint unsigned aw_at;
          if (voted_aw[p].size() > 0) aw_at = voted_aw[p][0].at;
          else if (obs.port_req[p].aw_valid) aw_at = aw_shown[p];
          else begin
            tb_error($sformatf("port %0d: voted W beat presented before its AW", p));
            aw_at = 0;
          end
          if (aw_at > ready_at) ready_at = aw_at;

          // Bursts are told apart by WLAST, and a burst that ends ahead of its AW is counted
          if (voted_aw[p].size() > 0) begin
            if (seen[0]) void'(voted_aw[p].pop_front());
          end else if (seen[0]) pending_w_beats[p]++;
        end
        if (ch == 0 && handed <= local_r_done[p]) begin
          // Held behind a window read of the group, so the hold and not the voted path set the time
        end else if (last_accept[p][ch] + 1 > ready_at) begin
          if (shown > last_accept[p][ch] + 1)
            tb_error($sformatf("port %0d: voted request presented %0d cycles after the one ahead",
                               p, shown - last_accept[p][ch]));
          targets.record("voted_latency", 5 + longint'(shown) - longint'(last_accept[p][ch] + 1));
        end else begin
          targets.record("voted_latency", longint'(shown) - longint'(ready_at) + 5);
        end
      end
      last_accept[p][ch] = now;
      vote_trim(p, ch);
      return;
    end
    if (!port_loose[p])
      tb_error($sformatf("port %0d: voted %s with no member request", p,
                         ch == 0 ? "AR" : ch == 1 ? "AW" : "W"));
  endfunction

  function void vote_trim(int p, int ch);
    int g;
    core_mask_t live;
    g = model.port_group(p);
    while (votes[p][ch].size() > 0 && (votes[p][ch][0].at_port || votes[p][ch][0].local_only)) begin
      logic [2:0] need;
      need = 0;
      if (g >= 0)
        for (int c = 0; c < NUM_CORES; c++)
          if (model.group_members[g][c] && model.group_live[g][c]) need[model.core_slot[c]] = 1;
      if ((votes[p][ch][0].filled & need) != need) break;
      void'(votes[p][ch].pop_front());
      vote_base[p][ch]++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Requests at the ports

  // Position of the first expected AW equal to the one at the port, behind dropped ones
  function int aw_match(int p, axi_ax_t aw);
    foreach (expect_aw[p][i]) begin
      if (expect_aw[p][i].ax == aw) return i;
      if (!expect_aw[p][i].sink) return -1;
    end
    return -1;
  endfunction

  function bit stalled_copy_ar(int p);
    return port_req_prev[p].ar_valid && !port_rsp_prev[p].ar_ready &&
        port_req_prev[p].ar == obs.port_req[p].ar;
  endfunction

  function bit stalled_copy_aw(int p);
    return port_req_prev[p].aw_valid && !port_rsp_prev[p].aw_ready &&
        port_req_prev[p].aw == obs.port_req[p].aw;
  endfunction

  function bit stalled_copy_w(int p);
    return port_req_prev[p].w_valid && !port_rsp_prev[p].w_ready &&
        port_req_prev[p].w == obs.port_req[p].w;
  endfunction

  function void port_requests(int p, longint unsigned now);
    axi_req_t req;
    axi_rsp_t rsp;
    bit voted;
    bit leader;
    req = obs.port_req[p];
    rsp = obs.port_rsp[p];
    voted = model.port_voted(p);
    leader = model.port_is_group(p) && !voted;

    // First cycle each request is shown, for the latency figures
    if (req.ar_valid && !(port_req_prev[p].ar_valid && !port_rsp_prev[p].ar_ready)) ar_shown[p] = now;
    if (req.aw_valid && !(port_req_prev[p].aw_valid && !port_rsp_prev[p].aw_ready)) aw_shown[p] = now;
    if (req.w_valid && !(port_req_prev[p].w_valid && !port_rsp_prev[p].w_ready)) w_shown[p] = now;

    if (req.ar_valid && rsp.ar_ready) begin
      port_read_t item;
      item.id = req.ar.id;
      item.beats = int'(req.ar.len) + 1;
      item.sink = 0;
      if (voted) begin
        vote_port(p, 0, AX_BITS'(req.ar), ar_shown[p], now);
        item.sink = port_loose[p];
      end else if (expect_ar[p].size() > 0 && expect_ar[p][0].ax == req.ar) begin
        longint latency;
        latency = longint'(now) - longint'(expect_ar[p][0].hs);
        targets.record(leader ? "pair_leader_latency" : "free_read_latency", latency);
        void'(expect_ar[p].pop_front());
      end else if (stalled_copy_ar(p) || port_loose[p]) begin
        item.sink = 1;
      end else begin
        tb_error($sformatf("port %0d: AR %h id %0d that no core issued", p, req.ar.addr, req.ar.id));
        item.sink = 1;
      end
      port_reads[p].push_back(item);
    end

    if (req.aw_valid && rsp.aw_ready) begin
      port_write_t item;
      item.id = req.aw.id;
      item.sink = 0;
      if (voted) begin
        voted_aw_t entry;
        vote_port(p, 1, AX_BITS'(req.aw), aw_shown[p], now);
        item.sink = port_loose[p];
        entry.at = aw_shown[p];
        entry.beats = int'(req.aw.len) + 1;
        // A flush completes what the port had presented, and its bursts are not the members'
        if (port_loose[p]) ;
        else if (pending_w_beats[p] > 0) pending_w_beats[p]--;
        else voted_aw[p].push_back(entry);
      end else if ((port_loose[p] || expect_aw[p].size() > 0 && expect_aw[p][0].sink) &&
                   aw_match(p, req.aw) > 0) begin
        int k;
        k = aw_match(p, req.aw);
        for (int i = 0; i < k; i++) void'(expect_aw[p].pop_front());
      end
      if (voted) begin
      end else if (expect_aw[p].size() > 0 && expect_aw[p][0].ax == req.aw) begin
        longint latency;
        latency = longint'(aw_shown[p]) - longint'(expect_aw[p][0].hs);
        if (leader) targets.record("pair_leader_latency", longint'(now) - longint'(expect_aw[p][0].hs));
        else if (latency < 3)
          tb_error($sformatf("port %0d: free-core AW shown %0d cycles after its handshake", p,
                             latency));
        item.sink = expect_aw[p][0].sink;

        // A write the firewall let pass after all answers its core from the port
        foreach (either_aw[p][i])
          if (item.sink && either_aw[p][i] == req.aw) begin
            item.sink = 0;
            either_aw[p].delete(i);
            break;
          end
        void'(expect_aw[p].pop_front());
      end else if (stalled_copy_aw(p) || port_loose[p]) begin
        item.sink = 1;
      end else begin
        tb_error($sformatf("port %0d: AW %h id %0d that no core issued", p, req.aw.addr, req.aw.id));
        item.sink = 1;
      end
      port_writes[p].push_back(item);
    end

    if (req.w_valid && rsp.w_ready) begin
      if (voted) begin
        vote_port(p, 2, AX_BITS'(req.w), w_shown[p], now);
      end else if (expect_w[p].size() > 0 && expect_w[p][0].w == req.w) begin
        if (leader) targets.record("pair_leader_latency", longint'(now) - longint'(expect_w[p][0].hs));
        void'(expect_w[p].pop_front());
      end else if (w_either[p] > 0 && !port_loose[p]) begin
        w_either[p]--;
      end else if (port_loose[p]) begin
        if (req.w.strb != 0 && !stalled_copy_w(p))
          tb_error($sformatf("port %0d: W beat in a flush that is neither a copy nor empty", p));
      end else begin
        tb_error($sformatf("port %0d: W beat that no core issued", p));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Responses

  function void port_responses(int p, longint unsigned now);
    axi_req_t req;
    axi_rsp_t rsp;
    req = obs.port_req[p];
    rsp = obs.port_rsp[p];
    if (rsp.r_valid && req.r_ready) begin
      int k;
      k = -1;
      foreach (port_reads[p][i]) if (port_reads[p][i].id == rsp.r.id) begin
        k = i;
        break;
      end
      if (k < 0) begin
        if (!after_frame_reset(p, now))
          tb_error($sformatf("port %0d: R id %0d accepted with no read outstanding", p, rsp.r.id));
      end else begin
        bit sink;
        sink = port_reads[p][k].sink;
        port_reads[p][k].beats--;
        if (port_reads[p][k].beats == 0) port_reads[p].delete(k);
        if (!sink) begin
          deliver_r_t d;
          d.r = rsp.r;
          d.at = now;
          d.shown = 0;
          d.first = deliver_r[p].size() == 0;
          deliver_r[p].push_back(d);
        end
      end
    end
    if (rsp.b_valid && req.b_ready) begin
      int k;
      k = -1;
      foreach (port_writes[p][i]) if (port_writes[p][i].id == rsp.b.id) begin
        k = i;
        break;
      end
      if (k < 0) begin
        if (!after_frame_reset(p, now))
          tb_error($sformatf("port %0d: B id %0d accepted with no write outstanding", p, rsp.b.id));
      end else begin
        bit sink;
        sink = port_writes[p][k].sink;
        port_writes[p].delete(k);
        if (!sink) begin
          deliver_b_t d;
          d.b = rsp.b;
          d.at = now;
          deliver_b[p].push_back(d);
        end
      end
    end
    if (port_loose[p] && port_reads[p].size() == 0 && port_writes[p].size() == 0 &&
        !obs.port_req[p].aw_valid && !obs.port_req[p].w_valid && !obs.port_req[p].ar_valid &&
        !port_req_prev[p].aw_valid && !port_req_prev[p].w_valid && !port_req_prev[p].ar_valid) begin
      port_loose[p] = 0;
      for (int i = expect_aw[p].size() - 1; i >= 0; i--)
        if (expect_aw[p][i].sink) expect_aw[p].delete(i);
    end
  endfunction

  // Responses to transfers abandoned by rst_ni are sunk while the cores are still held
  function bit after_frame_reset(int p, longint unsigned now);
    return abandoned[p] && obs.core_reset[p] === 1'b1;
  endfunction

  function void core_responses(int c, longint unsigned now);
    axi_req_t req;
    axi_rsp_t rsp;
    int p;
    bit primary;
    bit loose_member;
    req = obs.core_req[c];
    rsp = obs.core_rsp[c];
    p = model.member[c] && model.core_group[c] >= 0 && !model.released[c] ?
        model.group_port[model.core_group[c]] : c;
    primary = port_core(p) == c;
    if (model.member[c] && model.core_group[c] >= 0 && !model.released[c] &&
        model.exit_success[model.core_group[c]])
      primary = 0;
    loose_member = model.member[c] && model.core_group[c] >= 0 && !model.released[c] &&
        (diverged[model.core_group[c]] || outvoted_member(c));

    // Member-0 view of a voted port sees beats at once
    if (primary && model.port_voted(p) && rsp.r_valid && deliver_r[p].size() > 0 &&
        deliver_r[p][0].shown == 0 && rsp.r == deliver_r[p][0].r) begin
      deliver_r[p][0].shown = now;
      if (deliver_r[p][0].first && model.core_slot[c] == 0)
        targets.record("voted_read_bypass", longint'(now) - longint'(deliver_r[p][0].at));
    end

    if ((rsp.r_valid && req.r_ready) || (rsp.b_valid && req.b_ready)) last_response[c] = now;

    // First cycle an EXIT answer is shown to the core
    if (rsp.r_valid && !(core_rsp_prev[c].r_valid && !core_req_prev[c].r_ready))
      foreach (core_reads[c][i])
        if (core_reads[c][i].tag == TAG_EXIT && core_reads[c][i].id == rsp.r.id) begin
          exit_shown[c] = now;
          break;
        end
    if (rsp.r_valid && req.r_ready) begin
      int k;
      k = -1;
      foreach (core_reads[c][i]) if (core_reads[c][i].id == rsp.r.id) begin
        k = i;
        break;
      end
      if (k < 0) begin
        if (!loose_member)
          tb_error($sformatf("core %0d: R id %0d with no read outstanding", c, rsp.r.id));
      end else begin
        core_read_t item;
        item = core_reads[c][k];
        core_reads[c][k].beats--;
        if (rsp.r.last != (core_reads[c][k].beats == 0) && !loose_member)
          tb_error($sformatf("core %0d: RLAST %b with %0d beats left", c, rsp.r.last,
                             core_reads[c][k].beats));
        if (core_reads[c][k].beats == 0) core_reads[c].delete(k);

        // An outvoted member left out of its group's exit may still take the answer's beat
        // from the voted path in its usual cycle, after the others dissolved the group
        if (primary && model.isolated[c] && item.tag == TAG_EXIT) begin
          tb_info($sformatf("core %0d took its EXIT answer after it was left out of the exit", c));
        end else if (primary) deliver_read(c, p, item, rsp.r, k, now);
        else if (item.tag == TAG_EXIT && rsp.r.data[63:0] == WIN_CODE_SUCCESS) begin
          int g;

          // A later member may take the answer before member 0 does, when member 0 holds
          // RREADY low, and is released all the same
          g = model.core_group[c];
          if (g >= 0 && !model.exit_success[g] && model.exit_deciding[g])
            void'(model.exit_answer_ok(g, rsp.r.data[63:0], now));
          model.exit_consumed(c, now);
        end
      end
    end

    if (rsp.b_valid && req.b_ready) begin
      int k;
      k = -1;
      foreach (core_writes[c][i])
        if (core_writes[c][i].aw.id == rsp.b.id && !core_writes[c][i].aw_pending &&
            (voted_member(c) || core_writes[c][i].beats == int'(core_writes[c][i].aw.len) + 1)) begin
          k = i;
          break;
        end
      if (k < 0) begin
        if (!loose_member)
          tb_error($sformatf("core %0d: B id %0d with no complete write outstanding", c, rsp.b.id));
      end else begin
        core_write_t item;
        item = core_writes[c][k];
        core_writes[c].delete(k);
        if (primary) deliver_write(c, p, item, rsp.b, k, now);
      end
    end
  endfunction

  // STATUS read while a join request waits to be decided: the call bit may show either way
  localparam logic [127:0] STATUS_CALL = {2{64'h200}};

  function void deliver_read(int c, int p, core_read_t item, axi_r_t r, int position,
                             longint unsigned now);
    if (item.kind == KIND_PORT && model.port_voted(p) && recent_r_match(p, r)) return;
    if (item.kind == KIND_PORT || (item.kind == KIND_ANY && deliver_r[p].size() > 0 &&
                                   deliver_r[p][0].r == r)) begin
      if (deliver_r[p].size() == 0) begin
        tb_error($sformatf("core %0d: R id %0d that the port did not deliver", c, r.id));
        return;
      end

      // A member that became the reference by an outvote may have taken beats in its own
      // time that the old reference had not taken yet
      if (resync[p] && deliver_r[p][0].r != r)
        for (int k = 1; k < deliver_r[p].size() && k < 4; k++)
          if (deliver_r[p][k].r == r) begin
            for (int i = 0; i < k; i++) void'(deliver_r[p].pop_front());
            break;
          end
      if (deliver_r[p][0].r != r)
        tb_error($sformatf("core %0d: R id %0d differs from the port's beat (id %0d)", c, r.id,
                           deliver_r[p][0].r.id));
      if (!model.port_voted(p))
        targets.record(model.port_is_group(p) ? "pair_leader_latency" : "free_read_latency",
                       longint'(now) - longint'(deliver_r[p][0].at));
      recent_r[p].push_back(deliver_r[p][0].r);
      if (recent_r[p].size() > 4) void'(recent_r[p].pop_front());
      void'(deliver_r[p].pop_front());
      return;
    end
    if (item.kind == KIND_ANY) return;

    // Local answer
    local_answers++;
    if (local_r[p].size() == 0) begin
      // A member that became the reference by an outvote may take an answer the old one took
      if (resync[p])
        foreach (recent_local_r[p][i])
          if (recent_local_r[p][i] == r) begin
            recent_local_r[p].delete(i);
            return;
          end
      tb_error($sformatf("core %0d: window answer id %0d that was not due (data %h)", c, r.id,
                         r.data[63:0]));
      return;
    end
    if (local_r[p][0].id != r.id || local_r[p][0].resp != r.resp)
      tb_error($sformatf("core %0d: window answer id %0d resp %0d, expected id %0d resp %0d", c,
                         r.id, r.resp, local_r[p][0].id, local_r[p][0].resp));
    if (local_r[p][0].tag == TAG_EXIT && local_r[p][0].group >= 0) begin
      if (r.data[127:64] != r.data[63:0])
        tb_error($sformatf("core %0d: EXIT answer halves differ", c));

      // A group error wins over an answer decided in its judgment cycle or later. The answer is
      // decided in the slot-0 cycle of the first live member's view.
      if (model.safe_judged_at[local_r[p][0].group] != 0 &&
          exit_shown[c] - model.core_slot[c] >= model.safe_judged_at[local_r[p][0].group])
        tb_error($sformatf("core %0d: EXIT answer decided in %0d, after the group error judged in %0d",
                           c, exit_shown[c] - model.core_slot[c],
                           model.safe_judged_at[local_r[p][0].group]));
      if (r.data[63:0] == WIN_CODE_SUCCESS && model.exit_success[local_r[p][0].group])
        model.exit_consumed(c, now);
      else if (model.exit_answer_ok(local_r[p][0].group, r.data[63:0], now) &&
               r.data[63:0] == WIN_CODE_SUCCESS)
        model.exit_consumed(c, now);
    end else if ((r.data ^ local_r[p][0].data) & ~(local_r[p][0].either ? STATUS_CALL : 128'h0)) begin
      tb_error($sformatf("core %0d: window answer data %h, expected %h", c, r.data,
                         local_r[p][0].data));
    end
    for (int i = 0; i < position; i++)
      if (core_reads[c][i].kind == KIND_PORT) begin
        tb_error($sformatf("core %0d: window answer overtook a read to the interconnect", c));
        break;
      end
    local_r[p][0].beats--;
    if (local_r[p][0].beats == 0) void'(local_r[p].pop_front());
    local_r_done[p] = now;
    recent_local_r[p].push_back(r);
    if (recent_local_r[p].size() > 4) void'(recent_local_r[p].pop_front());
  endfunction

  // After the voted reference member changes, the new one may still take beats the old one took
  function bit recent_r_match(int p, axi_r_t r);
    if (!resync[p]) return 0;
    if (deliver_r[p].size() > 0 && deliver_r[p][0].r == r) return 0;
    foreach (recent_r[p][i]) if (recent_r[p][i] == r) begin
      recent_r[p].delete(i);
      return 1;
    end
    return 0;
  endfunction

  function bit recent_b_match(int p, axi_b_t b);
    if (!resync[p]) return 0;
    if (deliver_b[p].size() > 0 && deliver_b[p][0].b == b) return 0;
    foreach (recent_b[p][i]) if (recent_b[p][i] == b) begin
      recent_b[p].delete(i);
      return 1;
    end
    return 0;
  endfunction

  function void deliver_write(int c, int p, core_write_t item, axi_b_t b, int position,
                              longint unsigned now);
    if (item.kind == KIND_PORT && model.port_voted(p) && recent_b_match(p, b)) return;
    if (item.kind == KIND_PORT || (item.kind == KIND_ANY && deliver_b[p].size() > 0 &&
                                   deliver_b[p][0].b == b)) begin
      if (deliver_b[p].size() == 0) begin
        tb_error($sformatf("core %0d: B id %0d that the port did not deliver", c, b.id));
        return;
      end
      if (resync[p] && deliver_b[p][0].b != b)
        for (int k = 1; k < deliver_b[p].size() && k < 4; k++)
          if (deliver_b[p][k].b == b) begin
            for (int i = 0; i < k; i++) void'(deliver_b[p].pop_front());
            break;
          end
      if (deliver_b[p][0].b != b)
        tb_error($sformatf("core %0d: B id %0d differs from the port's", c, b.id));
      if (model.port_is_group(p) && !model.port_voted(p))
        targets.record("pair_leader_latency", longint'(now) - longint'(deliver_b[p][0].at));
      recent_b[p].push_back(deliver_b[p][0].b);
      if (recent_b[p].size() > 4) void'(recent_b[p].pop_front());
      void'(deliver_b[p].pop_front());
      return;
    end
    if (item.kind == KIND_ANY) begin
      // Refused after all: its AW and W beats never reach the port
      foreach (expect_aw[p][i])
        if (expect_aw[p][i].sink && expect_aw[p][i].ax == item.aw) begin
          expect_aw[p].delete(i);
          w_either[p] -= int'(item.aw.len) + 1;
          if (w_either[p] < 0) w_either[p] = 0;
          foreach (either_aw[p][k]) if (either_aw[p][k] == item.aw) begin
            either_aw[p].delete(k);
            break;
          end
          break;
        end
      return;
    end
    local_answers++;
    if (local_b[p].size() == 0) begin
      // A member that became the reference by an outvote may take a local B the old one took
      if (resync[p])
        foreach (recent_local_b[p][i])
          if (recent_local_b[p][i] == b) begin
            recent_local_b[p].delete(i);
            return;
          end
      tb_error($sformatf("core %0d: local B id %0d resp %0d that was not due", c, b.id, b.resp));
      return;
    end
    if (local_b[p][0].serial != 0) begin
      // A REQUEST write: its answer follows the join decision, made now if still queued
      if (!model.request_result.exists(local_b[p][0].serial))
        model.request_answered(local_b[p][0].serial, b.resp, now);
      if (!model.request_result.exists(local_b[p][0].serial)) model.process_requests(now, 1);
      local_b[p][0].resp = model.request_result[local_b[p][0].serial][1:0];
      local_b[p][0].either = model.request_result[local_b[p][0].serial][2];
    end
    if (local_b[p][0].id != b.id ||
        (!local_b[p][0].either && local_b[p][0].resp != b.resp) ||
        (local_b[p][0].either && !(b.resp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR})))
      tb_error($sformatf("core %0d: local B id %0d resp %0d, expected id %0d resp %0d", c, b.id,
                         b.resp, local_b[p][0].id, local_b[p][0].resp));
    for (int i = 0; i < position; i++)
      if (core_writes[c][i].kind == KIND_PORT) begin
        tb_error($sformatf("core %0d: local write answer overtook a write to the interconnect", c));
        break;
      end
    void'(local_b[p].pop_front());
    recent_local_b[p].push_back(b);
    if (recent_local_b[p].size() > 4) void'(recent_local_b[p].pop_front());
  endfunction

  // Free ports and pair leaders pass responses in the cycle they arrive
  function void same_cycle_check(int p, longint unsigned now);
    if (model.port_voted(p)) return;
    if (deliver_r[p].size() > 0) begin
      tb_error($sformatf("port %0d: R id %0d not passed to its core in the same cycle", p,
                         deliver_r[p][0].r.id));
      deliver_r[p].delete();
    end
    if (deliver_b[p].size() > 0) begin
      tb_error($sformatf("port %0d: B id %0d not passed to its core in the same cycle", p,
                         deliver_b[p][0].b.id));
      deliver_b[p].delete();
    end
  endfunction

  // Rules that hold in every cycle
  function void rules(longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      axi_rsp_t rsp;
      int free_reads;
      int free_writes;
      rsp = obs.core_rsp[c];

      // Nothing is driven toward a core in warm reset
      if (obs.core_reset[c] === 1'b1 &&
          (rsp.aw_ready || rsp.w_ready || rsp.ar_ready || rsp.r_valid || rsp.b_valid))
        tb_error($sformatf("core %0d: valid or ready high while it is in warm reset", c));

      // A free core's port sinks responses while the core is in warm reset, from the second
      // cycle after rst_ni is released
      if (!model.member[c] && obs.core_reset[c] === 1'b1 && rst_prev === 1'b1 &&
          (!obs.port_req[c].r_ready || !obs.port_req[c].b_ready))
        tb_error($sformatf("port %0d does not sink responses while core %0d is in warm reset", c, c));

      // Outstanding limit of a free or pair port
      if (drives_port(c) >= 0 && !voted_member(c)) begin
        free_reads = 0;
        foreach (core_reads[c][i]) free_reads++;
        free_writes = core_writes[c].size();
        if (free_reads > MAX_OUTSTANDING || free_writes > MAX_OUTSTANDING)
          tb_error($sformatf("core %0d: %0d reads and %0d writes outstanding, limit %0d", c,
                             free_reads, free_writes, MAX_OUTSTANDING));
      end

      // Ports of other members are quiet
      if (model.member[c] && model.core_group[c] >= 0 && !model.released[c] &&
          model.group_port[model.core_group[c]] != c &&
          model.group_reset_seen[model.core_group[c]] != 0 &&
          now > model.group_reset_seen[model.core_group[c]] + 1) begin
        axi_req_t req;
        req = obs.port_req[c];
        if (req.aw_valid || req.w_valid || req.ar_valid || !req.r_ready || !req.b_ready)
          tb_error($sformatf("port %0d of a member is not quiet", c));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Group members: replicated inputs and compared outputs

  function bit rsp_equal(axi_rsp_t a, axi_rsp_t b);
    if (a.aw_ready !== b.aw_ready || a.w_ready !== b.w_ready || a.ar_ready !== b.ar_ready) return 0;
    if (a.r_valid !== b.r_valid || a.b_valid !== b.b_valid) return 0;
    if (a.r_valid && a.r !== b.r) return 0;
    if (a.b_valid && a.b !== b.b) return 0;
    return 1;
  endfunction

  function core_out_t gated(int c);
    core_out_t value;
    value.req = obs.core_req[c];
    value.halted = obs.halted[c];
    value.wfi = obs.wfi[c];
    return gate_payload(value);
  endfunction

  function bit outvote_pending(int c);
    int g;
    g = model.core_group[c];
    return g >= 0 && model.reaction_pending[c] && model.group_state[g] != GROUP_SAFE;
  endfunction

  function void replication(longint unsigned now);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int reference;
      int live[$];
      if (!(model.group_state[g] inside {GROUP_LOCKED, GROUP_EXIT})) continue;
      reference = port_core(model.group_port[g]);
      for (int c = 0; c < NUM_CORES; c++)
        if (model.group_members[g][c] && model.group_live[g][c]) live.push_back(c);

      // A member whose outputs diverged consumes beats on its own, so its inputs are checked
      // only while it is still compared clean
      compare(g, live, now);
      live.delete();

      // An outvoted member whose isolation is still to land takes no part in the check
      if (outvote_pending(reference)) begin
        reference = -1;
        for (int c = 0; c < NUM_CORES; c++)
          if (model.group_members[g][c] && model.group_live[g][c] && !model.released[c] &&
              !outvote_pending(c) && (reference < 0 || model.core_slot[c] < model.core_slot[reference]))
            reference = c;
        if (reference < 0) continue;
      end
      // A released member takes its own port's inputs, also one released before the reference
      for (int c = 0; c < NUM_CORES; c++)
        if (model.group_members[g][c] && model.group_live[g][c] && !model.released[c] &&
            !diverged[g] && !outvote_pending(c))
          live.push_back(c);
      foreach (live[i]) begin
        int m;
        int d;
        m = live[i];
        d = model.core_slot[m] - model.core_slot[reference];
        if (m == reference || d <= 0) continue;
        if (!running(m, now) || !running(reference, now - d)) continue;
        if (now - d > locked_until[reference]) continue;
        if (!rsp_equal(obs.core_rsp[m], rsp_hist[reference][hist_index(now-d)]))
          tb_error($sformatf("core %0d inputs differ from core %0d's of %0d cycles before", m,
                             reference, d));
        if ({obs.meip[m], obs.mtip[m], obs.msip[m], obs.halt_req[m]} !==
            irq_hist[reference][hist_index(now-d)])
          tb_error($sformatf("core %0d interrupts differ from core %0d's of %0d cycles before", m,
                             reference, d));
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) if (tail_live[g] != 0) tail_compare(g, now);
  endfunction

  // The last member's release dissolves the group before the outputs it and the others drove
  // while locked have all reached the comparison, so those are kept here
  function void exit_tail(int g);
    tail_live[g] = diverged[g] ? '0 : model.group_live[g];
    tail_size[g] = model.group_size[g];
    for (int c = 0; c < NUM_CORES; c++) if (tail_live[g][c]) tail_slot[c] = model.core_slot[c];
  endfunction

  // Divergence found after the dissolve: the members are free cores, so it is reported only. The
  // ports of the other members may light too, as for a member released before the group dissolved.
  function void tail_raise(int g, err_src_e source, core_mask_t named, longint unsigned now,
                           int latest);
    model.raise(source, named, now - 2, now + latest);
    model.loose_pins(tail_live[g] & ~named, ERR_AVAILABILITY_MASK[source]);
    tail_live[g] = '0;
  endfunction

  function void tail_compare(int g, longint unsigned now);
    core_out_t value[NUM_CORES];
    int live[$];
    for (int c = 0; c < NUM_CORES; c++) if (tail_live[g][c]) live.push_back(c);
    foreach (live[i]) begin
      int m;
      int d;
      m = live[i];
      d = MAX_SLOTS - 1 - tail_slot[m];
      if (!running(m, now - d) || (now - d) > locked_until[m]) begin
        tail_live[g] = '0;
        return;
      end
      value[m] = (d == 0) ? gated(m) : out_hist[m][hist_index(now-d)];
    end
    if (live.size() == 2) begin
      if (value[live[0]] == value[live[1]]) return;
      tb_info($sformatf("exit tail of group %0d: cores %0d and %0d differ", g, live[0], live[1]));
      if (tail_size[g] == 3) tail_raise(g, ERR_NO_MAJORITY, tail_live[g], now, 3);
      else tail_raise(g, ERR_MISMATCH, tail_live[g], now, 2);
    end else if (live.size() == 3) begin
      bit ab;
      bit ac;
      bit bc;
      ab = value[live[0]] == value[live[1]];
      ac = value[live[0]] == value[live[2]];
      bc = value[live[1]] == value[live[2]];
      if (ab && ac) return;
      tb_info($sformatf("exit tail of group %0d: members disagree", g));
      if (!ab && !ac && !bc) tail_raise(g, ERR_NO_MAJORITY, tail_live[g], now, 3);
      else tail_raise(g, ERR_OUTVOTE, core_mask_t'(1 << (ab ? live[2] : ac ? live[1] : live[0])),
                      now, 3);
    end else tail_live[g] = '0;
  endfunction

  function bit running(int c, longint unsigned when);
    return running_since[c] != 0 && when >= running_since[c] + 1;
  endfunction

  // Aligned comparison of the members' outputs, in the time of the latest slot
  function void compare(int g, int live[$], longint unsigned now);
    core_out_t value[NUM_CORES];
    int slot_of[NUM_CORES];
    int latest;
    int differs;
    if (diverged[g] || model.group_state[g] == GROUP_SAFE) return;

    // Always in the time of slot 2, so that no aligned cycle is skipped when a member drops out
    latest = MAX_SLOTS - 1;
    foreach (live[i]) begin
      int m;
      int d;
      m = live[i];
      d = latest - model.core_slot[m];
      if (!running(m, now - d) || (now - d) > locked_until[m]) return;
      value[m] = (d == 0) ? gated(m) : out_hist[m][hist_index(now-d)];
    end
    if (live.size() == 2) begin
      if (value[live[0]] != value[live[1]]) begin
        diverged[g] = 1;
        divergence(g, -1, now, latest);
        if (model.group_size[g] == 3) model.triple_outvote(g, -1, now, now + 3);
        else model.pair_mismatch(g, now, now + 2);
      end
    end else if (live.size() == 3) begin
      bit ab;
      bit ac;
      bit bc;
      ab = value[live[0]] == value[live[1]];
      ac = value[live[0]] == value[live[2]];
      bc = value[live[1]] == value[live[2]];
      if (ab && ac) return;
      if (!ab && !ac && !bc) begin
        diverged[g] = 1;
        divergence(g, -1, now, latest);
        model.triple_no_majority(g, now, now + 3);
        return;
      end
      differs = ab ? live[2] : ac ? live[1] : live[0];
      if (differs == port_core(model.group_port[g]) && !model.exit_success[g] &&
          !model.exit_deciding[g])
        resync[model.group_port[g]] = 1;
      divergence(g, differs, now, latest);
      model.triple_outvote(g, differs, now, now + 3);
      if (model.isolated[differs]) begin
        running_since[differs] = 0;
        outvoted_after[differs] = now - latest;
      end
    end
  endfunction

  // Record which target the next integrity error measures
  function void divergence(int g, int culprit, longint unsigned seen, int latest = 2);
    int slot;
    if (injected_core < 0 || divergence_pending) return;
    slot = model.core_slot[injected_core];
    divergence_pending = 1;
    if (model.group_size[g] == 3) begin
      divergence_target = $sformatf("triple_detect_slot%0d", slot);
      divergence_seen = seen - latest;
    end else begin
      divergence_target = (slot == 0) ? "pair_detect_leader_first" : "pair_detect_checker_first";
      divergence_seen = (slot == 0) ? seen - latest : seen;
    end
    tb_info($sformatf("divergence of core %0d seen at %0d, driven at %0d", injected_core, seen,
                      divergence_seen));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pins

  function void pins(longint unsigned now);
    logic [1:0] healthy;
    healthy = {obs.phase[1], ~obs.phase[1]};
    for (int c = 0; c < NUM_CORES; c++) begin
      if (obs.core_reset[c] === 1'b0 && reset_hist[c][hist_index(now-1)] === 1'b1)
        reset_released(c, now);

      if (obs.core_reset[c] === 1'b1 && reset_hist[c][hist_index(now-1)] === 1'b0 &&
          model.late_isolation_until[c] >= now)
        model.isolate_late(c, now);
      if (obs.core_reset[c] === 1'b1 && reset_hist[c][hist_index(now-1)] === 1'b0 &&
          model.late_hold_until[c] >= now)
        model.hold_late(c, now);
      if (model.reset_pin[c].check(obs.core_reset[c], now))
        model.reset_landed(c, obs.core_reset[c], now);
      if (obs.core_reset[c] !== 1'b0) running_since[c] = 0;
      // A core that has just left a group can still show its owner's MSIP for a few cycles
      if (model.member[c]) member_until[c] = now;
      if (!model.member[c] && plat_msip_quiet[c] > 6 && now > member_until[c] + 4)
        void'(model.call_pin[c].check(obs.msip[c], now));
      else model.call_pin[c].unread(now);
    end
    for (int p = 0; p < NUM_CORES; p++) begin
      bit landed;
      landed = model.lock_pin[p].check(obs.lock[p] === ~healthy, now);
      if (landed && !model.lock_pin[p].value) lock_dropped(p, now);
      landed = model.integrity_pin[p].check(obs.integrity[p] === 2'b00, now);
      if (landed && model.integrity_pin[p].value) model.pin_landed(p, 0, now);
      if (landed && model.integrity_pin[p].value && divergence_pending) begin
        targets.record(divergence_target, longint'(now) - longint'(divergence_seen));
        divergence_pending = 0;
      end
      landed = model.availability_pin[p].check(obs.availability[p] === 2'b00, now);
      if (landed && model.availability_pin[p].value) model.pin_landed(p, 1, now);
    end
    interrupts(now);
  endfunction

  function void reset_released(int c, longint unsigned now);
    axi_addr_t vector;
    int source;
    running_since[c] = now;
    outvoted_after[c] = '1;
    hold_from[c] = '1;
    abandoned[c] = 0;
    vector = model.expected_vector(c, plat_vector_prev);
    if (vector_prev[c] !== vector)
      tb_error($sformatf("core %0d left warm reset with vector %h, expected %h", c,
                         vector_prev[c], vector));
    source = model.hart_source(c);
    if (hart_prev[c] !== obs.plat_hart[source])
      tb_error($sformatf("core %0d left warm reset with hart ID %h, expected core %0d's", c,
                         hart_prev[c], source));
    if (model.member[c] && model.core_group[c] >= 0) begin
      int g;
      g = model.core_group[c];
      if (model.core_slot[c] == 0 && !model.group_rewarm[g])
        targets.record("join_release", longint'(now) -
                       longint'((drain_seen > last_arrival) ? drain_seen : last_arrival));
      locked_until[c] = '1;
    end
  endfunction

  // Exit latency: from the last member's EXIT read to the last lock pin that drops
  int exit_group = -1;
  int exit_size;
  core_mask_t exit_waiting;
  longint unsigned exit_read_at;

  // The core's own hold of RREADY is not the frame's latency, so a member counts as released in
  // the cycle after the answer is first shown to it
  function void lock_dropped(int p, longint unsigned now);
    if (exit_group < 0 || !exit_waiting[p]) return;
    exit_waiting[p] = 0;
    if (exit_waiting == 0) begin
      targets.record(exit_size == 3 ? "triple_exit" : "pair_exit",
                     longint'(exit_done) - longint'(exit_read_at));
      exit_group = -1;
    end
  endfunction

  function void cancel_exit(int g);
    if (exit_group == g) exit_group = -1;
  endfunction

  // A member consumed a successful EXIT answer and is released in the next cycle
  function void exit_release(int g, int c, longint unsigned now);
    locked_until[c] = now - 1;
    if (model.group_state[g] == GROUP_SAFE) return;
    if (exit_group != g) begin
      exit_group = g;
      exit_size = model.group_size[g];
      exit_waiting = model.group_live[g];
      exit_read_at = exit_last_read[g];
      exit_done = 0;
    end
    if (exit_shown[c] + 1 > exit_done) exit_done = exit_shown[c] + 1;
    locked_until[c] = now - 1;
  endfunction

  function void remember(longint unsigned now);
    int i;
    i = hist_index(now);
    for (int c = 0; c < NUM_CORES; c++) begin
      rsp_hist[c][i] = obs.core_rsp[c];
      out_hist[c][i] = gated(c);
      irq_hist[c][i] = {obs.meip[c], obs.mtip[c], obs.msip[c], obs.halt_req[c]};
      plat_hist[c][i] = {obs.plat_meip[c], obs.plat_mtip[c], obs.plat_msip[c], obs.plat_halt[c]};
      reset_hist[c][i] = obs.core_reset[c];
      vector_prev[c] = obs.vector[c];
      plat_vector_prev[c] = obs.plat_vector[c];
      hart_prev[c] = obs.hart[c];
      port_req_prev[c] = obs.port_req[c];
      port_rsp_prev[c] = obs.port_rsp[c];
      core_req_prev[c] = obs.core_req[c];
      core_rsp_prev[c] = obs.core_rsp[c];
      plat_reset_prev[c] = plat_reset_q[c];
    end
    trigger_prev = obs.trigger;
    rst_prev = obs.rst_ni;
  endfunction

  // Free cores take their interrupt lines from their own platform lines through a synchronizer,
  // and the halt request directly. The first member of a group takes those of the group's port,
  // delayed by its slot.
  function void interrupts(longint unsigned now);
    for (int c = 0; c < NUM_CORES; c++) begin
      bit irq_match;
      bit halt_match;
      int source_port;
      int extra;
      if (obs.core_reset[c] !== 1'b0 || now < model.frame_start + 8 || now < running_since[c] + 6)
        continue;

      // A member that took its EXIT answer in this cycle is released only in the next
      if (locked_until[c] != '1 && now <= locked_until[c]) continue;

      // An outvoted member left out of its group's exit runs on until its isolation lands
      if (model.isolated[c]) continue;
      source_port = c;
      extra = 0;
      if (model.member[c] && model.core_group[c] >= 0 && !model.released[c]) begin
        int g;
        g = model.core_group[c];
        if (port_core(model.group_port[g]) != c || diverged[g]) continue;
        source_port = model.group_port[g];
        extra = model.core_slot[c];
      end
      irq_match = 0;
      halt_match = 0;
      for (int k = 0; k <= 5; k++) begin
        logic [3:0] source;
        source = (k + extra == 0) ?
            {obs.plat_meip[source_port], obs.plat_mtip[source_port], obs.plat_msip[source_port],
             obs.plat_halt[source_port]} : plat_hist[source_port][hist_index(now-k-extra)];
        if (k >= 1 && obs.meip[c] === source[3] && obs.mtip[c] === source[2]) irq_match = 1;
        if (k == 0 && obs.halt_req[c] === source[0]) halt_match = 1;
      end
      if (!irq_match)
        tb_error($sformatf("core %0d meip/mtip do not follow the platform lines of port %0d", c,
                           source_port));
      if (!halt_match)
        tb_error($sformatf("core %0d halt request does not follow the platform line of port %0d", c,
                           source_port));
      if (obs.hart[c] !== obs.plat_hart[source_port])
        tb_error($sformatf("core %0d sees hart ID %h, expected that of core %0d", c, obs.hart[c],
                           source_port));
    end
  endfunction

  // End of test: nothing may be left waiting
  function void final_check();
    for (int p = 0; p < NUM_CORES; p++) begin
      if (local_r[p].size() != 0 && local_r[p][0].tag != TAG_JOIN && cycle > local_r[p][0].at + 2000)
        tb_error($sformatf("port %0d: window read answer due since %0d never given", p,
                           local_r[p][0].at));
      if (local_b[p].size() != 0 && cycle > local_b[p][0].at + 2000)
        tb_error($sformatf("port %0d: local write answer due since %0d never given", p,
                           local_b[p][0].at));
    end
  endfunction

endclass
