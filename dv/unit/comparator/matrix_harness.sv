// Stimulus, reference model and scoreboard around pdl_compare_matrix
module matrix_harness (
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

  localparam int unsigned RANDOM_CYCLES = 3000;
  localparam int unsigned PRINT_LIMIT = 10;

  // What the model expects from one input cycle
  typedef struct packed {
    entry_mask_t check;
    entry_mask_t mismatch;
    entry_mask_t enable;
    logic polarity;
    logic walk;
    logic [2:0] walk_entry;
    logic [31:0] position;
  } expect_t;

  // Device under test
  logic rst_n;
  core_cmp_t [NUM_CORES-1:0] desk;
  entry_mask_t enable;
  logic test_active;
  logic [2:0] test_entry;
  cmp_vec_t test_pattern;
  logic [NUM_ENTRIES-1:0][1:0] pair_comb;
  entry_mask_t enable_comb;
  logic expect_comb_out;
  logic [NUM_ENTRIES-1:0][1:0] pair_q;
  entry_mask_t enable_q;
  logic expect_q_out;

  pdl_compare_matrix u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .desk_cmp_i            (desk),
      .seq_cmp_enable_i      (enable),
      .err_cmp_test_active_i (test_active),
      .err_cmp_test_entry_i  (test_entry),
      .err_cmp_test_pattern_i(test_pattern),
      .cmp_pair_comb_o       (pair_comb),
      .cmp_enable_comb_o     (enable_comb),
      .cmp_expect_comb_o     (expect_comb_out),
      .cmp_pair_q_o          (pair_q),
      .cmp_enable_q_o        (enable_q),
      .cmp_expect_q_o        (expect_q_out)
  );

  // Phase model: 0 in the first cycle after reset, toggling on every edge after that
  logic model_phase;

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) model_phase <= 1'b0;
    else model_phase <= !model_phase;
  end

  // Scoreboard state
  expect_t expect_comb;
  expect_t expect_q;
  logic seen_walk;
  logic [2:0] seen_entry;
  logic seen_mismatch;
  int unsigned seen_position;
  logic [6*NUM_ENTRIES+1:0] held_outputs;
  logic [NUM_ENTRIES-1:0][1:0] seen_pair_q;
  logic seen_expect_q;
  int unsigned test_errors;
  int unsigned printed;

  // Stimulus helpers
  function automatic core_cmp_t random_bundle();
    cmp_vec_t value;
    core_cmp_t bundle;
    logic [31:0] word;
    word = '0;
    for (int unsigned i = 0; i < CMP_W; i++) begin
      if (i % 32 == 0) word = $urandom();
      value[i] = word[i%32];
    end
    bundle = value;
    bundle.bundle = gate_payload(bundle.bundle);
    bundle.par = core_out_parity(bundle.bundle);
    return bundle;
  endfunction

  // Cores copy lower cores now and then, so that some entries match
  function automatic void random_cores(int unsigned copy_percent);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      desk[c] = random_bundle();
      if (c > 0 && $urandom_range(99) < copy_percent) desk[c] = desk[$urandom_range(c-1)];
    end
  endfunction

  function automatic cmp_vec_t one_hot(int unsigned position);
    return cmp_vec_t'(1) << position;
  endfunction

  // Reference model
  function automatic expect_t model();
    expect_t result;
    cmp_vec_t first_side;
    cmp_vec_t second_side;
    logic under_test;
    result = '0;
    result.check = '1;
    result.enable = enable;
    result.polarity = model_phase;
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      under_test  = test_active && test_entry == 3'(e);
      first_side  = desk[entry_first(e)];
      second_side = desk[entry_second(e)];
      if (!enable[e]) second_side = first_side;
      if (under_test) second_side = second_side ^ test_pattern;
      result.mismatch[e] = first_side != second_side;
    end
    return result;
  endfunction

  function automatic logic pair_bad(logic [1:0] pair, logic mismatch, logic polarity);
    if (mismatch) return pair[1] != pair[0];
    return pair != {polarity, !polarity};
  endfunction

  task automatic report(string what);
    test_errors++;
    if (printed < PRINT_LIMIT) begin
      printed++;
      $display("matrix: FAIL %s at %0t", what, $time);
    end
  endtask

  task automatic check_outputs();
    if (expect_comb.check != '0 && expect_comb_out != expect_comb.polarity) begin
      report($sformatf("cmp_expect_comb_o %b, model %b", expect_comb_out, expect_comb.polarity));
    end
    if (expect_q.check != '0 && expect_q_out != expect_q.polarity) begin
      report($sformatf("cmp_expect_q_o %b, model %b", expect_q_out, expect_q.polarity));
    end
    for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
      if (expect_comb.check[e] && (enable_comb[e] != expect_comb.enable[e] || pair_bad(
              pair_comb[e], expect_comb.mismatch[e], expect_comb.polarity
          ))) begin
        report($sformatf(
               "entry %0d comb pair %b enable %b, model mismatch %b enable %b",
               e,
               pair_comb[e],
               enable_comb[e],
               expect_comb.mismatch[e],
               expect_comb.enable[e]
               ));
      end
      if (expect_q.check[e] && (enable_q[e] != expect_q.enable[e] || pair_bad(
              pair_q[e], expect_q.mismatch[e], expect_q.polarity
          ))) begin
        report($sformatf(
               "entry %0d registered pair %b enable %b, model mismatch %b enable %b",
               e,
               pair_q[e],
               enable_q[e],
               expect_q.mismatch[e],
               expect_q.enable[e]
               ));
      end
    end
  endtask

  // One cycle: model the inputs the caller has just applied, then look at the outputs at
  // the next falling edge
  task automatic step(logic walk = 1'b0, int unsigned position = 0);
    expect_t applied;

    // The caller has just changed the inputs; registered outputs must not follow them
    #1;
    if ({pair_comb, enable_comb, expect_comb_out, pair_q, enable_q, expect_q_out} !=
        held_outputs) begin
      report("outputs changed with the inputs");
    end

    applied = model();
    if (walk) applied.check[test_entry] = 1'b0;
    applied.walk = walk;
    applied.walk_entry = test_entry;
    applied.position = position;
    @(negedge clk_i);
    expect_q = expect_comb;
    expect_comb = applied;
    check_outputs();
    held_outputs = {pair_comb, enable_comb, expect_comb_out, pair_q, enable_q, expect_q_out};
    seen_walk = expect_q.walk;
    seen_entry = expect_q.walk_entry;
    seen_mismatch = expect_q.mismatch[expect_q.walk_entry];
    seen_position = expect_q.position;
    seen_pair_q = pair_q;
    seen_expect_q = expect_q_out;
  endtask

  task automatic idle();
    random_cores(0);
    enable = '0;
    test_active = 1'b0;
    test_entry = '0;
    test_pattern = '0;
  endtask

  task automatic finish_test(string name);
    if (test_errors == 0) begin
      passed_o++;
      $display("matrix: PASS %s", name);
    end else begin
      failed_o++;
      $display("matrix: FAIL %s (%0d errors)", name, test_errors);
    end
    test_errors = 0;
    printed = 0;
  endtask

  // Tests
  task automatic test_reset();
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk_i);
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (pair_comb[e] != {expect_comb_out, !expect_comb_out} ||
            pair_q[e] != {expect_q_out, !expect_q_out} || enable_comb[e] || enable_q[e]) begin
          report($sformatf("entry %0d in reset: comb %b q %b", e, pair_comb[e], pair_q[e]));
        end
      end
    end
    idle();
    @(negedge clk_i);
    rst_n = 1'b1;
    held_outputs = {pair_comb, enable_comb, expect_comb_out, pair_q, enable_q, expect_q_out};
    expect_comb = '0;
    expect_q = '0;
    finish_test("reset");
  endtask

  task automatic test_random();
    repeat (RANDOM_CYCLES) begin
      random_cores(40);
      enable = NUM_ENTRIES'($urandom);
      step();
    end
    idle();
    repeat (2) step();
    finish_test("random_entries");
  endtask

  // Entries that are not enabled show the healthy pair while their cores run unrelated
  // code, also in the cycles an entry is enabled or disabled.
  task automatic test_idle();
    int unsigned unhealthy;
    unhealthy = 0;
    enable = '0;
    repeat (RANDOM_CYCLES) begin
      random_cores(0);
      if ($urandom_range(7) == 0) enable = NUM_ENTRIES'($urandom);
      step();
      for (int unsigned e = 0; e < NUM_ENTRIES; e++) begin
        if (!expect_comb.enable[e] && pair_comb[e] != {expect_comb_out, !expect_comb_out}) begin
          unhealthy++;
        end
        if (!expect_q.enable[e] && expect_q.check[e]
            && pair_q[e] != {expect_q_out, !expect_q_out}) begin
          unhealthy++;
        end
      end
    end
    if (unhealthy != 0) report($sformatf("%0d unhealthy codes of entries not in use", unhealthy));
    idle();
    repeat (2) step();
    finish_test("idle_entries");
  endtask

  // Test controls land on the selected entry only, and an enabled entry keeps its own
  // second side.
  task automatic test_routing();
    int unsigned pick;
    repeat (RANDOM_CYCLES) begin
      random_cores(50);
      enable = NUM_ENTRIES'($urandom);
      test_active = 1'($urandom);
      test_entry = 3'($urandom);
      pick = $urandom_range(3);
      case (pick)
        0, 1: test_pattern = '0;
        2: test_pattern = one_hot($urandom_range(CMP_W - 1));
        default: test_pattern = random_bundle() ^ random_bundle();
      endcase
      step();
    end
    idle();
    repeat (2) step();
    finish_test("test_routing");
  endtask

  // Walking one on every entry while its two cores run unrelated code. The verdict comes
  // from the registered pair and cmp_expect_q_o, as in the error unit.
  task automatic test_selftest();
    int unsigned bad;
    int unsigned failing_entries;
    int unsigned first_bad;
    failing_entries = 0;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      bad = 0;
      first_bad = CMP_W;
      for (int unsigned position = 0; position <= CMP_W + 1; position++) begin
        for (int unsigned injected = 0; injected < 2; injected++) begin
          random_cores(30);
          enable = NUM_ENTRIES'($urandom);
          enable[entry] = 1'b0;
          if (position < CMP_W) begin
            test_active  = 1'b1;
            test_entry   = 3'(entry);
            test_pattern = (injected != 0) ? one_hot(position) : '0;
            step(1'b1, position);
          end else begin
            idle();
            step();
          end
          if (seen_walk && pair_bad(seen_pair_q[seen_entry], seen_mismatch, seen_expect_q)) begin
            bad++;
            if (seen_position < first_bad) first_bad = seen_position;
          end
        end
      end
      $display("matrix: self-test entry %0d %s (%0d cycles wrong, first position %0d)", entry,
               bad != 0 ? "FAIL" : "PASS", bad, first_bad);
      if (bad != 0) failing_entries++;
      if ((bad != 0) != selftest_expect_fail_i) begin
        report($sformatf("self-test verdict of entry %0d is %s", entry, bad != 0 ? "FAIL" : "PASS"
               ));
      end
    end
    finish_test("selftest_walking_one");
  endtask

  // Reset is asserted after time zero so that every simulator sees its falling edge
  initial begin
    rst_n = 1'b1;
    test_errors = 0;
    printed = 0;
    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    expect_comb = '0;
    expect_q = '0;
    seen_walk = 1'b0;
    seen_entry = '0;
    seen_mismatch = 1'b0;
    seen_position = 0;
    held_outputs = '0;
    seen_pair_q = '0;
    seen_expect_q = 1'b0;
    desk = '0;
    enable = '0;
    test_active = 1'b0;
    test_entry = '0;
    test_pattern = '0;
    #1 rst_n = 1'b0;
    wait (start_i);
    test_reset();
    if (!only_selftest_i) begin
      test_random();
      test_idle();
      test_routing();
    end
    test_selftest();
    done_o = 1'b1;
  end

endmodule
