// WIN_BASE moved while the members of a group hand over their EXIT reads

localparam logic [31:0] EXIT_BASE_NEW = 32'h0FFF_FF00;
localparam axi_addr_t EXIT_BASE_OLD_READ = {WIN_BASE_RESET, WIN_OFS_EXIT};
localparam axi_addr_t EXIT_BASE_NEW_READ = {EXIT_BASE_NEW[27:0], WIN_OFS_EXIT};
localparam int unsigned EXIT_BASE_ID = 5;
localparam int unsigned EXIT_BASE_TIMER = 64;

// Wait, fence and one EXIT read at the old window address. A read that went to the
// interconnect is followed by an EXIT read at the new base.
function automatic void exit_base_program(int unsigned index, bit again);
  program_clear(index);
  program_set(index, 0, OP_DELAY, 60);
  program_set(index, 1, OP_FENCE);
  program_set(index, 2, OP_EXIT, EXIT_BASE_OLD_READ, 0, EXIT_BASE_ID);
  if (again) begin
    program_set(index, 3, OP_FENCE);
    program_set(index, 4, OP_DELAY, 10);
    program_set(index, 5, OP_EXIT, EXIT_BASE_NEW_READ, 0, EXIT_BASE_ID);
  end
endfunction

function automatic longint unsigned exit_base_handover(int unsigned core);
  foreach (core_ar_taken[core][i])
    if (core_ar_taken[core][i].addr == EXIT_BASE_OLD_READ && core_ar_taken[core][i].id == EXIT_BASE_ID)
      return core_ar_taken[core][i].at;
  return 0;
endfunction

