// Helpers of the rollback unit tests. Tests act at the falling edge, so that the BFMs, which
// act at the rising edge, see every change in the same cycle in both simulators.

localparam axi_addr_t MEM_BASE = 40'h00_1000_0000;
localparam axi_addr_t DEVICE_BASE = 40'h00_2000_0000;
localparam axi_addr_t OTHER_BASE = 40'h00_3000_0000;
localparam logic [3:0] CACHE_MEMORY = 4'b0011;
localparam logic [3:0] CACHE_DEVICE = 4'b0001;

rb_rng stimulus;
initial stimulus = new(64'h5354_494d);

task automatic cycles(int unsigned count);
  repeat (count) @(negedge clk);
endtask

// rst_ni asserts in the middle of a cycle and releases at a rising edge
task automatic unit_reset(int unsigned hold = 4);
  @(negedge clk);
  #0.4ns;
  rst_ni = 0;
  repeat (hold) @(posedge clk);
  rst_ni <= 1;
  @(negedge clk);
endtask

// Registers
task automatic reg_access(rb_apb_item item);
  apb.queue.push_back(item);
  while (!item.done) @(negedge clk);
endtask

task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  rb_apb_item item;
  item = new(addr, 1, data, strb);
  reg_access(item);
endtask

task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
  rb_apb_item item;
  item = new(addr, 0, 0, 0);
  reg_access(item);
  data = item.rdata;
endtask

task automatic reg_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if (((data ^ value) & mask) != 0)
    tb_error($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, value, mask));
endtask

task automatic arm_enable(bit enable = 1);
  reg_write(RB_REG_CTRL, {25'h0, RB_DRAIN_PROT_RESET, 3'h0, enable});
endtask

