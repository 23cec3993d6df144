// Review rows of the rollback unit: RB-1 (drain generations), RB-2 (one shared ID) and RB-5
// (added cycles against the targets)

// RB-1: a read with a long latency across a commit and across forced drains, with memory
// serving the read before the drain write
task automatic test_merge_generation();
  rb_read_item read;
  axi_addr_t x;
  start_unit();
  memory.read_at_accept = 1;
  x = set_line(9, 0);

  // Across a commit
  do_write(make_store(x, 3, 64'h1111_2222_3333_4444));
  memory.slow_read[line_of(x)] = 150;
  read = make_read(x, 0, 4);
  send_read(read);
  cycles(5);
  commit_expect();
  wait_read(read);

  // Across a forced drain for a device access
  do_write(make_store(x + 4, 2, 32'hAAAA_5555));
  read = make_read(x, 0, 4);
  send_read(read);
  cycles(5);
  do_write(make_write(DEVICE_BASE, 0, 3, AXI_BURST_INCR, CACHE_DEVICE));
  send_read(make_read(x, 0, 4));
  wait_read(read);
  commit_expect();

  // Across the forced drain of an overflow, whose beat then waits for the clean copies
  do_write(make_store(x + 8, 3, 64'h0123_4567_89AB_CDEF));
  for (int w = 1; w < TB_BUFFER_WAYS; w++) do_write(make_write(set_line(9, w), 0, 4));
  read = make_read(x, 0, 4);
  send_read(read);
  cycles(5);
  do_write(make_write(set_line(9, TB_BUFFER_WAYS), 0, 4));
  send_read(make_read(set_line(9, TB_BUFFER_WAYS), 0, 4));
  send_read(make_read(x, 0, 4));
  wait_read(read);
  wait_idle();
  commit_expect();

  // A burst prefetch outstanding across a commit, each beat served before its drain write
  for (int unsigned l = 0; l < 8; l++) do_write(make_write(MEM_BASE + 40'h4000 + l * 16, 0, 4, AXI_BURST_INCR, CACHE_MEMORY, 0, 0, 50));
  memory.slow_read[line_of(MEM_BASE + 40'h4000)] = 120;
  read = make_read(MEM_BASE + 40'h4000, 7, 4);
  send_read(read);
  cycles(3);
  commit_expect();
  wait_read(read);
  memory.slow_read.delete();
  wait_idle();
  if (!scoreboard.row_hits.exists(RB_ROW_1_CLEAN_MERGE))
    tb_error("no read beat was merged with a clean copy over older memory data");
endtask

// RB-2: one ID for all traffic
task automatic test_single_id();
  rb_write_item uart;
  rb_read_item slow;
  rb_status_t word;
  start_unit();
  memory.set_latency(3, 10);

  // An irrevocable store, then two buffered stores: the device's B comes first
  uart = make_write(DEVICE_BASE, 0, 0, AXI_BURST_INCR, CACHE_DEVICE);
  send_write(uart);
  send_write(make_write(MEM_BASE + 40'h100, 0, 3));
  send_write(make_write(MEM_BASE + 40'h108, 0, 3));
  wait_idle();
  commit_expect();

  // A held device read, then memory reads of the same ID
  send_read(make_read(DEVICE_BASE + 40'h40, 0, 2, AXI_BURST_INCR, CACHE_DEVICE));
  send_read(make_read(MEM_BASE + 40'h100, 0, 4));
  send_read(make_read(MEM_BASE + 40'h200, 3, 4));
  wait_idle();
  commit_expect();

  // STATUS behind an outstanding read of the same ID
  memory.slow_read[line_of(MEM_BASE + 40'h300)] = 80;
  slow = make_read(MEM_BASE + 40'h300, 1, 4);
  send_read(slow);
  read_status(word);
  if (!slow.done || slow.beat_cycles[$] > scoreboard.last_status_cycle)
    tb_error("STATUS was answered before the older read of its ID");
  memory.slow_read.delete();

  // Mixed traffic on one ID with every kind of access
  random_traffic(150, MEM_BASE, 4096, 1, 10, 5);
  wait_idle();
  commit_expect();
  foreach (scoreboard.row_hits[i]) tb_info($sformatf("review row case %0d seen %0d times", i, scoreboard.row_hits[i]));
  if (!scoreboard.row_hits.exists(RB_ROW_2_IRREVOCABLE_FIRST) ||
      !scoreboard.row_hits.exists(RB_ROW_2_DEVICE_READ_FIRST) ||
      !scoreboard.row_hits.exists(RB_ROW_2_STATUS_BEHIND_READ))
    tb_error("not every RB-2 case was seen");
endtask

// RB-5 and the targets: added cycles on each channel, throughput and the commit bound
task automatic test_latency();
  axi_addr_t bursts;
  targets.require("free_added_aw");
  targets.require("free_added_w");
  targets.require("free_added_ar");
  targets.require("free_added_r");
  targets.require("free_added_b");
  targets.require("locked_request_added");
  targets.require("locked_read_data_added");
  targets.require("buffered_b_after_last_w");
  targets.require("w_stall_cycles");
  targets.require("r_gap_cycles");
  targets.require("commit_cycles_less_lines");
  start_unit(0);
  random_traffic(100, MEM_BASE, 8192, 4);
  wait_idle();
  lock_port();
  scoreboard.measure = 1;
  arm_enable(1);
  commit_expect();
  // Single reads and writes, then bursts of 16 beats back to back
  for (int i = 0; i < 40; i++) begin
    send_read(make_read(MEM_BASE + 40'h5000 + i * 16, 0, 4));
    send_write(make_write(MEM_BASE + 40'h6000 + i * 16, 0, 4));
  end
  wait_idle();
  // With more than 128 sets the bursts use sets that the single writes left free, so that a
  // buffer of one way does not overflow
  bursts = MEM_BASE + 40'h7000 + axi_addr_t'(TB_BUFFER_SETS - 128) * 16;
  for (int i = 0; i < 8; i++) begin
    send_write(make_write(bursts + i * 256, 15, 4));
    send_read(make_read(bursts + i * 256, 15, 4));
  end
  wait_idle();
  commit_expect();
  for (int i = 0; i < 100; i++) send_write(make_write(MEM_BASE + 40'h8000 + i * 16, 0, 4));
  wait_idle();
  commit_expect();
  scoreboard.measure = 0;
  scoreboard.row(RB_ROW_5_LATENCY);
endtask
