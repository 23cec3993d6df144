// AXI manager model of the group side

class rb_write_item;
  axi_ax_t aw;
  axi_w_t beats[$];
  bit w_first;
  // The W beats wait while this is set, and so do the beats of later writes
  bit w_held;
  int unsigned delay;
  bit aw_done;
  longint unsigned aw_cycle;
  int unsigned w_sent;
  longint unsigned last_w_cycle;
  bit done;
  longint unsigned b_cycle;
  logic [1:0] resp;
endclass

class rb_read_item;
  axi_ax_t ar;
  int unsigned delay;
  bit ar_done;
  longint unsigned ar_cycle;
  axi_r_t beats[$];
  longint unsigned beat_cycles[$];
  bit done;
endclass

class rb_manager;
  rb_rng rng;
  rb_write_item aw_queue[$];
  rb_write_item w_queue[$];
  rb_read_item ar_queue[$];
  rb_write_item b_wait[$];
  rb_read_item r_wait[$];
  axi_req_t drive;
  int unsigned aw_wait;
  int unsigned ar_wait;

  // Backpressure and gaps, in percent
  int unsigned r_ready_percent = 100;
  int unsigned b_ready_percent = 100;
  int unsigned w_gap_percent = 0;
  int unsigned max_reads = 32;
  int unsigned max_writes = 32;
  int unsigned unexpected;

  function new();
    rng = new(64'h4d41_4e41);
    drive = '0;
  endfunction

  function void write(rb_write_item item);
    aw_queue.push_back(item);
    w_queue.push_back(item);
  endfunction

  function void read(rb_read_item item);
    ar_queue.push_back(item);
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        b_wait.size() == 0 && r_wait.size() == 0;
  endfunction

  // Everything in flight is lost in a reset
  function void reset();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_wait.delete();
    r_wait.delete();
    drive = '0;
    aw_wait = 0;
    ar_wait = 0;
  endfunction

  function axi_ax_t junk_ax();
    axi_ax_t ax;
    ax = {rng.next(), rng.next()};
    return ax;
  endfunction

  // One clock edge: the handshakes of the cycle that ends, then the next cycle's outputs
  function void step(axi_rsp_t rsp);
    axi_req_t next;
    bit aw_done;
    bit w_done;
    bit ar_done;
    aw_done = drive.aw_valid && rsp.aw_ready;
    w_done = drive.w_valid && rsp.w_ready;
    ar_done = drive.ar_valid && rsp.ar_ready;

    if (aw_done) begin
      rb_write_item item;
      item = aw_queue.pop_front();
      item.aw_done = 1;
      item.aw_cycle = cycle;
      b_wait.push_back(item);
    end
    if (w_done) begin
      rb_write_item item;
      item = w_queue[0];
      item.w_sent++;
      item.last_w_cycle = cycle;
      if (item.w_sent == item.beats.size()) void'(w_queue.pop_front());
    end
    if (ar_done) begin
      rb_read_item item;
      item = ar_queue.pop_front();
      item.ar_done = 1;
      item.ar_cycle = cycle;
      r_wait.push_back(item);
    end
    if (rsp.r_valid && drive.r_ready) begin
      int found;
      found = -1;
      foreach (r_wait[i]) if (found < 0 && r_wait[i].ar.id == rsp.r.id) found = i;
      if (found < 0) unexpected++;
      else begin
        rb_read_item item;
        item = r_wait[found];
        item.beats.push_back(rsp.r);
        item.beat_cycles.push_back(cycle);
        if (item.beats.size() == int'(item.ar.len) + 1) begin
          item.done = 1;
          r_wait.delete(found);
        end
      end
    end
    if (rsp.b_valid && drive.b_ready) begin
      int found;
      found = -1;
      foreach (b_wait[i]) if (found < 0 && b_wait[i].aw.id == rsp.b.id) found = i;
      if (found < 0) unexpected++;
      else begin
        b_wait[found].done = 1;
        b_wait[found].b_cycle = cycle;
        b_wait[found].resp = rsp.b.resp;
        b_wait.delete(found);
      end
    end

    next = drive;

    // AW, after the item's own delay
    if (!drive.aw_valid || aw_done) begin
      next.aw_valid = 0;
      next.aw = junk_ax();
      if (aw_queue.size() != 0 && b_wait.size() < max_writes) begin
        if (aw_wait >= aw_queue[0].delay) begin
          next.aw_valid = 1;
          next.aw = aw_queue[0].aw;
          aw_wait = 0;
        end else aw_wait++;
      end
    end

    // W beats follow the AW order, and may lead their AW where the item allows it
    if (!drive.w_valid || w_done) begin
      next.w_valid = 0;
      next.w = {rng.next(), rng.next(), rng.next()};
      if (w_queue.size() != 0 && !rng.chance(w_gap_percent)) begin
        rb_write_item item;
        item = w_queue[0];
        if (!item.w_held && (item.aw_done || item.w_first ||
                             (next.aw_valid && aw_queue.size() != 0 && aw_queue[0] == item))) begin
          next.w_valid = 1;
          next.w = item.beats[item.w_sent];
        end
      end
    end

    if (!drive.ar_valid || ar_done) begin
      next.ar_valid = 0;
      next.ar = junk_ax();
      if (ar_queue.size() != 0 && r_wait.size() < max_reads) begin
        if (ar_wait >= ar_queue[0].delay) begin
          next.ar_valid = 1;
          next.ar = ar_queue[0].ar;
          ar_wait = 0;
        end else ar_wait++;
      end
    end

    next.r_ready = rng.chance(r_ready_percent);
    next.b_ready = rng.chance(b_ready_percent);
    drive = next;
  endfunction
endclass
