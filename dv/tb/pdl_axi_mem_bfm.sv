// Interconnect and memory model of one port
module pdl_axi_mem_bfm
  import pdl_pkg::*;
  import pdl_tb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  axi_req_t       req_i,
    output axi_rsp_t       rsp_o,
    input  logic     [1:0] lock_i,
    input  logic     [1:0] phase_i
);
  timeunit 1ns;
  timeprecision 1ps;

  typedef struct packed {
    axi_ax_t ax;
    longint unsigned due;
    int unsigned beat;
  } read_t;

  typedef struct packed {
    axi_b_t b;
    longint unsigned due;
  } write_t;

  logic [127:0] memory[logic [35:0]];
  axi_ax_t aw_list[$];
  axi_w_t w_list[$];
  read_t reads[$];
  write_t writes[$];
  bit [63:0] rng;
  int current_read;
  logic [3:0] free_history;
  axi_req_t req_q;
  axi_rsp_t rsp_q;
  axi_rsp_t rsp_prev;
  logic rst_q;
  longint unsigned aw_shown;

  // Accepted transfers, for the tests
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned ar_count;

  pdl_port_config config_h;

  initial begin
    config_h = new();
    port_config[PORT] = config_h;
    // Seed 1 keeps the stream that the directed tests were written against
    rng = (seed_number() == 1) ? rng_mix(64'h5eed_0000 + PORT, 64'h77) :
        test_seed(64'h5eed_0000 + PORT);
    rsp_o = '0;
    current_read = -1;
  end

  function automatic bit [63:0] draw();
    return rng_next(rng);
  endfunction

  function automatic logic [127:0] line_value(logic [35:0] line);
    if (memory.exists(line)) return memory[line];
    return {rng_mix(64'h3c3c, {28'h0, line}), rng_mix(64'hc3c3, {28'h0, line})};
  endfunction

  function automatic logic [35:0] beat_line(axi_ax_t ax, int unsigned beat);
    axi_addr_t addr;
    axi_addr_t span;
    addr = (ax.addr & ~axi_addr_t'((1 << ax.size) - 1)) + axi_addr_t'(beat << ax.size);
    if (ax.burst == AXI_BURST_WRAP) begin
      span = axi_addr_t'((int'(ax.len) + 1) << ax.size);
      addr = (ax.addr & ~(span - 1)) | ((ax.addr + axi_addr_t'(beat << ax.size)) & (span - 1));
    end
    if (beat == 0 || ax.burst == AXI_BURST_FIXED) addr = ax.addr;
    return addr[AXI_ADDR_W-1:4];
  endfunction

  function automatic longint unsigned due_cycle(axi_addr_t addr);
    if (in_range(addr, SLOW_BASE, 40'h0010_0000)) return cycle + config_h.slow_latency;
    return cycle + config_h.min_latency +
        (draw() % (config_h.max_latency - config_h.min_latency + 1));
  endfunction

  function automatic logic ready_draw(ready_mode_e mode);
    case (mode)
      READY_ALWAYS: return 1'b1;
      READY_RANDOM: return (draw() % 100) < config_h.ready_percent;
      READY_SLOW: return (draw() % 16) == 0;
      default: return 1'b0;
    endcase
  endfunction

  // A port that showed free on the last four cycles is unlocked for the firewall check
  function automatic bit port_unlocked();
    return free_history == 4'hF;
  endfunction

  // A free port's write is decided by the set in force when its core handed it over, and it
  // can wait in the firewall stage behind a local answer for long after that. Within 1000
  // cycles of a copy, or of one the model has announced for the next cycle, either set may
  // have decided, so only a write both sets refuse is flagged here. The window decode is tied
  // to the handover in the same way, so within 1000 cycles of a WIN_BASE write only an access
  // in both windows is flagged. The scoreboard checks each decision against its handover cycle.
  function automatic void check_request(axi_ax_t ax, bit write, longint unsigned shown);
    bit window;
    bit region;
    window = ax.addr[AXI_ADDR_W-1:12] == win_base_view;
    if (cycle < win_changed + 1000) window &= ax.addr[AXI_ADDR_W-1:12] == win_base_previous;
    if (window)
      tb_error($sformatf("port %0d: reserved-window %s reached the interconnect (addr %h)", PORT,
                         write ? "write" : "read", ax.addr));
    if (!write) return;
    region = region_hit(fw_active, ax.addr);
    if (shown < fw_changed + 1000) region &= region_hit(fw_previous, ax.addr);
    if (region && port_unlocked())
      tb_error($sformatf("port %0d: safety-region write from an unlocked port (addr %h)", PORT,
                         ax.addr));
  endfunction

  // Write completion once an AW has all its beats
  function automatic void complete_writes();
    axi_ax_t ax;
    write_t entry;
    logic [35:0] line;
    logic [127:0] value;
    while (aw_list.size() > 0 && w_list.size() > aw_list[0].len) begin
      ax = aw_list.pop_front();
      for (int unsigned i = 0; i <= ax.len; i++) begin
        axi_w_t beat;
        beat = w_list.pop_front();
        if (beat.last != (i == ax.len))
          tb_error($sformatf("port %0d: WLAST %0d on beat %0d of a %0d-beat burst", PORT,
                             beat.last, i, ax.len + 1));
        line = beat_line(ax, i);
        value = line_value(line);
        for (int b = 0; b < AXI_STRB_W; b++) if (beat.strb[b]) value[b*8+:8] = beat.data[b*8+:8];
        if (beat.strb != 0) memory[line] = value;
      end
      entry.b.id = ax.id;
      entry.b.resp = memory_resp(ax.addr);
      entry.due = due_cycle(ax.addr);
      writes.push_back(entry);
    end
  endfunction

  function automatic int pick_read();
    int candidates[$];
    bit seen[axi_id_t];
    for (int i = 0; i < reads.size(); i++) begin
      if (!seen.exists(reads[i].ax.id)) begin
        seen[reads[i].ax.id] = 1;
        if (reads[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[draw() % candidates.size()];
  endfunction

  function automatic int pick_write();
    int candidates[$];
    bit seen[axi_id_t];
    for (int i = 0; i < writes.size(); i++) begin
      if (!seen.exists(writes[i].b.id)) begin
        seen[writes[i].b.id] = 1;
        if (writes[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[draw() % candidates.size()];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni && config_h.survive_reset) begin
      // Keep the responses in flight, drop bursts whose data will never come
      rsp_o <= '0;
      rsp_q = '0;
      aw_list.delete();
      w_list.delete();
      current_read = -1;
      free_history = 4'hF;
      req_q = '0;
      rsp_prev = '0;
      rst_q = 1;
    end else if (!rst_ni) begin
      rsp_o <= '0;
      rsp_q = '0;
      aw_list.delete();
      w_list.delete();
      reads.delete();
      writes.delete();
      current_read = -1;
      free_history = 4'hF;
      req_q = '0;
      rsp_prev = '0;
      rst_q = 1;
    end else begin
      axi_rsp_t next;
      bit ar_done, aw_done, w_done, r_done, b_done;
      next = rsp_q;

      // Stability of the manager side
      if (!rst_q) begin
        if (req_q.aw_valid && !rsp_prev.aw_ready && (!req_i.aw_valid || req_i.aw != req_q.aw))
          tb_error($sformatf("port %0d: AW withdrawn or changed before AWREADY", PORT));
        if (req_q.w_valid && !rsp_prev.w_ready && (!req_i.w_valid || req_i.w != req_q.w))
          tb_error($sformatf("port %0d: W withdrawn or changed before WREADY", PORT));
        if (req_q.ar_valid && !rsp_prev.ar_ready && (!req_i.ar_valid || req_i.ar != req_q.ar))
          tb_error($sformatf("port %0d: AR withdrawn or changed before ARREADY", PORT));
      end
      rst_q = 0;

      free_history = {free_history[2:0], (lock_i == phase_i) && (phase_i[1] != phase_i[0])};
      if (req_i.aw_valid && !(req_q.aw_valid && !rsp_prev.aw_ready)) aw_shown = cycle;

      ar_done = req_i.ar_valid && rsp_q.ar_ready;
      aw_done = req_i.aw_valid && rsp_q.aw_ready;
      w_done = req_i.w_valid && rsp_q.w_ready;
      r_done = rsp_q.r_valid && req_i.r_ready;
      b_done = rsp_q.b_valid && req_i.b_ready;

      if (aw_done) begin
        check_request(req_i.aw, 1, aw_shown);
        aw_list.push_back(req_i.aw);
        aw_count++;
      end
      if (w_done) begin
        w_list.push_back(req_i.w);
        w_count++;
      end
      complete_writes();
      if (ar_done) begin
        read_t entry;
        check_request(req_i.ar, 0, cycle);
        entry.ax = req_i.ar;
        entry.due = due_cycle(req_i.ar.addr);
        entry.beat = 0;
        reads.push_back(entry);
        ar_count++;
      end

      // Read data, interleaved across IDs and in order per ID
      if (r_done) begin
        reads[current_read].beat++;
        if (reads[current_read].beat > reads[current_read].ax.len) begin
          reads.delete(current_read);
          current_read = -1;
        end else if (config_h.interleave) current_read = -1;
      end
      if (!next.r_valid || r_done) begin
        next.r_valid = 0;
        if (current_read < 0) current_read = pick_read();
        if (current_read >= 0) begin
          read_t entry;
          entry = reads[current_read];
          next.r_valid = 1;
          next.r.id = entry.ax.id;
          next.r.data = line_value(beat_line(entry.ax, entry.beat));
          next.r.resp = memory_resp(entry.ax.addr);
          next.r.last = entry.beat == entry.ax.len;
        end
      end

      // Write responses, in order per ID
      if (b_done) next.b_valid = 0;
      if (!next.b_valid) begin
        int pick;
        pick = pick_write();
        if (pick >= 0) begin
          next.b_valid = 1;
          next.b = writes[pick].b;
          writes.delete(pick);
        end
      end

      next.aw_ready = ready_draw(config_h.aw_mode);
      next.w_ready = ready_draw(config_h.w_mode);
      next.ar_ready = ready_draw(config_h.ar_mode);
      req_q = req_i;
      rsp_prev = rsp_q;
      rsp_q = next;
      rsp_o <= next;
    end
  end

endmodule