// Checker pins
task automatic lock_port(int unsigned limit = 200);
  int unsigned waited;
  @(negedge clk);
  pins.locked = 1;
  waited = 0;
  while ((model.path != PATH_LOCKED || model.state != RB_EPOCH_FIXED) && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (model.path != PATH_LOCKED) tb_error("the port did not lock");
endtask

task automatic unlock_port(int unsigned limit = 2000);
  int unsigned waited;
  @(negedge clk);
  pins.locked = 0;
  waited = 0;
  while (model.path != PATH_FREE && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (model.path != PATH_FREE) tb_error($sformatf("the port did not unlock (%s)", model.state.name()));
endtask

// An error event shown on the pins this many cycles from now (1 is the next cycle)
function automatic void error_event(int unsigned delay, rb_pin_fault_e kind = PIN_EVENT);
  pins.at(cycle + delay, kind);
endfunction

task automatic wait_state(rb_epoch_state_e state, int unsigned limit = 2000);
  int unsigned waited;
  waited = 0;
  while (model.state != state && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (model.state != state)
    tb_error($sformatf("the epoch did not reach %s (still %s)", state.name(), model.state.name()));
endtask

// An error event, then the discard it causes and its end
task automatic discard_round(int unsigned delay = 1, rb_pin_fault_e kind = PIN_EVENT);
  int unsigned waited;
  error_event(delay, kind);
  cycles(delay + 1);
  wait_state(RB_EPOCH_DISCARD, 40);
  waited = 0;
  while (model.state == RB_EPOCH_DISCARD && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  cycles(2);
endtask

task automatic wait_idle(int unsigned limit = 20000);
  int unsigned waited;
  waited = 0;
  while ((!manager.idle() || scoreboard.open_requests.size() != 0) && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (!manager.idle()) tb_error("the group side did not finish its transfers");
endtask

// Transfers
function automatic rb_write_item make_write(axi_addr_t addr, int unsigned len = 0,
                                            int unsigned size = 4,
                                            logic [1:0] burst = AXI_BURST_INCR,
                                            logic [3:0] cache = CACHE_MEMORY, bit lock = 0,
                                            axi_id_t id = 0, int unsigned strobe_percent = 100);
  rb_write_item item;
  item = new();
  item.aw = '0;
  item.aw.id = id;
  item.aw.addr = addr;
  item.aw.len = 8'(len);
  item.aw.size = 3'(size);
  item.aw.burst = burst;
  item.aw.lock = lock;
  item.aw.cache = cache;
  item.aw.prot = 3'(stimulus.below(8));
  for (int unsigned k = 0; k <= len; k++) begin
    axi_w_t beat;
    axi_strb_t lanes;
    lanes = beat_lanes(item.aw, k);
    beat.data = {stimulus.next(), stimulus.next()};
    beat.strb = '0;
    for (int b = 0; b < AXI_STRB_W; b++)
      if (lanes[b] && stimulus.chance(strobe_percent)) beat.strb[b] = 1;
    beat.last = k == len;
    item.beats.push_back(beat);
  end
  return item;
endfunction

function automatic rb_read_item make_read(axi_addr_t addr, int unsigned len = 0,
                                          int unsigned size = 4,
                                          logic [1:0] burst = AXI_BURST_INCR,
                                          logic [3:0] cache = CACHE_MEMORY, bit lock = 0,
                                          axi_id_t id = 0);
  rb_read_item item;
  item = new();
  item.ar = '0;
  item.ar.id = id;
  item.ar.addr = addr;
  item.ar.len = 8'(len);
  item.ar.size = 3'(size);
  item.ar.burst = burst;
  item.ar.lock = lock;
  item.ar.cache = cache;
  item.ar.prot = 3'(stimulus.below(8));
  return item;
endfunction

// A store of one value of 1 to 16 bytes
function automatic rb_write_item make_store(axi_addr_t addr, int unsigned size, logic [127:0] value,
                                            axi_id_t id = 0, logic [3:0] cache = CACHE_MEMORY);
  rb_write_item item;
  item = make_write(addr, 0, size, AXI_BURST_INCR, cache, 0, id);
  item.beats[0].data = value << (8 * int'(addr[3:0]));
  return item;
endfunction

task automatic send_write(rb_write_item item);
  @(negedge clk);
  manager.write(item);
endtask

task automatic send_read(rb_read_item item);
  @(negedge clk);
  manager.read(item);
endtask

task automatic wait_write(rb_write_item item, int unsigned limit = 5000);
  int unsigned waited;
  waited = 0;
  while (!item.done && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (!item.done) tb_error($sformatf("write to %h got no B", item.aw.addr));
endtask

task automatic wait_read(rb_read_item item, int unsigned limit = 5000);
  int unsigned waited;
  waited = 0;
  while (!item.done && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (!item.done) tb_error($sformatf("read of %h got no last beat", item.ar.addr));
endtask

task automatic do_write(rb_write_item item);
  send_write(item);
  wait_write(item);
endtask

task automatic do_read(rb_read_item item);
  send_read(item);
  wait_read(item);
endtask

function automatic axi_addr_t window_addr(logic [11:0] offset);
  return {model.win_base, offset};
endfunction

task automatic commit(output logic [1:0] resp, input axi_id_t id = 0);
  rb_write_item item;
  item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3, AXI_BURST_INCR, CACHE_MEMORY, 0, id);
  do_write(item);
  resp = item.resp;
endtask

task automatic commit_expect(logic [1:0] expected = AXI_RESP_OKAY, axi_id_t id = 0);
  logic [1:0] resp;
  commit(resp, id);
  if (resp != expected) tb_error($sformatf("COMMIT answered %0d, expected %0d", resp, expected));
endtask

task automatic read_status(output rb_status_t word, input axi_id_t id = 0);
  rb_read_item item;
  item = make_read(window_addr(RB_WIN_OFS_STATUS), 0, 3, AXI_BURST_INCR, CACHE_MEMORY, 0, id);
  do_read(item);
  word = item.beats.size() != 0 ? item.beats[0].data[63:0] : '0;
endtask

// Another manager's store, which memory and the model take at once
task automatic other_store(axi_addr_t addr, logic [7:0] value);
  @(negedge clk);
  memory.poke(addr, value);
  model.view[longint'(addr)] = value;
endtask

// Lines that share one set of the buffer
function automatic axi_addr_t set_line(int unsigned set, int unsigned way_index);
  return MEM_BASE + axi_addr_t'(set) * 16 +
      axi_addr_t'(way_index) * axi_addr_t'(TB_BUFFER_SETS) * 16;
endfunction

// Reset, then the port locked, armed and made revocable by a first commit
task automatic start_unit(bit locked = 1, bit armed = 1);
  pins.locked = locked;
  unit_reset();
  cycles(3);
  if (locked) begin
    wait_state(RB_EPOCH_FIXED, 50);
    if (armed) begin
      arm_enable(1);
      commit_expect(AXI_RESP_OKAY);
      wait_state(RB_EPOCH_REVOCABLE, 50);
    end
  end
endtask
