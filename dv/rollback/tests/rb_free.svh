// Free port: pass-through of every kind of transfer, reset, registers

// Random transfer of the kinds the specification names, inside one 4 KiB page
function automatic void random_burst(output axi_ax_t ax, input axi_addr_t base,
                                     input int unsigned span, input axi_id_t id,
                                     input int unsigned device_percent = 0,
                                     input int unsigned exclusive_percent = 0);
  int unsigned size;
  int unsigned len;
  logic [1:0] burst;
  axi_addr_t addr;
  ax = '0;
  size = stimulus.below(5);
  case (stimulus.below(3))
    0: burst = AXI_BURST_FIXED;
    1: burst = AXI_BURST_INCR;
    default: burst = AXI_BURST_WRAP;
  endcase
  if (burst == AXI_BURST_WRAP) len = (2 << stimulus.below(4)) - 1;
  else if (burst == AXI_BURST_FIXED) len = stimulus.below(4);
  else len = stimulus.chance(30) ? stimulus.below(16) : stimulus.below(3);
  addr = base + axi_addr_t'(stimulus.below(span));
  if (burst == AXI_BURST_WRAP) addr = addr & ~axi_addr_t'((1 << size) - 1);
  // Keep the burst inside its 4 KiB page
  if (burst == AXI_BURST_INCR && (int'(addr[11:0]) + (len + 1) * (1 << size) > 4096))
    addr = {addr[39:12], 12'h000} + axi_addr_t'(stimulus.below(16));
  ax.id = id;
  ax.addr = addr;
  ax.len = 8'(len);
  ax.size = 3'(size);
  ax.burst = burst;
  ax.cache = stimulus.chance(device_percent) ? CACHE_DEVICE : CACHE_MEMORY;
  ax.lock = stimulus.chance(exclusive_percent) && len == 0;
  ax.prot = 3'(stimulus.below(8));
  ax.qos = 4'(stimulus.below(16));
  ax.region = 4'(stimulus.below(16));
endfunction

task automatic random_traffic(int unsigned count, axi_addr_t base, int unsigned span,
                              int unsigned ids, int unsigned device_percent = 0,
                              int unsigned exclusive_percent = 0, int unsigned sparse_percent = 30);
  for (int unsigned i = 0; i < count; i++) begin
    axi_ax_t ax;
    axi_id_t id;
    id = axi_id_t'(stimulus.below(ids));
    random_burst(ax, base, span, id, device_percent, exclusive_percent);
    if (stimulus.chance(50)) begin
      rb_write_item item;
      item = make_write(ax.addr, ax.len, ax.size, ax.burst, ax.cache, ax.lock, ax.id,
                        stimulus.chance(sparse_percent) ? 50 : 100);
      item.aw = ax;
      item.w_first = stimulus.chance(20);
      item.delay = stimulus.chance(30) ? stimulus.below(4) : 0;
      manager.write(item);
    end else begin
      rb_read_item item;
      item = make_read(ax.addr, ax.len, ax.size, ax.burst, ax.cache, ax.lock, ax.id);
      item.ar = ax;
      item.delay = stimulus.chance(30) ? stimulus.below(4) : 0;
      manager.read(item);
    end
    if (stimulus.chance(20)) cycles(stimulus.below(6));
    else @(negedge clk);
  end
endtask

task automatic test_free_smoke();
  start_unit(0);
  random_traffic(200, MEM_BASE, 8192, 4, 20, 10);
  wait_idle();
endtask

task automatic test_free_backpressure();
  start_unit(0);
  memory.set_ready(READY_RANDOM);
  memory.ready_percent = 40;
  memory.set_latency(1, 30);
  memory.interleave = 1;
  manager.r_ready_percent = 50;
  manager.b_ready_percent = 50;
  manager.w_gap_percent = 30;
  random_traffic(300, MEM_BASE, 8192, 8, 20, 10);
  memory.set_ready(READY_STALL);
  random_traffic(20, MEM_BASE, 8192, 8);
  cycles(100);
  memory.set_ready(READY_RANDOM);
  wait_idle();
endtask

// A window access on a free port reaches the interconnect
task automatic test_free_window();
  rb_write_item write;
  rb_read_item read;
  start_unit(0);
  write = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
  do_write(write);
  read = make_read(window_addr(RB_WIN_OFS_STATUS), 0, 3);
  do_read(read);
  if (memory.ar_count != 1 || memory.aw_count != 1)
    tb_error("window accesses on a free port did not reach the interconnect");
endtask

// A free port behind a manager with more than 255 transactions open: each count holds at 255,
// and the lock selects the locked path only once every B and R beat has passed
task automatic test_free_count_hold();
  start_unit(0);
  manager.max_writes = 300;
  manager.max_reads = 300;
  memory.set_latency(600, 600);
  for (int unsigned i = 0; i < 262; i++) manager.write(make_write(MEM_BASE + 16 * i, 0, 4));
  while (manager.aw_queue.size() != 0) @(negedge clk);
  lock_port(2000);
  wait_idle();
  unlock_port();
  memory.set_latency(700, 700);
  for (int unsigned i = 0; i < 270; i++) manager.read(make_read(MEM_BASE + 16 * i, 0, 4));
  while (manager.ar_queue.size() != 0) @(negedge clk);
  lock_port(2000);
  wait_idle();
endtask

// An access presented in the first cycle after reset is taken from the second cycle on
task automatic test_reset_first_cycle();
  for (int round = 0; round < 4; round++) begin
    rb_write_item write;
    rb_read_item read;
    pins.locked = round >= 2;
    write = make_write(MEM_BASE + 40'h40 * round, 0, 4);
    read = make_read(MEM_BASE + 40'h40 * round, 0, 4);
    @(negedge clk);
    #0.4ns;
    rst_ni = 0;
    cycles(2);
    // Presented during reset and in the first cycle after it
    manager.write(write);
    manager.read(read);
    @(posedge clk);
    rst_ni <= 1;
    wait_write(write);
    wait_read(read);
    if (write.aw_cycle <= scoreboard.release_cycle || read.ar_cycle <= scoreboard.release_cycle)
      tb_error("a request was taken in the first cycle after reset");
    if (round >= 2) begin
      logic [1:0] resp;
      commit(resp);
    end
    wait_idle();
    cycles(10);
  end
endtask

// Registers: reset values, every field, read-only and unmapped offsets, strobes, the vector
task automatic test_registers();
  logic [31:0] data;
  start_unit(0);
  reg_expect(RB_REG_ID, RB_ID_VALUE);
  reg_expect(RB_REG_VERSION, RB_VERSION_VALUE);
  reg_expect(RB_REG_CTRL, 32'h20);
  reg_expect(RB_REG_WIN_BASE, 32'h0FFF_FFFE);
  reg_expect(RB_REG_ROLLBACK_LIMIT, 32'h2);
  reg_expect(RB_REG_EPOCH, 32'h0000_0020);
  for (logic [11:0] offset = 0; offset < 12'h80; offset += 4) reg_read(offset, data);
  reg_read(12'hFFC, data);
  for (logic [11:0] offset = 0; offset < 12'h80; offset += 4) reg_write(offset, stimulus.next());
  reg_write(RB_REG_CTRL, 32'h0000_0071, 4'h1);
  reg_write(RB_REG_CTRL, 32'h0000_0000, 4'hE);
  reg_write(RB_REG_WIN_BASE, 32'h0ABC_DEF0, 4'h5);
  reg_write(RB_REG_VECTOR_LO, 32'h8000_1000);
  reg_write(RB_REG_VECTOR_HI, 32'h0000_0012);
  reg_write(RB_REG_ROLLBACK_LIMIT, 32'h0000_0007);
  reg_write(RB_REG_IRQ_ENABLE, 32'h0000_0007);
  for (logic [11:0] offset = 0; offset < 12'h80; offset += 4) reg_read(offset, data);
  reg_read(RB_REG_CYCLE_LO, data);
  reg_read(RB_REG_CYCLE_HI, data);
  reg_write(RB_REG_WIN_BASE, 32'h0FFF_FFFE);
  cycles(10);
endtask
