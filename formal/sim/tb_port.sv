// Random stimulus for the port harness
module tb;
  import pdl_pkg::*;
  import tb_formal_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 100;
  localparam int unsigned NUM_CHECKS = 10;
  localparam granule_t WINDOW = WIN_BASE_RESET;

  logic clk;
  logic rst_n;
  axi_req_t core_req;
  req_par_t core_par;
  axi_req_t vote_req;
  req_par_t vote_par;
  axi_rsp_t noc_rsp;
  port_ctrl_t ctrl;
  logic [1:0] lock;
  fw_set_t fw_active;
  logic fw_refuse_all;
  win_status_t status;
  win_rsp_t seq_win;
  win_rsp_t err_win;
  logic hold;
  axi_rsp_t source_rsp;
  axi_req_t noc_req;
  win_req_t win;
  port_stat_t stat;

  pdl_port_harness #(
      .PORT_INDEX(0),
      .VOTED_EN  (1'b1)
  ) u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .core_req_i     (core_req),
      .core_par_i     (core_par),
      .vote_req_i     (vote_req),
      .vote_par_i     (vote_par),
      .vote_ar_win_i  (window_hit(vote_req.ar.addr, WINDOW)),
      .vote_aw_win_i  (window_hit(vote_req.aw.addr, WINDOW)),
      .noc_rsp_i      (noc_rsp),
      .ctrl_i         (ctrl),
      .lock_i         (lock),
      .win_base_i     (WINDOW),
      .fw_active_i    (fw_active),
      .fw_refuse_all_i(fw_refuse_all),
      .status_i       (status),
      .seq_win_i      (seq_win),
      .err_win_i      (err_win),
      .hold_i         (hold),
      .source_rsp_o   (source_rsp),
      .noc_req_o      (noc_req),
      .win_o          (win),
      .stat_o         (stat)
  );

  tb_formal_clock #(
      .NAME           ("tb_port"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  // AXI manager that keeps the handshake rules; W bursts follow the AW order
  class axi_source;
    axi_req_t req;
    int unsigned burst_len[$];
    int unsigned beat;

    function new();
      clear();
    endfunction

    function void clear();
      req = '0;
      burst_len.delete();
      beat = 0;
    endfunction

    function axi_ax_t random_ax(logic write);
      axi_ax_t ax;
      ax = '0;
      ax.id = axi_id_t'($urandom());
      ax.len = ($urandom_range(0, 3) == 0) ? 8'($urandom_range(0, 15)) : 8'd0;
      ax.size = 3'($urandom_range(0, 4));
      ax.burst = AXI_BURST_INCR;
      ax.addr = {12'($urandom()), 16'($urandom()), 12'($urandom())};
      case ($urandom_range(
          0, 7
      ))
        0: begin
          // Reserved window, defined or not
          ax.addr[AXI_ADDR_W-1:12] = WINDOW;
          ax.addr[11:0] = {7'd0, 2'($urandom()), 3'd0} | (write ? 12'h010 : 12'h000);
          if ($urandom_range(0, 1) == 0) begin
            ax.len  = 8'd0;
            ax.size = 3'd3;
          end
        end
        1: ax.addr[AXI_ADDR_W-1:12] = 28'h0000100 + 28'($urandom_range(0, 3));
        default: ;
      endcase
      return ax;
    endfunction

    // Handshakes of the last edge, then the requests of the next cycle
    function void step(logic ar_taken, logic aw_taken, logic w_taken);
      if (ar_taken) req.ar_valid = 1'b0;
      if (aw_taken) req.aw_valid = 1'b0;
      if (w_taken) begin
        req.w_valid = 1'b0;
        if (req.w.last) begin
          void'(burst_len.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (!req.ar_valid && $urandom_range(0, 2) == 0) begin
        req.ar_valid = 1'b1;
        req.ar = random_ax(1'b0);
      end
      if (!req.aw_valid && burst_len.size() < 6 && $urandom_range(0, 3) == 0) begin
        req.aw_valid = 1'b1;
        req.aw = random_ax(1'b1);
        burst_len.push_back(req.aw.len);
      end
      if (!req.w_valid && burst_len.size() != 0 && $urandom_range(0, 2) != 0) begin
        req.w_valid = 1'b1;
        req.w.data  = {$urandom(), $urandom(), $urandom(), $urandom()};
        req.w.strb  = 16'($urandom());
        req.w.last  = beat == burst_len[0];
      end
      req.r_ready = $urandom_range(0, 3) != 0;
      req.b_ready = $urandom_range(0, 3) != 0;
    endfunction
  endclass

  // Interconnect that answers in order and holds a response until it is taken
  class noc_model;
    axi_rsp_t rsp;
    axi_ax_t reads[$];
    int unsigned r_beat;
    axi_id_t write_ids[$];
    int unsigned writes_done;
    logic stall;

    function new();
      rsp = '0;
      r_beat = 0;
      writes_done = 0;
      stall = 1'b0;
    endfunction

    function void step(axi_req_t req);
      // Handshakes of the last edge
      if (req.ar_valid && rsp.ar_ready) reads.push_back(req.ar);
      if (req.aw_valid && rsp.aw_ready) write_ids.push_back(req.aw.id);
      if (req.w_valid && rsp.w_ready && req.w.last) writes_done++;
      if (rsp.r_valid && req.r_ready) begin
        rsp.r_valid = 1'b0;
        if (rsp.r.last) begin
          void'(reads.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (rsp.b_valid && req.b_ready) begin
        rsp.b_valid = 1'b0;
        void'(write_ids.pop_front());
        writes_done--;
      end

      // Next cycle, with stretches of full backpressure
      if ($urandom_range(0, 49) == 0) stall = !stall;
      rsp.ar_ready = !stall && $urandom_range(0, 2) != 0;
      rsp.aw_ready = !stall && $urandom_range(0, 2) != 0;
      rsp.w_ready  = !stall && $urandom_range(0, 2) != 0;
      if (!rsp.r_valid && reads.size() != 0 && $urandom_range(0, 1) == 0) begin
        rsp.r_valid = 1'b1;
        rsp.r.id = reads[0].id;
        rsp.r.data = {$urandom(), $urandom(), $urandom(), $urandom()};
        rsp.r.resp = AXI_RESP_OKAY;
        rsp.r.last = r_beat == reads[0].len;
      end
      if (!rsp.b_valid && write_ids.size() != 0 && writes_done != 0 && $urandom_range(
              0, 1
          ) == 0) begin
        rsp.b_valid = 1'b1;
        rsp.b.id = write_ids[0];
        rsp.b.resp = AXI_RESP_OKAY;
      end
    endfunction
  endclass

  axi_source core_source;
  axi_source vote_source;
  noc_model  noc;

  function automatic req_par_t parity_of(axi_req_t req);
    req_par_t parity;
    parity.aw = ax_parity(req.aw);
    parity.w  = w_parity(req.w);
    parity.ar = ax_parity(req.ar);
    return parity;
  endfunction

  // Mode plan: a switch between sources waits for an idle port or goes through a flush
  port_mode_e  target;
  int unsigned flush_left;
  int unsigned dwell;
  int unsigned lock_flips;

  function automatic logic same_source(port_mode_e a, port_mode_e b);
    if ((a == PORT_FREE || a == PORT_PAIR) && (b == PORT_FREE || b == PORT_PAIR)) return 1'b1;
    return a == b;
  endfunction

  function automatic logic bypass_mode(port_mode_e mode);
    return mode == PORT_PAIR || mode == PORT_VOTED;
  endfunction

  task automatic drive_controls();
    logic idle;

    idle = !stat.busy && !stat.read_hold && !stat.write_hold;

    // A clear comes as in the join's reset step, with the hold and after the drain. Our
    // sources keep their W beats through it, so no port is cleared with a local write open.
    ctrl.hold = $urandom_range(0, 9) == 0;
    ctrl.clear = $urandom_range(0, 99) == 0 && !stat.busy && !stat.write_hold;
    if (ctrl.clear) ctrl.hold = 1'b1;
    ctrl.flush = flush_left != 0;
    if (flush_left != 0) flush_left--;

    if (dwell != 0) begin
      dwell--;
    end else if (target == ctrl.mode) begin
      target = port_mode_e'($urandom_range(0, 3));
      if (!same_source(target, ctrl.mode) && $urandom_range(0, 1) == 0) begin
        flush_left = $urandom_range(2, 12);
        ctrl.flush = 1'b1;
      end
    end

    if (target != ctrl.mode) begin
      if (same_source(target, ctrl.mode) || ctrl.flush) begin
        ctrl.mode = target;
        dwell = $urandom_range(50, 400);
      end else begin
        // Drain: hold the source until the port has nothing open
        ctrl.hold = 1'b1;
        if (idle) begin
          ctrl.mode = target;
          dwell = $urandom_range(50, 400);
        end
      end
    end

    lock = bypass_mode(ctrl.mode) ? 2'b10 : 2'b01;
    if ($urandom_range(0, 499) == 0) begin
      lock = 2'($urandom());
      lock_flips++;
    end
    if (ctrl.flush) begin
      core_source.clear();
      vote_source.clear();
    end
  endtask

  // Window answers and firewall settings
  task automatic drive_answers();
    seq_win = '0;
    err_win = '0;
    if ($urandom_range(0, 3) == 0) begin
      seq_win.valid = 1'b1;
      seq_win.error = $urandom_range(0, 3) == 0;
      seq_win.data  = 64'($urandom_range(0, 2));
    end
    if ($urandom_range(0, 1) == 0) err_win.valid = 1'b1;
    hold = $urandom_range(0, 7) == 0;
    status = '0;
    status.core = '0;
    if ($urandom_range(0, 999) == 0) fw_refuse_all = !fw_refuse_all;
  endtask

  logic ar_taken;
  logic aw_taken;
  logic w_taken;
  axi_req_t noc_req_edge;
  // Handshakes at the edge, seen from the active source
  always @(posedge clk) begin
    ar_taken <= u_harness.source_req.ar_valid && source_rsp.ar_ready;
    aw_taken <= u_harness.source_req.aw_valid && source_rsp.aw_ready;
    w_taken <= u_harness.source_req.w_valid && source_rsp.w_ready;
    noc_req_edge <= noc_req;
  end

  initial begin
    core_source = new();
    vote_source = new();
    noc = new();
    core_req = '0;
    vote_req = '0;
    core_par = '0;
    vote_par = '0;
    noc_rsp = '0;
    ctrl = '0;
    ctrl.mode = PORT_FREE;
    target = PORT_FREE;
    lock = 2'b01;
    fw_active = '0;
    for (int unsigned r = 0; r < 2; r++) begin
      fw_active.region[r].enable = 1'b1;
      fw_active.region[r].base = 28'h0000100 + 28'(2 * r);
      fw_active.region[r].limit = 28'h0000100 + 28'(2 * r);
      fw_active.parity[r] = fw_region_parity(fw_active.region[r]);
    end
    fw_refuse_all = 1'b0;
    status = '0;
    seq_win = '0;
    err_win = '0;
    hold = 1'b0;
    flush_left = 0;
    dwell = 100;
    lock_flips = 0;
    ar_taken = 1'b0;
    aw_taken = 1'b0;
    w_taken = 1'b0;
    noc_req_edge = '0;

    wait (rst_n);

    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      drive_controls();
      if (ctrl.mode == PORT_VOTED) vote_source.step(ar_taken, aw_taken, w_taken);
      else if (ctrl.mode != PORT_QUIET) core_source.step(ar_taken, aw_taken, w_taken);
      noc.step(noc_req_edge);
      core_req = core_source.req;
      vote_req = vote_source.req;
      core_par = parity_of(core_req);
      vote_par = parity_of(vote_req);
      noc_rsp  = noc.rsp;
      drive_answers();
    end

    report("tb_port", $sformatf("%0d lock rail faults", lock_flips), u_harness.u_port_sva.hits,
           u_harness.u_port_sva.failures, u_harness.u_port_sva.assumption_failures);
    $finish;
  end

endmodule
