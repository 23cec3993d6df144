// Unit testbench of the drain with the epoch buffer: stores fill the buffer, a pass writes
// every dirty line once through a randomly stalling subordinate, and the timing, bus errors,
// an uncorrectable line and a control copy fault are checked
module tb_rb_drain;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_rb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  `include "pdl_unit_harness.svh"

  // Buffer and drain
  rb_store_req_t   store;
  logic            store_ready;
  rb_store_done_t  store_done;
  rb_lookup_req_t  lookup;
  rb_lookup_rsp_t  lookup_rsp;
  rb_gen_stat_t    gen;
  rb_drain_req_t   drain_req;
  logic            drain_ready;
  rb_drain_line_t  drain_line;
  rb_buffer_stat_t buffer_stat;
  rb_err_vec_t     buffer_err;
  rb_drain_cmd_t   cmd;
  rb_drain_stat_t  drain_stat;
  rb_pass_t        pass;
  rb_drain_port_t  port;
  rb_port_drain_t  port_ready;
  logic            b_valid;
  axi_b_t          b;
  rb_cfg_t         cfg;
  rb_bus_err_t     bus_err;
  rb_err_vec_t     drain_err;

  pdl_rb_buffer u_buffer (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .front_buffer_store_i      (store),
      .buffer_front_store_ready_o(store_ready),
      .buffer_front_store_done_o (store_done),
      .merge_buffer_lookup_i     (lookup),
      .buffer_merge_lookup_o     (lookup_rsp),
      .merge_buffer_gen_i        (gen),
      .drain_buffer_req_i        (drain_req),
      .buffer_drain_ready_o      (drain_ready),
      .buffer_drain_line_o       (drain_line),
      .epoch_buffer_discard_i    (1'b0),
      .buffer_epoch_stat_o       (buffer_stat),
      .buffer_regs_err_o         (buffer_err)
  );

  pdl_rb_drain dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .epoch_drain_cmd_i   (cmd),
      .drain_epoch_stat_o  (drain_stat),
      .drain_buffer_req_o  (drain_req),
      .buffer_drain_ready_i(drain_ready),
      .buffer_drain_line_i (drain_line),
      .buffer_drain_dirty_i(buffer_stat.dirty),
      .merge_drain_gen_i   (gen),
      .drain_merge_pass_o  (pass),
      .drain_front_port_o  (port),
      .front_drain_port_i  (port_ready),
      .port_drain_b_valid_i(b_valid),
      .port_drain_b_i      (b),
      .regs_drain_cfg_i    (cfg),
      .drain_regs_bus_err_o(bus_err),
      .drain_regs_err_o    (drain_err)
  );

  // Expected lines of the next pass and what the subordinate received
  typedef struct {
    axi_strb_t mask;
    axi_data_t data;
  } line_t;

  line_t       buffered[rb_line_addr_t];
  int unsigned written[rb_line_addr_t];
  line_t       memory[rb_line_addr_t];

  // Subordinate: random readys, B a random number of cycles after both halves, in order
  int unsigned     ready_percent = 100;
  int unsigned     b_delay_max = 0;
  int unsigned     error_percent = 0;
  axi_ax_t         aw_queue[$];
  axi_w_t          w_queue[$];
  int unsigned     b_due[$];
  logic [1:0]      b_resp[$];
  rb_line_addr_t   b_line[$];
  int unsigned     beats, first_beat_cycle, last_b_cycle, finish_cycle, finishes;
  bit              finish_bus_error, finish_ecc_stop;
  int unsigned     bus_errors_seen, bus_errors_sent;
  rb_line_addr_t   error_lines[$];
  int unsigned     lookup_percent = 0;
  bit              stray_b = 0;

  always @(negedge clk) begin
    port_ready.aw_ready = $urandom_range(99) < ready_percent;
    port_ready.w_ready = $urandom_range(99) < ready_percent;
    b_valid = b_due.size() != 0 && cycle >= b_due[0];
    b = '0;
    if (b_valid) begin
      b.id = stray_b ? axi_id_t'(6'h05) : RB_DRAIN_ID;
      b.resp = b_resp[0];
    end
    lookup = '0;
    if ($urandom_range(99) < lookup_percent) begin
      lookup.valid = 1'b1;
      lookup.line = {$urandom, $urandom};
      lookup.gen = gen.current;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (port.aw_valid && port_ready.aw_ready) aw_queue.push_back(port.aw);
      if (port.w_valid && port_ready.w_ready) w_queue.push_back(port.w);
      if ((port.aw_valid || port.w_valid) && beats == 0 && first_beat_cycle == 0) begin
        first_beat_cycle = cycle;
      end
      if (port.aw_valid) begin
        check(port.aw.id == RB_DRAIN_ID && port.aw.len == 0 && port.aw.size == 3'd4
              && port.aw.burst == AXI_BURST_INCR && port.aw.cache == 4'b0011
              && port.aw.prot == cfg.drain_prot && port.aw.addr[3:0] == 0 && !port.aw.lock,
              "drain AW attributes");
        check(port.active, "drain active while presenting");
      end
      if (port.w_valid) check(port.w.last, "drain W last");
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic axi_ax_t aw = aw_queue.pop_front();
        automatic axi_w_t w = w_queue.pop_front();
        automatic rb_line_addr_t line = aw.addr[AXI_ADDR_W-1:RB_OFFSET_W];
        automatic logic [1:0] resp = $urandom_range(99) < error_percent ? ($urandom_range(1) ? 2'b10 : 2'b11)
                                                             : 2'b00;
        if (!memory.exists(line)) memory[line] = '{mask: '0, data: '0};
        for (int i = 0; i < RB_LINE_BYTES; i++) begin
          if (w.strb[i]) memory[line].data[i*8+:8] = w.data[i*8+:8];
        end
        memory[line].mask |= w.strb;
        check(buffered.exists(line) && w.strb == buffered[line].mask
              && w.data == buffered[line].data,
              $sformatf("drained line %h buffered %0d strb %h data %h", line, buffered.exists(line),
                        w.strb, w.data));
        written[line] = written.exists(line) ? written[line] + 1 : 1;
        b_due.push_back(cycle + 1 + $urandom_range(b_delay_max));
        b_resp.push_back(resp);
        b_line.push_back(line);
        beats++;
      end
      if (b_valid && port.b_ready) begin
        stray_b = 0;
        if (b_resp[0] != 2'b00) begin
          error_lines.push_back(b_line[0]);
          bus_errors_sent++;
        end
        void'(b_due.pop_front());
        void'(b_resp.pop_front());
        void'(b_line.pop_front());
        last_b_cycle = cycle;
      end
      if (bus_err.valid) begin
        check(error_lines.size() != 0 && bus_err.addr == {error_lines[0], 4'h0},
              "bus error address");
        if (error_lines.size() != 0) void'(error_lines.pop_front());
        bus_errors_seen++;
      end
      if (drain_stat.finish) begin
        finish_cycle = cycle;
        finish_bus_error = drain_stat.bus_error;
        finish_ecc_stop = drain_stat.ecc_stop;
        finishes++;
      end
      if (!drain_stat.busy && !drain_stat.finish) begin
        check(!drain_stat.bus_error && !drain_stat.ecc_stop, "pass flags shown outside a pass");
      end
      check(pass.finish == drain_stat.finish, "merge sees the finish");
    end
  end

  // Own errors of both units, sticky until a check clears them
  rb_err_vec_t err_seen;

  always @(posedge clk) err_seen = rst_n ? err_seen | buffer_err | drain_err : '0;

  // Stores
  task automatic store_line(rb_line_addr_t line, axi_data_t data, axi_strb_t strb);
    @(negedge clk);
    store = '0;
    store.valid = 1'b1;
    store.line = line;
    store.data = data;
    store.strb = strb;
    store.parity = rb_data_parity(data);
    do @(posedge clk); while (!store_ready);
    if (!buffered.exists(line)) buffered[line] = '{mask: '0, data: '0};
    for (int i = 0; i < RB_LINE_BYTES; i++) begin
      if (strb[i]) buffered[line].data[i*8+:8] = data[i*8+:8];
    end
    buffered[line].mask |= strb;
    @(negedge clk);
    store = '0;
  endtask

  // Lines in sets with a free way, so that no store waits
  task automatic fill_buffer(int unsigned lines);
    int unsigned per_set[128];
    per_set = '{default: 0};
    buffered.delete();
    for (int n = 0; n < lines; n++) begin
      rb_line_addr_t line;
      do line = {28'($urandom), 8'($urandom)};
      while (buffered.exists(line) || per_set[line[6:0]] == RB_BUFFER_WAYS);
      per_set[line[6:0]]++;
      store_line(line, {$urandom, $urandom, $urandom, $urandom}, 16'($urandom) | 16'h0001);
      // Some lines get a second store
      if ($urandom_range(3) == 0) begin
        store_line(line, {$urandom, $urandom, $urandom, $urandom}, 16'($urandom));
      end
    end
    // A pass starts only after the last store, as the epoch controller starts it
    repeat (2) @(negedge clk);
  endtask

  // One pass, from the start pulse to the finish
  task automatic run_pass(output int unsigned start_cycle);
    written.delete();
    memory.delete();
    beats = 0;
    first_beat_cycle = 0;
    finishes = 0;
    @(negedge clk);
    cmd.start = 1'b1;
    cmd.kind = RB_DRAIN_COMMIT;
    @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    cmd = '0;
    while (finishes == 0) @(posedge clk);
    repeat (2) @(posedge clk);
    check(!drain_stat.busy && !port.active, "drain idle after the pass");
    check(finishes == 1, "one finish per pass");
  endtask

  task automatic retire_all();
    @(negedge clk);
    gen.retire = 1'b1;
    gen.retire_gen = gen.current;
    @(negedge clk);
    gen.retire = 1'b0;
    gen.current = gen.current + 1'b1;
  endtask

  task automatic check_written();
    automatic int unsigned missing = 0;
    foreach (buffered[line]) if (!written.exists(line) || written[line] != 1) missing++;
    check(missing == 0, $sformatf("%0d buffered lines not written exactly once", missing));
    check(written.size() == buffered.size(), "no line written that was not buffered");
    check(!buffer_stat.dirty, "buffer clean after the pass");
    check(err_seen == '0, $sformatf("own errors %h", err_seen));
  endtask

  task automatic reset_all();
    @(negedge clk);
    store = '0;
    cmd = '0;
    gen = '0;
    gen.next_free = 1'b1;
    cfg = '0;
    cfg.drain_prot = 3'b010;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned start_cycle;
    rb_line_addr_t line;
    rst_n = 1'b0;
    reset_all();

    // Timing with an always-ready subordinate and B in the next cycle
    fill_buffer(40);
    run_pass(start_cycle);
    check_written();
    check(first_beat_cycle == start_cycle + 2, $sformatf("first beat %0d cycles after the start",
                                                         first_beat_cycle - start_cycle));
    check(last_b_cycle == start_cycle + 2 + buffered.size(),
          $sformatf("last B %0d cycles after the start for %0d lines", last_b_cycle - start_cycle,
                    buffered.size()));
    check(finish_cycle == last_b_cycle + 1, "finish in the cycle after the last B");
    retire_all();

    // An empty pass ends at once
    buffered.delete();
    run_pass(start_cycle);
    check(beats == 0 && finish_cycle == start_cycle + 1, "empty pass");

    // Stalls, slow B responses, lookups in the way, bus errors
    ready_percent = 60;
    b_delay_max = 20;
    lookup_percent = 30;
    error_percent = 10;
    for (int round = 0; round < 12; round++) begin
      fill_buffer(20 + $urandom_range(120));
      cfg.drain_prot = 3'($urandom);
      run_pass(start_cycle);
      check_written();
      check(finish_bus_error == (bus_errors_sent != 0), "bus error flag of the pass");
      check(bus_errors_seen == bus_errors_sent, "one bus error pulse per SLVERR or DECERR");
      bus_errors_seen = 0;
      bus_errors_sent = 0;
      retire_all();
    end
    error_percent = 0;

    // A pass waits for a free generation
    fill_buffer(5);
    beats = 0;
    finishes = 0;
    written.delete();
    gen.next_free = 1'b0;
    @(negedge clk);
    cmd.start = 1'b1;
    @(negedge clk);
    cmd = '0;
    repeat (10) @(posedge clk);
    check(drain_stat.busy && !drain_req.valid && beats == 0, "pass waits for a free generation");
    @(negedge clk);
    gen.next_free = 1'b1;
    while (finishes == 0) @(posedge clk);
    check_written();
    retire_all();

    // An uncorrectable byte stops the pass before its line
    ready_percent = 100;
    b_delay_max = 0;
    lookup_percent = 0;
    fill_buffer(1);
    repeat (2) @(negedge clk);
    foreach (buffered[key]) line = key;
    u_buffer.u_data.gen_way[0].gen_block[0].gen_column[0].u_ram.u_macro.memory[line[6:0]][0] ^= 1'b1;
    u_buffer.u_data.gen_way[0].gen_block[0].gen_column[0].u_ram.u_macro.memory[line[6:0]][1] ^= 1'b1;
    buffered.delete();
    run_pass(start_cycle);
    check(beats == 0 && finish_ecc_stop, "uncorrectable line stops the pass");
    check(err_seen == rb_err_vec_t'(1) << RB_ERR_DRAIN_ECC, "uncorrectable line reported");
    err_seen = '0;
    retire_all();

    // In a longer pass the lines below the stopping one are written, and so is the line
    // picked in the cycle the stop is found, which is clean already. The lines after it stay
    // dirty, and a second pass writes them, so no line but the stopping one is lost.
    begin
      rb_line_addr_t lines[$];
      rb_line_addr_t bad;
      int unsigned first_written[rb_line_addr_t];
      automatic int unsigned below = 0;
      automatic int unsigned once = 0;
      fill_buffer(12);
      repeat (2) @(negedge clk);
      foreach (buffered[key]) lines.push_back(key);
      lines.sort() with (item[6:0]);
      bad = lines[6];
      foreach (lines[i]) if (lines[i][6:0] < bad[6:0]) below++;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][13] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][14] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][26] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][27] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][39] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][40] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][0] ^= 1'b1;
      u_buffer.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[bad[6:0]][1] ^= 1'b1;
      buffered.delete(bad);
      run_pass(start_cycle);
      first_written = written;
      $display("stop in a pass: %0d lines below the stopping line, %0d written", below, beats);
      check(finish_ecc_stop && !written.exists(bad) && beats == written.size()
            && (beats == below || beats == below + 1),
            $sformatf("stop in a pass: %0d lines written, %0d below the stopping line", beats,
                      below));
      check(buffer_stat.dirty, "lines after the stopping one stay dirty");
      check(err_seen == rb_err_vec_t'(1) << RB_ERR_DRAIN_ECC, $sformatf("stop in a pass reported, own errors %h", err_seen));
      err_seen = '0;
      retire_all();
      run_pass(start_cycle);
      check(!finish_ecc_stop && !buffer_stat.dirty, "second pass after a stop ends clean");
      foreach (buffered[key]) begin
        if ((first_written.exists(key) ? 1 : 0) + (written.exists(key) ? written[key] : 0) == 1)
          once++;
      end
      check(once == buffered.size() && first_written.size() + written.size() == buffered.size(),
            $sformatf("%0d of %0d lines written once over both passes", once, buffered.size()));
      check(err_seen == '0, $sformatf("own errors %h after the second pass", err_seen));
      // Leave the buffer empty: reset
      reset_all();
    end

    // A B with another ID during a pass is counted and reported as a drain control error
    fill_buffer(6);
    stray_b = 1;
    run_pass(start_cycle);
    check(written.size() == buffered.size() && !buffer_stat.dirty,
          "pass with a stray B writes every line");
    check(err_seen == rb_err_vec_t'(1) << RB_ERR_CTRL_DRAIN,
          $sformatf("stray B reported, own errors %h", err_seen));
    err_seen = '0;
    retire_all();

    // A flipped complement flop shows at once
    check(err_seen == '0, "no own error before the control fault");
    @(negedge clk);
    dut.u_ctrl_b.stored_o.busy = ~dut.u_ctrl_b.stored_o.busy;
    @(posedge clk);
    @(posedge clk);
    check(drain_err[RB_ERR_CTRL_DRAIN], "control copy disagreement reported");

    finish_unit("unit_rb_drain");
  end

endmodule
