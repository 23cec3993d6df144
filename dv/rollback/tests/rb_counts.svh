// Transaction counts of the free port: a full count holds its channel, and the locked path is
// selected only once nothing is outstanding

// Outstanding writes and reads at the manager port, counted from its handshakes
int unsigned port_writes_open;
int unsigned port_reads_open;
int unsigned port_writes_most;
int unsigned port_reads_most;

always @(posedge clk) begin
  if (rst_ni !== 1'b1) begin
    port_writes_open = 0;
    port_reads_open = 0;
  end else begin
    if (rb_port_req.aw_valid && port_rb_rsp.aw_ready) port_writes_open++;
    if (port_rb_rsp.b_valid && rb_port_req.b_ready && port_writes_open != 0) port_writes_open--;
    if (rb_port_req.ar_valid && port_rb_rsp.ar_ready) port_reads_open++;
    if (port_rb_rsp.r_valid && rb_port_req.r_ready && port_rb_rsp.r.last && port_reads_open != 0)
      port_reads_open--;
    if (port_writes_open > port_writes_most) port_writes_most = port_writes_open;
    if (port_reads_open > port_reads_most) port_reads_most = port_reads_open;
  end
end

// 262 single-beat writes on a free port whose B comes 600 cycles after the AW, then the lock
task automatic test_free_write_count();
  rb_write_item items[$];
  int unsigned waited;
  start_unit(0, 0);
  memory.write_latency_min = 600;
  memory.write_latency_max = 600;
  manager.max_writes = 300;
  port_writes_most = 0;
  @(negedge clk);
  for (int unsigned i = 0; i < 262; i++) begin
    items.push_back(make_write(MEM_BASE + 40'h10 * i, 0, 4));
    manager.write(items[i]);
  end
  waited = 0;
  while (manager.aw_queue.size() != 0 && waited < 3000) begin
    @(negedge clk);
    waited++;
  end
  pins.locked = 1;
  foreach (items[i]) begin
    wait_write(items[i], 3000);
    if (!items[i].done) break;
  end
  if (port_writes_most > 255)
    tb_error($sformatf("%0d writes outstanding on the free port at once, the count holds 255",
                       port_writes_most));
  wait_state(RB_EPOCH_FIXED, 200);
  memory.set_latency(1, 1);
  do_write(make_write(MEM_BASE + 40'h4000, 0, 4));
  commit_expect();
endtask

// 270 reads on a free port, each answered 700 cycles after its AR, then the lock
task automatic test_free_read_count();
  rb_read_item items[$];
  int unsigned waited;
  start_unit(0, 0);
  memory.read_latency_min = 700;
  memory.read_latency_max = 700;
  manager.max_reads = 300;
  port_reads_most = 0;
  @(negedge clk);
  for (int unsigned i = 0; i < 270; i++) begin
    items.push_back(make_read(MEM_BASE + 40'h10 * i, 0, 4));
    manager.read(items[i]);
  end
  waited = 0;
  while (manager.ar_queue.size() != 0 && waited < 3000) begin
    @(negedge clk);
    waited++;
  end
  pins.locked = 1;
  foreach (items[i]) begin
    wait_read(items[i], 3000);
    if (!items[i].done) break;
  end
  if (port_reads_most > 255)
    tb_error($sformatf("%0d reads outstanding on the free port at once, the count holds 255",
                       port_reads_most));
  wait_state(RB_EPOCH_FIXED, 200);
  memory.set_latency(1, 1);
  do_read(make_read(MEM_BASE + 40'h4000, 0, 4));
endtask
