// Random runs on fixed seeds: every kind of access, backpressure on every channel, commits,
// error events at every phase, lock and unlock, overflows and drain bus errors

task automatic random_setup();
  memory.set_ready(READY_RANDOM);
  memory.ready_percent = 30 + stimulus.below(70);
  memory.set_latency(1, 2 + stimulus.below(60));
  memory.interleave = stimulus.chance(50);
  memory.read_at_accept = stimulus.chance(50);
  manager.r_ready_percent = 40 + stimulus.below(61);
  manager.b_ready_percent = 40 + stimulus.below(61);
  manager.w_gap_percent = stimulus.below(40);
endtask

// A region of traffic holds half the buffer's lines
localparam int unsigned RANDOM_REGION = TB_BUFFER_LINES * 8;

task automatic test_random();
  int unsigned epochs;
  start_unit(stimulus.chance(70), 1);
  random_setup();
  apb.poll = 1;
  reg_write(RB_REG_IRQ_ENABLE, 32'h7);
  epochs = 12 + stimulus.below(8);
  for (int unsigned epoch = 0; epoch < epochs; epoch++) begin
    int unsigned action;
    axi_addr_t base;
    // A narrow range of sets makes overflows
    base = stimulus.chance(30) ? set_line(stimulus.below(4), 0) :
        MEM_BASE + axi_addr_t'(RANDOM_REGION) * stimulus.below(4);
    if (model.path == PATH_FREE && stimulus.chance(70)) begin
      random_traffic(10 + stimulus.below(30), base, 2048, 1 + stimulus.below(6), 10, 5);
      pins.locked = 1;
    end
    random_traffic(20 + stimulus.below(60), base, stimulus.chance(30) ? 16 : RANDOM_REGION,
                   stimulus.chance(30) ? 1 : 1 + stimulus.below(8), stimulus.chance(40) ? 5 : 0,
                   stimulus.chance(30) ? 3 : 0, 40);
    if (stimulus.chance(15)) memory.write_error[line_of(base + 16 * stimulus.below(64))] =
        stimulus.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    action = stimulus.below(10);
    case (action)
      0, 1, 2, 3: begin
        // Commit, with an event in some cycle around it
        rb_write_item item;
        item = make_write(window_addr(RB_WIN_OFS_COMMIT), 0, 3);
        if (stimulus.chance(40)) error_event(1 + stimulus.below(40));
        send_write(item);
      end
      4, 5: error_event(1 + stimulus.below(20));
      6: begin
        pins.locked = !pins.locked;
        if (stimulus.chance(30)) error_event(1 + stimulus.below(3));
      end
      7: begin
        rb_status_t word;
        send_read(make_read(window_addr(RB_WIN_OFS_STATUS), 0, 3));
      end
      8: for (int w = 0; w <= TB_BUFFER_WAYS; w++)
        send_write(make_write(set_line(100 + epoch % 8, w), 0, 4));
      default: if (stimulus.chance(50)) error_event(1 + stimulus.below(4), rb_pin_fault_e'(1 + stimulus.below(7)));
    endcase
    if (stimulus.chance(20)) begin
      memory.set_ready(READY_STALL);
      cycles(stimulus.below(40));
      memory.set_ready(READY_RANDOM);
    end
    cycles(stimulus.below(30));
    if (model.err_status != 0 && stimulus.chance(60)) begin
      reg_write(RB_REG_ERR_STATUS, 32'hFFF);
      reg_write(RB_REG_ERR_FIRST, 32'h8000_0000);
      reg_write(RB_REG_IRQ_STATUS, 32'h7);
    end
    if (stimulus.chance(10)) reg_write(RB_REG_BUS_ERR_INFO, 32'h8000_0000);
  end
  memory.write_error.delete();
  memory.set_ready(READY_RANDOM);
  wait_idle(40000);
  pins.locked = 1;
  cycles(40);
  wait_idle(40000);
  apb.poll = 0;
  reg_write(RB_REG_ERR_STATUS, 32'hFFF);
  cycles(10);
  if (model.path == PATH_LOCKED && model.state != RB_EPOCH_UNLOCK) begin
    int unsigned waited;
    waited = 0;
    while (!(model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE}) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!(model.state inside {RB_EPOCH_FIXED, RB_EPOCH_REVOCABLE}))
      tb_error($sformatf("the epoch did not settle in FIXED or REVOCABLE (still %s)", model.state.name()));
    else if (model.state != RB_EPOCH_REVOCABLE) commit_expect();
  end
  wait_idle(40000);
endtask
