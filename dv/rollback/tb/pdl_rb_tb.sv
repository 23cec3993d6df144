// Testbench of the checkpoint and rollback unit alone
module pdl_rb_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_rb_pkg::*;
  import pdl_rb_tb_pkg::*;

  // 600 MHz, with the one picosecond left over in the low phase
  localparam realtime PERIOD = 1.667ns;
  localparam realtime HIGH = 0.833ns;

  logic clk;
  logic rst_ni;

  axi_req_t frame_rb_req;
  axi_rsp_t rb_frame_rsp;
  axi_req_t rb_port_req;
  axi_rsp_t port_rb_rsp;
  logic [1:0] frame_rb_lock;
  logic [1:0] frame_rb_phase;
  logic [1:0] frame_rb_event;
  logic [1:0] rb_frame_arm;
  logic [1:0] rb_frame_empty;
  axi_addr_t rb_frame_vector;
  logic rb_plat_irq;
  logic [1:0] rb_sm_integrity;
  logic [1:0] rb_sm_phase;
  apb_req_t apb_rb_req;
  apb_rsp_t rb_apb_rsp;

  initial clk = 0;
  always begin
    #(PERIOD - HIGH);
    clk = 1;
    #(HIGH);
    clk = 0;
  end

  // A run may set the detection bound with a define, so one build covers each value
