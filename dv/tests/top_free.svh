// Free cores: traffic, window, resets and registers

task automatic test_smoke();
  u_irq.set_random('1, '1, '1);
  boot(PROG_TRAFFIC, PROG_TRAFFIC, PROG_TRAFFIC, PROG_TRAFFIC);
  wait_until_idle();
endtask

task automatic test_free_backpressure();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 300, TF_MIXED | TF_DEEP | TF_DENSE);
  program_set(PROG_TEST, 1, OP_FENCE);
  port_config[0].set_all(READY_STALL);
  port_config[1].set_all(READY_SLOW);
  port_config[2].set_all(READY_ALWAYS);
  port_config[3].ready_percent = 20;
  port_config[3].max_latency = 60;
  boot(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);

  // Full stall on port 0 fills its outstanding limit before it is let go
  cycles(400);
  port_config[0].set_all(READY_RANDOM);
  port_config[1].set_all(READY_STALL);
  cycles(200);
  port_config[1].set_all(READY_RANDOM);
  wait_until_idle(40000);
endtask

task automatic test_free_latency();
  targets.require("free_read_latency");
  program_set(PROG_TEST, 0, OP_TRAFFIC, 150, TF_READS | TF_BURSTS);
  program_set(PROG_TEST, 1, OP_TRAFFIC, 150, TF_MIXED);
  program_set(PROG_TEST, 2, OP_FENCE);
  boot(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  wait_until_idle();
endtask

// Window accesses of free cores: STATUS, answers that need no group, and every illegal form
task automatic test_window();
  int unsigned step;
  step = 0;
  program_set(PROG_TEST, step++, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, step++, OP_STATUS, 0, 0, 4);
  program_set(PROG_TEST, step++, OP_JOIN, 0, 0, 5);
  program_set(PROG_TEST, step++, OP_EXIT, 0, 0, 6);
  program_set(PROG_TEST, step++, OP_WINDOW, WIN_OFS_JOIN, {13'h0, 3'd3, 8'd3, 8'h0}, 7);
  program_set(PROG_TEST, step++, OP_WINDOW, WIN_OFS_STATUS, {13'h0, 3'd4, 8'd0, 8'h0}, 8);
  program_set(PROG_TEST, step++, OP_WINDOW, 12'h030, {13'h0, 3'd3, 8'd0, 8'h0}, 9);
  program_set(PROG_TEST, step++, OP_WINDOW, WIN_OFS_REQUEST, {13'h0, 3'd3, 8'd0, 8'h0}, 10);
  program_set(PROG_TEST, step++, OP_WINDOW, WIN_OFS_STATUS, {13'h0, 3'd3, 8'd0, 8'h1}, 11,
              WO_AW_FIRST);
  program_set(PROG_TEST, step++, OP_WINDOW, WIN_OFS_SELFTEST, {13'h0, 3'd3, 8'd2, 8'h1}, 12,
              WO_W_FIRST);
  program_set(PROG_TEST, step++, OP_SELFTEST, SIGNATURE_BAD, 0, 13);
  program_set(PROG_TEST, step++, OP_REQUEST, 1, 0, 14);
  program_set(PROG_TEST, step++, OP_REQUEST, 4, 0, 15, WO_W_FIRST);
  program_set(PROG_TEST, step++, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST, step++, OP_STATUS, 0, 0, 16);
  program_set(PROG_TEST, step++, OP_FENCE);
  boot(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  wait_until_idle();

  for (int c = 0; c < NUM_CORES; c++) begin
    win_status_t status;
    status = '0;
    status.core = core_idx_t'(c);
    expect_answer(c, 0, TAG_STATUS, AXI_RESP_OKAY, status);
    expect_answer(c, 1, TAG_JOIN, AXI_RESP_OKAY, WIN_CODE_REJECT);
    expect_answer(c, 2, TAG_EXIT, AXI_RESP_OKAY, WIN_CODE_REJECT);
    expect_answer(c, 3, TAG_WINDOW, AXI_RESP_SLVERR, 0);
    expect_answer(c, 4, TAG_WINDOW, AXI_RESP_SLVERR, 0);
    expect_answer(c, 5, TAG_WINDOW, AXI_RESP_SLVERR, 0);
    expect_answer(c, 6, TAG_WINDOW, AXI_RESP_SLVERR, 0);
    expect_answer(c, 7, TAG_WINDOW, AXI_RESP_SLVERR, 0, 0);
    expect_answer(c, 8, TAG_WINDOW, AXI_RESP_SLVERR, 0, 0);
    expect_answer(c, 9, TAG_SELFTEST, AXI_RESP_OKAY, 0, 0);
    expect_answer(c, 10, TAG_REQUEST, AXI_RESP_SLVERR, 0, 0);
    expect_answer(c, 11, TAG_REQUEST, AXI_RESP_SLVERR, 0, 0);
    expect_answer(c, 12, TAG_STATUS, AXI_RESP_OKAY, status);
  end

  // A moved window: the old address goes to the interconnect again
  reg_write(REG_WIN_BASE, 32'h0001_2345);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_STATUS, 0, 0, 4);
  program_set(PROG_TEST + 1, 1, OP_TRAFFIC, 20, TF_MIXED);
  program_set(PROG_TEST + 1, 2, OP_FENCE);
  plat_reset_vector[2] = program_vector(PROG_TEST + 1);
  platform_reset(2, 3);
  cycles(10);
  wait_until_idle();
  expect_answer(2, 0, TAG_STATUS, AXI_RESP_OKAY, 64'h2);
endtask

task automatic test_w_before_aw();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 100, TF_MIXED | TF_WFIRST | TF_DENSE);
  program_set(PROG_TEST, 1, OP_SELFTEST, SIGNATURE, 0, 20, WO_W_FIRST);
  program_set(PROG_TEST, 2, OP_REQUEST, 1, 0, 21, WO_W_FIRST);
  program_set(PROG_TEST, 3, OP_WRITE, SAFETY_BASE, 3, 22, WO_W_FIRST);
  program_set(PROG_TEST, 4, OP_TRAFFIC, 100, TF_MIXED | TF_WFIRST | TF_SAFETY);
  program_set(PROG_TEST, 5, OP_WINDOW, WIN_OFS_EXIT, {13'h0, 3'd3, 8'd1, 8'h1}, 23, WO_W_FIRST);
  program_set(PROG_TEST, 6, OP_FENCE);
  for (int c = 0; c < NUM_CORES; c++) plat_reset_vector[c] = program_vector(PROG_IDLE);
  frame_reset();

  // A safety region over the start of SAFETY_BASE
  reg_write(region_reg(0, 0), SAFETY_BASE[39:12]);
  reg_write(region_reg(0, 1), SAFETY_BASE[39:12] + 32'h3);
  reg_write(region_reg(0, 2), 1);
  reg_write(REG_FW_CTRL, 1);
  cycles(4);
  restart_cores(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  wait_until_idle();
endtask

// rst_ni alone in mid-traffic; the interconnect keeps what it holds, and the platform holds the
// cores in warm reset until the abandoned responses have been sunk
task automatic test_reset_frame();
  logic [31:0] data;
  for (int p = 0; p < NUM_CORES; p++) port_config[p].survive_reset = 1;
  boot(PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS);
  cycles(300);
  @(negedge clk);
  for (int p = 0; p < NUM_CORES; p++) plat_reset_vector[p] = program_vector(PROG_FIRST_READ);
  plat_reset_req <= '1;
  @(negedge clk);
  #0.3ns;
  rst_ni = 0;
  cycles(3);

  // APB access in the first cycle after the release
  rst_ni <= 1;
  fork
    reg_read(REG_ID, data);
  join_none
  @(posedge clk);
  cycles(4);
  reg_read(REG_WIN_BASE, data);
  reg_read(REG_ELIGIBLE, data);
  cycles(600);
  plat_reset_req <= '0;
  wait_cores_running();
  cycles(20);
  wait_until_idle();
endtask

// Each core's warm reset request alone, in mid-traffic, with stalled requests at its port
task automatic test_reset_warm();
  boot(PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS);
  for (int c = 0; c < NUM_CORES; c++) begin
    cycles(200);
    port_config[c].aw_mode = READY_STALL;
    port_config[c].ar_mode = READY_STALL;
    cycles(30);
    plat_reset_vector[c] = program_vector(PROG_FIRST_READ);
    platform_reset(c, 5 + c);
    cycles(10);
    port_config[c].set_all(READY_RANDOM);
    cycles(200);
  end
  for (int c = 0; c < NUM_CORES; c++) plat_reset_vector[c] = program_vector(PROG_TRAFFIC);
  for (int c = 0; c < NUM_CORES; c++) platform_reset(c, 2);
  cycles(10);
  wait_until_idle(40000);
endtask

task automatic test_registers();
  logic [31:0] data;
  frame_reset();

  // Reset values of every register
  for (int a = 0; a < 12'h200; a += 4) reg_read(12'(a), data);
  reg_read(12'hFFC, data);

  // Access types
  reg_expect(REG_ID, 32'h5044_4C53);
  reg_expect(REG_VERSION, 32'h0001_0000);
  reg_write(REG_ID, 32'h0);
  reg_write(REG_JOIN_STATUS, 32'hFFFF_FFFF);
  reg_write(12'h054, 32'h1);
  reg_write(12'h10C, 32'h1);
  reg_write(12'h800, 32'h1);
  reg_write(REG_WIN_BASE, 32'hFFFF_FFFF);
  reg_write(REG_WIN_BASE, 32'h0000_0012, 4'b0001);
  reg_write(REG_RESTORE_LO, 32'h1234_5678, 4'b0110);
  reg_write(REG_RESTORE_HI, 32'hFFFF_FFA5);
  reg_write(REG_ELIGIBLE, 32'hFFFF_FFF5);
  reg_write(REG_JOIN_CFG, 32'hFFFF_FFEF);
  reg_write(REG_JOIN_CFG, 32'h0000_0002);
  for (int t = 0; t < NUM_TIMERS; t++) begin
    reg_write(REG_TIMER_BARRIER + 12'(4 * t), 32'h5);
    reg_write(REG_TIMER_BARRIER + 12'(4 * t), 32'h0001_2345);
    reg_write(REG_TIMER_BARRIER + 12'(4 * t), 32'h0000_1F00, 4'b0001);
  end
  reg_write(REG_HEARTBEAT, 32'd10);
  reg_write(REG_HEARTBEAT, 32'd0);
  reg_write(REG_HEARTBEAT, 32'h0001_0000, 4'b0100);
  reg_write(REG_HEARTBEAT, 32'd0);
  reg_write(REG_SELFTEST_EXP_LO, 32'hDEAD_BEEF);
  reg_write(REG_SELFTEST_EXP_HI, 32'hCAFE_F00D, 4'b1000);
  reg_write(REG_CST_CTRL, 32'h0000_0007);
  reg_write(REG_CST_CTRL, 32'h0000_0003);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_ERR_PORT, 32'hFFFF_FFFF);
  reg_write(REG_ERR_FIRST, 32'hFFFF_FFFF);
  reg_write(REG_SAFE_RELEASE, 32'h3);
  reg_write(REG_ISO_RELEASE, 32'h0);
  reg_write(REG_ISO_RELEASE, 32'h1);
  for (int n = 0; n < NUM_REGIONS; n++) begin
    reg_write(region_reg(n, 0), 32'hF000_0000 | n);
    reg_write(region_reg(n, 1), 32'h0FFF_FFF0 | n, 4'b0011);
    reg_write(region_reg(n, 2), 32'hFFFF_FFFE);
  end
  reg_write(REG_FW_CTRL, 32'h0);
  reg_write(REG_FW_STATUS, 32'h1);
  reg_write(REG_CYCLE_LO, 32'h1);

  // Read back everything
  for (int a = 0; a < 12'h200; a += 4) reg_read(12'(a), data);
  reg_read(REG_CYCLE_LO, data);
  reg_read(REG_CYCLE_HI, data);
endtask

task automatic test_free_errors();
  program_set(PROG_TEST, 0, OP_TRAFFIC, 200, TF_MIXED | TF_ERRORS);
  program_set(PROG_TEST, 1, OP_FENCE);
  boot(PROG_TEST, PROG_TEST, PROG_TEST, PROG_TEST);
  wait_until_idle();
endtask

// Random interrupt edges, and an edge in the cycle the synchronized reset releases
task automatic test_interrupts();
  u_irq.min_hold = 2;
  u_irq.max_hold = 40;
  u_irq.set_random('1, '1, '1);
  boot(PROG_WFI, PROG_WFI, PROG_WFI, PROG_WFI);
  cycles(1500);
  u_irq.quiet_all();
  @(negedge clk);
  #0.3ns;
  rst_ni = 0;
  cycles(3);
  rst_ni <= 1;
  @(posedge clk);
  cycles(FRAME_RESET_CYCLES - 3);
  fork
    u_irq.drive(0, 0, 1, PERIOD * 0.4);
    u_irq.drive(1, 1, 1, PERIOD * 0.9);
    u_irq.drive(2, 2, 1, PERIOD * 1.2);
    u_irq.drive(0, 3, 1, PERIOD * 1.5);
  join
  wait_cores_running();
  cycles(50);
  u_irq.set_random('1, '1, '1);
  cycles(1000);
endtask

task automatic test_halt();
  boot(PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS, PROG_ENDLESS);
  for (int c = 0; c < NUM_CORES; c++) begin
    cycles(100);
    plat_halt_req[c] <= 1;
    cycles(60);
    if (core_frame_halted[c] !== 1'b1) tb_error($sformatf("core %0d did not halt", c));
    plat_halt_req[c] <= 0;
  end
  cycles(200);
endtask

task automatic free_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_smoke", "top_random_init": test_smoke();
    "top_free_backpressure": test_free_backpressure();
    "top_free_latency": test_free_latency();
    "top_window": test_window();
    "top_w_before_aw": test_w_before_aw();
    "top_reset_frame": test_reset_frame();
    "top_reset_warm": test_reset_warm();
    "top_registers": test_registers();
    "top_free_errors": test_free_errors();
    "top_interrupts": test_interrupts();
    "top_halt": test_halt();
    default: found = 0;
  endcase
endtask
