// Stuck sequencer and voter outputs, and a window request that disagrees with its parity

typedef enum int unsigned {
  SEQ_OUTPUT_ANSWER,
  SEQ_OUTPUT_STATUS,
  SEQ_REQUEST_PARITY,
  SEQ_PORT_HOLD,
  SEQ_PORT_LOCKED
} seq_fault_e;

// Two pairs hold every core, then one bit is stuck for two cycles. No window access waits in
// that time, so the error is the only effect. The port's hold and locked bits are stuck where
// the port reads them, past the sequencer's output compare, so only the port's parity check
// sees them and the first record names the port's core.
port_ctrl_t stuck_port_ctrl;
win_status_t stuck_port_status;

task automatic test_seq_fault(seq_fault_e kind);
  longint unsigned now;
  int unsigned first_core;
  boot(PROG_JOINER, PROG_JOINER, PROG_JOINER, PROG_JOINER);
  cycles(40);
  join_by_apb(4'b0011, 2, PROG_LOCKED_ENDLESS);
  wait_group(0, GROUP_LOCKED);
  join_by_apb(4'b1100, 2, PROG_LOCKED_ENDLESS);
  wait_group(1, GROUP_LOCKED);
  cycles(60);

  case (kind)
    SEQ_PORT_HOLD: first_core = 2;
    SEQ_PORT_LOCKED: first_core = 3;
    default: first_core = 0;
  endcase

  // The port's controls and STATUS word hold still while both pairs run, so they are forced
  // whole with one bit changed
  @(negedge clk);
  stuck_port_ctrl = `PDL_NET_PORT_CTRL(2);
  stuck_port_ctrl.hold = 1'b1;
  stuck_port_status = `PDL_NET_PORT_STATUS(3);
  stuck_port_status.locked = 1'b0;
  now = cycle + 1;
  model.internal_fault(ERR_CTRL_COPY, first_core == 0 ? '1 : core_mask_t'(1 << first_core), now,
                       now + 5);
  $assertoff(0, pdl_frame_tb.u_frame);
  case (kind)
    SEQ_OUTPUT_ANSWER: force `PDL_NET_SEQ_ANSWER_BIT = 1'b1;
    SEQ_OUTPUT_STATUS: force `PDL_NET_SEQ_STATUS_BIT = 1'b1;
    SEQ_PORT_HOLD: force `PDL_NET_PORT_CTRL(2) = stuck_port_ctrl;
    SEQ_PORT_LOCKED: force `PDL_NET_PORT_STATUS(3) = stuck_port_status;
    default: force `PDL_NET_SEQ_REQUEST_PARITY = 1'b1;
  endcase
  cycles(2);
  @(negedge clk);
  case (kind)
    SEQ_OUTPUT_ANSWER: release `PDL_NET_SEQ_ANSWER_BIT;
    SEQ_OUTPUT_STATUS: release `PDL_NET_SEQ_STATUS_BIT;
    SEQ_PORT_HOLD: release `PDL_NET_PORT_CTRL(2);
    SEQ_PORT_LOCKED: release `PDL_NET_PORT_STATUS(3);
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
  reg_expect(REG_ERR_FIRST, error_record(ERR_CTRL_COPY, first_core));
  recover(0, 4'b0011, PROG_SELFTEST_OK);
  recover(1, 4'b1100, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

// Voter rails, each broken where its reader takes it for two cycles in a triple: the
// complement vote controls at the voter, the complement push and selection at the voted
// path, and the complement outvote mask at the error unit
typedef enum int unsigned {
  VOTER_RAIL_CONTROL,
  VOTER_RAIL_PUSH,
  VOTER_RAIL_SELECT,
  VOTER_RAIL_OUTVOTE
} voter_rail_e;

vote_ctrl_t stuck_vote_ctrl_n;
voter_rail_t stuck_voter_rail;

task automatic test_voter_rail(voter_rail_e kind);
  longint unsigned now;
  int unsigned first_core;
  form_triple(4'b0111, PROG_LOCKED_ENDLESS);
  cycles(60);

  first_core = kind == VOTER_RAIL_OUTVOTE ? 1 : 0;

  // The complement copy reads slot 1's core as core 0, or the complement outvote mask names
  // core 1. Both are forced whole from their values at the start, which hold still.
  @(negedge clk);
  stuck_vote_ctrl_n = `PDL_NET_VOTER_CTRL_N;
  stuck_vote_ctrl_n.member[1] = ~core_idx_t'(0);
  stuck_voter_rail = `PDL_NET_ERROR_VOTER_N;
  stuck_voter_rail.outvote = 4'b1101;
  now = cycle + 1;
  model.internal_fault(ERR_CTRL_COPY, first_core == 0 ? '1 : core_mask_t'(1 << first_core), now,
                       now + 5);
  $assertoff(0, pdl_frame_tb.u_frame);
  case (kind)
    VOTER_RAIL_CONTROL: force `PDL_NET_VOTER_CTRL_N = stuck_vote_ctrl_n;
    VOTER_RAIL_PUSH: force `PDL_NET_PATH_PUSH_N = 1'b1;
    VOTER_RAIL_SELECT: force `PDL_NET_PATH_SELECT_N = `PDL_NET_PATH_SELECT;
    default: force `PDL_NET_ERROR_VOTER_N = stuck_voter_rail;
  endcase
  cycles(2);
  @(negedge clk);
  case (kind)
    VOTER_RAIL_CONTROL: release `PDL_NET_VOTER_CTRL_N;
    VOTER_RAIL_PUSH: release `PDL_NET_PATH_PUSH_N;
    VOTER_RAIL_SELECT: release `PDL_NET_PATH_SELECT_N;
    default: release `PDL_NET_ERROR_VOTER_N;
  endcase
  fork
    begin
      cycles(FAULT_SETTLE_CYCLES);
      $asserton(0, pdl_frame_tb.u_frame);
    end
  join_none

  wait_group(0, GROUP_SAFE, 100);
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CTRL_COPY));
  reg_expect(REG_ERR_PORT, 32'h0000_000F);
  reg_expect(REG_ERR_FIRST, error_record(ERR_CTRL_COPY, first_core));
  recover(0, 4'b0111, PROG_SELFTEST_OK);
  wait_until_idle();
endtask

task automatic seq_output_tests(string name, output bit found);
  found = 1;
  case (name)
    "top_seq_output_answer": test_seq_fault(SEQ_OUTPUT_ANSWER);
    "top_seq_output_status": test_seq_fault(SEQ_OUTPUT_STATUS);
    "top_seq_request_parity": test_seq_fault(SEQ_REQUEST_PARITY);
    "top_seq_port_hold": test_seq_fault(SEQ_PORT_HOLD);
    "top_seq_port_locked": test_seq_fault(SEQ_PORT_LOCKED);
    "top_voter_rail_control": test_voter_rail(VOTER_RAIL_CONTROL);
    "top_voter_rail_push": test_voter_rail(VOTER_RAIL_PUSH);
    "top_voter_rail_select": test_voter_rail(VOTER_RAIL_SELECT);
    "top_voter_rail_outvote": test_voter_rail(VOTER_RAIL_OUTVOTE);
    default: found = 0;
  endcase
endtask
