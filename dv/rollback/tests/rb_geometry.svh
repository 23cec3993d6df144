// Drain order of the epoch buffer at the build's geometry

task automatic run_geometry_test(string name);
  case (name)
    "unit_rb_drain_set_order": test_drain_set_order();
    "unit_rb_drain_refill_order": test_drain_refill_order();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask

rb_rng geometry_rng;
initial geometry_rng = new(64'h6765_6f6d);

// Drain AWs taken at the manager port, with a clock of their own so that the gap between two
// of them does not depend on the order of the always blocks at one edge
bit drain_watch;
longint unsigned drain_clock;
axi_addr_t drain_addrs[$];
longint unsigned drain_cycles[$];
int unsigned drain_open_reads[$];

always @(posedge clk) begin
  drain_clock++;
  if (drain_watch && rst_ni === 1'b1 && rb_port_req.aw_valid && port_rb_rsp.aw_ready &&
      rb_port_req.aw.id == RB_DRAIN_ID && rb_port_req.aw.cache == RB_DRAIN_CACHE &&
      !rb_port_req.aw.lock) begin
    drain_addrs.push_back(rb_port_req.aw.addr);
    drain_cycles.push_back(drain_clock);
    drain_open_reads.push_back(manager.r_wait.size());
  end
end

function automatic void drain_clear();
  drain_addrs.delete();
  drain_cycles.delete();
  drain_open_reads.delete();
endfunction

// Lines per set of one round, and the lines written
int unsigned plan_lines[int unsigned];
int unsigned plan_tag_base;
bit plan_written[longint unsigned];

function automatic void plan_set(int unsigned set, int unsigned lines);
  if (set >= TB_BUFFER_SETS || lines == 0) return;
  if (lines > TB_BUFFER_WAYS) lines = TB_BUFFER_WAYS;
  if (!plan_lines.exists(set) || plan_lines[set] < lines) plan_lines[set] = lines;
endfunction

function automatic void plan_run(int unsigned first, int unsigned length, int unsigned lines);
  for (int unsigned set = first; set < first + length; set++) plan_set(set, lines);
endfunction

function automatic int unsigned some_ways();
  return geometry_rng.chance(25) ? TB_BUFFER_WAYS : 1 + geometry_rng.below(TB_BUFFER_WAYS);
endfunction

// Patterns: 0 ends, group edges and halves, 1 runs of neighbours, 2 one line in every set,
// 3 one set in some groups of eight, 4 every way of every set, 5 random density
function automatic void plan_pattern(int unsigned pattern);
  int unsigned sets;
  int unsigned groups;
  int unsigned percent;
  sets = TB_BUFFER_SETS;
  groups = sets / 8;
  plan_lines.delete();
  case (pattern)
    0: begin
      plan_set(0, TB_BUFFER_WAYS);
      plan_set(1, 1);
      plan_set(sets - 2, 1);
      plan_set(sets - 1, TB_BUFFER_WAYS);
      for (int unsigned group = 1; group < groups; group++) begin
        plan_set(group * 8 - 1, some_ways());
        plan_set(group * 8, some_ways());
      end
      plan_set(sets / 2 - 1, TB_BUFFER_WAYS);
      plan_set(sets / 2, TB_BUFFER_WAYS);
      for (int unsigned half = RB_RAM_DEPTH; half < sets; half += RB_RAM_DEPTH) begin
        plan_set(half - 1, TB_BUFFER_WAYS);
        plan_set(half, TB_BUFFER_WAYS);
      end
    end
    1: begin
      plan_run(0, 6, 1);
      plan_run(sets / 2 - 5, 10, 1);
      plan_run(sets - 7, 7, 1);
      plan_run(geometry_rng.below(sets - 24), 9 + geometry_rng.below(16), 1);
      plan_run(geometry_rng.below(sets - 12), 4 + geometry_rng.below(9), TB_BUFFER_WAYS);
      for (int unsigned half = RB_RAM_DEPTH; half < sets; half += RB_RAM_DEPTH) plan_run(half - 3, 6, 1);
    end
    2: plan_run(0, sets, 1);
    3: begin
      for (int unsigned group = 0; group < groups; group++)
        if (geometry_rng.chance(40)) plan_set(group * 8 + geometry_rng.below(8), some_ways());
      plan_set(geometry_rng.below(8), 1);
      plan_set(sets - 1 - geometry_rng.below(8), 1);
    end
    4: plan_run(0, sets, TB_BUFFER_WAYS);
    default: begin
      percent = 5 + geometry_rng.below(60);
      for (int unsigned set = 0; set < sets; set++)
        if (geometry_rng.chance(percent)) plan_set(set, some_ways());
      if (geometry_rng.chance(50)) plan_set(0, some_ways());
      if (geometry_rng.chance(50)) plan_set(sets - 1, some_ways());
    end
  endcase
endfunction

// Writes of the planned lines in a shuffled order, tags from tag_base on, some lines written
// twice. Each write has at least one strobe, so each line is allocated. With reads_open the
// fill ends when the writes are answered, whatever reads are still outstanding.
task automatic fill_plan(int unsigned tag_base, bit reads_open = 0);
  rb_write_item items[$];
  plan_tag_base = tag_base;
  plan_written.delete();
  foreach (plan_lines[set]) begin
    for (int unsigned way = 0; way < plan_lines[set]; way++) begin
      axi_addr_t addr;
      int unsigned copies;
      addr = set_line(set, tag_base + way);
      plan_written[line_of(addr)] = 1;
      copies = geometry_rng.chance(10) ? 2 : 1;
      repeat (copies) begin
        rb_write_item item;
        item = make_write(addr, 0, 4, AXI_BURST_INCR, CACHE_MEMORY, 0, 0, 75);
        if (item.beats[0].strb == '0) item.beats[0].strb[geometry_rng.below(AXI_STRB_W)] = 1;
        items.push_back(item);
      end
    end
  end
  for (int unsigned i = items.size(); i > 1; i--) begin
    rb_write_item swap;
    int unsigned j;
    j = geometry_rng.below(i);
    swap = items[i-1];
    items[i-1] = items[j];
    items[j] = swap;
  end
  foreach (items[i]) send_write(items[i]);
  if (reads_open) foreach (items[i]) wait_write(items[i]);
  else wait_idle();
  if (model.dirty_lines() != plan_written.size())
    tb_error($sformatf("the model holds %0d dirty lines after writing %0d", model.dirty_lines(),
                       plan_written.size()));
endtask

// One pass: sets in non-decreasing order, every written line exactly once and no other line,
// and with the port always ready and no read, one line per cycle
function automatic void check_pass(string label, bit gapless);
  bit seen[longint unsigned];
  int unsigned last_set;
  last_set = 0;
  foreach (drain_addrs[i]) begin
    longint unsigned line;
    int unsigned set;
    line = line_of(drain_addrs[i]);
    set = set_of_line(line);
    if (i > 0 && set < last_set)
      tb_error($sformatf("%s: drain write %0d of line %h (set %0d) after set %0d", label, i,
                         line, set, last_set));
    if (seen.exists(line)) tb_error($sformatf("%s: line %h drained twice", label, line));
    if (!plan_written.exists(line))
      tb_error($sformatf("%s: line %h drained, which was not written", label, line));
    if (gapless && i > 0 && drain_cycles[i] != drain_cycles[i-1] + 1)
      tb_error($sformatf("%s: %0d idle cycles before drain write %0d of line %h", label,
                         drain_cycles[i] - drain_cycles[i-1] - 1, i, line));
    seen[line] = 1;
    last_set = set;
  end
  foreach (plan_written[line])
    if (!seen.exists(line))
      tb_error($sformatf("%s: line %h (set %0d) was not drained", label, line, set_of_line(line)));
  tb_info($sformatf("%s: %0d lines in %0d sets drained", label, drain_addrs.size(),
                    plan_lines.size()));
endfunction

// Reads of planned lines while the drain runs, so merge lookups take the read port
task automatic drain_reads(int unsigned count);
  int unsigned sets[$];
  foreach (plan_lines[set]) sets.push_back(set);
  if (sets.size() == 0) return;
  repeat (count) begin
    int unsigned set;
    set = sets[geometry_rng.below(sets.size())];
    send_read(make_read(set_line(set, plan_tag_base + geometry_rng.below(plan_lines[set] + 1)), 0, 4));
  end
endtask

// Stress: 0 the port always ready, 1 randomly ready, 2 reads during the drain, 3 earlier reads
// that may return during the drain. Only 0 keeps the drain free of stalls.
task automatic commit_pass(string label, int unsigned stress);
  rb_write_item item;
  drain_clear();
  if (stress == 1) begin
    memory.aw_mode = READY_RANDOM;
    memory.w_mode = READY_RANDOM;
    memory.ready_percent = 40;
  end
  item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  send_write(item);
  if (stress == 2) drain_reads(16);
  wait_write(item, 20000);
  wait_idle();
  memory.set_ready(READY_ALWAYS);
  if (item.resp != AXI_RESP_OKAY) tb_error($sformatf("%s: COMMIT answered %0d", label, item.resp));
  wait_state(RB_EPOCH_REVOCABLE, 100);
  if (model.dirty_lines() != 0)
    tb_error($sformatf("%s: %0d lines dirty after the commit", label, model.dirty_lines()));
  check_pass(label, stress == 0);
endtask

// Rounds of each pattern, then random ones, each written in a shuffled order and committed.
// The port is always ready, randomly ready, or read during the drain.
task automatic test_drain_set_order();
  start_unit();
  drain_watch = 1;
  tb_info($sformatf("buffer of %0d lines, %0d ways, %0d sets", TB_BUFFER_LINES, TB_BUFFER_WAYS,
                    TB_BUFFER_SETS));
  for (int unsigned round = 0; round < 12; round++) begin
    int unsigned pattern;
    int unsigned stress;
    string label;
    pattern = round < 6 ? round : 5;
    stress = round % 3;
    label = $sformatf("round %0d (pattern %0d, stress %0d)", round, pattern, stress);
    plan_pattern(pattern);
    drain_clear();
    fill_plan(round * TB_BUFFER_WAYS);
    if (drain_addrs.size() != 0)
      tb_error($sformatf("%s: %0d drain writes before the COMMIT", label, drain_addrs.size()));
    commit_pass(label, stress);
  end
  drain_watch = 0;
endtask

// Passes of the other kinds, each checked like a commit's: a full buffer discarded and filled
// again, an event once the commit's drain has presented a line, a forced drain, an unlock, an
// overflow's forced drain with the overflowing beat waiting, and a commit while the clean
// copies of the last pass are kept by slow reads
task automatic test_drain_refill_order();
  rb_write_item item;
  string label;
  int unsigned tag_base;
  int unsigned kept[int unsigned];
  int unsigned full_sets[$];
  axi_addr_t extra;
  start_unit();
  drain_watch = 1;
  tag_base = 0;
  for (int unsigned round = 0; round < 12; round++) begin
    label = $sformatf("round %0d (kind %0d)", round, round % 6);
    case (round % 6)
      0: begin
        plan_pattern(4);
        drain_clear();
        fill_plan(tag_base);
        tag_base += TB_BUFFER_WAYS;
        discard_round(1);
        wait_idle();
        wait_state(RB_EPOCH_REVOCABLE, 200);
        if (model.dirty_lines() != 0 || drain_addrs.size() != 0)
          tb_error($sformatf("%s: %0d lines dirty and %0d drain writes after the discard", label,
                             model.dirty_lines(), drain_addrs.size()));
        plan_pattern(round < 6 ? 2 : 5);
        fill_plan(tag_base);
        commit_pass(label, 0);
      end
      1: begin
        plan_pattern(round < 6 ? 0 : 4);
        fill_plan(tag_base);
        drain_clear();
        item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
        send_write(item);
        while (drain_addrs.size() == 0 && !item.done) @(negedge clk);
        error_event(1);
        wait_write(item, 20000);
        wait_idle();
        if (item.resp != AXI_RESP_OKAY)
          tb_error($sformatf("%s: COMMIT with an event in its drain answered %0d", label, item.resp));
        wait_state(RB_EPOCH_REVOCABLE, 300);
        check_pass(label, 1);
      end
      2: begin
        plan_pattern(round < 6 ? 1 : 3);
        fill_plan(tag_base);
        drain_clear();
        do_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
        wait_state(RB_EPOCH_FIXED, 300);
        check_pass(label, 1);
        commit_expect();
        wait_state(RB_EPOCH_REVOCABLE, 100);
      end
      3: begin
        plan_pattern(5);
        fill_plan(tag_base);
        drain_clear();
        unlock_port();
        check_pass(label, 1);
        lock_port();
        arm_enable(1);
        commit_expect();
        wait_state(RB_EPOCH_REVOCABLE, 100);
      end
      4: begin
        // The overflowing beat waits in front of the buffer through the whole pass and is
        // stored once its set's clean copies retire, so only the next commit drains it
        plan_pattern(round < 6 ? 0 : 5);
        full_sets.delete();
        foreach (plan_lines[set]) if (plan_lines[set] == TB_BUFFER_WAYS) full_sets.push_back(set);
        if (full_sets.size() == 0) begin
          plan_set(TB_BUFFER_SETS - 1, TB_BUFFER_WAYS);
          full_sets.push_back(TB_BUFFER_SETS - 1);
        end
        fill_plan(tag_base);
        extra = set_line(full_sets[geometry_rng.below(full_sets.size())], tag_base + TB_BUFFER_WAYS);
        drain_clear();
        do_write(make_write(extra, 0, 4));
        wait_state(RB_EPOCH_FIXED, 300);
        check_pass({label, " forced"}, 1);
        if (model.overflows != round / 6 + 1)
          tb_error($sformatf("%s: the model counts %0d overflows", label, model.overflows));
        plan_lines.delete();
        plan_lines[set_of(extra)] = 1;
        plan_written.delete();
        plan_written[line_of(extra)] = 1;
        commit_pass({label, " commit"}, 0);
      end
      default: begin
        // Slow reads taken before the pass keep its generation, and so its clean copies,
        // while the next epoch fills the ways and sets left free and commits
        plan_pattern(5);
        fill_plan(tag_base);
        kept = plan_lines;
        memory.read_latency_min = 700;
        memory.read_latency_max = 800;
        drain_clear();
        item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
        send_write(item);
        drain_reads(8);
        wait_write(item, 20000);
        wait_state(RB_EPOCH_REVOCABLE, 100);
        check_pass({label, " first"}, 0);
        tag_base += TB_BUFFER_WAYS;
        plan_lines.delete();
        for (int unsigned set = 0; set < TB_BUFFER_SETS; set++) begin
          int unsigned room;
          room = TB_BUFFER_WAYS - (kept.exists(set) ? kept[set] : 0);
          if (room != 0 && geometry_rng.chance(50)) plan_set(set, 1 + geometry_rng.below(room));
        end
        drain_clear();
        fill_plan(tag_base, 1);
        if (drain_addrs.size() != 0)
          tb_error($sformatf("%s: %0d drain writes before the COMMIT", label, drain_addrs.size()));
        commit_pass({label, " second"}, 3);
        if (drain_open_reads.size() == 0 || drain_open_reads[0] == 0)
          tb_error($sformatf("%s: the slow reads returned before the second pass", label));
        memory.read_latency_min = 1;
        memory.read_latency_max = 1;
      end
    endcase
    tag_base += TB_BUFFER_WAYS;
  end
  drain_watch = 0;
endtask
