// Measured figures against the specification's targets

class rb_targets;
  longint worst[string];
  int unsigned samples[string];
  longint limit[string];
  bit required[string];

  function new(int unsigned confirm_cycles = RB_CONFIRM_CYCLES);
    limit["free_added_aw"] = 0;
    limit["free_added_w"] = 0;
    limit["free_added_ar"] = 0;
    limit["free_added_r"] = 0;
    limit["free_added_b"] = 0;
    limit["locked_request_added"] = 1;
    limit["locked_read_data_added"] = 3;
    limit["buffered_b_after_last_w"] = 4;
    limit["w_stall_cycles"] = 0;
    limit["r_gap_cycles"] = 0;
    limit["commit_cycles_less_lines"] = confirm_cycles + 16;
  endfunction

  function void record(string name, longint value);
    if (!limit.exists(name)) begin
      tb_error($sformatf("no limit known for target %s", name));
      return;
    end
    if (value > limit[name])
      tb_info($sformatf("target %s: %0d cycles, limit %0d", name, value, limit[name]));
    if (!samples.exists(name)) begin
      samples[name] = 0;
      worst[name] = value;
    end else if (value > worst[name]) worst[name] = value;
    samples[name]++;
  endfunction

  function void require(string name);
    required[name] = 1;
  endfunction

  // One line per target: TARGET name cycles=N limit=L PASS|FAIL
  function void report();
    foreach (limit[name]) begin
      if (samples.exists(name)) begin
        $display("TARGET %s cycles=%0d limit=%0d %s", name, worst[name], limit[name],
                 (worst[name] <= limit[name]) ? "PASS" : "FAIL");
        if (worst[name] > limit[name])
          tb_error($sformatf("target %s missed: %0d cycles, limit %0d", name, worst[name],
                             limit[name]));
      end else if (required.exists(name)) begin
        $display("TARGET %s cycles=none limit=%0d FAIL", name, limit[name]);
        tb_error($sformatf("target %s was not measured", name));
      end
    end
  endfunction
endclass
