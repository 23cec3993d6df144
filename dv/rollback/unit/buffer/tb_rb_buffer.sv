// Unit testbench of the epoch buffer against a line model: random stores, lookups, drain
// picks, retires and discards, then planted code, tag, state and data parity faults
module tb_rb_buffer #(
    parameter int unsigned LINES = 512,
    parameter int unsigned WAYS  = 4
);
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_rb_pkg::*;
  import pdl_rb_buffer_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned SETS = LINES / WAYS;
  localparam int unsigned SET_W = $clog2(SETS);

  `include "pdl_unit_harness.svh"

  int unsigned random_cycles;

  // Device under test
  rb_store_req_t   store;
  logic            store_ready;
  rb_store_done_t  store_done;
  rb_lookup_req_t  lookup;
  rb_lookup_rsp_t  lookup_rsp;
  rb_gen_stat_t    gen;
  rb_drain_req_t   drain_req;
  logic            drain_ready;
  rb_drain_line_t  drain_line;
  logic            discard;
  rb_buffer_stat_t stat;
  rb_err_vec_t     err;

  pdl_rb_buffer #(
      .BUFFER_LINES(LINES),
      .BUFFER_WAYS (WAYS)
  ) dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .front_buffer_store_i      (store),
      .buffer_front_store_ready_o(store_ready),
      .buffer_front_store_done_o (store_done),
      .merge_buffer_lookup_i     (lookup),
      .buffer_merge_lookup_o     (lookup_rsp),
      .merge_buffer_gen_i        (gen),
      .drain_buffer_req_i        (drain_req),
      .buffer_drain_ready_o      (drain_ready),
      .buffer_drain_line_o       (drain_line),
      .epoch_buffer_discard_i    (discard),
      .buffer_epoch_stat_o       (stat),
      .buffer_regs_err_o         (err)
  );

  // Line model
  typedef enum int {
    MODEL_DIRTY,
    MODEL_CLEAN
  } model_state_e;

  typedef struct {
    model_state_e state;
    rb_gen_t      gen;
    axi_strb_t    mask;
    axi_data_t    data;
  } model_line_t;

  model_line_t model[rb_line_addr_t];

  function automatic logic [SET_W-1:0] set_of(rb_line_addr_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic int unsigned lines_in_set(logic [SET_W-1:0] set, bit dirty_only);
    automatic int unsigned count = 0;
    foreach (model[line]) begin
      if (set_of(line) == set && (!dirty_only || model[line].state == MODEL_DIRTY)) count++;
    end
    return count;
  endfunction

  function automatic bit any_dirty();
    foreach (model[line]) if (model[line].state == MODEL_DIRTY) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int lowest_dirty_set();
    automatic int lowest = -1;
    foreach (model[line]) begin
      if (model[line].state == MODEL_DIRTY && (lowest < 0 || set_of(line) < lowest)) begin
        lowest = int'(set_of(line));
      end
    end
    return lowest;
  endfunction

  function automatic axi_data_t masked(axi_data_t data, axi_strb_t mask);
    axi_data_t value;
    for (int i = 0; i < RB_LINE_BYTES; i++) value[i*8+:8] = mask[i] ? data[i*8+:8] : 8'h00;
    return value;
  endfunction

  // Lines from a few sets and tags, so that sets fill, overflow and wait for clean copies
  localparam int unsigned POOL_SETS = 6;
  localparam int unsigned POOL_TAGS = WAYS + 2;
  int unsigned pool_set[POOL_SETS] = '{0, 1, 7, 8, SETS / 2, SETS - 1};

  function automatic rb_line_addr_t line_of(int unsigned tag, int unsigned set);
    return {(RB_LINE_ADDR_W - SET_W)'(tag), SET_W'(set)};
  endfunction

  function automatic rb_line_addr_t random_line();
    return line_of($urandom_range(POOL_TAGS - 1) ^ 32'h0555_0000,
                   pool_set[$urandom_range(POOL_SETS - 1)]);
  endfunction

  // Stimulus probabilities in percent, changed per phase
  int unsigned store_percent = 40;
  int unsigned lookup_percent = 40;
  int unsigned drain_percent = 30;
  int unsigned retire_percent = 5;
  int unsigned discard_per_mille = 2;
  bit          random_on = 1'b0;

  // Counters
  int unsigned stores_taken, lookups_hit, lookups_bypassed, lines_drained, overflows, waits;
  int unsigned retires, discards, dirty_hits, clean_hits, clean_skipped;

  // Last cycle's samples
  bit            store_taken_last;
  bit            take_last;
  rb_gen_t       take_gen_last;
  bit            lookup_last;
  rb_lookup_req_t lookup_req_last;
  bit            snapshot_exists;
  model_line_t   snapshot;
  rb_gen_t       snapshot_current;
  bit            s1_taken_last;
  bit            s1_last_last;
  bit            s2_done_last;
  bit            s2_wrote_last;
  bit            s2_write;
  rb_line_addr_t s2_line;
  axi_data_t     s2_data;
  axi_strb_t     s2_strb;
  bit            expect_overflow;
  bit            expect_wait;
  bit            dirty_last;
  bit            checking;

  // Stimulus, driven after the falling edge
  always @(negedge clk) begin
    if (random_on) begin
      if (!store.valid || store_taken_last) begin
        store = '0;
        if ($urandom_range(99) < store_percent) begin
          store.valid = 1'b1;
          store.last = 1'($urandom);
          store.line = random_line();
          store.data = {$urandom, $urandom, $urandom, $urandom};
          store.strb = 16'($urandom) & 16'($urandom | $urandom_range(1));
          store.parity = rb_data_parity(store.data);
        end
      end
      lookup = '0;
      if ($urandom_range(99) < lookup_percent) begin
        lookup.valid = 1'b1;
        lookup.line = $urandom_range(3) == 0 && store.valid ? store.line : random_line();
        lookup.gen = gen.current - rb_gen_t'($urandom_range(3));
      end
      drain_req.valid = $urandom_range(99) < drain_percent;
      drain_req.gen = gen.current;
      gen.retire = $urandom_range(99) < retire_percent;
      gen.retire_gen = rb_gen_t'($urandom);
      if ($urandom_range(99) < 3) gen.current = gen.current + 1'b1;
      discard = $urandom_range(999) < discard_per_mille;
    end
  end

  // Model and checks, sampled at the rising edge. The model holds what the arrays hold:
  // a store enters it at the end of S2, and the store in S2 is forwarded to S1 as in the
  // buffer.
  always @(posedge clk) begin
    if (!rst_n) begin
      store_taken_last = 1'b0;
      take_last = 1'b0;
      lookup_last = 1'b0;
      s1_taken_last = 1'b0;
      s2_done_last = 1'b0;
      s2_wrote_last = 1'b0;
      s2_write = 1'b0;
      expect_overflow = 1'b0;
      expect_wait = 1'b0;
      dirty_last = 1'b0;
    end else if (checking) begin
      bit fits;
      bit expect_ready;
      bit store_taken;
      bit pending_alloc;
      int unsigned used;
      int unsigned dirty_ways;

      // The line picked in the last cycle: the lowest dirty set, then clean
      if (take_last) begin
        check(drain_line.valid, "drain line expected");
        if (drain_line.valid) begin
          check(model.exists(drain_line.line) && model[drain_line.line].state == MODEL_DIRTY,
                $sformatf("drained line %h is not dirty", drain_line.line));
          check(int'(set_of(drain_line.line)) == lowest_dirty_set(),
                $sformatf("drained set %0d, lowest dirty set %0d", set_of(drain_line.line),
                          lowest_dirty_set()));
          if (model.exists(drain_line.line)) begin
            check(drain_line.strb == model[drain_line.line].mask, "drained mask");
            check(drain_line.data == masked(model[drain_line.line].data, drain_line.strb),
                  "drained data");
            model[drain_line.line].state = MODEL_CLEAN;
            model[drain_line.line].gen = take_gen_last;
          end
          check(drain_line.parity == rb_data_parity(drain_line.data), "drained parity");
          check(!drain_line.uncorrectable, "drained line uncorrectable");
          lines_drained++;
        end
      end else begin
        check(!drain_line.valid, "no drain line expected");
      end

      // Store acceptance, with the store in S2 forwarded
      pending_alloc = s2_write && !model.exists(s2_line);
      used = lines_in_set(set_of(store.line), 1'b0);
      dirty_ways = lines_in_set(set_of(store.line), 1'b1);
      if (pending_alloc && set_of(s2_line) == set_of(store.line)) begin
        used++;
        dirty_ways++;
      end
      if (store.strb == '0) fits = 1'b1;
      else if (s2_write && s2_line == store.line) fits = 1'b1;
      else if (model.exists(store.line)) fits = model[store.line].state == MODEL_DIRTY;
      else fits = used < WAYS;
      expect_ready = discard || (!drain_req.valid && fits);
      if (store.valid) check(store_ready == expect_ready, "store ready");
      store_taken = store.valid && store_ready;

      // Registered state of the last cycle's S1
      check(stat.overflow == expect_overflow, "overflow state");
      check(stat.wait_clean == expect_wait, "wait-clean state");
      check(stat.dirty == (dirty_last || s2_write || s2_wrote_last), "dirty state");
      expect_overflow = store.valid && !discard && store.strb != '0 && !model.exists(store.line)
          && !(s2_write && s2_line == store.line) && dirty_ways == WAYS;
      expect_wait = store.valid && !discard && !fits && !expect_overflow;
      if (expect_overflow && !stat.overflow) overflows++;
      if (expect_wait && !stat.wait_clean) waits++;

      // Store completion in S2
      check(store_done.valid == s1_taken_last, "store done");
      if (s1_taken_last) check(store_done.last == s1_last_last, "store done last");

      // Lookup in R2, from the entries and data read in R1 and the generation of that cycle
      check(lookup_rsp.valid == lookup_last, "lookup response valid");
      if (lookup_last) begin
        automatic axi_strb_t expect_mask = '0;
        automatic axi_data_t expect_data = '0;
        if (snapshot_exists) begin
          automatic rb_gen_t read_age = snapshot_current - lookup_req_last.gen;
          automatic rb_gen_t line_age = snapshot_current - snapshot.gen;
          if (snapshot.state == MODEL_DIRTY || read_age >= line_age) begin
            expect_mask = snapshot.mask;
            expect_data = masked(snapshot.data, snapshot.mask);
            if (snapshot.state == MODEL_DIRTY) dirty_hits++;
            else clean_hits++;
          end else begin
            clean_skipped++;
          end
        end
        if (expect_mask != 0) lookups_hit++;
        check(lookup_rsp.mask == expect_mask,
              $sformatf("lookup %h mask %h, expected %h", lookup_req_last.line, lookup_rsp.mask,
                        expect_mask));
        check(lookup_rsp.data == expect_data, $sformatf("lookup %h data", lookup_req_last.line));
        check(lookup_rsp.parity == rb_data_parity(lookup_rsp.data), "lookup parity");
      end
      snapshot_exists = lookup.valid && model.exists(lookup.line);
      if (snapshot_exists) snapshot = model[lookup.line];
      snapshot_current = gen.current;
      if (lookup.valid && s2_write && s2_line == lookup.line) lookups_bypassed++;

      // Drain readiness
      check(drain_ready == (any_dirty() && !lookup.valid && !s1_taken_last && !s2_done_last
                            && !discard), "drain ready");
      check(err == '0, $sformatf("own error %h", err));

      // This cycle's changes, in the order the buffer makes them
      dirty_last = any_dirty();
      if (discard) begin
        model.delete();
        discards++;
      end else begin
        if (s2_write) begin
          if (!model.exists(s2_line)) begin
            model[s2_line] = '{state: MODEL_DIRTY, gen: '0, mask: '0, data: '0};
          end
          for (int i = 0; i < RB_LINE_BYTES; i++) begin
            if (s2_strb[i]) model[s2_line].data[i*8+:8] = s2_data[i*8+:8];
          end
          model[s2_line].mask |= s2_strb;
        end
        if (gen.retire) begin
          foreach (model[line]) begin
            if (model[line].state == MODEL_CLEAN && model[line].gen == gen.retire_gen) begin
              model.delete(line);
              retires++;
            end
          end
        end
      end
      if (store_taken) stores_taken++;

      s2_done_last = s1_taken_last;
      s2_wrote_last = s2_write;
      s2_write = store_taken && !discard && store.strb != '0;
      s2_line = store.line;
      s2_data = store.data;
      s2_strb = store.strb;
      s1_taken_last = store_taken;
      s1_last_last = store.last;
      store_taken_last = store_taken;
      take_last = drain_req.valid && drain_ready;
      take_gen_last = drain_req.gen;
      lookup_last = lookup.valid;
      lookup_req_last = lookup;
    end
  end

  // Decoder against single and double flips of every byte
  task automatic check_decoder();
    automatic int unsigned bad = 0;
    for (int value = 0; value < 256; value++) begin
      automatic rb_code_t code = rb_ecc_encode(8'(value));
      automatic rb_ecc_byte_t result = rb_ecc_decode(code);
      if (result.data != 8'(value) || result.parity != ^8'(value) || result.uncorrectable) bad++;
      for (int first = 0; first < RB_CODE_W; first++) begin
        result = rb_ecc_decode(code ^ (rb_code_t'(1) << first));
        if (result.data != 8'(value) || result.parity != ^8'(value) || result.uncorrectable) bad++;
        for (int second = first + 1; second < RB_CODE_W; second++) begin
          result = rb_ecc_decode(code ^ (rb_code_t'(1) << first) ^ (rb_code_t'(1) << second));
          if (!result.uncorrectable) bad++;
        end
      end
    end
    check(bad == 0, $sformatf("decoder: %0d bad results over all bytes and flips", bad));
  endtask

  // Directed steps for the planted faults
  task automatic idle_inputs();
    store = '0;
    lookup = '0;
    drain_req = '0;
    discard = 1'b0;
    gen.retire = 1'b0;
  endtask

  task automatic store_line(rb_line_addr_t line, axi_data_t data, axi_strb_t strb, bit bad_parity);
    @(negedge clk);
    store = '0;
    store.valid = 1'b1;
    store.line = line;
    store.data = data;
    store.strb = strb;
    store.parity = rb_data_parity(data) ^ (bad_parity ? 16'h0001 : 16'h0000);
    do @(posedge clk); while (!store_ready);
    @(negedge clk);
    store = '0;
    repeat (2) @(negedge clk);
  endtask

  task automatic lookup_line(rb_line_addr_t line, output rb_lookup_rsp_t rsp);
    @(negedge clk);
    lookup = '0;
    lookup.valid = 1'b1;
    lookup.line = line;
    lookup.gen = gen.current;
    @(negedge clk);
    lookup = '0;
    rsp = lookup_rsp;
  endtask

  // Own errors seen since the last directed check
  rb_err_vec_t err_seen;

  always @(posedge clk) err_seen = err_seen | err;

  task automatic wait_error(int unsigned source, string what);
    repeat (3) @(posedge clk);
    check(err_seen[source], {what, ": own error expected"});
    check((err_seen & ~(rb_err_vec_t'(1) << source)) == '0, {what, ": no other own error"});
    err_seen = '0;
  endtask

  task automatic flip_code_bit(int unsigned way, int unsigned row, int unsigned byte_index,
                               int unsigned bit_index);
    automatic int unsigned column = byte_index / RB_BANK_BYTES;
    automatic int unsigned position = (byte_index % RB_BANK_BYTES) * RB_CODE_W + bit_index;
    // Only way 0 and block 0 are planted
    if (way != 0) $fatal(1, "planted faults use way 0");
    case (column)
      0: dut.u_data.gen_way[0].gen_block[0].gen_column[0].u_ram.u_macro.memory[row][position] ^= 1'b1;
      1: dut.u_data.gen_way[0].gen_block[0].gen_column[1].u_ram.u_macro.memory[row][position] ^= 1'b1;
      2: dut.u_data.gen_way[0].gen_block[0].gen_column[2].u_ram.u_macro.memory[row][position] ^= 1'b1;
      default: dut.u_data.gen_way[0].gen_block[0].gen_column[3].u_ram.u_macro.memory[row][position] ^= 1'b1;
    endcase
  endtask

  task automatic planted_faults();
    rb_lookup_rsp_t rsp;
    rb_line_addr_t line;
    axi_data_t data;

    idle_inputs();
    model.delete();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    gen = '0;

    // One full line in set 5, way 0
    line = line_of(32'h0ABC_DEF0, 5);
    data = 128'h0F1E_2D3C_4B5A_6978_8796_A5B4_C3D2_E1F0;
    store_line(line, data, '1, 1'b0);
    lookup_line(line, rsp);
    check(rsp.mask == '1 && rsp.data == data, "planted: clean lookup");
    check(err == '0, "planted: no error before the faults");
    err_seen = '0;

    // A single flip is corrected without report
    flip_code_bit(0, 5, 3, 4);
    lookup_line(line, rsp);
    check(rsp.data == data && rsp.parity == rb_data_parity(data), "planted: single flip corrected");
    repeat (2) @(posedge clk);
    check(err_seen == '0, "planted: single flip not reported");

    // A second flip in the same byte is uncorrectable
    flip_code_bit(0, 5, 3, 9);
    lookup_line(line, rsp);
    wait_error(RB_ERR_ECC, "planted: double flip in a lookup");

    // The drain sees it too
    @(negedge clk);
    drain_req.valid = 1'b1;
    drain_req.gen = gen.current;
    do @(posedge clk); while (!drain_ready);
    @(negedge clk);
    drain_req = '0;
    check(drain_line.valid && drain_line.uncorrectable, "planted: double flip in a drain");
    repeat (2) @(posedge clk);
    check(err_seen == '0, "planted: the drain's own error is the drain unit's");

    // Tag parity
    line = line_of(32'h0123_4567, 9);
    store_line(line, data, 16'h00FF, 1'b0);
    dut.gen_way[0].gen_block[0].u_way.tag_q[9][3] ^= 1'b1;
    lookup_line(line, rsp);
    wait_error(RB_ERR_TAG_PARITY, "planted: tag parity");
    dut.gen_way[0].gen_block[0].u_way.tag_q[9][3] ^= 1'b1;

    // State parity, seen without any read
    dut.gen_way[1].gen_block[0].u_way.stat_q[100].parity ^= 1'b1;
    wait_error(RB_ERR_TAG_PARITY, "planted: state parity");
    dut.gen_way[1].gen_block[0].u_way.stat_q[100].parity ^= 1'b1;

    // Mask parity at the next fill
    dut.gen_way[0].gen_block[0].u_way.mask_q[9][12] ^= 1'b1;
    store_line(line, data, 16'h0F00, 1'b0);
    wait_error(RB_ERR_TAG_PARITY, "planted: mask parity");

    // Data parity at the encoder
    store_line(line_of(32'h42, 11), data, 16'h0001, 1'b1);
    wait_error(RB_ERR_DATA_PARITY, "planted: data parity at the encoder");
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 40000;
    store = '0;
    lookup = '0;
    gen = '0;
    drain_req = '0;
    discard = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    check_decoder();

    // Random phases: busy stores, then drain-heavy, then lookups with retires
    checking = 1'b1;
    random_on = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: begin
          store_percent = 60;
          drain_percent = 10;
          retire_percent = 2;
        end
        1: begin
          store_percent = 30;
          drain_percent = 60;
          retire_percent = 10;
        end
        2: begin
          store_percent = 50;
          drain_percent = 30;
          lookup_percent = 70;
        end
        default: begin
          store_percent = 40;
          drain_percent = 40;
          lookup_percent = 40;
          retire_percent = 20;
        end
      endcase
      repeat (random_cycles / 4) @(posedge clk);
    end
    @(negedge clk);
    random_on = 1'b0;
    checking = 1'b0;

    $display("stores %0d, lookups hitting %0d (beside a store in S2 %0d, dirty %0d, clean %0d, clean skipped %0d)",
             stores_taken, lookups_hit, lookups_bypassed, dirty_hits, clean_hits, clean_skipped);
    $display("drained %0d, overflows %0d, waits %0d, retired lines %0d, discards %0d",
             lines_drained, overflows, waits, retires, discards);
    check(stores_taken > 1000 && lines_drained > 500 && overflows > 10 && waits > 10
          && lookups_bypassed > 20 && clean_hits > 50 && clean_skipped > 10 && discards > 5,
          "random phases reached every case");

    planted_faults();
    finish_unit("unit_rb_buffer");
  end

endmodule
