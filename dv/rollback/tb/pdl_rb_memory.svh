// Interconnect and memory model of the manager port

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_STALL
} rb_ready_mode_e;

class rb_memory_read;
  axi_ax_t ar;
  longint unsigned due;
  int unsigned beat;
  logic [127:0] snapshot[$];
endclass

class rb_memory_write;
  axi_ax_t aw;
  longint unsigned due;
  logic [1:0] resp;
  longint unsigned lines[$];
  logic [127:0] values[$];
  logic [15:0] strobes[$];
endclass

class rb_memory;
  rb_rng rng;
  logic [127:0] lines[longint unsigned];
  axi_ax_t aw_list[$];
  axi_w_t w_list[$];
  rb_memory_read reads[$];
  rb_memory_write writes[$];
  int current_read;
  axi_rsp_t drive;

  // Channel readiness, latency and ordering
  rb_ready_mode_e aw_mode = READY_ALWAYS;
  rb_ready_mode_e w_mode = READY_ALWAYS;
  rb_ready_mode_e ar_mode = READY_ALWAYS;
  int unsigned ready_percent = 60;
  int unsigned read_latency_min = 1;
  int unsigned read_latency_max = 1;
  int unsigned write_latency_min = 1;
  int unsigned write_latency_max = 1;
  bit interleave = 0;

  // A write changes memory when its B is presented. A read takes its data when it is accepted
  // if this is set, else when each beat is presented, so a read accepted before an older
  // write's B may return the old bytes.
  bit read_at_accept = 0;

  // Chosen answers: writes to these lines, reads from these lines, one-off latencies
  logic [1:0] write_error[longint unsigned];
  logic [1:0] read_error[longint unsigned];
  int unsigned slow_read[longint unsigned];
  bit exclusive_okay = 1;

  // Counts for the tests
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned ar_count;
  longint unsigned ar_cycle_of[axi_addr_t];

  function new();
    rng = new(64'h6d65_6d6f);
    drive = '0;
    current_read = -1;
  endfunction

  function void set_ready(rb_ready_mode_e mode);
    aw_mode = mode;
    w_mode = mode;
    ar_mode = mode;
  endfunction

  function void set_latency(int unsigned low, int unsigned high);
    read_latency_min = low;
    read_latency_max = high;
    write_latency_min = low;
    write_latency_max = high;
  endfunction

  function logic [127:0] line_value(longint unsigned line);
    if (lines.exists(line)) return lines[line];
    return memory_fill(line);
  endfunction

  function logic [7:0] byte_value(axi_addr_t addr);
    logic [127:0] value;
    value = line_value(line_of(addr));
    return value[addr[3:0]*8+:8];
  endfunction

  // Another manager's store, visible at once
  function void poke(axi_addr_t addr, logic [7:0] value);
    logic [127:0] line;
    line = line_value(line_of(addr));
    line[addr[3:0]*8+:8] = value;
    lines[line_of(addr)] = line;
  endfunction

  function void reset();
    aw_list.delete();
    w_list.delete();
    reads.delete();
    writes.delete();
    current_read = -1;
    drive = '0;
  endfunction

  function logic ready_draw(rb_ready_mode_e mode);
    case (mode)
      READY_ALWAYS: return 1'b1;
      READY_RANDOM: return rng.chance(ready_percent);
      default: return 1'b0;
    endcase
  endfunction

  function void complete_writes();
    while (aw_list.size() > 0 && w_list.size() > int'(aw_list[0].len)) begin
      rb_memory_write entry;
      entry = new();
      entry.aw = aw_list.pop_front();
      entry.resp = (entry.aw.lock && exclusive_okay) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
      for (int unsigned i = 0; i <= entry.aw.len; i++) begin
        axi_w_t beat;
        longint unsigned line;
        logic [127:0] value;
        int found;
        beat = w_list.pop_front();
        if (beat.last != (i == entry.aw.len))
          tb_error($sformatf("port: WLAST %0d on beat %0d of a %0d-beat burst", beat.last, i,
                             entry.aw.len + 1));
        line = line_of(beat_address(entry.aw, i));
        if (write_error.exists(line)) entry.resp = write_error[line];
        // Later beats of the same line add to the earlier ones of this burst
        found = -1;
        foreach (entry.lines[k]) if (entry.lines[k] == line) found = k;
        if (found < 0) begin
          entry.lines.push_back(line);
          entry.values.push_back('0);
          entry.strobes.push_back('0);
          found = entry.lines.size() - 1;
        end
        value = entry.values[found];
        for (int b = 0; b < AXI_STRB_W; b++) if (beat.strb[b]) value[b*8+:8] = beat.data[b*8+:8];
        entry.values[found] = value;
        entry.strobes[found] |= beat.strb;
      end
      entry.due = cycle + rng.range(write_latency_min, write_latency_max);
      writes.push_back(entry);
    end
  endfunction

  function void apply(rb_memory_write entry);
    foreach (entry.lines[k]) begin
      logic [127:0] value;
      value = line_value(entry.lines[k]);
      for (int b = 0; b < AXI_STRB_W; b++)
        if (entry.strobes[k][b]) value[b*8+:8] = entry.values[k][b*8+:8];
      lines[entry.lines[k]] = value;
    end
  endfunction

  // Oldest read of each ID is a candidate once it is due
  function int pick_read();
    int candidates[$];
    bit seen[axi_id_t];
    foreach (reads[i]) begin
      if (!seen.exists(reads[i].ar.id)) begin
        seen[reads[i].ar.id] = 1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function int pick_write();
    int candidates[$];
    bit seen[axi_id_t];
    foreach (writes[i]) begin
      if (!seen.exists(writes[i].aw.id)) begin
        seen[writes[i].aw.id] = 1;
        if (writes[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.below(candidates.size())];
  endfunction

  function logic [1:0] read_resp(axi_ax_t ar, int unsigned beat);
    longint unsigned line;
    line = line_of(beat_address(ar, beat));
    if (read_error.exists(line)) return read_error[line];
    if (ar.lock && exclusive_okay) return AXI_RESP_EXOKAY;
    return AXI_RESP_OKAY;
  endfunction

  function void step(axi_req_t req);
    axi_rsp_t next;
    bit r_done;
    bit b_done;
    next = drive;
    r_done = drive.r_valid && req.r_ready;
    b_done = drive.b_valid && req.b_ready;

    if (req.aw_valid && drive.aw_ready) begin
      aw_list.push_back(req.aw);
      aw_count++;
    end
    if (req.w_valid && drive.w_ready) begin
      w_list.push_back(req.w);
      w_count++;
    end
    complete_writes();
    if (req.ar_valid && drive.ar_ready) begin
      rb_memory_read entry;
      longint unsigned line;
      entry = new();
      entry.ar = req.ar;
      line = line_of(req.ar.addr);
      entry.due = cycle + (slow_read.exists(line) ? slow_read[line] :
                           rng.range(read_latency_min, read_latency_max));
      if (read_at_accept)
        for (int unsigned i = 0; i <= req.ar.len; i++)
          entry.snapshot.push_back(line_value(line_of(beat_address(req.ar, i))));
      reads.push_back(entry);
      ar_count++;
      ar_cycle_of[req.ar.addr] = cycle;
    end

    // Read data, in order per ID, interleaved across IDs if asked
    if (r_done) begin
      reads[current_read].beat++;
      if (reads[current_read].beat > reads[current_read].ar.len) begin
        reads.delete(current_read);
        current_read = -1;
      end else if (interleave) current_read = -1;
    end
    if (!drive.r_valid || r_done) begin
      next.r_valid = 0;
      next.r = {rng.next(), rng.next(), rng.next()};
      if (current_read < 0) current_read = pick_read();
      if (current_read >= 0) begin
        rb_memory_read entry;
        entry = reads[current_read];
        next.r_valid = 1;
        next.r.id = entry.ar.id;
        next.r.data = read_at_accept ? entry.snapshot[entry.beat] :
            line_value(line_of(beat_address(entry.ar, entry.beat)));
        next.r.resp = read_resp(entry.ar, entry.beat);
        next.r.last = entry.beat == entry.ar.len;
      end
    end

    // Write responses, in order per ID
    if (b_done) next.b_valid = 0;
    if (!next.b_valid) begin
      int pick;
      pick = pick_write();
      next.b = {rng.next()};
      if (pick >= 0) begin
        next.b_valid = 1;
        next.b.id = writes[pick].aw.id;
        next.b.resp = writes[pick].resp;
        apply(writes[pick]);
        writes.delete(pick);
      end
    end

    next.aw_ready = ready_draw(aw_mode);
    next.w_ready = ready_draw(w_mode);
    next.ar_ready = ready_draw(ar_mode);
    drive = next;
  endfunction
endclass
