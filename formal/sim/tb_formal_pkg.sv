// Random helpers and the summary line shared by the formal simulation testbenches
package tb_formal_pkg;
  import pdl_pkg::*;

  function automatic core_out_t random_bundle();
    logic [$bits(core_out_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(core_out_t); i += 32) bits[i+:32] = $urandom();
    return core_out_t'(bits);
  endfunction

  function automatic core_out_t flip_bit(core_out_t value);
    logic [$bits(core_out_t)-1:0] bits;
    int unsigned position;
    bits = value;
    position = $urandom_range(0, $bits(core_out_t) - 1);
    bits[position] = !bits[position];
    return core_out_t'(bits);
  endfunction

  // A check passes when it triggered at least once and never failed. A stimulus that left
  // the proof's environment counts as one more failure.
  function automatic void report(string name, string note, int unsigned hits[],
                                 int unsigned failures[], int unsigned assumption_failures);
    int unsigned passed;
    int unsigned failed;
    string counts;

    passed = 0;
    failed = 0;
    counts = "";
    foreach (hits[i]) begin
      if (hits[i] != 0 && failures[i] == 0) begin
        passed++;
      end else begin
        failed++;
        $display("%s: check %0d triggered %0d times, failed %0d times", name, i, hits[i],
                 failures[i]);
      end
      counts = {counts, $sformatf(" %0d", hits[i])};
    end
    if (assumption_failures != 0) begin
      failed++;
      $display("%s: stimulus left the proof's environment %0d times", name, assumption_failures);
    end
    $display("%s: %s, checks triggered%s", name, note, counts);
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

endpackage