`ifndef RB_TB_CONFIRM_CYCLES
`define RB_TB_CONFIRM_CYCLES RB_CONFIRM_CYCLES
`endif
  localparam int unsigned CONFIRM = `RB_TB_CONFIRM_CYCLES;

  pdl_rollback #(
      .CONFIRM_CYCLES(CONFIRM),
      .BUFFER_LINES  (TB_BUFFER_LINES),
      .BUFFER_WAYS   (TB_BUFFER_WAYS)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .frame_rb_req_i   (frame_rb_req),
      .rb_frame_rsp_o   (rb_frame_rsp),
      .rb_port_req_o    (rb_port_req),
      .port_rb_rsp_i    (port_rb_rsp),
      .frame_rb_lock_i  (frame_rb_lock),
      .frame_rb_phase_i (frame_rb_phase),
      .frame_rb_event_i (frame_rb_event),
      .rb_frame_arm_o   (rb_frame_arm),
      .rb_frame_empty_o (rb_frame_empty),
      .rb_frame_vector_o(rb_frame_vector),
      .rb_plat_irq_o    (rb_plat_irq),
      .rb_sm_integrity_o(rb_sm_integrity),
      .rb_sm_phase_o    (rb_sm_phase),
      .apb_rb_req_i     (apb_rb_req),
      .rb_apb_rsp_o     (rb_apb_rsp)
  );

  // BFMs, reference model and scoreboard
  rb_manager manager;
  rb_memory memory;
  rb_pins pins;
  rb_apb apb;
  rb_targets targets;
  rb_scoreboard scoreboard;
  rb_model model;
  rb_obs_t obs;
  bit checking;
  bit in_reset;

  initial begin
    manager = new();
    memory = new();
    pins = new();
    apb = new();
    targets = new(CONFIRM);
    scoreboard = new(targets);
    scoreboard.memory = memory;
    model = scoreboard.model;
    model.confirm_cycles = CONFIRM;
    frame_rb_req = '0;
    port_rb_rsp = '0;
    apb_rb_req = '0;
    frame_rb_lock = 2'b01;
    frame_rb_phase = 2'b01;
    frame_rb_event = 2'b01;
  end

  `include "pdl_rb_cover.svh"

  // Every edge: the scoreboard sees the cycle that ends, then each BFM drives the next one
  always @(posedge clk) begin
    obs.rst_ni = rst_ni;
    obs.group_req = frame_rb_req;
    obs.group_rsp = rb_frame_rsp;
    obs.port_req = rb_port_req;
    obs.port_rsp = port_rb_rsp;
    obs.lock = frame_rb_lock;
    obs.phase = frame_rb_phase;
    obs.event_pair = frame_rb_event;
    obs.arm = rb_frame_arm;
    obs.empty = rb_frame_empty;
    obs.integrity = rb_sm_integrity;
    obs.unit_phase = rb_sm_phase;
    obs.vector = rb_frame_vector;
    obs.irq = rb_plat_irq;
    obs.apb_req = apb_rb_req;
    obs.apb_rsp = rb_apb_rsp;
    if (checking) begin
      scoreboard.sample(obs);
      cover_sample();
      if (error_count >= error_limit) finish_test();
    end
    // The BFMs drop what they had in flight when reset asserts, and the manager then
    // presents what the test queues, with no ready from the unit
    if (rst_ni !== 1'b1) begin
      if (!in_reset) begin
        manager.reset();
        memory.reset();
        apb.reset();
      end
      in_reset = 1;
      manager.step('0);
    end else begin
      in_reset = 0;
      manager.step(rb_frame_rsp);
      memory.step(rb_port_req);
      apb.step(rb_apb_rsp);
    end
    pins.step();
    frame_rb_req <= manager.drive;
    port_rb_rsp <= memory.drive;
    apb_rb_req <= apb.drive;
    frame_rb_lock <= pins.lock_pair;
    frame_rb_phase <= pins.phase_pair;
    frame_rb_event <= pins.event_pair;
    cycle++;
  end

  `include "pdl_rb_helpers.svh"
  `include "pdl_rb_force_paths.svh"

  `include "rb_free.svh"
  `include "rb_epoch.svh"
  `include "rb_rows.svh"
  `include "rb_faults.svh"
  `include "rb_random.svh"
  `include "rb_model_cases.svh"
  `include "rb_mutant_kills.svh"
  `include "rb_release.svh"
  `include "rb_counts.svh"
  `include "rb_answers.svh"
  `include "rb_spec_rows.svh"
  `include "rb_geometry.svh"
  `include "rb_commit_confirm.svh"

  // The digits of text, or -1 when it is empty or holds anything else
  function automatic int decimal(string text);
    if (text.len() == 0) return -1;
    for (int i = 0; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return -1;
    return text.atoi();
  endfunction

  // A name <test>_<lines>x<ways>_<confirm> asks for a build of that geometry and bound
  function automatic bit split_build(string name, output string test, output int lines,
                                     output int ways, output int confirm);
    int last;
    int times_at;
    string geometry;
    last = -1;
    for (int i = name.len() - 1; i >= 0 && last < 0; i--) if (name[i] == "_") last = i;
    if (last <= 0) return 0;
    confirm = decimal(name.substr(last + 1, name.len() - 1));
    for (int i = last - 1; i >= 0; i--)
      if (name[i] == "_") begin
        geometry = name.substr(i + 1, last - 1);
        test = name.substr(0, i - 1);
        break;
      end
    times_at = -1;
    for (int i = 0; i < geometry.len(); i++) if (geometry[i] == "x") times_at = i;
    if (times_at <= 0 || confirm < 0) return 0;
    lines = decimal(geometry.substr(0, times_at - 1));
    ways = decimal(geometry.substr(times_at + 1, geometry.len() - 1));
    return lines > 0 && ways > 0;
  endfunction

  task automatic run_test(string name);
    string test;
    int lines;
    int ways;
    int confirm;
    if (!split_build(name, test, lines, ways, confirm)) begin
      run_named_test(name);
      return;
    end
    if (lines != TB_BUFFER_LINES || ways != TB_BUFFER_WAYS || confirm != CONFIRM) begin
      tb_error($sformatf("%s needs BUFFER_LINES %0d, BUFFER_WAYS %0d and CONFIRM_CYCLES %0d, the build has %0d, %0d and %0d",
                         name, lines, ways, confirm, TB_BUFFER_LINES, TB_BUFFER_WAYS, CONFIRM));
      return;
    end
    run_named_test(test);
  endtask

  task automatic run_named_test(string name);
    case (name)
      "unit_rb_free_smoke": test_free_smoke();
      "unit_rb_free_backpressure": test_free_backpressure();
      "unit_rb_free_window": test_free_window();
      "unit_rb_free_count_hold": test_free_count_hold();
      "unit_rb_reset_first_cycle": test_reset_first_cycle();
      "unit_rb_registers": test_registers();
      "unit_rb_buffer_merge": test_buffer_merge();
      "unit_rb_commit": test_commit();
      "unit_rb_window": test_window();
      "unit_rb_discard": test_discard();
      "unit_rb_commit_event": test_commit_event();
      "unit_rb_irrevocable": test_irrevocable();
      "unit_rb_overflow": test_overflow();
      "unit_rb_empty_held": test_empty_held();
      "unit_rb_commit_timing": test_commit_timing();
      "unit_rb_phase_code": test_phase_code();
      "unit_rb_event_table": test_event_table();
      "unit_rb_irrevocable_late_event": test_irrevocable_late_event();
      "unit_rb_irrevocable_waiting_beats": test_irrevocable_waiting_beats();
      "unit_rb_irrevocable_overflow": test_irrevocable_overflow();
      "unit_rb_irrevocable_empty_beats": test_irrevocable_empty_beats();
      "unit_rb_drain_slverr": test_drain_slverr();
      "unit_rb_rollback_limit": test_rollback_limit();
      "unit_rb_lock_unlock": test_lock_unlock();
      "unit_rb_pin_codes": test_pin_codes();
      "unit_rb_reset_traffic": test_reset_traffic();
      "unit_rb_merge_generation": test_merge_generation();
      "unit_rb_single_id": test_single_id();
      "unit_rb_latency": test_latency();
      "unit_rb_ecc_single": test_ecc_single();
      "unit_rb_ecc_double": test_ecc_double();
      "unit_rb_ctrl_copy": test_ctrl_copy();
      "unit_rb_random": test_random();
      "unit_rb_model_failed_commit_event": test_model_failed_commit_event();
      "unit_rb_model_unlock_irrevocable": test_model_unlock_irrevocable();
      "unit_rb_overflow_release": test_overflow_release();
      "unit_rb_same_id_order": test_same_id_order();
      "unit_rb_irrevocable_confirmed_beat": test_irrevocable_confirmed_beat();
      "unit_rb_irrevocable_confirmed_beat_15": begin
        if (CONFIRM != 15) tb_error($sformatf("built with CONFIRM_CYCLES %0d, not 15", CONFIRM));
        test_irrevocable_confirmed_beat();
      end
      "unit_rb_free_write_count": test_free_write_count();
      "unit_rb_free_read_count": test_free_read_count();
      "unit_rb_empty_strobeless": test_empty_strobeless();
      "unit_rb_status_unlock_event": test_status_unlock_event();
      "unit_rb_phase_code_drain": test_phase_code_drain();
      "unit_rb_read_tracker_full": test_read_tracker_full();
      "unit_rb_read_after_irrevocable": test_read_after_irrevocable();
      "unit_rb_commit_overflow": test_commit_overflow();
      "unit_rb_unlock_overflow": test_unlock_overflow();
      "unit_rb_drain_set_order", "unit_rb_drain_refill_order": run_geometry_test(name);
      "unit_rb_commit_confirm_late", "unit_rb_commit_confirm_edge", "unit_rb_commit_confirm_fenced",
          "unit_rb_commit_confirm_two_events", "unit_rb_commit_confirm_fixed",
          "unit_rb_drain_after_revoked_write", "unit_rb_drain_after_sunk_write":
        run_confirm_test(name);
      default: run_mutant_kill_test(name);
    endcase
  endtask

  int unsigned watchdog;
  bit test_completed;

  task automatic finish_test();
    scoreboard.final_check(test_completed);
    targets.report();
    cover_report();
    $display("INFO: %0d cycles, %0d transfers, %0d merged beats, %0d local answers, %0d drain writes, %0d register reads, %0d memory image checks",
             cycle, scoreboard.transfers, scoreboard.merged_beats, scoreboard.local_answers,
             scoreboard.drain_writes, scoreboard.register_reads, scoreboard.image_checks);
    $display("INFO: commits %0d, rollbacks %0d, overflows %0d, discards %0d, drain passes %0d",
             model.commits, model.rollbacks, model.overflows, model.discards, model.passes);
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1);
    end
  endtask

  initial begin
    rst_ni = 1;
    checking = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_rb_free_smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 100000;
    quiet = $test$plusargs("QUIET");

    // A real falling edge, so that the asynchronous reset acts at once
    #0.2ns;
    rst_ni = 0;
    #0.1ns;
    checking = 1;
    fork
      begin
        run_test(test_name);
        test_completed = 1;
        cycles(20);
      end
      begin
        repeat (watchdog) @(posedge clk);
        tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog));
      end
    join_any
    finish_test();
  end

endmodule
