// Stuck sequencer outputs, and a window request that disagrees with its parity

typedef enum int unsigned {
  SEQ_OUTPUT_ANSWER,
  SEQ_OUTPUT_STATUS,
  SEQ_REQUEST_PARITY
} seq_fault_e;

// Two pairs hold every core, then one bit is stuck at 1 for two cycles. No window access
// waits in that time, so the error is the only effect.
task automatic test_seq_fault(seq_fault_e kind);
  longint unsigned now;
  boot(PROG_JOINER, PROG_JOINER, PROG_JOINER, PROG_JOINER);
  cycles(40);
  join_by_apb(4'b0011, 2, PROG_LOCKED_ENDLESS);
  wait_group(0, GROUP_LOCKED);
  join_by_apb(4'b1100, 2, PROG_LOCKED_ENDLESS);
  wait_group(1, GROUP_LOCKED);
  cycles(60);

  @(negedge clk);
  now = cycle + 1;
  model.internal_fault(ERR_CTRL_COPY, '1, now, now + 5);
  $assertoff(0, pdl_frame_tb.u_frame);
  case (kind)
    SEQ_OUTPUT_ANSWER: force `PDL_NET_SEQ_ANSWER_BIT = 1'b1;
    SEQ_OUTPUT_STATUS: force `PDL_NET_SEQ_STATUS_BIT = 1'b1;
    default: force `PDL_NET_SEQ_REQUEST_PARITY = 1'b1;
  endcase
  cycles(2);
  @(negedge clk);
  case (kind)
    SEQ_OUTPUT_ANSWER: release `PDL_NET_SEQ_ANSWER_BIT;
    SEQ_OUTPUT_STATUS: release `PDL_NET_SEQ_STATUS_BIT;
    default: release `PDL_NET_SEQ_REQUEST_PARITY;
  endcase
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none

  wait_group(0, GROUP_SAFE, 100);
  wait_group(1, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CTRL_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CTRL_COPY, 0));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  recover(1, 4'b1100, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

task automatic seq_output_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_seq_output_answer": test_seq_fault(SEQ_OUTPUT_ANSWER);
    "top_seq_output_status": test_seq_fault(SEQ_OUTPUT_STATUS);
    "top_seq_request_parity": test_seq_fault(SEQ_REQUEST_PARITY);
    default: found = 0;
  endcase
endtask
