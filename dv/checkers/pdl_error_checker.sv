// Assertions on the error unit, bound into every pdl_error instance
module pdl_error_checker
  import pdl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic       [  NUM_CORES-1:0][1:0] integrity_pins,
    input logic       [  NUM_CORES-1:0][1:0] availability_pins,
    input logic       [            1:0]      phase_pins,
    input core_mask_t                        integrity_error,
    input core_mask_t                        integrity_ok,
    input core_mask_t                        availability_error,
    input core_mask_t                        availability_ok,
    input core_mask_t                        integrity_clear,
    input core_mask_t                        availability_clear,
    input core_mask_t [NUM_ERR_SRC-1:1]      flags,
    input logic       [NUM_ERR_SRC-1:0]      sticky,
    input logic       [NUM_ERR_SRC-1:1]      sticky_clear,
    input logic                              first_valid,
    input err_src_e                          first_source,
    input core_idx_t                         first_core,
    input logic       [    STAMP_W-1:0]      first_stamp,
    input logic                              first_rearm,
    input core_mask_t                        iso_release,
    // Shared struct: we read the isolation bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input group_table_t                      table_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input core_mask_t                        selftest_pass,
    input core_mask_t                        selftest_fail,
    input core_mask_t                        answer_hold,
    input core_mask_t                        answer_hold_n,
    input core_mask_t                        isolation_hold,
    input core_mask_t                        isolation_hold_n
);
  timeunit 1ns;
  timeprecision 1ps;

  // Checks start one cycle after reset, so that no property reads rst_ni as data
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  // Pins during reset and in the first cycle after it
  property p_reset_pins;
    @(posedge clk_i) !checking_q |-> phase_pins == 2'b01
        && integrity_pins == {NUM_CORES{2'b01}} && availability_pins == {NUM_CORES{2'b01}};
  endproperty
  a_reset_pins :
  assert property (p_reset_pins);

  // Phase pair
  a_phase_code :
  assert property (@(posedge clk_i) disable iff (!checking_q) phase_pins[1] != phase_pins[0]);

  a_phase_toggles :
  assert property (@(posedge clk_i) disable iff (!checking_q) 1'b1 |=> phase_pins != $past(
      phase_pins
  ));

  // Pins follow the two copies
  for (genvar port = 0; port < NUM_CORES; port++) begin : g_port
    a_integrity_healthy :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        !integrity_error[port] && integrity_ok[port] |-> integrity_pins[port] == phase_pins);

    a_integrity_error :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        integrity_error[port] && !integrity_ok[port] |-> integrity_pins[port] == 2'b00);

    a_availability_healthy :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        !availability_error[port] && availability_ok[port]
        |-> availability_pins[port] == phase_pins);

    a_availability_error :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        availability_error[port] && !availability_ok[port] |-> availability_pins[port] == 2'b00);

    a_integrity_cleared_by_w1c :
    assert property (@(posedge clk_i) disable iff (!checking_q) $fell(
        integrity_error[port]
    ) |-> $past(
        integrity_clear[port]
    ));

    a_availability_cleared_by_w1c :
    assert property (@(posedge clk_i) disable iff (!checking_q) $fell(
        availability_error[port]
    ) |-> $past(
        availability_clear[port]
    ));
  end

  // Sticky status per source
  for (genvar source = 1; source < NUM_ERR_SRC; source++) begin : g_source
    a_sticky_set :
    assert property (@(posedge clk_i) disable iff (!checking_q) $rose(
        sticky[source]
    ) |-> $past(
        |flags[source]
    ));

    a_sticky_clear :
    assert property (@(posedge clk_i) disable iff (!checking_q) $fell(
        sticky[source]
    ) |-> $past(
        sticky_clear[source] && !(|flags[source])
    ));
  end

  a_sticky_none :
  assert property (@(posedge clk_i) disable iff (!checking_q) !sticky[ERR_NONE]);

  // First record
  a_first_frozen :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      first_valid && !first_rearm |=> first_valid && $stable(
      {first_source, first_core, first_stamp}
  ));

  a_first_named :
  assert property (@(posedge clk_i) disable iff (!checking_q) first_valid |-> first_source != ERR_NONE);

  a_first_rearm_keeps :
  assert property (@(posedge clk_i) disable iff (!checking_q) $fell(
      first_valid
  ) |-> $stable(
      {first_source, first_core, first_stamp}
  ));

  // A core released from isolation starts with no self-test result
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_selftest
    a_iso_release_clears_selftest :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        iso_release[core] && table_value.core[core].isolated
        |=> !selftest_pass[core] && !selftest_fail[core]);
  end

  // The two forms of the answer gate agree in every cycle
  a_answer_hold_rails :
  assert property (@(posedge clk_i) disable iff (!checking_q) answer_hold_n == ~answer_hold);

  a_isolation_hold_rails :
  assert property (@(posedge clk_i) disable iff (!checking_q)
      isolation_hold_n == ~isolation_hold);

endmodule

bind pdl_error pdl_error_checker u_pdl_error_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .integrity_pins    (err_sm_integrity_o),
    .availability_pins (err_sm_availability_o),
    .phase_pins        (err_sm_phase_o),
    .integrity_error   (port_integrity),
    .integrity_ok      (port_integrity_ok),
    .availability_error(port_availability),
    .availability_ok   (port_availability_ok),
    .integrity_clear   (regs_err_cmd_i.integrity_clear),
    .availability_clear(regs_err_cmd_i.availability_clear),
    .flags             (status_flags[NUM_ERR_SRC-1:1]),
    .sticky            (sticky_q),
    .sticky_clear      (regs_err_cmd_i.err_clear[NUM_ERR_SRC-1:1]),
    .first_valid       (first_valid),
    .first_source      (first_source),
    .first_core        (first_core),
    .first_stamp       (first_stamp),
    .first_rearm       (regs_err_cmd_i.first_clear),
    .iso_release       (regs_err_cmd_i.iso_release),
    .table_value       (seq_err_stat_i.table_q),
    .selftest_pass     (selftest_pass_q),
    .selftest_fail     (selftest_mismatch_q),
    .answer_hold       (err_port_hold_o),
    .answer_hold_n     (err_port_hold_n_o),
    .isolation_hold    (err_seq_o.hold),
    .isolation_hold_n  (err_seq_hold_n_o)
);