// One exit of the group with the WIN_BASE write's access phase offset cycles after slot 0's EXIT
// handover. A first run without the write measures that handover from slot 0's release.
task automatic exit_base_run(core_mask_t members, int offset, ref longint signed handover_delay,
                             output bit good);
  int unsigned errors_before;
  int unsigned size;
  int unsigned owner;
  bit measure;
  bit write_before;
  bit to_memory;
  longint unsigned released;
  longint unsigned planned;
  longint unsigned access;
  longint unsigned handed;
  int unsigned waited;
  logic [31:0] group_word;
  logic [31:0] err_status;
  logic [31:0] err_port;
  string handovers;

  errors_before = error_count;
  size = $countones(members);
  owner = 0;
  for (int c = NUM_CORES - 1; c >= 0; c--) if (members[c]) owner = c;
  measure = handover_delay < 0;
  write_before = !measure && offset < 0;
  exit_base_program(PROG_TEST, write_before);

  // Group formed by JOIN_CMD, with a short exit timer so that a lost arrival ends soon
  repair_events_clear();
  for (int c = 0; c < NUM_CORES; c++) tail_reset_rose[c].delete();
  boot_for_join(members);
  reg_write(REG_TIMER_EXIT, 32'(EXIT_BASE_TIMER));
  cycles(50);
  join_by_apb(members, size, PROG_TEST);
  wait_group(0, GROUP_LOCKED);
  if (reset_fell[owner].size() == 0) begin
    tb_error($sformatf("core %0d was never released into the group", owner));
    good = 0;
    return;
  end
  released = reset_fell[owner][reset_fell[owner].size() - 1];

  // WIN_BASE write placed against the expected handover
  planned = 0;
  if (!measure) begin
    pdl_apb_item items[$];
    pdl_apb_item item;
    planned = longint'(released) + handover_delay + longint'(offset);
    if (cycle + 2 >= planned) begin
      tb_error($sformatf("offset %0d: WIN_BASE write planned in %0d, already cycle %0d", offset,
                         planned, cycle));
      good = 0;
      return;
    end
    item = new(REG_WIN_BASE, 1, EXIT_BASE_NEW, 4'hF);
    items.push_back(item);
    repair_apb_burst(items, planned);
  end

  // The group leaves or ends in the safe state
  waited = 0;
  while (!(model.group_state[0] inside {GROUP_NONE, GROUP_SAFE}) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  cycles(30);

  handed = exit_base_handover(owner);
  if (handed == 0) begin
    tb_error($sformatf("offset %0d: core %0d handed over no EXIT read at %h", offset, owner,
                       EXIT_BASE_OLD_READ));
    good = 0;
    return;
  end
  if (measure) handover_delay = longint'(handed) - longint'(released);
  access = repair_apb_at(REG_WIN_BASE, 1);
  handovers = "";
  for (int c = 0; c < NUM_CORES; c++)
    if (members[c]) handovers = {handovers, $sformatf(" %0d", exit_base_handover(c))};
  if (measure) tb_info($sformatf("no WIN_BASE write: EXIT handovers in%s", handovers));
  else
    tb_info($sformatf("offset %0d: WIN_BASE access phase in %0d, EXIT handovers in%s", offset,
                      access, handovers));
  if (!measure && access != planned)
    tb_error($sformatf("offset %0d: WIN_BASE access phase in %0d, planned %0d", offset, access,
                       planned));
  if (!measure && offset >= 0 && access != handed + longint'(offset))
    tb_error($sformatf("offset %0d: WIN_BASE access phase in %0d, slot 0 handed over in %0d",
                       offset, access, handed));
  if (write_before && access >= handed)
    tb_error($sformatf("offset %0d: WIN_BASE access phase in %0d, not before slot 0's handover in %0d",
                       offset, access, handed));

  // The group's access is decoded with the base of slot 0's handover, for every member
  to_memory = !measure && access < handed;
  foreach (port_ar_taken[owner][i])
    if (port_ar_taken[owner][i].addr == EXIT_BASE_OLD_READ && !to_memory)
      tb_error($sformatf("offset %0d: EXIT read at %h handed over in %0d with the old base reached the interconnect in %0d",
                         offset, EXIT_BASE_OLD_READ, handed, port_ar_taken[owner][i].at));
  if (to_memory) begin
    bit at_port;
    at_port = 0;
    foreach (port_ar_taken[owner][i]) if (port_ar_taken[owner][i].addr == EXIT_BASE_OLD_READ) at_port = 1;
    if (!at_port)
      tb_error($sformatf("offset %0d: read at %h handed over in %0d under the new base did not reach the interconnect",
                         offset, EXIT_BASE_OLD_READ, handed));
  end

  // Each member's answers, and no member held
  for (int c = 0; c < NUM_CORES; c++) begin
    longint unsigned rose;
    int unsigned expected;
    int unsigned count;
    logic [63:0] last;
    bit bad_resp;
    string seen;
    if (!members[c]) continue;
    expected = to_memory ? 2 : 1;
    count = 0;
    last = '1;
    bad_resp = 0;
    seen = "";
    foreach (cores[c].answers[i]) begin
      if (cores[c].answers[i].tag != TAG_EXIT) continue;
      count++;
      last = cores[c].answers[i].data[63:0];
      if (cores[c].answers[i].resp != AXI_RESP_OKAY) bad_resp = 1;
      seen = {seen, $sformatf(" %h/%0d in %0d", last, cores[c].answers[i].resp, cores[c].answers[i].when)};
    end
    if (count != expected || last != WIN_CODE_SUCCESS || bad_resp)
      tb_error($sformatf("offset %0d: core %0d took %0d EXIT answers (data/resp:%s), expected %0d ending in SUCCESS",
                         offset, c, count, seen, expected));
    else if (race_reset_rose(c, handed, rose))
      tb_error($sformatf("offset %0d: core %0d took SUCCESS and was held in %0d", offset, c, rose));
    else if (cores[c].unexpected != 0)
      tb_error($sformatf("offset %0d: core %0d took %0d responses to nothing it issued", offset, c,
                         cores[c].unexpected));
  end

  // Group dissolved, nothing recorded
  reg_read(REG_GROUP0, group_word);
  reg_read(REG_ERR_STATUS, err_status);
  reg_read(REG_ERR_PORT, err_port);
  if (group_word[2:0] != 3'(GROUP_NONE) || err_status != 0 || err_port != 0)
    tb_error($sformatf("offset %0d: GROUP0 %h, ERR_STATUS %h, ERR_PORT %h after the exit, expected no group and no error",
                       offset, group_word, err_status, err_port));

  good = error_count == errors_before;
  if (!measure)
    tb_info($sformatf("offset %0d: %s, %s", offset, to_memory ? "read went to the interconnect" :
                      "read at the old base", good ? "exit completed" : "FAILED"));
endtask

// The reference exit, then the write at each offset. +EXIT_BASE_OFFSET picks one offset.
task automatic test_exit_base(core_mask_t members);
  int offsets[$] = '{-2, -1, 0, 1, 2, 3};
  int only;
  longint signed handover_delay;
  bit good;
  string failed;
  handover_delay = -1;
  exit_base_run(members, 0, handover_delay, good);
  if (!good) return;
  if ($value$plusargs("EXIT_BASE_OFFSET=%d", only)) offsets = '{only};
  failed = "";
  foreach (offsets[i]) begin
    exit_base_run(members, offsets[i], handover_delay, good);
    if (!good) failed = {failed, $sformatf(" %0d", offsets[i])};
  end
  if (failed != "") tb_info($sformatf("offsets that failed:%s", failed));
endtask

task automatic exit_base_tests(string name, output bit found);
  core_mask_t members;
  found = 1;
  case (name)
    "top_exit_base_pair": members = 4'b0110;
    "top_exit_base_triple": members = 4'b1110;
    default: found = 0;
  endcase
  if (found) test_exit_base(members);
endtask
