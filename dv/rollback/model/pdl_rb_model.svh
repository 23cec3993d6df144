// Reference model of pdl_rollback at the transaction level, written from its specification:
// epochs, the epoch buffer's bytes and lines, the memory the group expects, and the registers

localparam longint unsigned NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

typedef enum int {
  FATE_FREE,
  FATE_BUFFER,
  FATE_PASS,
  FATE_IRREVOCABLE,
  FATE_WINDOW,
  FATE_SINK
} rb_fate_e;

typedef enum int {
  PATH_INIT,
  PATH_FREE,
  PATH_SWITCH,
  PATH_LOCKED,
  PATH_RETURN
} rb_path_e;

typedef class rb_request;

// One transfer at the manager port
class rb_port_access;
  bit write;
  bit drain;
  bit free_path;
  axi_ax_t ax;
  longint unsigned presented;
  longint unsigned taken;
  bit is_taken;
  rb_request owner;
  axi_r_t beats[$];
  longint unsigned beat_cycles[$];
  int unsigned beats_forwarded;
  int unsigned w_presented;
  int unsigned w_taken;
  bit b_done;
  logic [1:0] bresp;
  longint unsigned b_cycle;
  longint unsigned line;
endclass

// One request of the group, with what the model expects of it
class rb_request;
  int unsigned serial;
  bit write;
  axi_ax_t ax;
  longint unsigned taken;
  longint unsigned complete;
  rb_fate_e fate;
  rb_win_op_e op;
  rb_epoch_state_e sorted_in;
  bit local_allowed;
  bit pass_allowed;
  bit sink_allowed;
  int unsigned beats_taken;
  axi_w_t beats[$];
  longint unsigned beat_cycles[$];
  int unsigned beats_answered;
  rb_port_access port;
  int unsigned discards_at_issue;
  bit check_data;
  bit answered;
  longint unsigned answered_cycle;
  logic [1:0] port_resp;
  bit resp_any;
  bit expect_slverr;
  longint unsigned slverr_from = NEVER;
  int unsigned tracked_at_take;
  bit commit_finished;
  logic [1:0] commit_resp;
  longint unsigned commit_h;
  int unsigned commit_lines;
  bit commit_presented;
  longint unsigned commit_presented_cycle;
  longint unsigned last_beat_cycle;
  longint unsigned valid_since;
  // Decoded at the handshake into the front's input register, sorted from the next cycle
  bit holds_kind;
  bit taken_sunk;
  bit sorted;
  longint unsigned sort_cycle;
  int unsigned beats_routed;
  // Beats with a strobe set, taken and stored: a beat without strobes never reaches the buffer
  int unsigned strobed_taken;
  int unsigned strobed_stored;
  // Cycle in which a discard or an unlock's event turned the buffered write to sunk
  longint unsigned sunk_cycle = NEVER;

  function bit all_beats();
    return beats_taken == int'(ax.len) + 1;
  endfunction

  function string describe();
    return $sformatf("%s #%0d id %h addr %h len %0d size %0d burst %0d cache %b lock %0d (%s)",
                     write ? "write" : "read", serial, ax.id, ax.addr, ax.len, ax.size, ax.burst,
                     ax.cache, ax.lock, fate.name());
  endfunction
endclass

// What the model knows of one byte address: the group's writes of this epoch in order, the
// first ones of them drained by the last pass, and the clean copy that pass left. The drained
// writes are kept because a merged beat waiting for RREADY may carry one of them.
class rb_byte_state;
  logic [7:0] values[$];
  rb_request writers[$];
  longint unsigned beat_cycles[$];
  int unsigned drained;
  bit clean;
  logic [7:0] clean_value;
  longint unsigned clean_b;
  longint unsigned clean_end;
  rb_port_access clean_write;
endclass

typedef enum int {
  STORE_DONE,
  STORE_OVERFLOW,
  STORE_WAIT
} rb_store_e;

