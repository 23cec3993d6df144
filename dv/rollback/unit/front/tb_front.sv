// Smoke test of the rollback unit's front and merge, with the epoch controls driven by the
// test and small models of the epoch buffer and the interconnect
module tb;
  timeunit 1ns; timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_rb_pkg::*;

  localparam int unsigned CONFIRM = RB_CONFIRM_CYCLES;
  localparam int unsigned MEMORY_LATENCY = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Units under test
  axi_req_t frame_req;
  axi_rsp_t frame_rsp;
  axi_req_t port_req;
  axi_rsp_t port_rsp;
  rb_cfg_t cfg;
  rb_status_t status;
  rb_epoch_ctrl_t ctrl;
  rb_front_stat_t stat;
  rb_store_req_t store;
  logic store_ready;
  rb_store_done_t store_done;
  rb_read_issue_t issue;
  rb_merge_stat_t merge_stat;
  rb_r_beat_t merge_r;
  logic merge_r_ready;
  rb_drain_port_t drain;
  rb_port_drain_t drain_rsp;
  rb_err_vec_t front_err;
  rb_err_vec_t merge_err;
  rb_lookup_req_t lookup;
  rb_lookup_rsp_t lookup_rsp;
  rb_gen_stat_t gen;
  rb_pass_t pass;

  pdl_rb_front u_front (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .frame_front_req_i         (frame_req),
      .front_frame_rsp_o         (frame_rsp),
      .front_port_req_o          (port_req),
      .port_front_rsp_i          (port_rsp),
      .regs_front_cfg_i          (cfg),
      .regs_front_status_i       (status),
      .epoch_front_ctrl_i        (ctrl),
      .front_epoch_stat_o        (stat),
      .front_buffer_store_o      (store),
      .buffer_front_store_ready_i(store_ready),
      .buffer_front_store_done_i (store_done),
      .front_merge_issue_o       (issue),
      .merge_front_stat_i        (merge_stat),
      .merge_front_r_i           (merge_r),
      .front_merge_r_ready_o     (merge_r_ready),
      .drain_front_port_i        (drain),
      .front_drain_port_o        (drain_rsp),
      .front_regs_err_o          (front_err)
  );

  pdl_rb_merge u_merge (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .port_merge_r_valid_i (port_rsp.r_valid),
      .port_merge_r_i       (port_rsp.r),
      .front_merge_issue_i  (issue),
      .merge_front_stat_o   (merge_stat),
      .merge_front_r_o      (merge_r),
      .front_merge_r_ready_i(merge_r_ready),
      .merge_buffer_lookup_o(lookup),
      .buffer_merge_lookup_i(lookup_rsp),
      .merge_gen_o          (gen),
      .drain_merge_pass_i   (pass),
      .merge_regs_err_o     (merge_err)
  );

  // Cycle count and checks
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && (front_err !== '0 || merge_err !== '0)) begin
      failed++;
      $error("cycle %0d: own error front %b merge %b", cycle, front_err, merge_err);
    end
  end

  // Epoch buffer model: stores complete in the cycle after the request, lookups answer in the
  // cycle after the request, and a store without strobes allocates no line
  logic [7:0] buffer_byte[rb_line_addr_t][RB_LINE_BYTES];
  logic [RB_LINE_BYTES-1:0] buffer_mask[rb_line_addr_t];

  always_ff @(posedge clk) begin
    store_done <= '0;
    lookup_rsp <= '0;
    if (store.valid && store_ready) begin
      if (!buffer_mask.exists(store.line) && store.strb != '0) buffer_mask[store.line] = '0;
      for (int i = 0; i < RB_LINE_BYTES; i++) begin
        if (store.strb[i]) begin
          buffer_byte[store.line][i] = store.data[i*8+:8];
          buffer_mask[store.line][i] = 1'b1;
        end
      end
      store_done <= '{valid: 1'b1, last: store.last};
    end
    if (lookup.valid && buffer_mask.exists(lookup.line)) begin
      lookup_rsp.valid <= 1'b1;
      lookup_rsp.mask <= buffer_mask[lookup.line];
      for (int i = 0; i < RB_LINE_BYTES; i++) begin
        if (buffer_mask[lookup.line][i]) begin
          lookup_rsp.data[i*8+:8] <= buffer_byte[lookup.line][i];
          lookup_rsp.parity[i] <= ^buffer_byte[lookup.line][i];
        end
      end
    end
  end

  // Interconnect model: always ready, reads answered MEMORY_LATENCY cycles after the AR, B
  // one cycle after the last W
  logic [7:0] memory[axi_addr_t];
  axi_ax_t read_queue[$];
  longint unsigned read_due[$];
  axi_ax_t write_queue[$];
  axi_b_t b_queue[$];
  axi_addr_t read_addr;
  int unsigned read_beat;
  axi_addr_t write_addr;
  int unsigned port_r_beats;
  longint unsigned port_r_cycle[$];

  function automatic logic [7:0] memory_byte(axi_addr_t addr);
    return memory.exists(addr) ? memory[addr] : addr[7:0] ^ 8'h5A;
  endfunction

  always_comb begin
    port_rsp = '0;
    port_rsp.aw_ready = 1'b1;
    port_rsp.w_ready = write_queue.size() != 0;
    port_rsp.ar_ready = 1'b1;
    if (read_queue.size() != 0 && read_due[0] <= cycle) begin
      port_rsp.r_valid = 1'b1;
      port_rsp.r.id = read_queue[0].id;
      port_rsp.r.last = read_beat == read_queue[0].len;
      for (int i = 0; i < RB_LINE_BYTES; i++) begin
        port_rsp.r.data[i*8+:8] = memory_byte({read_addr[AXI_ADDR_W-1:4], 4'(i)});
      end
    end
    if (b_queue.size() != 0) begin
      port_rsp.b_valid = 1'b1;
      port_rsp.b = b_queue[0];
    end
  end

  // The model samples the handshakes at the edge and updates its state just after it, so no
  // flop of the units sees the new state at the same edge
  always @(posedge clk) begin
    bit ar_take;
    bit r_take;
    bit aw_take;
    bit w_take;
    bit b_take;
    axi_req_t req;
    longint unsigned now;
    now = cycle;
    ar_take = port_req.ar_valid && port_rsp.ar_ready;
    r_take = port_rsp.r_valid && port_req.r_ready;
    aw_take = port_req.aw_valid && port_rsp.aw_ready;
    w_take = port_req.w_valid && port_rsp.w_ready;
    b_take = port_rsp.b_valid && port_req.b_ready;
    req = port_req;
    #1;
    if (ar_take) begin
      if (read_queue.size() == 0) begin
        read_addr = req.ar.addr;
        read_beat = 0;
      end
      read_queue.push_back(req.ar);
      read_due.push_back(now + MEMORY_LATENCY);
    end
    if (r_take) begin
      port_r_beats++;
      port_r_cycle.push_back(now);
      if (port_rsp.r.last) begin
        void'(read_queue.pop_front());
        void'(read_due.pop_front());
        if (read_queue.size() != 0) read_addr = read_queue[0].addr;
        read_beat = 0;
      end else begin
        read_addr = rb_next_beat(read_addr, rb_beat_step(read_queue[0].len, read_queue[0].size,
                                                          read_queue[0].burst));
        read_beat++;
      end
    end
    if (aw_take) begin
      if (write_queue.size() == 0) write_addr = req.aw.addr;
      write_queue.push_back(req.aw);
    end
    if (w_take) begin
      for (int i = 0; i < RB_LINE_BYTES; i++) begin
        if (req.w.strb[i]) memory[{write_addr[AXI_ADDR_W-1:4], 4'(i)}] = req.w.data[i*8+:8];
      end
      if (req.w.last) begin
        b_queue.push_back('{id: write_queue[0].id, resp: AXI_RESP_OKAY});
        void'(write_queue.pop_front());
        if (write_queue.size() != 0) write_addr = write_queue[0].addr;
      end else begin
        write_addr = rb_next_beat(write_addr, rb_beat_step(write_queue[0].len, write_queue[0].size,
                                                            write_queue[0].burst));
      end
    end
    if (b_take) void'(b_queue.pop_front());
  end

  // Group-side monitors: every R and B the group takes, with its cycle
  axi_r_t group_r[$];
  longint unsigned group_r_cycle[$];
  axi_b_t group_b[$];
  longint unsigned group_b_cycle[$];

  always_ff @(posedge clk) begin
    if (frame_rsp.r_valid && frame_req.r_ready) begin
      group_r.push_back(frame_rsp.r);
      group_r_cycle.push_back(cycle);
    end
    if (frame_rsp.b_valid && frame_req.b_ready) begin
      group_b.push_back(frame_rsp.b);
      group_b_cycle.push_back(cycle);
    end
  end

  // Group-side drivers
  function automatic axi_ax_t make_ax(axi_id_t id, axi_addr_t addr, int unsigned len,
                                      logic [3:0] cache, logic lock, logic [2:0] size = 3'd4);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = size;
    ax.burst = AXI_BURST_INCR;
    ax.cache = cache;
    ax.lock = lock;
    return ax;
  endfunction

  task automatic send_ar(axi_ax_t ax, output longint unsigned taken);
    frame_req.ar_valid <= 1'b1;
    frame_req.ar <= ax;
    do @(posedge clk); while (!frame_rsp.ar_ready);
    taken = cycle;
    frame_req.ar_valid <= 1'b0;
  endtask

  task automatic send_aw(axi_ax_t ax, output longint unsigned taken);
    frame_req.aw_valid <= 1'b1;
    frame_req.aw <= ax;
    do @(posedge clk); while (!frame_rsp.aw_ready);
    taken = cycle;
    frame_req.aw_valid <= 1'b0;
  endtask

  task automatic send_w(axi_data_t data[$], axi_strb_t strb, output longint unsigned last_taken);
    foreach (data[i]) begin
      frame_req.w_valid <= 1'b1;
      frame_req.w <= '{data: data[i], strb: strb, last: i == data.size() - 1};
      do @(posedge clk); while (!frame_rsp.w_ready);
    end
    last_taken = cycle;
    frame_req.w_valid <= 1'b0;
  endtask

  task automatic write(axi_ax_t ax, axi_data_t data[$], axi_strb_t strb,
                       output longint unsigned aw_taken, output longint unsigned w_taken);
    fork
      send_aw(ax, aw_taken);
      send_w(data, strb, w_taken);
    join
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_b(int unsigned count);
    while (group_b.size() < count) @(posedge clk);
  endtask

  task automatic wait_r(int unsigned count);
    while (group_r.size() < count) @(posedge clk);
  endtask

  // Beats with strobes of buffered writes taken on the locked path and not yet stored. The
  // front must show them as buffer_pending in every cycle until the buffer model stores them.
  bit group_aw_buffered[$];
  int unsigned unstored_beats;
  int unsigned pending_misses;

  always @(posedge clk) begin
    if (rst_n && ctrl.locked_path && unstored_beats != 0 && !stat.buffer_pending) pending_misses++;
    if (rst_n && ctrl.locked_path && frame_req.aw_valid && frame_rsp.aw_ready) begin
      group_aw_buffered.push_back(frame_req.aw.cache[1] && !frame_req.aw.lock &&
                                  frame_req.aw.addr[AXI_ADDR_W-1:12] != cfg.win_base);
    end
    if (rst_n && ctrl.locked_path && frame_req.w_valid && frame_rsp.w_ready) begin
      if (group_aw_buffered[0] && frame_req.w.strb != '0) unstored_beats++;
      if (frame_req.w.last) void'(group_aw_buffered.pop_front());
    end
    if (store.valid && store_ready && store.strb != '0) unstored_beats--;
  end

  // Cycles from the handshake at the group to the first show at the manager port
  longint unsigned port_ar_first[$];
  longint unsigned port_aw_first[$];
  longint unsigned port_w_first[$];
  logic port_ar_shown_q;
  logic port_aw_shown_q;
  logic port_w_shown_q;

  longint unsigned group_w_cycle[$];

  always @(posedge clk) begin
    if (frame_req.w_valid && frame_rsp.w_ready) group_w_cycle.push_back(cycle);
    if (port_req.ar_valid && !port_ar_shown_q) port_ar_first.push_back(cycle);
    if (port_req.aw_valid && !port_aw_shown_q) port_aw_first.push_back(cycle);
    if (port_req.w_valid && !port_w_shown_q) port_w_first.push_back(cycle);
    port_ar_shown_q <= port_req.ar_valid && !port_rsp.ar_ready;
    port_aw_shown_q <= port_req.aw_valid && !port_rsp.aw_ready;
    port_w_shown_q <= port_req.w_valid && !port_rsp.w_ready;
  end

  // The test
  initial begin
    longint unsigned aw_taken;
    longint unsigned w_taken;
    longint unsigned ar_taken;
    int unsigned r_seen;
    int unsigned b_seen;

    frame_req = '0;
    frame_req.r_ready = 1'b1;
    frame_req.b_ready = 1'b1;
    cfg = '0;
    cfg.win_base = RB_WIN_BASE_RESET;
    status = '0;
    status.commits = 16'h1234;
    status.state = RB_EPOCH_REVOCABLE;
    ctrl = '0;
    ctrl.hold = 1'b1;
    drain = '0;
    pass = '0;
    store_ready = 1'b1;
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    ctrl.hold <= 1'b0;
    wait_cycles(1);

    // Free port: a read and a write pass with no added cycle
    fork
      send_ar(make_ax(6'd1, 40'h10_0000, 0, 4'b0011, 1'b0), ar_taken);
      begin
        @(negedge clk);
        check(port_req.ar_valid && port_req.ar.addr == 40'h10_0000,
              "free AR shown in its own cycle");
      end
    join
    write(make_ax(6'd2, 40'h10_0100, 1, 4'b0011, 1'b0), '{128'h1, 128'h2}, '1, aw_taken,
          w_taken);
    wait_r(1);
    wait_b(1);
    check(group_r_cycle[0] == port_r_cycle[0], "free R with no added cycle");
    check(memory[40'h10_0110] == 8'h2, "free write reached memory");

    // Lock: hold, wait for the pass-through to be idle, select the locked path
    ctrl.hold <= 1'b1;
    wait_cycles(1);
    while (!stat.pass_idle) @(posedge clk);
    ctrl.locked_path <= 1'b1;
    ctrl.hold <= 1'b0;
    ctrl.release_read <= 1'b1;
    ctrl.release_write <= 1'b1;
    ctrl.stable <= 1'b1;
    wait_cycles(1);

    // Buffered write: stored, not at the port, B within 4 cycles of the last W
    b_seen = group_b.size();
    write(make_ax(6'd3, 40'h20_0000, 1, 4'b0011, 1'b0), '{128'hA1, 128'hB2}, 16'h0001,
          aw_taken, w_taken);
    wait_b(b_seen + 1);
    check(group_b_cycle[b_seen] - w_taken <= 4, $sformatf(
          "buffered B %0d cycles after the last W", group_b_cycle[b_seen] - w_taken));
    check(group_b[b_seen].id == 6'd3 && group_b[b_seen].resp == AXI_RESP_OKAY, "buffered B");
    check(!memory.exists(40'h20_0000), "buffered write kept off memory");
    check(buffer_mask.exists(36'h2_0000) && buffer_byte[36'h2_0000][0] == 8'hA1,
          "first beat stored");
    check(buffer_mask.exists(36'h2_0001) && buffer_byte[36'h2_0001][0] == 8'hB2,
          "second beat stored");

    // Passed read of the buffered line: one added cycle on AR, merged data at most 3 cycles
    // after the port
    r_seen = group_r.size();
    port_ar_first.delete();
    port_r_cycle.delete();
    send_ar(make_ax(6'd4, 40'h20_0000, 1, 4'b0011, 1'b0), ar_taken);
    wait_r(r_seen + 2);
    $display("added cycles: locked AR %0d, first R beat %0d", port_ar_first[0] - ar_taken,
             group_r_cycle[r_seen] - port_r_cycle[0]);
    check(port_ar_first[0] == ar_taken + 1, $sformatf(
          "locked AR shown %0d cycles after its handshake", port_ar_first[0] - ar_taken));
    check(group_r_cycle[r_seen] - port_r_cycle[0] <= 3, $sformatf(
          "first merged beat %0d cycles after the port", group_r_cycle[r_seen] -
          port_r_cycle[0]));
    check(group_r_cycle[r_seen+1] == group_r_cycle[r_seen] + 1, "one beat per cycle");
    check(group_r[r_seen].data[7:0] == 8'hA1 && group_r[r_seen].data[15:8] ==
          memory_byte(40'h20_0001), "first beat merged");
    check(group_r[r_seen+1].data[7:0] == 8'hB2 && group_r[r_seen+1].last, "second beat merged");

    // STATUS read from the window
    r_seen = group_r.size();
    send_ar(make_ax(6'd5, {RB_WIN_BASE_RESET, 12'h008}, 0, 4'b0000, 1'b0, 3'd3), ar_taken);
    wait_r(r_seen + 1);
    check(group_r[r_seen].data == {status, status} && group_r[r_seen].resp == AXI_RESP_OKAY &&
          group_r[r_seen].id == 6'd5, $sformatf("STATUS answer %p", group_r[r_seen]));

    // A read right behind a STATUS read waits until the STATUS answer has been handed over
    r_seen = group_r.size();
    begin
      longint unsigned next_taken;
      send_ar(make_ax(6'd5, {RB_WIN_BASE_RESET, 12'h008}, 0, 4'b0000, 1'b0, 3'd3), ar_taken);
      send_ar(make_ax(6'd5, 40'h20_0000, 0, 4'b0011, 1'b0), next_taken);
      wait_r(r_seen + 2);
      check(next_taken >= group_r_cycle[r_seen], $sformatf(
            "read taken in %0d, behind the STATUS answer in %0d", next_taken,
            group_r_cycle[r_seen]));
    end

    // A buffered write with no strobe set stores nothing and is answered
    b_seen = group_b.size();
    write(make_ax(6'd11, 40'h50_0000, 0, 4'b0011, 1'b0), '{128'hFF}, '0, aw_taken, w_taken);
    wait_b(b_seen + 1);
    check(!buffer_mask.exists(36'h5_0000), "no line for a beat without strobes");
    check(group_b[b_seen].id == 6'd11 && group_b[b_seen].resp == AXI_RESP_OKAY,
          "write without strobes answered");

    // Illegal window read burst: SLVERR on every beat
    r_seen = group_r.size();
    send_ar(make_ax(6'd6, {RB_WIN_BASE_RESET, 12'h040}, 2, 4'b0000, 1'b0), ar_taken);
    wait_r(r_seen + 3);
    check(group_r[r_seen].resp == AXI_RESP_SLVERR && group_r[r_seen+2].last &&
          !group_r[r_seen+1].last && group_r[r_seen+2].data == '0, "illegal window read");

    $display("cycle %0d: irrevocable write", cycle);
    // Irrevocable write: shown after the confirmation, B from memory
    b_seen = group_b.size();
    port_aw_first.delete();
    port_w_first.delete();
    write(make_ax(6'd7, 40'h30_0000, 0, 4'b0000, 1'b0), '{128'hC3}, '1, aw_taken, w_taken);
    wait_b(b_seen + 1);
    $display("added cycles: irrevocable AW %0d, W %0d", port_aw_first[0] - aw_taken,
             port_w_first[0] - w_taken);
    check(port_aw_first[0] >= aw_taken + CONFIRM + 1, $sformatf(
          "irrevocable AW shown %0d cycles after its handshake", port_aw_first[0] - aw_taken));
    check(port_w_first[0] >= w_taken + CONFIRM + 1, "irrevocable W confirmed");
    check(memory[40'h30_0000] == 8'hC3, "irrevocable write reached memory");

    $display("cycle %0d: irrevocable read", cycle);
    // Irrevocable read, not merged
    r_seen = group_r.size();
    port_ar_first.delete();
    send_ar(make_ax(6'd8, 40'h20_0000, 0, 4'b0000, 1'b0), ar_taken);
    wait_r(r_seen + 1);
    check(port_ar_first[0] >= ar_taken + CONFIRM + 1, "irrevocable AR confirmed");
    check(group_r[r_seen].data[7:0] == memory_byte(40'h20_0000), "irrevocable read not merged");

    $display("cycle %0d: commit", cycle);
    // COMMIT: the front reports it, the answer comes from the epoch controls
    b_seen = group_b.size();
    fork
      write(make_ax(6'd9, {RB_WIN_BASE_RESET, 12'h000}, 0, 4'b0, 1'b0, 3'd3), '{128'h0}, '1, aw_taken,
            w_taken);
      begin
        while (!stat.commit) @(posedge clk);
        check(cycle == w_taken + 1, "commit reported in the cycle after its handshake");
        wait_cycles(5);
        ctrl.commit_answer <= 1'b1;
        @(posedge clk);
        ctrl.commit_answer <= 1'b0;
      end
    join
    wait_b(b_seen + 1);
    check(group_b[b_seen].id == 6'd9 && group_b[b_seen].resp == AXI_RESP_OKAY, "COMMIT B");

    $display("cycle %0d: back to back", cycle);
    // Back to back buffered writes with one ID keep AW order, one W beat per cycle
    b_seen = group_b.size();
    fork
      begin
        send_aw(make_ax(6'd10, 40'h40_0000, 3, 4'b0011, 1'b0), aw_taken);
        send_aw(make_ax(6'd10, 40'h40_0040, 3, 4'b0011, 1'b0), aw_taken);
      end
      begin
        send_w('{128'h1, 128'h2, 128'h3, 128'h4}, '1, w_taken);
        send_w('{128'h5, 128'h6, 128'h7, 128'h8}, '1, w_taken);
      end
    join
    wait_b(b_seen + 2);
    check(group_w_cycle[$] - group_w_cycle[$-7] == 7, "one W beat per cycle");
    check(group_b_cycle[b_seen+1] - w_taken <= 4, "second buffered B in time");
    $display("added cycles: buffered B %0d after the last W", group_b_cycle[b_seen+1] - w_taken);
    check(buffer_byte[36'h4_0007][0] == 8'h8, "last beat of the second write stored");

    wait_cycles(10);
    check(stat.locked_idle, "locked path idle at the end");
    check(pending_misses == 0 && unstored_beats == 0 && !stat.buffer_pending,
          $sformatf("buffer_pending missed %0d cycles with a buffered beat unstored",
                    pending_misses));
    $display("tb_front: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $error("watchdog");
    $display("tb_front: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
