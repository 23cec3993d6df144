// Faults in the firewall region sets and the firewall stages, one forced net per check

cfg_t fwp_cfg;
fw_set_t fwp_set;
logic fwp_fresh;
logic [$bits(`PDL_NET_FW_STAGE_OUT(0))-1:0] fwp_entry;

// A shadow bit stuck between the register block and the firewall is copied with the parity
// the register block formed, so every free port refuses its writes until the next copy. The
// whole configuration is held for the few cycles of the fault, and no other field changes
// in them.
task automatic test_fwp_shadow_input();
  longint unsigned from;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  boot(PROG_IDLE, PROG_IDLE, PROG_TEST, PROG_TEST);
  @(negedge clk);
  fwp_cfg = `PDL_NET_REGS_CFG;
  fwp_cfg.shadow[5].limit[17] = ~fwp_cfg.shadow[5].limit[17];
  force `PDL_NET_REGS_CFG = fwp_cfg;
  from = cycle;
  reg_write(REG_FW_CTRL, 32'h1);
  model.fw_parity_fault(from);
  model.raise(ERR_FW_PARITY, '1, from, cycle + 5);
  cycles(5);
  release `PDL_NET_REGS_CFG;
  passed_before = port_writes_passed(4'b1100);
  wait_writers(4'b1100, 3);
  if (port_writes_passed(4'b1100) != passed_before)
    tb_error("a free port passed a write after a stuck shadow bit was copied");
  reg_expect(REG_FW_STATUS, 32'h2);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_PARITY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_PARITY, 0));

  // The next copy takes the good shadow set and clears the refusal
  reg_write(REG_FW_CTRL, 32'h1);
  cycles(10);
  reg_expect(REG_FW_STATUS, 32'h0);
  passed_before = port_writes_passed(4'b1100);
  wake_writers(4'b1100);
  wait_until_idle();
  if (port_writes_passed(4'b1100) == passed_before) tb_error("no write passed after the copy");
endtask

// A bad active set at port 3's stage input is reported on core 3 alone. The flipped bit is a
// limit of a disabled region, so no decision changes.
task automatic test_fwp_stage_set();
  longint unsigned from;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  boot(PROG_IDLE, PROG_IDLE, PROG_IDLE, PROG_TEST);
  @(negedge clk);
  fwp_set = `PDL_NET_FW_STAGE_SET(3);
  if (fwp_set.region[11].enable) tb_error("region 11 is enabled");
  fwp_set.region[11].limit[0] = ~fwp_set.region[11].limit[0];
  from = cycle;
  model.raise(ERR_FW_PARITY, 4'b1000, from, from + 4);
  force `PDL_NET_FW_STAGE_SET(3) = fwp_set;
  cycles(4);
  @(negedge clk);
  release `PDL_NET_FW_STAGE_SET(3);
  reg_expect(REG_FW_STATUS, 32'h0);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_PARITY));
  reg_expect(REG_ERR_PORT, 32'h0000_0008);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_PARITY, 3));
  passed_before = port_writes_passed(4'b1000);
  wait_writers(4'b1000, 3);
  wake_writers(4'b1000);
  wait_until_idle();
  if (port_writes_passed(4'b1000) == passed_before) tb_error("port 3 passed no write");
endtask

// The fresh flag of port 2's complement control copy stuck off. With no region enabled the
// complement copy allows every write either way, so only the control comparison sees the
// fault, at the first write that the stage captures.
task automatic test_fwp_stage_control();
  longint unsigned from;
  int unsigned passed_before;
  fault_writer_program(PROG_TEST);
  boot(PROG_IDLE, PROG_IDLE, PROG_TEST, PROG_IDLE);
  @(negedge clk);
  fwp_fresh = 1'b1;
  from = cycle;
  model.raise(ERR_FW_COPY, 4'b0100, from, from + 400);
  passed_before = port_writes_passed(4'b0100);
  force `PDL_NET_FW_FRESH_C(2) = fwp_fresh;
  wait_writers(4'b0100, 3);
  release `PDL_NET_FW_FRESH_C(2);
  if (port_writes_passed(4'b0100) == passed_before) tb_error("port 2 passed no write");
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_FW_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_0004);
  reg_expect(REG_ERR_FIRST, error_record(ERR_FW_COPY, 2));
  wake_writers(4'b0100);
  wait_until_idle();
endtask

// The top payload bit flipped in port 2's decide slot while no write is under way. The port
// checks the stage output in every cycle, so the error shows before any request carries it.
task automatic test_fwp_stage_payload();
  longint unsigned from;
  fault_writer_program(PROG_TEST);
  boot(PROG_IDLE, PROG_IDLE, PROG_TEST, PROG_IDLE);
  @(negedge clk);
  fwp_entry = `PDL_NET_FW_STAGE_OUT(2);
  fwp_entry[$bits(fwp_entry)-1] = ~fwp_entry[$bits(fwp_entry)-1];
  from = cycle;
  model.raise(ERR_PAR_PORT, 4'b0100, from, from + 3);
  force `PDL_NET_FW_STAGE_OUT(2) = fwp_entry;
  @(negedge clk);
  release `PDL_NET_FW_STAGE_OUT(2);
  cycles(4);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_PAR_PORT));
  reg_expect(REG_ERR_PORT, 32'h0000_0004);
  reg_expect(REG_ERR_FIRST, error_record(ERR_PAR_PORT, 2));
  wait_writers(4'b0100, 3);
  wake_writers(4'b0100);
  wait_until_idle();
endtask

task automatic fw_protect_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_fwp_shadow_input": test_fwp_shadow_input();
    "top_fwp_stage_set": test_fwp_stage_set();
    "top_fwp_stage_control": test_fwp_stage_control();
    "top_fwp_stage_payload": test_fwp_stage_payload();
    default: found = 0;
  endcase
endtask