class rb_model;
  int unsigned confirm_cycles = RB_CONFIRM_CYCLES;
  int unsigned ways = TB_BUFFER_WAYS;

  // Registers
  logic arm_enable;
  logic [2:0] drain_prot;
  granule_t win_base;
  granule_t win_base_old;
  longint unsigned win_changed;
  logic [31:0] vector_lo;
  logic [7:0] vector_hi;
  logic [RB_COUNT_W-1:0] limit;
  logic [RB_NUM_IRQ-1:0] irq_enable;
  logic [RB_NUM_IRQ-1:0] irq_status;
  logic [31:0] commits;
  logic [31:0] rollbacks;
  logic [31:0] overflows;
  bit bus_err_valid;
  axi_addr_t bus_err_addr;
  logic [1:0] bus_err_resp;
  rb_err_vec_t err_status;
  bit err_first_valid;
  logic [3:0] err_first_src;
  longint unsigned err_first_cycle;
  logic [15:0] cycle_hi_latch;
  longint unsigned release_cycle;

  // Epoch
  rb_epoch_state_e state;
  rb_epoch_state_e prior;
  rb_path_e path;
  longint unsigned path_since;
  bit lock_decoded;
  bit unlock_pending;
  int unsigned count;
  bit overflow_seen;
  bit irrevocable_seen;
  int unsigned irrevocable_held;
  bit irrevocable_after_commit;
  bit overflow_waiting;
  rb_request overflow_request;
  axi_w_t overflow_beat;
  axi_addr_t overflow_addr;
  longint unsigned overflow_cycle;

  // Commit in progress
  rb_request commit_request;
  rb_request commit_waiting;
  longint unsigned commit_h;
  bit commit_confirmed;
  bit commit_drain_started;
  bit commit_abandoned;
  bit commit_failed;
  bit commit_answer_due;
  bit commit_overflow;
  longint unsigned commit_ready_cycle;
  int unsigned commit_lines;
  bit late_discard;
  bit discard_found_revocable;

  // Drain pass
  bit pass_active;
  rb_drain_kind_e pass_kind;
  longint unsigned pass_allowed_cycle;
  longint unsigned pass_first_beat;
  int unsigned drain_out;
  longint unsigned pass_end;
  longint unsigned passes;
  bit pass_bus_error;
  longint unsigned pass_bytes[$];
  longint unsigned last_pass_end;
  rb_drain_kind_e last_pass_kind;

  // Discard
  longint unsigned event_pending;
  int unsigned quiet;
  int unsigned discards;
  longint unsigned last_event;
  longint unsigned discard_entered;

  // Epoch buffer and memory the group expects. A drained line stays clean, taking its way,
  // until the generation of its pass retires.
  rb_byte_state bytes[longint unsigned];
  bit dirty_line[longint unsigned];
  int unsigned dirty_count[int unsigned];
  longint unsigned clean_line_pass[longint unsigned];
  int unsigned clean_count[int unsigned];
  logic [7:0] view[longint unsigned];
  bit discarded_byte[longint unsigned];

  // Coverage of the epoch table: the state each event found, in this cycle
  rb_epoch_state_e cover_states[$];
  int cover_events[$];

  function new();
    reset();
  endfunction

  function void reset();
    arm_enable = 0;
    drain_prot = RB_DRAIN_PROT_RESET;
    win_base = RB_WIN_BASE_RESET;
    win_base_old = RB_WIN_BASE_RESET;
    win_changed = 0;
    vector_lo = 0;
    vector_hi = 0;
    limit = RB_LIMIT_RESET;
    irq_enable = 0;
    irq_status = 0;
    commits = 0;
    rollbacks = 0;
    overflows = 0;
    bus_err_valid = 0;
    bus_err_addr = 0;
    bus_err_resp = 0;
    err_status = 0;
    err_first_valid = 0;
    err_first_src = 0;
    err_first_cycle = 0;
    cycle_hi_latch = 0;
    state = RB_EPOCH_FREE;
    prior = RB_EPOCH_FREE;
    path = PATH_INIT;
    path_since = cycle;
    lock_decoded = 0;
    unlock_pending = 0;
    count = 0;
    overflow_seen = 0;
    irrevocable_seen = 0;
    irrevocable_held = 0;
    irrevocable_after_commit = 0;
    overflow_waiting = 0;
    overflow_request = null;
    commit_request = null;
    commit_waiting = null;
    commit_confirmed = 0;
    commit_drain_started = 0;
    commit_abandoned = 0;
    commit_failed = 0;
    commit_answer_due = 0;
    commit_overflow = 0;
    late_discard = 0;
    pass_active = 0;
    pass_first_beat = NEVER;
    drain_out = 0;
    pass_end = 0;
    pass_bytes.delete();
    event_pending = NEVER;
    last_event = NEVER;
    quiet = 0;
    bytes.delete();
    dirty_line.delete();
    dirty_count.delete();
    clean_line_pass.delete();
    clean_count.delete();
    cover_states.delete();
    cover_events.delete();
  endfunction

  function longint unsigned counter_at(longint unsigned when);
    return when - release_cycle;
  endfunction

  // Status word as STATUS and EPOCH give it, without the pins' fields
  function rb_status_t status_word(bit armed, bit empty);
    rb_status_t word;
    word = '0;
    word.commits = commits[15:0];
    word.bus_error = irq_status[RB_IRQ_BUS_ERROR];
    word.own_error = err_status != 0;
    word.irrevocable_seen = irrevocable_seen;
    word.overflow_seen = overflow_seen;
    word.count = RB_COUNT_W'(count);
    word.empty = empty;
    word.revocable = state == RB_EPOCH_REVOCABLE;
    word.armed = armed;
    word.state = state;
    return word;
  endfunction

  function bit armed();
    if (!arm_enable || err_status != 0 || count >= limit) return 0;
    if (irrevocable_held != 0 || overflow_waiting) return 0;
    if (state == RB_EPOCH_REVOCABLE) return 1;
    return state == RB_EPOCH_COMMIT && (commit_drain_started || prior == RB_EPOCH_REVOCABLE) &&
        !commit_abandoned;
  endfunction

  // The clean copies of a pass become invalid when its generation retires
  function void retire_pass(longint unsigned pass);
    longint unsigned lines[$];
    foreach (clean_line_pass[line]) if (clean_line_pass[line] <= pass) lines.push_back(line);
    foreach (lines[i]) begin
      clean_line_pass.delete(lines[i]);
      clean_count[set_of_line(lines[i])]--;
    end
  endfunction

  function bit dirty();
    foreach (dirty_line[line]) if (dirty_line[line]) return 1;
    return 0;
  endfunction

  function int unsigned dirty_lines();
    int unsigned total;
    total = 0;
    foreach (dirty_line[line]) if (dirty_line[line]) total++;
    return total;
  endfunction

  // A pass that waits for the arm settle has not started, so it leaves the buffer empty
  function bit empty();
    return !dirty() && !overflow_waiting && !(pass_active && drain_out != 0);
  endfunction

  // WIN_BASE decodes the requests taken from the cycle after its write
  function bit window_hit(axi_addr_t addr, longint unsigned taken);
    if (addr[AXI_ADDR_W-1:12] == win_base) return 1;
    return taken <= win_changed + 1 && addr[AXI_ADDR_W-1:12] == win_base_old;
  endfunction

  function bit window_sure(axi_addr_t addr);
    return !(cycle <= win_changed + 1 && win_base != win_base_old &&
             (addr[AXI_ADDR_W-1:12] == win_base_old || addr[AXI_ADDR_W-1:12] == win_base));
  endfunction

  function rb_win_op_e window_op(bit write, axi_ax_t ax);
    logic [11:0] offset;
    offset = {ax.addr[11:3], 3'b000};
    if (ax.len != 0 || ax.size > 3) return RB_WIN_ILLEGAL;
    if (write && offset == RB_WIN_OFS_COMMIT) return RB_WIN_COMMIT;
    if (!write && offset == RB_WIN_OFS_STATUS) return RB_WIN_STATUS;
    return RB_WIN_ILLEGAL;
  endfunction

  function void cover_epoch(int kind);
    cover_states.push_back(state);
    cover_events.push_back(kind);
  endfunction

  function rb_byte_state byte_state(longint unsigned addr);
    if (!bytes.exists(addr)) bytes[addr] = new();
    return bytes[addr];
  endfunction

  // Own errors and interrupts
  function void own_error(rb_err_src_e source);
    if (!err_status[source]) begin
      tb_info($sformatf("own error %s", source.name()));
      cover_epoch(8);
    end
    err_status[source] = 1;
    irq_status[RB_IRQ_OWN_ERROR] = 1;
    if (!err_first_valid) begin
      err_first_valid = 1;
      err_first_src = source;
      err_first_cycle = cycle;
    end else if (err_first_cycle == cycle && source < err_first_src) err_first_src = source;
  endfunction

  // One W beat of a buffered write, stored in order: STORE_DONE, STORE_OVERFLOW when every way
  // of its set is dirty, or STORE_WAIT while its line or the way it needs holds a clean copy
  function rb_store_e store_beat(rb_request request, axi_w_t beat, axi_addr_t addr,
                                 longint unsigned when);
    longint unsigned line;
    int unsigned set;
    line = line_of(addr);
    set = set_of(addr);
    // A beat without strobes stores nothing and allocates no line
    if (beat.strb == '0) return STORE_DONE;
    if (!dirty_line.exists(line) || !dirty_line[line]) begin
      if (!dirty_count.exists(set)) dirty_count[set] = 0;
      if (!clean_count.exists(set)) clean_count[set] = 0;
      if (dirty_count[set] >= ways) return STORE_OVERFLOW;
      if (clean_line_pass.exists(line) || dirty_count[set] + clean_count[set] >= ways)
        return STORE_WAIT;
      dirty_line[line] = 1;
      dirty_count[set]++;
    end
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (beat.strb[b]) begin
        rb_byte_state entry;
        entry = byte_state(line * 16 + b);
        entry.values.push_back(beat.data[b*8+:8]);
        entry.writers.push_back(request);
        entry.beat_cycles.push_back(when);
      end
    end
    return STORE_DONE;
  endfunction

  // Byte mask and values that a drain of this line must carry
  function void line_expect(longint unsigned line, output axi_strb_t mask, output axi_data_t data);
    mask = '0;
    data = '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      longint unsigned addr;
      addr = line * 16 + b;
      if (bytes.exists(addr) && bytes[addr].values.size() > bytes[addr].drained) begin
        mask[b] = 1;
        data[b*8+:8] = bytes[addr].values[$];
      end
    end
  endfunction

  // The latest handshake of any write whose bytes the line holds
  function longint unsigned line_last_handshake(longint unsigned line);
    longint unsigned last;
    last = 0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      longint unsigned addr;
      addr = line * 16 + b;
      if (bytes.exists(addr))
        foreach (bytes[addr].writers[k])
          if (k >= bytes[addr].drained && bytes[addr].writers[k].complete > last)
            last = bytes[addr].writers[k].complete;
    end
    return last;
  endfunction

  // A drain write of the line was presented: its bytes become a clean copy
  function void drain_line(longint unsigned line, rb_port_access access);
    int unsigned set;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      longint unsigned addr;
      addr = line * 16 + b;
      if (bytes.exists(addr) && bytes[addr].values.size() > bytes[addr].drained) begin
        rb_byte_state entry;
        entry = bytes[addr];
        entry.clean = 1;
        entry.clean_value = entry.values[$];
        entry.clean_b = NEVER;
        entry.clean_end = NEVER;
        entry.clean_write = access;
        view[addr] = entry.clean_value;
        // Only the writes of the last pass stay as history
        repeat (entry.drained) begin
          void'(entry.values.pop_front());
          void'(entry.writers.pop_front());
          void'(entry.beat_cycles.pop_front());
        end
        entry.drained = entry.values.size();
        pass_bytes.push_back(addr);
      end
    end
    set = set_of_line(line);
    dirty_line[line] = 0;
    dirty_count[set]--;
    if (!clean_line_pass.exists(line)) begin
      if (!clean_count.exists(set)) clean_count[set] = 0;
      clean_count[set]++;
    end
    clean_line_pass[line] = passes;
  endfunction

  function void drain_b(rb_port_access access, longint unsigned when);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      longint unsigned addr;
      addr = access.line * 16 + b;
      if (bytes.exists(addr) && bytes[addr].clean && bytes[addr].clean_write == access)
        bytes[addr].clean_b = when;
    end
  endfunction

  // Everything the group wrote in this epoch and every clean copy is dropped
  function void drop_buffer();
    foreach (bytes[addr]) begin
      if (bytes[addr].values.size() > bytes[addr].drained) discarded_byte[addr] = 1;
      bytes[addr].drained = 0;
      bytes[addr].values.delete();
      bytes[addr].writers.delete();
      bytes[addr].beat_cycles.delete();
      bytes[addr].clean = 0;
    end
    dirty_line.delete();
    dirty_count.delete();
    clean_line_pass.delete();
    clean_count.delete();
    if (overflow_waiting) begin
      for (int b = 0; b < AXI_STRB_W; b++)
        if (overflow_beat.strb[b]) discarded_byte[line_of(overflow_addr) * 16 + b] = 1;
    end
    overflow_waiting = 0;
    overflow_request = null;
  endfunction

  // Allowed values of one byte of a merged read beat
  function void merge_choices(rb_request read, longint unsigned addr, logic [7:0] raw,
                              longint unsigned port_cycle, longint unsigned beat_cycle,
                              ref logic [7:0] choices[$]);
    rb_byte_state entry;
    int certain;
    int first;
    choices.delete();
    if (!bytes.exists(addr)) begin
      choices.push_back(raw);
      return;
    end
    entry = bytes[addr];
    // The drained writes count only for a read issued while their clean copy lived
    first = entry.drained;
    if (entry.clean && read.port != null && read.port.taken <= entry.clean_end) begin
      choices.push_back(entry.clean_value);
      if (read.port.taken >= entry.clean_b) choices.push_back(raw);
      first = 0;
    end else choices.push_back(raw);
    certain = -1;
    foreach (entry.writers[k])
      if (k >= first && entry.writers[k].answered && entry.writers[k].answered_cycle < read.taken)
        certain = k;
    if (certain >= 0) begin
      choices.delete();
      choices.push_back(entry.values[certain]);
    end
    foreach (entry.values[k])
      if (k >= first && k > certain && entry.beat_cycles[k] < beat_cycle)
        choices.push_back(entry.values[k]);
    // The merge looks the line up in the cycle after the beat's handshake at the manager
    // port, and sees a store four cycles after its W handshake, so a byte none of whose
    // writes was stored by then leaves as memory gave it
    if (certain < 0) begin
      bit visible;
      visible = 0;
      foreach (entry.values[k]) if (k >= first && entry.beat_cycles[k] + 4 <= port_cycle) visible = 1;
      if (!visible) choices.push_back(raw);
    end
  endfunction
endclass
