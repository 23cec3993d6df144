// Background check of compare entries that are not in use

localparam int unsigned CMP_IDLE_HOLD = 3;
localparam int unsigned CMP_IDLE_SETTLE = 8;

// The pins must show the error within 3 cycles of the cycle the bad code reaches the error
// unit, which is the cycle the force starts
localparam int unsigned CMP_IDLE_BOUND = 3;

// Stick the stage-1 group registers of one entry at 00 for a few cycles. The matrix's bound
// checker states that an entry not in use is always healthy, so it is off while the fault is
// forced and until the pipelines are clean again.
task automatic force_idle_entry(int unsigned entry, core_mask_t cores);
  longint unsigned start;
  @(negedge clk);
  start = cycle;
  model.internal_fault(ERR_CMP_SELFTEST, cores, start + 1, start + CMP_IDLE_BOUND);
  $assertoff(0, pdl_frame_tb.u_frame);
  case (entry)
    0: force `PDL_NET_CMP_GROUP(0) = '0;
    1: force `PDL_NET_CMP_GROUP(1) = '0;
    2: force `PDL_NET_CMP_GROUP(2) = '0;
    3: force `PDL_NET_CMP_GROUP(3) = '0;
    4: force `PDL_NET_CMP_GROUP(4) = '0;
    default: force `PDL_NET_CMP_GROUP(5) = '0;
  endcase
  repeat (CMP_IDLE_HOLD) @(negedge clk);
  case (entry)
    0: release `PDL_NET_CMP_GROUP(0);
    1: release `PDL_NET_CMP_GROUP(1);
    2: release `PDL_NET_CMP_GROUP(2);
    3: release `PDL_NET_CMP_GROUP(3);
    4: release `PDL_NET_CMP_GROUP(4);
    default: release `PDL_NET_CMP_GROUP(5);
  endcase
  fork
    begin
      cycles(CMP_IDLE_SETTLE);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none
endtask

// A pair runs on entry 0 (cores 0 and 1) while entries it does not use go bad. Entry 5 has
// two free cores, entry 1 shares core 0 with the pair, so the pair's ports light too. The
// pair must keep running and its traffic stays checked by the scoreboard.
task automatic test_cmp_idle();
  int unsigned transfers_before;
  form_pair(4'b0011, PROG_LOCKED_ENDLESS);
  cycles(60);

  // Entry 5, cores 2 and 3
  force_idle_entry(5, 4'b1100);
  cycles(10);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CMP_SELFTEST));
  reg_expect(REG_ERR_PORT, 32'h0000_000C);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CMP_SELFTEST, 2));
  if (model.group_state[0] != GROUP_LOCKED) tb_error("idle entry 5 moved the pair");
  clear_errors();

  // Entry 1, cores 0 and 2
  transfers_before = scoreboard.transfers;
  force_idle_entry(1, 4'b0101);
  cycles(10);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CMP_SELFTEST));
  reg_expect(REG_ERR_PORT, 32'h0000_0007);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CMP_SELFTEST, 0));
  cycles(200);
  if (model.group_state[0] != GROUP_LOCKED) tb_error("idle entry 1 moved the pair");
  if (frame_core_reset[0] !== 1'b0 || frame_core_reset[1] !== 1'b0) begin
    tb_error("pair put in warm reset by an idle entry's error");
  end
  if (scoreboard.transfers == transfers_before) tb_error("the pair's traffic stopped");
  clear_errors();
  cycles(20);
  reg_expect(REG_ERR_STATUS, 32'h0);
endtask

task automatic cmp_idle_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_cmp_idle": test_cmp_idle();
    default: found = 0;
  endcase
endtask
