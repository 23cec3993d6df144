// Measured figures against the stated targets
class pdl_targets;
  longint worst[string];
  int unsigned samples[string];
  longint limit[string];
  bit required[string];

  function new();
    limit["pair_leader_latency"] = 0;
    limit["free_read_latency"] = 0;
    limit["voted_latency"] = 5;
    limit["voted_read_bypass"] = 0;
    limit["pair_detect_leader_first"] = 4;
    limit["pair_detect_checker_first"] = 2;
    limit["triple_detect_slot0"] = 5;
    limit["triple_detect_slot1"] = 5;
    limit["triple_detect_slot2"] = 5;
    limit["join_release"] = 32;
    limit["pair_exit"] = 8;
    limit["triple_exit"] = 8;
  endfunction

  function void record(string name, longint value);
    if (!limit.exists(name)) begin
      tb_error($sformatf("no limit known for target %s", name));
      return;
    end
    if (limit[name] < value) tb_info($sformatf("target %s: %0d cycles", name, value));
    if (!samples.exists(name) || value > worst[name]) worst[name] = value;
    if (!samples.exists(name)) samples[name] = 0;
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
