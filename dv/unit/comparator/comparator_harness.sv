// Stimulus, reference model and scoreboard around one pdl_comparator
module comparator_harness #(
    parameter int unsigned WIDTH      = 18,
    parameter int unsigned GROUP_SIZE = 15,
    parameter string       LABEL      = "comparator"
) (
    input  logic        clk_i,
    input  logic        start_i,
    input  logic        only_selftest_i,
    input  logic        selftest_expect_fail_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned RAW_GROUPS = (WIDTH + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned STAGE1_PAIRS = (RAW_GROUPS % 2 == 0) ? RAW_GROUPS + 1 : RAW_GROUPS;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned STATIC_LIMIT = 2;
  localparam int unsigned RANDOM_LIMIT = 32;
  localparam int unsigned PRINT_LIMIT = 10;

  typedef logic [WIDTH-1:0] vec_t;

  // What the model expects from one input cycle
  typedef struct packed {
    logic check;
    logic mismatch;
    logic polarity;
    logic enable;
    logic walk;
    logic [31:0] position;
  } expect_t;

  // Device under test
  logic rst_n;
  vec_t first;
  vec_t second;
  vec_t pattern;
  logic phase;
  logic enable;
  logic same;
  logic [1:0] pair_comb;
  logic [1:0] pair_q;
  logic enable_comb;
  logic enable_q;

  pdl_comparator #(
      .WIDTH     (WIDTH),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .first_i       (first),
      .second_i      (second),
      .phase_i       (phase),
      .enable_i      (enable),
      .test_same_i   (same),
      .test_pattern_i(pattern),
      .pair_comb_o   (pair_comb),
      .enable_comb_o (enable_comb),
      .pair_q_o      (pair_q),
      .enable_q_o    (enable_q)
  );

  // Scoreboard state
  expect_t expect_comb;
  expect_t expect_q;
  logic seen_walk;
  logic seen_mismatch;
  int unsigned seen_position;
  logic comb_bad;
  logic q_bad;
  logic toggle_phase;
  logic faulted;
  logic [5:0] held_outputs;
  int unsigned test_errors;
  int unsigned printed;

  // Stimulus helpers
  function automatic vec_t random_vector();
    vec_t value;
    logic [31:0] word;
    word = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) word = $urandom();
      value[i] = word[i%32];
    end
    return value;
  endfunction

  // At CMP_W the vector is a real bundle, gated and with its byte parity. Otherwise the
  // top bit closes the parity.
  function automatic vec_t closed_vector();
    vec_t value;
    // Only the CMP_W harness uses every bit of the bundle
    /* verilator lint_off UNUSEDSIGNAL */
    core_cmp_t bundle;
    /* verilator lint_on UNUSEDSIGNAL */
    value = random_vector();
    if (WIDTH == CMP_W) begin
      bundle = CMP_W'(value);
      bundle.bundle = gate_payload(bundle.bundle);
      bundle.par = core_out_parity(bundle.bundle);
      value = WIDTH'(bundle);
    end else begin
      value[WIDTH-1] = ^value[WIDTH-2:0];
    end
    return value;
  endfunction

  function automatic vec_t one_hot(int unsigned position);
    return vec_t'(1) << position;
  endfunction

  function automatic logic next_phase();
    toggle_phase = !toggle_phase;
    return toggle_phase;
  endfunction

  // Reference model
  // Healthy: a complementary pair whose true rail is the phase XOR the parity of the
  // first side. Mismatch: both rails equal.
  function automatic expect_t model(vec_t first_side, vec_t second_input, vec_t test_pattern,
                                    logic phase_bit, logic enable_bit, logic same_bit);
    expect_t result;
    vec_t second_side;
    second_side = (same_bit ? first_side : second_input) ^ test_pattern;
    result = '0;
    result.check = 1'b1;
    result.mismatch = first_side != second_side;
    result.polarity = phase_bit ^ (^first_side);
    result.enable = enable_bit;
    return result;
  endfunction

  function automatic logic pair_bad(logic [1:0] pair, logic pair_enable, logic expect_enable,
                                    logic mismatch, logic polarity);
    if (pair_enable != expect_enable) return 1'b1;
    if (mismatch) return pair[1] != pair[0];
    return pair != {polarity, !polarity};
  endfunction

  task automatic report(string what);
    test_errors++;
    if (printed < PRINT_LIMIT) begin
      printed++;
      $display("%s: FAIL %s at %0t", LABEL, what, $time);
    end
  endtask

  // One cycle: look at the outputs, then drive the next inputs
  task automatic step(vec_t first_side, vec_t second_input, vec_t test_pattern, logic phase_bit,
                      logic enable_bit, logic same_bit, logic checked, logic walk = 1'b0,
                      int unsigned position = 0);
    @(negedge clk_i);
    comb_bad = pair_bad(pair_comb, enable_comb, expect_comb.enable, expect_comb.mismatch,
                        expect_comb.polarity);
    q_bad = pair_bad(pair_q, enable_q, expect_q.enable, expect_q.mismatch, expect_q.polarity);
    seen_walk = expect_q.walk;
    seen_mismatch = expect_q.mismatch;
    seen_position = expect_q.position;
    held_outputs = {pair_comb, enable_comb, pair_q, enable_q};
    if (!faulted && expect_comb.check && comb_bad) begin
      report($sformatf(
             "pair_comb %b enable %b, expected %s polarity %b enable %b",
             pair_comb,
             enable_comb,
             expect_comb.mismatch ? "mismatch" : "match",
             expect_comb.polarity,
             expect_comb.enable
             ));
    end
    if (!faulted && expect_q.check && q_bad) begin
      report($sformatf(
             "pair_q %b enable %b, expected %s polarity %b enable %b",
             pair_q,
             enable_q,
             expect_q.mismatch ? "mismatch" : "match",
             expect_q.polarity,
             expect_q.enable
             ));
    end

    first = first_side;
    second = second_input;
    pattern = test_pattern;
    phase = phase_bit;
    enable = enable_bit;
    same = same_bit;
    expect_q = expect_comb;
    expect_comb = model(first_side, second_input, test_pattern, phase_bit, enable_bit, same_bit);
    expect_comb.check = checked;
    expect_comb.walk = walk;
    expect_comb.position = position;

    // Outputs come from registers and must not follow the new inputs
    #1;
    if (!faulted && ({pair_comb, enable_comb, pair_q, enable_q} != held_outputs)) begin
      report("outputs changed with the inputs");
    end
  endtask

  task automatic finish_test(string name);
    if (test_errors == 0) begin
      passed_o++;
      $display("%s: PASS %s", LABEL, name);
    end else begin
      failed_o++;
      $display("%s: FAIL %s (%0d errors)", LABEL, name, test_errors);
    end
    test_errors = 0;
    printed = 0;
  endtask

  // Stuck rails
  // Sites 0 to STAGE1_PAIRS-1 are the stage-1 registers, the next one the stage-2 output
  // and the last its register. A force may not select bits of a variable, so the whole
  // variable is forced and the other rails follow their own values.
  logic [STAGE1_PAIRS-1:0][1:0] stage1_natural_q;
  logic [1:0] stage2_natural_q;
  logic [2*STAGE1_PAIRS-1:0] stage1_mask;
  logic [1:0] stage2_mask;
  logic stuck_value;

  always @(posedge clk_i) begin
    stage1_natural_q <= u_dut.group_pair_d;
    stage2_natural_q <= pair_comb;
  end

  task automatic apply_fault(int unsigned site, int unsigned rail, logic value);
    stuck_value = value;
    stage1_mask = '0;
    stage2_mask = '0;
    if (site < STAGE1_PAIRS) begin
      stage1_mask[2*site+rail] = 1'b1;
      force u_dut.group_pair_q =
          (stage1_natural_q & ~stage1_mask) | ({2 * STAGE1_PAIRS{stuck_value}} & stage1_mask);
    end else if (site == STAGE1_PAIRS) begin
      stage2_mask[rail] = 1'b1;
      force u_dut.pair_comb_o =
          (u_dut.u_final_tree.pair_o & ~stage2_mask) | ({2{stuck_value}} & stage2_mask);
    end else begin
      stage2_mask[rail] = 1'b1;
      force u_dut.pair_q_o = (stage2_natural_q & ~stage2_mask) | ({2{stuck_value}} & stage2_mask);
    end
  endtask

  task automatic remove_fault(int unsigned site);
    if (site < STAGE1_PAIRS) release u_dut.group_pair_q;
    else if (site == STAGE1_PAIRS) release u_dut.pair_comb_o;
    else release u_dut.pair_q_o;
  endtask

  // Tests
  task automatic test_reset();
    rst_n = 1'b0;
    expect_comb = '0;
    expect_q = '0;
    repeat (3) begin
      @(negedge clk_i);
      if (pair_comb != 2'b10 || pair_q != 2'b01 || enable_comb || enable_q) begin
        report($sformatf("reset pair_comb %b pair_q %b", pair_comb, pair_q));
      end
    end
    @(negedge clk_i);
    rst_n = 1'b1;
    finish_test("reset");
  endtask

  task automatic test_match(logic closed);
    vec_t value;
    repeat (RANDOM_CYCLES / 4) begin
      value = closed ? closed_vector() : random_vector();
      step(value, value, '0, 1'($urandom), 1'($urandom), 1'b0, 1'b1);
    end
    step('0, '0, '0, 1'b0, 1'b0, 1'b0, 1'b1);
    step('0, '0, '0, 1'b1, 1'b0, 1'b0, 1'b1);
    finish_test(closed ? "match_closed" : "match_open");
  endtask

  task automatic test_single_bit();
    vec_t value;
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned position = 0; position < WIDTH; position++) begin
        value = closed_vector();
        step(value, value, '0, 1'($urandom), 1'b1, 1'b0, 1'b1);
        if (side == 0) step(value, value ^ one_hot(position), '0, 1'($urandom), 1'b1, 1'b0, 1'b1);
        else step(value ^ one_hot(position), value, '0, 1'($urandom), 1'b1, 1'b0, 1'b1);
      end
    end
    repeat (2) step('0, '0, '0, 1'($urandom), 1'b0, 1'b0, 1'b1);
    finish_test("single_bit_mismatch");
  endtask

  task automatic test_mixed();
    vec_t value;
    vec_t other;
    vec_t flips;
    int unsigned pick;
    repeat (RANDOM_CYCLES) begin
      value = closed_vector();
      other = value;
      flips = '0;
      pick  = $urandom_range(99);
      if (pick < 40) begin
        other = value;
      end else if (pick < 60) begin
        repeat ($urandom_range(3, 1)) flips[$urandom_range(WIDTH-1)] = 1'b1;
        other = value ^ flips;
      end else if (pick < 70) begin
        other = closed_vector();
      end else if (pick < 80) begin
        value = random_vector();
        other = value;
      end
      if (pick >= 80) begin
        flips = (pick < 90) ?
            '0 : (pick < 95) ? one_hot($urandom_range(WIDTH - 1)) : random_vector();
        step(value, closed_vector(), flips, 1'($urandom), 1'($urandom), 1'b1, 1'b1);
      end else begin
        step(value, other, '0, 1'($urandom), 1'($urandom), 1'b0, 1'b1);
      end
    end
    repeat (2) step('0, '0, '0, 1'($urandom), 1'b0, 1'b0, 1'b1);
    finish_test("mixed_random");
  endtask

  // A stuck rail must show as a wrong pair within the limit. With a static vector every
  // stage output alternates, so two cycles is the bound.
  task automatic test_stuck(logic static_data);
    vec_t value;
    int unsigned limit;
    int unsigned latency;
    int unsigned worst;
    logic detected;
    limit = static_data ? STATIC_LIMIT : RANDOM_LIMIT;
    worst = 0;
    for (int unsigned site = 0; site < STAGE1_PAIRS + 2; site++) begin
      for (int unsigned rail = 0; rail < 2; rail++) begin
        for (int unsigned stuck = 0; stuck < 2; stuck++) begin
          value = closed_vector();
          repeat (3) step(value, value, '0, next_phase(), 1'b1, 1'b0, 1'b1);
          faulted = 1'b1;
          apply_fault(site, rail, stuck[0]);
          detected = 1'b0;
          latency  = 0;
          while (!detected && latency < limit) begin
            if (!static_data) value = closed_vector();
            step(value, value, '0, next_phase(), 1'b1, 1'b0, 1'b0);
            latency++;
            detected = (site == STAGE1_PAIRS + 1) ? q_bad : comb_bad;
          end
          remove_fault(site);
          if (!detected)
            report($sformatf("stuck-at-%0d rail %0d site %0d not seen", stuck, rail, site));
          if (latency > worst) worst = latency;
          repeat (2) step(value, value, '0, next_phase(), 1'b1, 1'b0, 1'b0);
          faulted = 1'b0;
        end
      end
    end
    $display("%s: %0d stuck rails, worst detection %0d cycles", LABEL, 4 * (STAGE1_PAIRS + 2),
             worst);
    finish_test(static_data ? "stuck_rail_static" : "stuck_rail_random");
  endtask

  // Walking one through the self-test path while the second input is unrelated. The verdict
  // is read from the registered pair like the error unit does.
  task automatic test_selftest();
    int unsigned bad_clean;
    int unsigned bad_injected;
    int unsigned first_bad;
    logic fail;
    bad_clean = 0;
    bad_injected = 0;
    first_bad = WIDTH;
    for (int unsigned position = 0; position <= WIDTH + 1; position++) begin
      for (int unsigned injected = 0; injected < 2; injected++) begin
        if (position < WIDTH) begin
          step(closed_vector(), closed_vector(), (injected != 0) ? one_hot(position) : '0,
               next_phase(), 1'b0, 1'b1, 1'b0, 1'b1, position);
        end else begin
          step('0, '0, '0, next_phase(), 1'b0, 1'b0, 1'b0);
        end
        if (seen_walk && q_bad) begin
          if (seen_mismatch) bad_injected++;
          else bad_clean++;
          if (seen_position < first_bad) first_bad = seen_position;
        end
      end
    end
    fail = (bad_clean + bad_injected) != 0;
    $display("%s: self-test %s (%0d clean and %0d injected cycles wrong, first position %0d)",
             LABEL, fail ? "FAIL" : "PASS", bad_clean, bad_injected, first_bad);
    if (fail != selftest_expect_fail_i) begin
      report($sformatf(
             "self-test verdict %s, expected %s",
             fail ? "FAIL" : "PASS",
             selftest_expect_fail_i ? "FAIL" : "PASS"
             ));
    end
    finish_test("selftest_walking_one");
  endtask

  // Reset is asserted after time zero so that every simulator sees its falling edge
  initial begin
    rst_n = 1'b1;
    first = '0;
    second = '0;
    pattern = '0;
    phase = 1'b0;
    enable = 1'b0;
    same = 1'b0;
    toggle_phase = 1'b0;
    faulted = 1'b0;
    test_errors = 0;
    printed = 0;
    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    stage1_mask = '0;
    stage2_mask = '0;
    stuck_value = 1'b0;
    expect_comb = '0;
    expect_q = '0;
    seen_walk = 1'b0;
    seen_mismatch = 1'b0;
    seen_position = 0;
    #1 rst_n = 1'b0;
    wait (start_i);
    test_reset();
    if (!only_selftest_i) begin
      test_match(1'b1);
      test_match(1'b0);
      test_single_bit();
      test_mixed();
      test_stuck(1'b1);
      test_stuck(1'b0);
    end
    test_selftest();
    done_o = 1'b1;
  end

endmodule
