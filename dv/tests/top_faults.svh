// Errors raised by forcing one internal net, and the timers that only a fault can expire

// Values held by force, kept static so that the force follows a variable that stays
obs_seq_t forced_expire;
core_mask_t forced_cores;
fw_set_t forced_set;

// Reset and release timers: the sequencer leaves either step well before the minimum limit, so
// only a stuck sequencer lets them expire. We force the observer's expiry pulse for group 0 in
// the middle of the reset step or in the first cycle of the release step instead.
task automatic test_timer_group(bit release_step);
  seq_stat_t state;
  longint unsigned expiry;
  err_src_e source;
  source = release_step ? ERR_TIMER_RELEASE : ERR_TIMER_RESET;
  boot_for_join(4'b0011);
  cycles(50);
  reg_write(REG_ELIGIBLE, 32'h3);
  set_restore(PROG_LOCKED_ENDLESS);
  reg_write(REG_JOIN_CMD, 32'h2);
  wait_reset_state(0, 1'b1);
  @(negedge clk);
  if (release_step) begin
    wait_reset_state(0, 1'b0);
    @(negedge clk);
  end else begin
    cycles(6);
    @(negedge clk);
  end
  state = `PDL_NET_SEQ_STAT;
  if (state.table_q.group[0].state != (release_step ? GROUP_RELEASE : GROUP_RESET))
    tb_error($sformatf("group 0 is in state %s when its expiry is forced",
                       state.table_q.group[0].state.name()));
  expiry = cycle;
  model.internal_fault(source, 4'b0011, expiry, expiry + 5);
  forced_expire = '0;
  forced_expire.group_expire = 2'b01;
  force `PDL_NET_OBSERVER_EXPIRE = forced_expire;
  @(negedge clk);
  release `PDL_NET_OBSERVER_EXPIRE;
  wait_group(0, GROUP_SAFE, 100);
  cycles(4);
  for (int c = 0; c < 2; c++) begin
    if (frame_core_reset[c] !== 1'b1) tb_error($sformatf("core %0d not held by the safe state", c));
    model.reset_pin[c].set(1'b1);
  end
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0300);
  reg_expect(REG_ERR_FIRST, error_record(source, 0));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Errors raised by a forced internal net
typedef enum int {
  FAULT_DELAY_PARITY,
  FAULT_RAIL,
  FAULT_BUFFER_PARITY,
  FAULT_BUFFER_INDEX,
  FAULT_FW_PARITY,
  FAULT_FW_COPY,
  FAULT_SEQ_COPY,
  FAULT_VOTER_COPY
} fault_e;

localparam int unsigned FAULT_SETTLE_CYCLES = 8;

// Hold a forced error output for two cycles
// The bound checkers state that these nets never carry an error, so they are turned off
// while the fault is forced and until its effects have left the pipelines.
task automatic force_flag(fault_e kind, core_mask_t cores);
  @(negedge clk);
  $assertoff(0, pdl_frame_tb.u_frame);
  forced_cores = cores;
  case (kind)
    FAULT_DELAY_PARITY: force `PDL_NET_DELAY_PARITY = forced_cores;
    FAULT_RAIL: force `PDL_NET_RAIL = forced_cores;
    FAULT_BUFFER_PARITY: force `PDL_NET_BUFFER_PARITY = 1'b1;
    FAULT_BUFFER_INDEX: force `PDL_NET_BUFFER_INDEX = 1'b1;
    FAULT_SEQ_COPY: force `PDL_NET_SEQ_COPY_B = `PDL_NET_SEQ_COPY_A;
    default: force `PDL_NET_VOTER_SELECT_N = `PDL_NET_VOTER_SELECT;
  endcase
  cycles(2);
  @(negedge clk);
  case (kind)
    FAULT_DELAY_PARITY: release `PDL_NET_DELAY_PARITY;
    FAULT_RAIL: release `PDL_NET_RAIL;
    FAULT_BUFFER_PARITY: release `PDL_NET_BUFFER_PARITY;
    FAULT_BUFFER_INDEX: release `PDL_NET_BUFFER_INDEX;
    FAULT_SEQ_COPY: release `PDL_NET_SEQ_COPY_B;
    default: release `PDL_NET_VOTER_SELECT_N;
  endcase
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
endtask

function automatic logic [31:0] error_record(err_src_e source, int unsigned core);
  return 32'h8000_0000 | (32'(core) << 8) | 32'(source);
endfunction

task automatic clear_errors();
  reg_write(REG_ERR_PORT, 32'h0000_0F0F);
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  cycles(4);
endtask

// Delay-line parity or rail error: reported only on a free core, safe state in a pair
task automatic test_fault_input(fault_e kind);
  err_src_e source;
  longint unsigned now;
  source = (kind == FAULT_RAIL) ? ERR_RAIL : ERR_PAR_DELAY;
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  cycles(40);

  // Free core 3
  now = cycle + 1;
  model.internal_fault(source, 4'b1000, now, now + 5);
  force_flag(kind, 4'b1000);
  cycles(10);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0008);
  reg_expect(REG_ERR_FIRST, error_record(source, 3));
  if (model.group_state[0] != GROUP_LOCKED) tb_error("an error on a free core moved the group");
  if (frame_core_reset[3] !== 1'b0) tb_error("free core put in warm reset by a reported error");
  clear_errors();

  // Checker of the pair
  now = cycle + 1;
  model.internal_fault(source, 4'b0010, now, now + 5);
  force_flag(kind, 4'b0010);
  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0003);
  reg_expect(REG_ERR_FIRST, error_record(source, 1));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Voted buffer parity or index error: safe state, all members named
task automatic test_fault_buffer(fault_e kind);
  err_src_e source;
  longint unsigned now;
  source = (kind == FAULT_BUFFER_INDEX) ? ERR_BUF_INDEX : ERR_PAR_BUFFER;
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(60);
  now = cycle + 1;
  model.internal_fault(source, 4'b0111, now, now + 5);
  force_flag(kind, '0);
  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'h0000_0007);
  reg_expect(REG_ERR_FIRST, error_record(source, 0));
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Voted AR entries pushed with all-zero parity: the buffer finds them when they reach its head.
// The port's own parity check can see the same entry in that cycle, so ERR_PAR_PORT may be set
// beside ERR_PAR_BUFFER, which has the lower number and is recorded first.
task automatic test_fault_buffer_push_parity();
  longint unsigned now;
  logic [31:0] data;
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(60);
  @(negedge clk);
  now = cycle;
  model.errors_loose = 1;
  model.internal_fault(ERR_PAR_BUFFER, 4'b0111, now, now + 40);
  force `PDL_NET_BUFFER_PUSH_PARITY = '0;
  cycles(6);
  @(negedge clk);
  release `PDL_NET_BUFFER_PUSH_PARITY;
  wait_group(0, GROUP_SAFE, 200);
  reg_read(REG_ERR_STATUS, data);
  if (!data[ERR_PAR_BUFFER] || (data & ~(32'(1 << ERR_PAR_BUFFER) | 32'(1 << ERR_PAR_PORT))) != 0)
    tb_error($sformatf("ERR_STATUS %h after bad parity was pushed into the AR buffer", data));
  reg_expect(REG_ERR_PORT, 32'h0000_0007);
  reg_expect(REG_ERR_FIRST, error_record(ERR_PAR_BUFFER, 0));
  model.sticky[ERR_PAR_PORT] = data[ERR_PAR_PORT];
  model.errors_loose = 0;
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Control copy disagreement in the sequencer (two pairs) or the voter (a triple): every port
// shows the error and every group enters the safe state
task automatic test_fault_copy(fault_e kind);
  longint unsigned now;
  if (kind == FAULT_SEQ_COPY) begin
    boot(PROG_JOINER, PROG_JOINER, PROG_JOINER, PROG_JOINER);
    cycles(40);
    join_by_apb(4'b0011, 2, PROG_LOCKED_ENDLESS);
    wait_group(0, GROUP_LOCKED);
    join_by_apb(4'b1100, 2, PROG_LOCKED_ENDLESS);
    wait_group(1, GROUP_LOCKED);
  end else begin
    form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  end
  cycles(60);
  now = cycle + 1;
  model.internal_fault(ERR_CTRL_COPY, '1, now, now + 5);
  force_flag(kind, '0);
  wait_group(0, GROUP_SAFE, 100);
  if (kind == FAULT_SEQ_COPY) wait_group(1, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CTRL_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CTRL_COPY, 0));
  if (kind == FAULT_SEQ_COPY) begin
    recover(0, 4'b0011, PROG_SELFTEST_OK);
    recover(1, 4'b1100, PROG_SELFTEST_OK);
  end else begin
    recover(0, 4'b0111, PROG_SELFTEST_OK);
  end
  wait_until_idle();
endtask

// Free cores 2 and 3 stay quiet while a firewall fault comes and goes, write during it, and
// write again once they see msip after the fault is gone, so that no write is decided on an
// edge of the fault
task automatic fault_writer_program(int unsigned index);
  program_clear(index);
  program_set(index, 0, OP_DELAY, 100);
  program_set(index, 1, OP_TRAFFIC, 24, TF_WRITES | TF_DENSE);
  program_set(index, 2, OP_FENCE);
  program_set(index, 3, OP_WAIT_CALL);
  program_set(index, 4, OP_TRAFFIC, 24, TF_WRITES | TF_DENSE);
  program_set(index, 5, OP_FENCE);
endtask

task automatic restart_free(int unsigned program_index);
  @(negedge clk);
  plat_reset_vector[2] = program_vector(program_index);
  plat_reset_vector[3] = program_vector(program_index);
  plat_reset_req[2] <= 1;
  plat_reset_req[3] <= 1;
  cycles(3);
  plat_reset_req[2] <= 0;
  plat_reset_req[3] <= 0;
  wait_reset_state(2, 1'b0);
  wait_reset_state(3, 1'b0);
endtask

task automatic wait_writers(core_mask_t writers, int unsigned step);
  int unsigned waited;
  waited = 0;
  for (int c = 2; c < NUM_CORES; c++)
    while (writers[c] && cores[c].pc < step && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
  if (waited >= 4000) tb_error("the writing cores did not get through their first writes");
endtask

function automatic int unsigned port_writes_passed(core_mask_t writers);
  int unsigned count;
  count = 0;
  if (writers[2]) count += gen_core[2].u_memory.aw_count;
  if (writers[3]) count += gen_core[3].u_memory.aw_count;
  return count;
endfunction

task automatic wake_writers(core_mask_t writers);
  for (int c = 2; c < NUM_CORES; c++) if (writers[c]) u_irq.drive(2, c, 1, 0.2ns);
  cycles(20);
  for (int c = 2; c < NUM_CORES; c++) if (writers[c]) u_irq.drive(2, c, 0, 0.2ns);
endtask

// Firewall parity: every free port's writes refused until the next copy, the pair untouched
task automatic test_fault_fw_parity();
  fw_set_t corrupted;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  program_clear(PROG_TEST + 1);
  program_set(PROG_TEST + 1, 0, OP_STATUS);
  program_set(PROG_TEST + 1, 1, OP_TRAFFIC, 120, TF_MIXED);
  program_set(PROG_TEST + 1, 2, OP_FENCE);
  program_set(PROG_TEST + 1, 3, OP_EXIT);
  program_set(PROG_TEST + 1, 4, OP_FENCE);
  form_pair(4'b0011, PROG_TEST + 1);
  restart_free(PROG_TEST);
  model.fw_parity_fault(cycle + 30);
  cycles(29);
  @(negedge clk);
  corrupted = `PDL_NET_FW_ACTIVE;
  corrupted.region[5].limit[17] = ~corrupted.region[5].limit[17];
  model.raise(ERR_FW_PARITY, '1, cycle, cycle + 5);
  forced_set = corrupted;
  force `PDL_NET_FW_ACTIVE = forced_set;
  @(negedge clk);
  release `PDL_NET_FW_ACTIVE;
  passed_before = port_writes_passed(4'b1100);
  wait_writers(4'b1100, 3);
  if (port_writes_passed(4'b1100) != passed_before)
    tb_error("a free port passed a write while the active set had a parity error");
  reg_expect(REG_FW_STATUS, 32'h2);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_PARITY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_PARITY, 0));
  if (model.group_state[0] == GROUP_SAFE || frame_core_reset[0] !== 1'b0)
    tb_error("firewall parity error moved the group");

  // The copy at the exit's last release rewrites the parity
  reg_write(REG_FW_CTRL, 32'h1);
  wait_group(0, GROUP_NONE, 20000);
  cycles(10);
  reg_expect(REG_FW_STATUS, 32'h0);
  passed_before = port_writes_passed(4'b1100);
  wake_writers(4'b1100);
  wait_until_idle();
  if (port_writes_passed(4'b1100) == passed_before) tb_error("no write passed after the copy");
endtask

// Firewall copy: a stuck decision copy on port 2 refuses its writes and names core 2
task automatic test_fault_fw_copy();
  longint unsigned from;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  boot(PROG_TRAFFIC, PROG_TRAFFIC, PROG_TEST, PROG_IDLE);
  @(negedge clk);
  from = cycle + 30;
  model.fw_copy_fault(2, from, '1);
  while (cycle < from) @(negedge clk);
  model.raise(ERR_FW_COPY, 4'b0100, from + 60, from + 200);
  force `PDL_NET_FW_DECISION(2) = 1'b0;
  passed_before = port_writes_passed(4'b0100);
  wait_writers(4'b0100, 3);
  cycles(10);
  release `PDL_NET_FW_DECISION(2);
  model.fw_copy_until = cycle;
  if (port_writes_passed(4'b0100) != passed_before)
    tb_error($sformatf("%0d writes of port 2 passed a stuck decision copy",
                       port_writes_passed(4'b0100) - passed_before));
  cycles(20);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_0004);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_COPY, 2));
  passed_before = port_writes_passed(4'b0100);
  wake_writers(4'b0100);
  wait_until_idle();
  if (port_writes_passed(4'b0100) == passed_before)
    tb_error("port 2 passes no write after the fault was removed");
endtask

// Faults on the way into a detector
//
// One register bit in front of the delay-line parity check, the rail check or the buffer's
// index check is flipped for a cycle, so that the detector itself raises the error. The
// forced value is a copy of the register taken at the falling edge, with one field changed.
// The register keeps it through the next rising edge and loads normally after that.
localparam int unsigned DETECT_WAIT_CYCLES = 2000;

bit [$bits(`PDL_NET_DELAY_TAP.payload.r_par)-1:0] forced_parity;
bit forced_rail;
bit [$bits(`PDL_NET_BUFFER_HEAD.index)-1:0] forced_index;

// Wait at a falling edge until the register holds something the detector looks at
task automatic wait_detector_busy(fault_e kind);
  int unsigned waited;
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
    if (kind == FAULT_DELAY_PARITY && `PDL_NET_DELAY_TAP.true_rail.r_valid === 1'b1) return;
    if (kind == FAULT_RAIL) return;
    if (kind == FAULT_BUFFER_INDEX && `PDL_NET_BUFFER_HEAD_VALID === 1'b1) return;
  end while (waited < DETECT_WAIT_CYCLES);
  tb_error($sformatf("no cycle found to upset the input of the %s check", kind.name()));
endtask

task automatic upset_detector_input(fault_e kind);
  $assertoff(0, pdl_frame_tb.u_frame);
  case (kind)
    FAULT_DELAY_PARITY: begin
      forced_parity = ~`PDL_NET_DELAY_TAP.payload.r_par;
      force `PDL_NET_DELAY_TAP.payload.r_par = forced_parity;
    end
    FAULT_RAIL: begin
      forced_rail = `PDL_NET_DELAY_TAP.complement_rail.aw_ready;
      force `PDL_NET_DELAY_TAP.true_rail.aw_ready = forced_rail;
    end
    default: begin
      forced_index = `PDL_NET_BUFFER_HEAD.index ^ 1;
      force `PDL_NET_BUFFER_HEAD.index = forced_index;
    end
  endcase
  @(negedge clk);
  case (kind)
    FAULT_DELAY_PARITY: release `PDL_NET_DELAY_TAP.payload.r_par;
    FAULT_RAIL: release `PDL_NET_DELAY_TAP.true_rail.aw_ready;
    default: release `PDL_NET_BUFFER_HEAD.index;
  endcase
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
endtask

// Delay-line parity or rail error at the checker of a pair, or an index error at the voted AR
// buffer's head in a triple: safe state, all members named
task automatic test_fault_detector(fault_e kind);
  err_src_e source;
  core_mask_t members;
  int unsigned first_core;
  longint unsigned now;
  case (kind)
    FAULT_DELAY_PARITY: source = ERR_PAR_DELAY;
    FAULT_RAIL: source = ERR_RAIL;
    default: source = ERR_BUF_INDEX;
  endcase
  members = (kind == FAULT_BUFFER_INDEX) ? 4'b0111 : 4'b0011;
  first_core = (kind == FAULT_BUFFER_INDEX) ? 0 : 1;
  if (kind == FAULT_BUFFER_INDEX) form_triple(members, PROG_LOCKED_ENDLESS);
  else form_pair(members, PROG_LOCKED_ENDLESS);
  cycles(60);
  wait_detector_busy(kind);
  now = cycle;
  model.internal_fault(source, (kind == FAULT_BUFFER_INDEX) ? members : 4'b0010, now, now + 5);
  upset_detector_input(kind);
  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << source));
  reg_expect(REG_ERR_PORT, 32'(members));
  reg_expect(REG_ERR_FIRST, error_record(source, first_core));
  recover(0, members, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// The pair's compare entry gives the inverted phase pair for a cycle, which is neither a match
// nor a mismatch. The error unit's code check sees it at the entry's unregistered output.
logic [1:0] forced_code;

task automatic test_fault_cmp_code();
  longint unsigned now;
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  cycles(60);
  @(negedge clk);
  now = cycle;
  model.internal_fault(ERR_CMP_CODE, 4'b0011, now, now + 5);
  $assertoff(0, pdl_frame_tb.u_frame);
  forced_code = ~`PDL_NET_CMP_PAIR(0);
  force `PDL_NET_CMP_PAIR(0) = forced_code;
  @(negedge clk);
  release `PDL_NET_CMP_PAIR(0);
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CMP_CODE));
  reg_expect(REG_ERR_PORT, 32'h0000_0003);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CMP_CODE, 0));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

task automatic fault_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_timer_reset": test_timer_group(0);
    "top_timer_release": test_timer_group(1);
    "top_fault_delay_parity": test_fault_input(FAULT_DELAY_PARITY);
    "top_fault_rail": test_fault_input(FAULT_RAIL);
    "top_fault_buffer_parity": test_fault_buffer(FAULT_BUFFER_PARITY);
    "top_fault_buffer_index": test_fault_buffer(FAULT_BUFFER_INDEX);
    "top_fault_delay_parity_input": test_fault_detector(FAULT_DELAY_PARITY);
    "top_fault_rail_input": test_fault_detector(FAULT_RAIL);
    "top_fault_buffer_index_input": test_fault_detector(FAULT_BUFFER_INDEX);
    "top_fault_cmp_code": test_fault_cmp_code();
    "top_fault_buffer_push_parity": test_fault_buffer_push_parity();
    "top_fault_fw_parity": test_fault_fw_parity();
    "top_fault_fw_copy": test_fault_fw_copy();
    "top_fault_seq_copy": test_fault_copy(FAULT_SEQ_COPY);
    "top_fault_voter_copy": test_fault_copy(FAULT_VOTER_COPY);
    default: found = 0;
  endcase
endtask
