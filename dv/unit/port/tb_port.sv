// Unit testbench of the port unit
module tb;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;
  import pdl_port_tb_pkg::*;

  parameter bit VOTED_EN = 1'b1;
  localparam int unsigned PORT_INDEX = VOTED_EN ? 0 : 2;
  localparam longint unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned DRAIN_CYCLES = 5_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Design under test
  axi_req_t core_req;
  axi_req_t vote_req;
  axi_req_t noc_req;
  req_par_t core_par;
  req_par_t vote_par;
  axi_rsp_t core_rsp;
  axi_rsp_t noc_rsp;
  port_ctrl_t ctrl;
  logic [1:0] lock;
  granule_t win_base;
  fw_set_t fw_set;
  logic refuse_all;
  win_status_t status;
  win_req_t win_req;
  win_rsp_t seq_win;
  win_rsp_t err_win;
  port_stat_t stat;
  logic err_parity;
  logic err_fw_copy;
  logic err_fw_parity;
  logic err_ctrl_copy;

  // Bits flipped between the sequencer's controls and the port, or in their parity
  port_ctrl_t ctrl_flip;
  port_ctrl_t parity_flip;
  win_status_t status_flip;
  bit ctrl_copy_planted;

  // Answer hold rails from the error unit's two gate forms
  logic gate_hold = 1'b0;
  logic gate_hold_n = 1'b1;

  pdl_port #(
      .PORT_INDEX(PORT_INDEX),
      .VOTED_EN  (VOTED_EN)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .core_port_req_i     (core_req),
      .desk_port_par_i     (core_par),
      .port_core_rsp_o     (core_rsp),
      .vote_port_req_i     (vote_req),
      .vote_port_par_i     (vote_par),
      .vote_port_ar_win_i  (window_hit(vote_req.ar.addr, win_base)),
      .vote_port_aw_win_i  (window_hit(vote_req.aw.addr, win_base)),
      .port_noc_req_o      (noc_req),
      .noc_port_rsp_i      (noc_rsp),
      .seq_port_ctrl_i     (ctrl ^ ctrl_flip),
      .seq_port_ctrl_par_i (port_ctrl_parity(ctrl ^ parity_flip, status)),
      .seq_port_lock_i     (lock),
      .regs_port_win_base_i(win_base),
      .fw_port_active_i    (fw_set),
      .fw_port_refuse_all_i(refuse_all),
      .seq_port_status_i   (status ^ status_flip),
      .port_ctrl_win_o     (win_req),
      .seq_port_win_i      (seq_win),
      .err_port_win_i      (err_win),
      .err_port_hold_i     (gate_hold),
      .err_port_hold_n_i   (gate_hold_n),
      .port_ctrl_stat_o    (stat),
      .port_err_parity_o   (err_parity),
      .port_err_fw_copy_o  (err_fw_copy),
      .port_err_fw_parity_o(err_fw_parity),
      .port_err_ctrl_copy_o(err_ctrl_copy)
  );

  // Bookkeeping
  rng_c rng;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned test_errors_at_start;
  string test_name;
  int unsigned next_tag;

  function automatic void fail(string message);
    errors++;
    if (errors - test_errors_at_start <= 5)
      $display("tb: error at cycle %0d in %s: %s", cycle, test_name, message);
  endfunction

  // Stimulus settings
  int unsigned p_source_valid;
  int unsigned p_source_ready;
  int unsigned p_noc_ready;
  int unsigned response_delay;
  int force_aw_ready;
  int force_w_ready;
  int force_ar_ready;
  bit noc_withhold;
  bit stop_traffic;
  bit w_first;
  bit w_dropped;
  int unsigned aw_lag;
  bit source_in_reset;
  bit source_junk;
  bit reset_junk;
  bit join_hold;
  bit answer_hold;
  bit answer_noise;
  bit check_fw_latency;

  // Mode the model predicts with, normally the one driven into the design
  port_mode_e model_mode;
  logic [1:0] model_lock;
  bit model_refuse_all;

  // Source side
  port_txn source_ar_queue[$];
  port_txn source_aw_queue[$];
  w_item source_w_queue[$];
  port_txn source_ar;
  port_txn source_aw;
  w_item source_w;
  bit stimulus_on_vote;

  // Expectations
  port_txn expect_r[$];
  int unsigned expect_r_beat;
  port_txn expect_b[$];
  port_txn expect_noc_ar[$];
  port_txn expect_noc_aw[$];
  w_item expect_noc_w[$];
  port_txn local_read;
  port_txn local_writes[$];
  longint unsigned flush_started;
  bit flush_epoch;

  // Interconnect model
  axi_r_t noc_r_beats[$];
  longint unsigned noc_r_due[$];
  axi_b_t noc_b_beats[$];
  longint unsigned noc_b_due[$];
  bit noc_r_shown;
  bit noc_b_shown;
  noc_write noc_writes[$];
  int unsigned noc_reads_open;
  bit noc_ar_wait;
  bit noc_aw_wait;
  bit noc_w_wait;
  axi_ax_t noc_ar_last;
  axi_ax_t noc_aw_last;
  axi_w_t noc_w_last;
  int unsigned noc_ar_count;
  int unsigned noc_aw_count;
  int unsigned source_ar_count;
  int unsigned source_aw_count;

  // Control unit stand-ins
  bit stub_busy;
  int unsigned stub_wait;
  bit stub_answered;
  longint unsigned stub_answer_cycle;
  win_op_e stub_op;
  port_txn stub_txn;

  // Scenario counts, each must be reached
  int unsigned seen_stall[3];
  int unsigned seen_filler;
  int unsigned seen_orphan;
  int unsigned seen_refused;
  int unsigned seen_window[6];
  int unsigned seen_w_ahead;
  int unsigned seen_hold_copy;
  int unsigned seen_parity;

  // Parity expectations
  axi_ax_t bad_ax[$];
  axi_w_t bad_w[$];
  bit parity_expect;
  bit fw_copy_forced;

  // Model of a request
  function automatic bit fw_applies();
    return !((model_mode == PORT_PAIR || (VOTED_EN && model_mode == PORT_VOTED)) &&
             model_lock == 2'b10);
  endfunction

  function automatic void predict(port_txn txn);
    logic [63:0] lane;
    txn.op   = window_op(txn.ax, txn.write);
    txn.word = '0;
    txn.resp = AXI_RESP_OKAY;
    if (in_window(txn.ax.addr, win_base)) begin
      txn.dest = DEST_WINDOW;
      if (!txn.write) begin
        case (txn.op)
          WIN_JOIN: txn.word = WIN_CODE_REJECT;
          WIN_EXIT: txn.word = exit_code(txn.ax.id);
          WIN_STATUS: txn.word = status;
          default: txn.resp = AXI_RESP_SLVERR;
        endcase
      end else begin
        lane = txn.ax.addr[3] ? txn.beats[0].data[127:64] : txn.beats[0].data[63:0];
        case (txn.op)
          WIN_REQUEST: begin
            txn.word = lane;
            txn.resp = request_refused(lane) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          end
          WIN_SELFTEST: txn.word = lane;
          default: txn.resp = AXI_RESP_SLVERR;
        endcase
      end
    end else if (txn.write && fw_applies() && fw_refuses(
            txn.ax.addr, fw_set, refuse_all || model_refuse_all
        )) begin
      txn.dest = DEST_REFUSED;
      txn.resp = AXI_RESP_SLVERR;
    end else begin
      txn.dest = DEST_NOC;
    end
  endfunction

  // Random payloads
  function automatic axi_ax_t junk_ax();
    return axi_ax_t'({rng.next(), rng.next()});
  endfunction

  function automatic axi_w_t junk_w();
    return axi_w_t'({rng.next(), rng.next(), rng.next()});
  endfunction

  function automatic axi_req_t junk_req();
    axi_req_t req;
    req.aw_valid = rng.chance(50);
    req.aw = junk_ax();
    req.w_valid = rng.chance(50);
    req.w = junk_w();
    req.ar_valid = rng.chance(50);
    req.ar = junk_ax();
    req.r_ready = rng.chance(50);
    req.b_ready = rng.chance(50);
    return req;
  endfunction

  // Address kinds: plain, in an enabled region, in the window, one granule bit off the window
  function automatic axi_addr_t pick_address(int unsigned kind);
    axi_addr_t addr;
    int region;
    addr = axi_addr_t'(rng.next());
    case (kind)
      1: begin
        region = -1;
        for (int r = 0; r < NUM_REGIONS; r++) if (fw_set.region[r].enable && region < 0) region = r;
        if (region >= 0)
          addr[39:12] = fw_set.region[region].base + 28'(rng.below(
              int'(32'(fw_set.region[region].limit - fw_set.region[region].base)) + 1
          ));
      end
      2: begin
        addr[39:12] = win_base;
        addr[11:0] = {
          rng.below(2) == 0 ? 9'(rng.below(5)) : 9'(rng.below(512)),
          rng.below(4) == 0 ? 3'(rng.below(8)) : 3'd0
        };
      end
      3: addr[39:12] = win_base ^ (28'd1 << rng.below(28));
      default: begin
        while (addr[39:12] == win_base) addr = axi_addr_t'(rng.next());
      end
    endcase
    return addr;
  endfunction

  function automatic axi_ax_t make_ax(int unsigned kind, bit window_legal);
    axi_ax_t ax;
    ax = junk_ax();
    ax.addr = pick_address(kind);
    ax.burst = AXI_BURST_INCR;
    ax.len = rng.chance(70) ? 8'(rng.below(4)) : 8'(rng.below(16));
    ax.size = 3'(rng.below(5));
    if (kind == 2 && window_legal) begin
      ax.len  = 8'd0;
      ax.size = 3'(rng.below(4));
    end
    return ax;
  endfunction

  function automatic port_txn add_read(axi_ax_t ax);
    port_txn txn;
    txn = new();
    txn.tag = next_tag++;
    txn.write = 1'b0;
    txn.ax = ax;
    predict(txn);
    source_ar_queue.push_back(txn);
    return txn;
  endfunction

  function automatic port_txn add_write(axi_ax_t ax, int unsigned request_n);
    port_txn txn;
    w_item   item;
    axi_w_t  beat;
    txn = new();
    txn.tag = next_tag++;
    txn.write = 1'b1;
    txn.ax = ax;
    for (int unsigned i = 0; i <= ax.len; i++) begin
      beat = junk_w();
      while (beat.strb == '0) beat.strb = axi_strb_t'(rng.next());
      beat.last = i == 32'(ax.len);
      if (request_n != 0 && i == 0) begin
        beat.data[1:0]   = 2'(request_n);
        beat.data[65:64] = 2'(request_n);
      end
      txn.beats.push_back(beat);
    end
    predict(txn);
    source_aw_queue.push_back(txn);
    for (int unsigned i = 0; i <= ax.len; i++) begin
      item = new();
      item.txn = txn;
      item.index = i;
      item.beat = txn.beats[i];
      source_w_queue.push_back(item);
    end
    return txn;
  endfunction

  function automatic void add_random(int unsigned percent_window);
    int unsigned kind;
    kind = rng.below(100) < percent_window ? 2 : (rng.chance(30) ? 1 : (rng.chance(10) ? 3 : 0));
    if (rng.chance(50)) void'(add_read(make_ax(kind, rng.chance(70))));
    else void'(add_write(make_ax(kind, rng.chance(70)), rng.chance(50) ? 2 : rng.below(4)));
  endfunction

  // Drivers, at the falling edge
  always @(negedge clk) begin
    axi_req_t req;
    req_par_t par;
    axi_req_t other;
    bit aw_go;
    bit w_go;

    req = '0;
    req.aw = junk_ax();
    req.w = junk_w();
    req.ar = junk_ax();
    if (!rst_n) begin
      if (reset_junk) req = junk_req();
    end else if (source_in_reset) begin
      if (source_junk) req = junk_req();
    end else begin
      if (source_ar == null && source_ar_queue.size() != 0 && rng.chance(p_source_valid))
        source_ar = source_ar_queue.pop_front();
      aw_go = rng.chance(p_source_valid) && !(w_first && rng.chance(aw_lag));
      w_go  = rng.chance(p_source_valid);
      if (source_aw == null && source_aw_queue.size() != 0 && aw_go)
        source_aw = source_aw_queue.pop_front();
      if (source_w == null && source_w_queue.size() != 0 && w_go && !w_dropped &&
          (w_first || source_w_queue[0].txn.handed))
        source_w = source_w_queue.pop_front();
      if (source_ar != null) begin
        req.ar_valid = 1'b1;
        req.ar = source_ar.ax;
      end
      if (source_aw != null) begin
        req.aw_valid = 1'b1;
        req.aw = source_aw.ax;
      end
      if (source_w != null) begin
        req.w_valid = 1'b1;
        req.w = source_w.beat;
      end
      req.r_ready = rng.chance(p_source_ready);
      req.b_ready = rng.chance(p_source_ready);
    end

    par = source_parity(req);
    if (source_ar != null && source_ar.bad_ax_parity) par.ar[0] = !par.ar[0];
    if (source_aw != null && source_aw.bad_ax_parity) par.aw[1] = !par.aw[1];
    if (source_w != null && source_w.txn.bad_w_parity) par.w[2] = !par.w[2];

    other = junk_req();
    if (stimulus_on_vote) begin
      vote_req = req;
      vote_par = par;
      core_req = other;
      core_par = req_par_t'(rng.next());
    end else begin
      core_req = req;
      core_par = par;
      vote_req = other;
      vote_par = req_par_t'(rng.next());
    end

    drive_noc();
    drive_stub();
  end

  function automatic logic pick_ready(int forced);
    if (forced >= 0) return forced != 0;
    return rng.chance(p_noc_ready);
  endfunction

  function automatic void drive_noc();
    noc_rsp   = '0;
    noc_rsp.r = axi_r_t'({rng.next(), rng.next(), rng.next()});
    noc_rsp.b = axi_b_t'(rng.next());
    if (!rst_n) begin
      if (reset_junk) noc_rsp = axi_rsp_t'({rng.next(), rng.next(), rng.next()});
      return;
    end
    noc_rsp.aw_ready = pick_ready(force_aw_ready);
    noc_rsp.w_ready  = pick_ready(force_w_ready);
    noc_rsp.ar_ready = pick_ready(force_ar_ready);
    if (!noc_r_shown && noc_r_beats.size() != 0 && noc_r_due[0] <= cycle && !noc_withhold &&
        rng.chance(
            80
        ))
      noc_r_shown = 1'b1;
    if (noc_r_shown) begin
      noc_rsp.r_valid = 1'b1;
      noc_rsp.r = noc_r_beats[0];
    end
    if (!noc_b_shown && noc_b_beats.size() != 0 && noc_b_due[0] <= cycle && !noc_withhold &&
        rng.chance(
            80
        ))
      noc_b_shown = 1'b1;
    if (noc_b_shown) begin
      noc_rsp.b_valid = 1'b1;
      noc_rsp.b = noc_b_beats[0];
    end
  endfunction

  // Sequencer and error unit stand-ins, with noise on the answer interface not asked
  function automatic void drive_stub();
    seq_win = '0;
    err_win = '0;
    seq_win.data = rng.next();
    err_win.data = rng.next();
    if (!rst_n) return;
    if (stub_busy && win_req.valid && stub_wait == 0 && !stub_answered && !answer_hold &&
        !(stub_op == WIN_JOIN && join_hold)) begin
      stub_answered = 1'b1;
      stub_answer_cycle = cycle;
      if (stub_txn != null) begin
        stub_txn.decided = 1'b1;
        stub_txn.decided_cycle = cycle;
      end
      case (stub_op)
        WIN_JOIN: seq_win = '{valid: 1'b1, error: 1'b0, data: WIN_CODE_REJECT};
        WIN_EXIT:
        seq_win = '{
            valid: 1'b1,
            error: 1'b0,
            data: local_read != null ? exit_code(local_read.ax.id) : rng.next()
        };
        WIN_REQUEST:
        seq_win = '{valid: 1'b1, error: request_refused(win_req.data), data: rng.next()};
        default: err_win = '{valid: 1'b1, error: 1'b0, data: rng.next()};
      endcase
    end
    if (answer_noise && rng.chance(10)) begin
      if (!seq_win.valid && (!win_req.valid || win_req.op == WIN_SELFTEST)) begin
        seq_win.valid = 1'b1;
        seq_win.error = rng.chance(50);
      end
      if (!err_win.valid && (!win_req.valid || win_req.op != WIN_SELFTEST)) begin
        err_win.valid = 1'b1;
        err_win.error = rng.chance(50);
      end
    end
  endfunction

  // Independent idle view of the interconnect side
  function automatic bit noc_idle();
    if (noc_reads_open != 0 || noc_ar_wait || noc_aw_wait || noc_w_wait) return 1'b0;
    foreach (noc_writes[i]) if (!noc_writes[i].answered) return 1'b0;
    return expect_noc_ar.size() == 0 && expect_noc_aw.size() == 0 && expect_noc_w.size() == 0;
  endfunction

  function automatic bit is_bad_ax(axi_ax_t ax);
    foreach (bad_ax[i]) if (bad_ax[i] == ax) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_bad_w(axi_w_t w);
    foreach (bad_w[i]) if (bad_w[i] == w) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void write_done_check(noc_write entry);
    if (entry.accepted && entry.beats == int'(entry.ax.len) + 1 && !entry.scheduled) begin
      entry.scheduled = 1'b1;
      noc_b_beats.push_back(noc_write_answer(entry.ax));
      noc_b_due.push_back(cycle + longint'(rng.below(response_delay + 1)));
    end
  endfunction

  // Monitor, at the rising edge
  always @(posedge clk) begin
    axi_req_t source_req;
    bit ar_fire, aw_fire, w_fire, r_fire, b_fire;
    bit noc_ar_fire, noc_aw_fire, noc_w_fire, noc_r_fire, noc_b_fire;
    bit noc_ar_new, noc_aw_new, noc_w_new;
    port_txn txn;
    w_item item;
    axi_r_t r_expect;
    axi_b_t b_expect;
    bit parity_next;
    noc_write entry;
    int found;

    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb: watchdog expired after %0d cycles", cycle);
    if (err_ctrl_copy && !ctrl_copy_planted) fail("control parity error with no bit flipped");

    source_req = stimulus_on_vote ? vote_req : core_req;

    if (!rst_n) begin
      if (noc_req.aw_valid || noc_req.w_valid || noc_req.ar_valid || noc_req.r_ready ||
          noc_req.b_ready || core_rsp.aw_ready || core_rsp.w_ready || core_rsp.ar_ready ||
          core_rsp.r_valid || core_rsp.b_valid)
        fail("valid or ready asserted in reset");
    end else begin
      ar_fire = source_ar != null && core_rsp.ar_ready;
      aw_fire = source_aw != null && core_rsp.aw_ready;
      w_fire = source_w != null && core_rsp.w_ready;
      r_fire = core_rsp.r_valid && source_req.r_ready && !source_in_reset;
      b_fire = core_rsp.b_valid && source_req.b_ready && !source_in_reset;
      noc_ar_fire = noc_req.ar_valid && noc_rsp.ar_ready;
      noc_aw_fire = noc_req.aw_valid && noc_rsp.aw_ready;
      noc_w_fire = noc_req.w_valid && noc_rsp.w_ready;
      noc_r_fire = noc_rsp.r_valid && noc_req.r_ready;
      noc_b_fire = noc_rsp.b_valid && noc_req.b_ready;
      noc_ar_new = noc_req.ar_valid && !noc_ar_wait;
      noc_aw_new = noc_req.aw_valid && !noc_aw_wait;
      noc_w_new = noc_req.w_valid && !noc_w_wait;

      if (source_in_reset && (core_rsp.ar_ready || core_rsp.aw_ready || core_rsp.w_ready) &&
          (source_req.ar_valid || source_req.aw_valid || source_req.w_valid))
        fail("request taken from a source in reset");
      if ((source_in_reset || flush_epoch) && (core_rsp.r_valid || core_rsp.b_valid))
        fail("response shown to a flushed source");

      // Stalled beats keep their place on the interconnect
      if (noc_ar_wait && !(noc_req.ar_valid && noc_req.ar == noc_ar_last))
        fail("stalled AR withdrawn or changed");
      if (noc_aw_wait && !(noc_req.aw_valid && noc_req.aw == noc_aw_last))
        fail("stalled AW withdrawn or changed");
      if (noc_w_wait && !(noc_req.w_valid && noc_req.w == noc_w_last))
        fail("stalled W withdrawn or changed");

      // New requests on the interconnect
      if (noc_ar_new) begin
        if (in_window(noc_req.ar.addr, win_base)) fail("window read reached the interconnect");
        if (flush_epoch) fail("new AR after a flush");
        if (local_read != null) fail("AR passed a pending local read answer");
        noc_ar_count++;
      end
      if (noc_aw_new) begin
        txn = expect_noc_aw.size() != 0 ? expect_noc_aw[0] : source_aw;
        // A write is decoded with the window base of its handover
        if (in_window(noc_req.aw.addr, (txn != null && txn.handed) ? txn.handed_base : win_base))
          fail("window write reached the interconnect");
        if (flush_epoch) fail("new AW after a flush");
        if (txn == null) begin
          fail("AW on the interconnect that the source never sent");
        end else begin
          if (txn.dest != DEST_NOC) fail("refused or window write reached the interconnect");
          if (local_writes.size() != 0 &&
              (!txn.handed || txn.handed_cycle > local_writes[0].handed_cycle))
            fail("AW passed a pending local write answer");
          if (fw_applies() && txn.handed && cycle < txn.handed_cycle + 3)
            fail($sformatf("free AW left after %0d cycles", cycle - txn.handed_cycle));
          if (fw_applies() && check_fw_latency && txn.handed && cycle != txn.handed_cycle + 3)
            fail($sformatf("free AW left after %0d cycles, not 3", cycle - txn.handed_cycle));
          if (!fw_applies() && txn.handed) fail("locked AW left after its handshake");
        end
        entry = new();
        entry.ax = noc_req.aw;
        noc_writes.push_back(entry);
        noc_aw_count++;
      end

      // Source handshakes
      if (ar_fire) begin
        txn = source_ar;
        source_ar = null;
        txn.handed = 1'b1;
        txn.handed_cycle = cycle;
        source_ar_count++;
        if (expect_r.size() >= MAX_OUTSTANDING)
          fail($sformatf("AR taken with %0d reads outstanding", expect_r.size()));
        if (flush_epoch && !noc_idle()) fail("AR taken before the port was idle after a flush");
        if (local_read != null) fail("AR taken while a local read answer was pending");
        if (ctrl.hold && !(noc_ar_wait && noc_ar_last == txn.ax)) fail("AR taken during hold");
        if (ctrl.hold) seen_hold_copy++;
        if (txn.dest == DEST_NOC) expect_noc_ar.push_back(txn);
        else local_read = txn;
        expect_r.push_back(txn);
      end
      if (aw_fire) begin
        txn = source_aw;
        source_aw = null;
        txn.handed = 1'b1;
        txn.handed_cycle = cycle;
        txn.handed_base = win_base;
        source_aw_count++;
        if (expect_b.size() >= MAX_OUTSTANDING)
          fail($sformatf("AW taken with %0d writes outstanding", expect_b.size()));
        if (flush_epoch && !noc_idle()) fail("AW taken before the port was idle after a flush");
        if (ctrl.hold && !(noc_aw_wait && noc_aw_last == txn.ax)) fail("AW taken during hold");
        if (!fw_applies() && local_writes.size() != 0)
          fail("AW taken while a local write answer was pending");
        if (txn.dest == DEST_NOC) expect_noc_aw.push_back(txn);
        else local_writes.push_back(txn);
        expect_b.push_back(txn);
      end
      if (w_fire) begin
        item = source_w;
        source_w = null;
        item.handed_cycle = cycle;
        if (!item.txn.handed && !(noc_req.aw_valid && noc_req.aw == item.txn.ax))
          fail("W beat taken before its AW was known");
        if (!item.txn.handed) seen_w_ahead++;
        if (flush_epoch && !noc_idle()) fail("W taken before the port was idle after a flush");
        if (item.txn.dest == DEST_NOC) expect_noc_w.push_back(item);
      end

      // Responses at the source, in request order
      if (core_rsp.r_valid && !source_in_reset && !flush_epoch && expect_r.size() == 0)
        fail("R shown with nothing expected");
      if (r_fire && expect_r.size() != 0) begin
        txn = expect_r[0];
        if (txn.dest == DEST_NOC) begin
          r_expect = noc_read_beat(txn.ax, expect_r_beat);
          if (!noc_r_fire || noc_rsp.r != core_rsp.r) fail("interconnect R not passed through");
        end else begin
          r_expect.id   = txn.ax.id;
          r_expect.data = {2{txn.word}};
          r_expect.resp = txn.resp;
          r_expect.last = expect_r_beat == int'(txn.ax.len);
        end
        if (core_rsp.r != r_expect)
          fail($sformatf(
               "R mismatch, tag %0d beat %0d (%s, %s, %h len %0d size %0d): %h, expected %h",
               txn.tag,
               expect_r_beat,
               txn.dest.name(),
               txn.op.name(),
               txn.ax.addr,
               txn.ax.len,
               txn.ax.size,
               core_rsp.r,
               r_expect
               ));
        if (r_expect.last) begin
          txn.answered = 1'b1;
          txn.answered_cycle = cycle;
          if (txn.dest == DEST_WINDOW) seen_window[txn.op]++;
          void'(expect_r.pop_front());
          expect_r_beat = 0;
          if (txn == local_read) local_read = null;
        end else begin
          expect_r_beat++;
        end
      end
      if (core_rsp.b_valid && !source_in_reset && !flush_epoch && expect_b.size() == 0)
        fail("B shown with nothing expected");
      if (b_fire && expect_b.size() != 0) begin
        txn = expect_b.pop_front();
        if (txn.dest == DEST_NOC) begin
          b_expect = noc_write_answer(txn.ax);
          if (!noc_b_fire || noc_rsp.b != core_rsp.b) fail("interconnect B not passed through");
        end else begin
          b_expect = '{id: txn.ax.id, resp: txn.resp};
        end
        if (core_rsp.b != b_expect)
          fail($sformatf(
               "B mismatch, tag %0d (%s, %s, %h len %0d size %0d): %h, expected %h",
               txn.tag,
               txn.dest.name(),
               txn.op.name(),
               txn.ax.addr,
               txn.ax.len,
               txn.ax.size,
               core_rsp.b,
               b_expect
               ));
        txn.answered = 1'b1;
        txn.answered_cycle = cycle;
        if (local_writes.size() != 0 && txn == local_writes[0]) void'(local_writes.pop_front());
        if (txn.dest == DEST_WINDOW) seen_window[txn.op]++;
        if (txn.dest == DEST_REFUSED) seen_refused++;
      end

      // Interconnect handshakes
      if (noc_ar_fire) begin
        if (expect_noc_ar.size() == 0) begin
          fail("unexpected AR on the interconnect");
        end else begin
          txn = expect_noc_ar.pop_front();
          if (noc_req.ar != txn.ax) fail("AR payload changed on the way");
          if (txn.handed && txn.handed_cycle != cycle && !flush_epoch)
            fail("AR did not pass in the cycle of its handshake");
        end
        for (int unsigned i = 0; i <= noc_req.ar.len; i++) begin
          noc_r_beats.push_back(noc_read_beat(noc_req.ar, i));
          noc_r_due.push_back(cycle + longint'(rng.below(response_delay + 1)));
        end
        noc_reads_open++;
      end
      if (noc_aw_fire) begin
        if (expect_noc_aw.size() == 0) begin
          fail("unexpected AW accepted on the interconnect");
        end else begin
          txn = expect_noc_aw.pop_front();
          if (noc_req.aw != txn.ax) fail("AW payload changed on the way");
          if (!fw_applies() && txn.handed_cycle != cycle && !flush_epoch)
            fail("locked AW did not pass in the cycle of its handshake");
        end
        foreach (noc_writes[i]) begin
          if (!noc_writes[i].accepted) begin
            noc_writes[i].accepted = 1'b1;
            write_done_check(noc_writes[i]);
            break;
          end
        end
      end
      if (noc_w_fire) begin
        found = -1;
        foreach (noc_writes[i]) begin
          if (found < 0 && noc_writes[i].beats < int'(noc_writes[i].ax.len) + 1) found = i;
        end
        if (found < 0) begin
          fail("W beat on the interconnect ahead of its AW");
        end else begin
          if (noc_req.w.last != (noc_writes[found].beats == int'(noc_writes[found].ax.len)))
            fail("WLAST out of place on the interconnect");
          noc_writes[found].beats++;
          write_done_check(noc_writes[found]);
        end
        if (expect_noc_w.size() != 0) begin
          item = expect_noc_w.pop_front();
          if (noc_req.w != item.beat) fail($sformatf("W beat changed, tag %0d", item.txn.tag));
          if (!item.orphan && item.handed_cycle != cycle && !flush_epoch)
            fail("W beat did not pass in the cycle of its handshake");
        end else if (flush_epoch) begin
          if (noc_req.w.strb != '0 || noc_req.w.data != '0) fail("flush filler beat not empty");
          seen_filler++;
        end else begin
          fail("unexpected W beat on the interconnect");
        end
      end
      if (noc_r_fire) begin
        if (!noc_r_shown) fail("R accepted that was not shown");
        if (noc_r_beats[0].last) noc_reads_open--;
        void'(noc_r_beats.pop_front());
        void'(noc_r_due.pop_front());
        noc_r_shown = 1'b0;
        if (!flush_epoch && !source_in_reset && !r_fire) fail("R taken without the source");
      end
      if (noc_b_fire) begin
        if (!noc_b_shown) fail("B accepted that was not shown");
        void'(noc_b_beats.pop_front());
        void'(noc_b_due.pop_front());
        noc_b_shown = 1'b0;
        foreach (noc_writes[i]) begin
          if (!noc_writes[i].answered && noc_writes[i].scheduled) begin
            noc_writes[i].answered = 1'b1;
            break;
          end
        end
        while (noc_writes.size() != 0 && noc_writes[0].answered) void'(noc_writes.pop_front());
        if (!flush_epoch && !source_in_reset && !b_fire) fail("B taken without the source");
      end
      if ((source_in_reset || flush_epoch) && ((noc_rsp.r_valid && !noc_req.r_ready) ||
                                               (noc_rsp.b_valid && !noc_req.b_ready)))
        fail("response not sunk during a flush");

      // Window accesses shown to the control units
      if (stub_busy && stub_answered && cycle > stub_answer_cycle) begin
        if (win_req.valid && win_req.op == stub_op)
          fail("window access still shown after its answer");
        stub_busy = 1'b0;
      end
      if (stub_busy && !win_req.valid) stub_busy = 1'b0;
      if (source_in_reset && cycle > flush_started && win_req.valid)
        fail("window access still shown during a flush");
      if (win_req.valid && !stub_busy && !source_in_reset) begin
        stub_busy = 1'b1;
        stub_answered = 1'b0;
        stub_op = win_req.op;
        stub_wait = rng.chance(30) ? rng.below(20) : rng.below(3);
        if (win_req.op == WIN_JOIN || win_req.op == WIN_EXIT) txn = local_read;
        else txn = local_writes.size() != 0 ? local_writes[0] : null;
        stub_txn = txn;
        if (txn == null) begin
          fail("window access shown that the source never sent");
        end else begin
          if (txn.op != win_req.op) fail("window access shown with the wrong operation");
          if (txn.write && win_req.data != txn.word) fail("window write data wrong");
          if (!txn.shown) begin
            txn.shown = 1'b1;
            txn.shown_cycle = cycle;
            if (cycle < txn.handed_cycle + 1) fail("window access shown too early");
          end
        end
      end else if (stub_busy && stub_wait != 0) begin
        stub_wait--;
      end

      // Parity errors follow a bad beat by one cycle
      if (err_parity != parity_expect) fail("outgoing parity flag wrong");
      // A bad AW in the firewall stage's decide slot is flagged in every cycle it stays there
      parity_next = (noc_req.ar_valid && is_bad_ax(noc_req.ar)) ||
          (noc_req.aw_valid && is_bad_ax(noc_req.aw)) || (noc_req.w_valid && is_bad_w(noc_req.w)) ||
          is_bad_ax(u_dut.u_fw_stage.out_ax_o);
      parity_expect = parity_next;
      if (err_fw_copy && !fw_copy_forced) fail("firewall copy error without a fault");
      if (err_fw_parity) fail("active set parity error without a fault");

      if (err_parity) seen_parity++;
      if (noc_ar_new && !noc_rsp.ar_ready) seen_stall[0]++;
      if (noc_aw_new && !noc_rsp.aw_ready) seen_stall[1]++;
      if (noc_w_new && !noc_rsp.w_ready) seen_stall[2]++;

      // Next cycle's stall state
      noc_ar_wait = noc_req.ar_valid && !noc_rsp.ar_ready;
      noc_aw_wait = noc_req.aw_valid && !noc_rsp.aw_ready;
      noc_w_wait  = noc_req.w_valid && !noc_rsp.w_ready;
      noc_ar_last = noc_req.ar;
      noc_aw_last = noc_req.aw;
      noc_w_last  = noc_req.w;
      if (flush_epoch && !source_in_reset && noc_idle() && !stat.busy) flush_epoch = 1'b0;
    end
    cycle++;
  end

  // Test steps, taken just after the falling edge once the drivers have run
  task automatic step(int unsigned count = 1);
    repeat (count) begin
      @(negedge clk);
      #1;
    end
  endtask

  function automatic bit all_done();
    return source_ar_queue.size() == 0 && source_aw_queue.size() == 0 &&
        source_w_queue.size() == 0 && source_ar == null && source_aw == null && source_w == null &&
        expect_r.size() == 0 && expect_b.size() == 0 && noc_idle() && !stat.busy;
  endfunction

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (!all_done() && waited < DRAIN_CYCLES) begin
      step();
      waited++;
    end
    if (!all_done())
      fail($sformatf(
           "no drain: ar %0d aw %0d w %0d, r %0d b %0d, noc idle %0d, busy %0d",
           source_ar_queue.size(),
           source_aw_queue.size(),
           source_w_queue.size(),
           expect_r.size(),
           expect_b.size(),
           noc_idle(),
           stat.busy
           ));
  endtask

  task automatic set_mode(port_mode_e mode, logic [1:0] lock_value);
    ctrl.hold = 1'b1;
    step();
    ctrl.mode = mode;
    lock = lock_value;
    model_mode = mode;
    model_lock = lock_value;
    stimulus_on_vote = mode == PORT_VOTED;
    step();
    ctrl.hold = 1'b0;
  endtask

  task automatic default_settings();
    p_source_valid = 70;
    p_source_ready = 70;
    p_noc_ready = 70;
    response_delay = 6;
    force_aw_ready = -1;
    force_w_ready = -1;
    force_ar_ready = -1;
    noc_withhold = 1'b0;
    w_first = 1'b1;
    w_dropped = 1'b0;
    aw_lag = 70;
    join_hold = 1'b0;
    answer_hold = 1'b0;
    answer_noise = 1'b1;
    check_fw_latency = 1'b0;
    source_junk = 1'b0;
  endtask

  task automatic random_regions();
    fw_set = '0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      fw_set.region[r].base = granule_t'(rng.next());
      fw_set.region[r].limit = fw_set.region[r].base + granule_t'(rng.below(64));
      fw_set.region[r].enable = rng.chance(25);
      fw_set.parity[r] = fw_region_parity(fw_set.region[r]);
    end
    fw_set.region[0].enable = 1'b1;
    fw_set.parity[0] = fw_region_parity(fw_set.region[0]);
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors_at_start = errors;
    default_settings();
  endtask

  task automatic end_test();
    drain();
    if (errors == test_errors_at_start) begin
      tests_passed++;
      $display("tb: %s passed", test_name);
    end else begin
      tests_failed++;
      $display("tb: %s FAILED (%0d errors)", test_name, errors - test_errors_at_start);
    end
  endtask

  task automatic random_traffic(int unsigned count, int unsigned percent_window);
    for (int unsigned i = 0; i < count && !stop_traffic; i++) begin
      while (source_ar_queue.size() + source_aw_queue.size() > 6 && !stop_traffic) step();
      if (stop_traffic) break;
      add_random(percent_window);
      if (rng.chance(30)) step(rng.below(3));
    end
  endtask

  // A source in reset forgets what it had pending, while its stalled beats stay owed
  task automatic flush_source(int unsigned cycles, bit junk);
    w_item   item;
    port_txn txn;
    ctrl.flush = 1'b1;
    source_in_reset = 1'b1;
    source_junk = junk;
    stop_traffic = 1'b0;
    flush_epoch = 1'b1;
    flush_started = cycle;
    source_ar_queue.delete();
    source_aw_queue.delete();
    source_w_queue.delete();
    source_ar = null;
    source_aw = null;
    source_w  = null;
    expect_r.delete();
    expect_r_beat = 0;
    expect_b.delete();
    local_read = null;
    local_writes.delete();
    expect_noc_ar.delete();
    expect_noc_aw.delete();
    expect_noc_w.delete();
    if (noc_ar_wait) begin
      txn = new();
      txn.ax = noc_ar_last;
      txn.dest = DEST_NOC;
      expect_noc_ar.push_back(txn);
    end
    if (noc_aw_wait) begin
      txn = new();
      txn.ax = noc_aw_last;
      txn.dest = DEST_NOC;
      expect_noc_aw.push_back(txn);
    end
    seen_orphan += int'(noc_ar_wait) + int'(noc_aw_wait) + int'(noc_w_wait);
    if (noc_w_wait) begin
      item = new();
      item.beat = noc_w_last;
      item.orphan = 1'b1;
      expect_noc_w.push_back(item);
    end
    step(cycles);
    ctrl.flush = 1'b0;
    source_in_reset = 1'b0;
    source_junk = 1'b0;
  endtask

  // Tests
  task automatic test_random(port_mode_e mode, logic [1:0] lock_value, int unsigned count);
    set_mode(mode, lock_value);
    random_traffic(count, 15);
  endtask

  task automatic test_latency();
    port_txn txn;
    set_mode(PORT_FREE, 2'b01);
    force_aw_ready = 1;
    force_w_ready = 1;
    force_ar_ready = 1;
    p_source_valid = 100;
    w_first = 1'b0;
    check_fw_latency = 1'b1;
    for (int i = 0; i < 8; i++) begin
      txn = add_write(make_ax(0, 1'b0), 0);
      drain();
    end
    check_fw_latency = 1'b0;

    // A read is on the interconnect in the cycle the source shows it
    for (int i = 0; i < 8; i++) begin
      txn = add_read(make_ax(0, 1'b0));
      step();
      if (!(core_req.ar_valid && noc_req.ar_valid && noc_req.ar == core_req.ar))
        fail("free read not passed through at once");
      drain();
    end
    set_mode(PORT_PAIR, 2'b10);
    for (int i = 0; i < 8; i++) begin
      txn = add_write(make_ax(0, 1'b0), 0);
      step();
      if (!(core_req.aw_valid && noc_req.aw_valid && noc_req.aw == core_req.aw))
        fail("locked write not passed through at once");
      drain();
    end
  endtask

  task automatic test_refused_then_allowed();
    axi_ax_t first;
    axi_ax_t second;
    set_mode(PORT_FREE, 2'b01);
    response_delay = 0;
    p_source_valid = 100;
    p_source_ready = 100;
    p_noc_ready = 100;
    for (int i = 0; i < 6; i++) begin
      first = make_ax(1, 1'b0);
      first.id = 6'd2;
      first.len = 8'(i % 3);
      second = make_ax(0, 1'b0);
      second.id = 6'd2;
      void'(add_write(first, 0));
      void'(add_write(second, 0));
      if (i % 2 == 1) void'(add_write(second, 0));
      drain();
    end
  endtask

  task automatic test_w_first();
    port_txn txn;
    for (int m = 0; m < 2; m++) begin
      set_mode(m == 0 ? PORT_FREE : PORT_PAIR, m == 0 ? 2'b01 : 2'b10);
      for (int i = 0; i < 12; i++) begin
        // W beats shown several cycles ahead of their AW
        txn = add_write(make_ax(i % 3 == 0 ? 2 : (i % 3 == 1 ? 1 : 0), i % 2 == 0), 2 + (i % 2));
        void'(source_aw_queue.pop_back());
        step(3 + rng.below(6));
        source_aw_queue.push_back(txn);
        void'(add_write(make_ax(0, 1'b0), 0));
        drain();
      end
    end
  endtask

  // A locally answered access counts toward the limit, so the window access that follows
  // the last interconnect request must wait for a response
  function automatic axi_ax_t window_ax(logic [11:0] offset);
    axi_ax_t ax;
    ax = make_ax(2, 1'b1);
    ax.addr[11:0] = offset;
    ax.size = 3'd3;
    return ax;
  endfunction

  task automatic test_limits(port_mode_e mode, logic [1:0] lock_value);
    int unsigned noc_before;
    int unsigned source_before;
    set_mode(mode, lock_value);
    force_ar_ready = 1;
    force_aw_ready = 1;
    force_w_ready  = 1;
    p_source_valid = 100;

    // Reads
    for (int round = 0; round < 2; round++) begin
      noc_withhold  = 1'b1;
      noc_before    = noc_ar_count;
      source_before = source_ar_count;
      for (int i = 0; i < MAX_OUTSTANDING + 4; i++) begin
        if (round == 1 && i == MAX_OUTSTANDING) void'(add_read(window_ax(WIN_OFS_STATUS)));
        else void'(add_read(make_ax(0, 1'b0)));
      end
      step(80);
      if (source_ar_count - source_before != MAX_OUTSTANDING)
        fail($sformatf(
             "%0d reads taken, limit %0d", source_ar_count - source_before, MAX_OUTSTANDING));
      if (noc_ar_count - noc_before != MAX_OUTSTANDING)
        fail($sformatf(
             "%0d reads at the interconnect, limit %0d", noc_ar_count - noc_before, MAX_OUTSTANDING
             ));
      if (stat.busy != 1'b1) fail("port not busy with reads outstanding");
      noc_withhold = 1'b0;
      drain();
    end

    // Writes, the last one a write to a read-only window word
    for (int round = 0; round < 2; round++) begin
      noc_withhold  = 1'b1;
      noc_before    = noc_aw_count;
      source_before = source_aw_count;
      for (int i = 0; i < MAX_OUTSTANDING + 4; i++) begin
        if (round == 1 && i == MAX_OUTSTANDING) void'(add_write(window_ax(WIN_OFS_STATUS), 0));
        else void'(add_write(make_ax(0, 1'b0), 0));
      end
      step(200);
      if (source_aw_count - source_before != MAX_OUTSTANDING)
        fail($sformatf(
             "%0d writes taken, limit %0d", source_aw_count - source_before, MAX_OUTSTANDING));
      if (noc_aw_count - noc_before != MAX_OUTSTANDING)
        fail($sformatf(
             "%0d writes at the interconnect, limit %0d", noc_aw_count - noc_before, MAX_OUTSTANDING
             ));
      noc_withhold = 1'b0;
      drain();
    end

    // A local answer held behind 15 interconnect reads is the 16th
    noc_withhold  = 1'b1;
    source_before = source_ar_count;
    for (int i = 0; i < MAX_OUTSTANDING - 1; i++) void'(add_read(make_ax(0, 1'b0)));
    void'(add_read(window_ax(WIN_OFS_STATUS)));
    void'(add_read(make_ax(0, 1'b0)));
    step(80);
    if (source_ar_count - source_before != MAX_OUTSTANDING)
      fail($sformatf(
           "%0d reads taken with a local answer pending, expected %0d",
           source_ar_count - source_before,
           MAX_OUTSTANDING
           ));
    noc_withhold = 1'b0;
  endtask

  task automatic test_window_answers();
    port_txn txn;
    axi_ax_t ax;
    set_mode(PORT_FREE, 2'b01);
    p_source_valid = 100;

    // JOIN arrives one cycle after its handshake and stays shown until answered
    for (int i = 0; i < 4; i++) begin
      ax = make_ax(2, 1'b1);
      ax.addr[11:0] = 12'h000 | 12'(rng.below(8));
      txn = add_read(ax);
      drain();
      if (!txn.shown || txn.shown_cycle != txn.handed_cycle + 1)
        fail("JOIN not shown one cycle after its handshake");
    end

    // A held JOIN blocks later reads until it is cleared
    join_hold = 1'b1;
    ax = make_ax(2, 1'b1);
    ax.addr[11:0] = 12'h000;
    txn = add_read(ax);
    void'(add_read(make_ax(0, 1'b0)));
    void'(add_write(make_ax(0, 1'b0), 0));
    step(60);
    if (source_ar_count == 0 || local_read != txn) fail("held JOIN not pending");
    if (source_ar == null) fail("read behind a held JOIN was taken");
    if (!stat.read_hold) fail("read hold not reported");
    ctrl.clear = 1'b1;
    expect_r.delete(expect_r.size() - 1);
    local_read = null;
    step();
    ctrl.clear = 1'b0;
    join_hold  = 1'b0;
    drain();

    // Every window word, legal and not, read and written
    for (int i = 0; i < 48; i++) begin
      ax = make_ax(2, i % 4 != 3);
      ax.addr[11:0] = {9'(i % 6), i % 5 == 4 ? 3'(rng.below(8)) : 3'd0};
      if (i % 2 == 0) void'(add_read(ax));
      else void'(add_write(ax, 1 + i % 4));
      if (i % 6 == 5) drain();
    end
  endtask

  // A window read taken while a window write waits for its answer must queue behind the
  // write. The stand-ins withhold every answer until the read has been taken, so that the
  // write is still presented when the read arrives.
  task automatic test_write_presented_first();
    port_txn write_txn;
    port_txn read_txn;
    axi_ax_t ax;
    int unsigned waited;
    int unsigned held;
    int unsigned hold_cycles;
    bit taken_over;
    set_mode(PORT_FREE, 2'b01);
    p_source_valid = 100;
    p_source_ready = 100;
    for (int i = 0; i < 8; i++) begin
      answer_hold = 1'b1;

      // REQUEST or SELFTEST, presented and left waiting
      ax = make_ax(2, 1'b1);
      ax.addr[11:0] = {i % 2 == 0 ? 9'h002 : 9'h004, 3'(rng.below(8))};
      write_txn = add_write(ax, i < 4 ? 2 : 3);
      waited = 0;
      while (!write_txn.shown && waited < 40) begin
        step();
        waited++;
      end
      if (!write_txn.shown) begin
        fail("window write not presented");
        answer_hold = 1'b0;
        drain();
        continue;
      end

      // JOIN or EXIT behind it
      ax = make_ax(2, 1'b1);
      ax.addr[11:0] = {(i / 2) % 2 == 0 ? 9'h000 : 9'h001, 3'(rng.below(8))};
      read_txn = add_read(ax);

      // The write keeps the presentation while the read waits at the port
      waited = 0;
      held = 0;
      hold_cycles = 4 + rng.below(12);
      taken_over = 1'b0;
      while (held < hold_cycles && waited < 60 && !taken_over) begin
        step();
        waited++;
        if (read_txn.handed) held++;
        if (!(win_req.valid && win_req.op == write_txn.op && win_req.data == write_txn.word)) begin
          fail($sformatf(
               "unanswered %s presentation replaced by %s (valid %0d)",
               write_txn.op.name(),
               win_req.op.name(),
               win_req.valid
               ));
          taken_over = 1'b1;
        end
      end
      if (!read_txn.handed) fail("window read not taken while a window write waited");
      if (read_txn.shown) fail("window read presented ahead of the waiting write");

      // Write answered first, then the read is presented and answered
      answer_hold = 1'b0;
      drain();
      if (!write_txn.decided || !read_txn.decided) begin
        fail("window access never answered by the control unit");
      end else begin
        if (!read_txn.shown || read_txn.shown_cycle <= write_txn.decided_cycle)
          fail("window read presented before the write was answered");
        if (read_txn.decided_cycle <= write_txn.decided_cycle)
          fail("window read answered before the write");
      end
      if (!write_txn.answered || !read_txn.answered ||
          read_txn.answered_cycle <= write_txn.answered_cycle)
        fail("source did not get the write answer ahead of the read answer");
    end
  endtask

  task automatic test_ordering();
    set_mode(PORT_PAIR, 2'b10);
    response_delay = 40;
    for (int i = 0; i < 6; i++) begin
      repeat (3) void'(add_read(make_ax(0, 1'b0)));
      void'(add_read(make_ax(2, 1'b1)));
      repeat (2) void'(add_read(make_ax(0, 1'b0)));
      repeat (3) void'(add_write(make_ax(0, 1'b0), 0));
      void'(add_write(make_ax(2, 1'b1), 2));
      void'(add_write(make_ax(0, 1'b0), 0));
      drain();
    end
  endtask

  task automatic test_stalled_flush(port_mode_e mode, logic [1:0] lock_value, bit junk);
    axi_ax_t ax;
    int unsigned waited;
    set_mode(mode, lock_value);
    p_source_valid = 100;
    aw_lag = 0;
    force_aw_ready = 0;
    force_ar_ready = 0;
    force_w_ready = 1;
    ax = make_ax(0, 1'b0);
    ax.len = 8'd3;
    void'(add_write(ax, 0));
    void'(add_read(make_ax(0, 1'b0)));

    // AWREADY held low with the first W beat taken, then the next beat stalled too
    waited = 0;
    while ((noc_writes.size() == 0 || noc_writes[0].beats == 0) && waited < 40) begin
      step();
      waited++;
    end
    force_w_ready = 0;
    step(2);
    if (!noc_aw_wait || !noc_w_wait || !noc_ar_wait)
      fail($sformatf(
           "beats not stalled before the flush: AW %0d W %0d AR %0d, waited %0d",
           noc_aw_wait,
           noc_w_wait,
           noc_ar_wait,
           waited
           ));
    flush_source(4 + rng.below(6), junk);
    force_aw_ready = -1;
    force_ar_ready = -1;
    force_w_ready  = -1;
    step(30);
    random_traffic(20, 10);
  endtask

  task automatic test_stalled_hold();
    axi_ax_t ax;
    set_mode(PORT_PAIR, 2'b10);
    p_source_valid = 100;
    force_aw_ready = 0;
    force_ar_ready = 0;
    force_w_ready = 1;
    ax = make_ax(0, 1'b0);
    ax.len = 8'd2;
    void'(add_write(ax, 0));
    void'(add_read(make_ax(0, 1'b0)));
    step(3);
    ctrl.hold = 1'b1;
    step(5);
    force_aw_ready = -1;
    force_ar_ready = -1;
    step(20);
    ctrl.hold = 1'b0;
    force_w_ready = -1;
  endtask

  // A locked AW stalls on the interconnect, then the bypass turns off (mode to free, or a lock
  // rail fault) before the copy is taken. The source must see AWREADY only with that handshake
  // and the AW must leave once, with its W beats routed by the entry made at first show.
  task automatic test_stalled_bypass_off(port_mode_e mode, bit rails);
    axi_ax_t ax;
    port_txn txn;
    int unsigned waited;
    set_mode(mode, 2'b10);
    p_source_valid = 100;
    aw_lag = 0;
    force_aw_ready = 0;
    force_w_ready = 1;
    do begin
      ax = make_ax(0, 1'b0);
      ax.len = 8'd2;
      txn = add_write(ax, 0);
      if (txn.dest != DEST_NOC) begin
        void'(source_aw_queue.pop_back());
        repeat (3) void'(source_w_queue.pop_back());
      end
    end while (txn.dest != DEST_NOC);

    // First show in bypass, left waiting
    waited = 0;
    while (!noc_aw_wait && waited < 40) begin
      step();
      waited++;
    end
    if (!noc_aw_wait || txn.handed) begin
      fail("locked AW not stalled on the interconnect");
      force_aw_ready = -1;
      force_w_ready  = -1;
      return;
    end
    step(1 + rng.below(3));

    // Bypass off under the waiting copy
    if (rails) begin
      lock = rng.chance(50) ? 2'b01 : (rng.chance(50) ? 2'b11 : 2'b00);
      model_lock = lock;
    end else begin
      ctrl.mode  = PORT_FREE;
      model_mode = PORT_FREE;
    end
    step(4 + rng.below(8));
    if (txn.handed) fail("source saw AWREADY while its AW still waited on the interconnect");
    if (!noc_aw_wait) fail("waiting AW left the interconnect");

    // Taken by the interconnect, answered to the source in the same cycle
    force_aw_ready = 1;
    waited = 0;
    while (noc_aw_wait && waited < 10) begin
      step();
      waited++;
    end
    if (noc_aw_wait) fail("waiting AW never taken");
    else if (!txn.handed || txn.handed_cycle != cycle - 1)
      fail("source AW handshake not in the cycle the interconnect took the copy");
    force_aw_ready = -1;
    force_w_ready  = -1;
  endtask

  // The source drops a stalled W beat without a flush and then shows the next one. The copy
  // still owes the dropped beat to the interconnect, but its handshake belongs to nobody, so
  // the next beat must wait and leave on its own.
  task automatic test_dropped_w(port_mode_e mode, logic [1:0] lock_value);
    axi_ax_t ax;
    port_txn txn;
    w_item orphan;
    int unsigned waited;
    set_mode(mode, lock_value);
    p_source_valid = 100;
    w_first = 1'b0;
    force_aw_ready = 1;
    force_w_ready = 0;
    do begin
      ax = make_ax(0, 1'b0);
      ax.len = 8'd1;
      txn = add_write(ax, 0);
      if (txn.dest != DEST_NOC) begin
        void'(source_aw_queue.pop_back());
        repeat (2) void'(source_w_queue.pop_back());
      end
    end while (txn.dest != DEST_NOC);

    // First beat stalled on the interconnect
    waited = 0;
    while (!noc_w_wait && waited < 40) begin
      step();
      waited++;
    end
    if (!noc_w_wait || source_w == null || source_w.index != 0) begin
      fail("first W beat not stalled on the interconnect");
      force_w_ready = -1;
      return;
    end

    // Dropped for two cycles, the interconnect still gets it from the copy. The bound checker
    // holds the source to AXI, so its W stability check is off while we break the rule.
    $assertoff(0, u_dut.u_pdl_port_checker.source_w_stable);
    orphan = new();
    orphan.txn = txn;
    orphan.beat = source_w.beat;
    orphan.orphan = 1'b1;
    expect_noc_w.push_back(orphan);
    source_w  = null;
    w_dropped = 1'b1;
    step(2);

    // The second beat waits beside the copy, then the interconnect takes the copy
    w_dropped = 1'b0;
    step(3);
    if (source_w == null || source_w.index != 1) fail("second W beat not shown");
    force_w_ready = 1;
    step(2);
    if (source_w == null) fail("second W beat taken with the copy of the dropped one");
    $asserton(0, u_dut.u_pdl_port_checker.source_w_stable);
    force_aw_ready = -1;
    force_w_ready  = -1;
  endtask

  task automatic test_random_flush(port_mode_e mode, logic [1:0] lock_value);
    set_mode(mode, lock_value);
    for (int i = 0; i < 6; i++) begin
      stop_traffic = 1'b0;
      fork
        random_traffic(40, 10);
        begin
          step(20 + rng.below(60));
          stop_traffic = 1'b1;
        end
      join
      flush_source(1 + rng.below(8), rng.chance(50));
      step(rng.below(4));
      random_traffic(10, 10);
      drain();
    end
  endtask

  task automatic test_hold_random(port_mode_e mode, logic [1:0] lock_value);
    set_mode(mode, lock_value);
    fork
      random_traffic(200, 10);
      begin
        repeat (40) begin
          step(1 + rng.below(40));
          ctrl.hold = 1'b1;
          step(1 + rng.below(15));
          ctrl.hold = 1'b0;
        end
      end
    join
  endtask

  task automatic test_quiet();
    int unsigned ar_before;
    int unsigned aw_before;
    set_mode(PORT_QUIET, 2'b01);
    model_mode = PORT_FREE;
    stimulus_on_vote = 1'b0;
    ar_before = source_ar_count;
    aw_before = source_aw_count;
    for (int i = 0; i < 6; i++) add_random(10);
    step(100);
    if (source_ar_count != ar_before || source_aw_count != aw_before)
      fail("quiet port took a request");
    set_mode(PORT_FREE, 2'b01);
  endtask

  task automatic test_voted_absent();
    int unsigned ar_before;
    int unsigned aw_before;
    set_mode(PORT_VOTED, 2'b10);
    ar_before = source_ar_count;
    aw_before = source_aw_count;
    for (int i = 0; i < 6; i++) add_random(10);
    step(100);
    if (source_ar_count != ar_before || source_aw_count != aw_before)
      fail("voted source taken on a port without a voted path");
    source_ar_queue.delete();
    source_aw_queue.delete();
    source_w_queue.delete();
    source_ar = null;
    source_aw = null;
    source_w  = null;
    set_mode(PORT_FREE, 2'b01);
  endtask

  task automatic test_parity();
    port_txn txn;
    axi_ax_t ax;
    for (int m = 0; m < 2; m++) begin
      set_mode(m == 0 ? PORT_FREE : PORT_PAIR, m == 0 ? 2'b01 : 2'b10);
      for (int i = 0; i < 6; i++) begin
        ax = make_ax(0, 1'b0);
        if (i % 3 == 0) begin
          txn = add_read(ax);
          txn.bad_ax_parity = 1'b1;
          bad_ax.push_back(ax);
        end else if (i % 3 == 1) begin
          txn = add_write(ax, 0);
          txn.bad_ax_parity = 1'b1;
          bad_ax.push_back(ax);
        end else begin
          txn = add_write(ax, 0);
          txn.bad_w_parity = 1'b1;
          foreach (txn.beats[b]) bad_w.push_back(txn.beats[b]);
        end
        drain();
      end
    end
  endtask

  // The stage's busy flag forced against the port's own count of AWs in the stage, both ways.
  // The bound checker states the same rule, so it is off while the flag is forced.
  task automatic test_fw_occupancy();
    set_mode(PORT_FREE, 2'b01);
    drain();
    fw_copy_forced = 1'b1;
    $assertoff(0, tb.u_dut);
    force u_dut.u_fw_stage.busy_o = 1'b1;
    step(2);
    if (!err_fw_copy) fail("busy stage without an AW not flagged");
    release u_dut.u_fw_stage.busy_o;
    step(2);
    if (err_fw_copy) fail("occupancy error after the busy fault was removed");
    force_aw_ready = 0;
    void'(add_write(make_ax(0, 1'b0), 0));
    while (!u_dut.fw_busy) step();
    force u_dut.u_fw_stage.busy_o = 1'b0;
    step(2);
    if (!err_fw_copy) fail("idle stage holding an AW not flagged");
    release u_dut.u_fw_stage.busy_o;
    step(2);
    if (err_fw_copy) fail("occupancy error after the idle fault was removed");
    $asserton(0, tb.u_dut);
    fw_copy_forced = 1'b0;
    force_aw_ready = -1;
    drain();
  endtask

  // A stuck decision flop in either copy refuses the write and raises the copy error
  task automatic test_fw_copy();
    set_mode(PORT_FREE, 2'b01);
    for (int phase = 0; phase < 3; phase++) begin
      fw_copy_forced = 1'b1;
      case (phase)
        0: force u_dut.u_fw_stage.u_decision_true.decision_o = 1'b0;
        1: force u_dut.u_fw_stage.u_decision_complement.decision_o = 1'b1;
        default: force u_dut.u_fw_stage.u_decision_complement.decision_o = 1'b0;
      endcase
      model_refuse_all = phase != 2;
      for (int i = 0; i < 8; i++) void'(add_write(make_ax(phase == 2 ? i % 2 : 0, 1'b0), 0));
      drain();
      model_refuse_all = 1'b0;
      if (phase != 2 && !err_fw_copy) fail("firewall copy error not flagged");
      case (phase)
        0: release u_dut.u_fw_stage.u_decision_true.decision_o;
        default: release u_dut.u_fw_stage.u_decision_complement.decision_o;
      endcase
      step();
      if (err_fw_copy) fail("firewall copy error after the fault was removed");
      fw_copy_forced = 1'b0;
      void'(add_write(make_ax(0, 1'b0), 0));
      drain();
    end
  endtask

  // Each control and STATUS bit flipped on its way into the port for one cycle, behind the
  // parity of the unflipped word. The port is idle, so only the error may follow. Mode, flush
  // and clear would move the port, so they are flipped in the parity's copy instead.
  task automatic test_ctrl_parity(port_mode_e mode, logic [1:0] lock_value);
    localparam int unsigned CTRL_BITS = $bits(port_ctrl_t);
    localparam int unsigned WORD_BITS = CTRL_BITS + $bits(win_status_t);
    int unsigned flagged;
    port_ctrl_t hold_only;
    hold_only = '0;
    hold_only.hold = 1'b1;
    set_mode(mode, lock_value);
    drain();
    $assertoff(0, tb.u_dut);
    ctrl_copy_planted = 1'b1;
    flagged = 0;
    for (int unsigned word_bit = 0; word_bit < WORD_BITS; word_bit++) begin
      status = win_status_t'({rng.next(), rng.next()});
      if (word_bit >= CTRL_BITS) status_flip[word_bit-CTRL_BITS] = 1'b1;
      else if (port_ctrl_t'(1 << word_bit) == hold_only)
        ctrl_flip[word_bit] = 1'b1;
      else parity_flip[word_bit] = 1'b1;
      step();
      ctrl_flip = '0;
      parity_flip = '0;
      status_flip = '0;
      if (err_ctrl_copy) flagged++;
      else fail($sformatf("control word bit %0d flipped without a parity error", word_bit));
      step();
      if (err_ctrl_copy) fail("control parity error after the flip was removed");
      step(4);
    end
    ctrl_copy_planted = 1'b0;
    $asserton(0, tb.u_dut);
    $display("tb: %0d of %0d control word bits flagged", flagged, WORD_BITS);
    drain();
  endtask

  // An EXIT answer reaches the port under each of the four states of the answer hold rails.
  // Either rail asking for the hold keeps it back in a locked mode, and rails that agree raise
  // the control copy error one cycle later in every mode.
  task automatic test_hold_rails(port_mode_e mode, logic [1:0] lock_value);
    set_mode(mode, lock_value);
    p_source_ready = 100;
    drain();
    ctrl_copy_planted = 1'b1;
    for (int unsigned rails = 0; rails < 4; rails++) begin
      port_txn read_txn;
      axi_ax_t ax;
      int unsigned waited;
      bit held;
      bit disagree;
      {gate_hold, gate_hold_n} = 2'(rails);
      held = mode != PORT_FREE && (gate_hold || !gate_hold_n);
      disagree = gate_hold == gate_hold_n;
      step();

      ax = make_ax(2, 1'b1);
      ax.addr[11:0] = {9'h001, 3'd0};
      read_txn = add_read(ax);
      waited = 0;
      while (!u_dut.local_read_select && waited < 60) begin
        if (err_ctrl_copy != disagree) begin
          fail($sformatf("hold rails %b: control copy error %0d", 2'(rails), err_ctrl_copy));
        end
        step();
        waited++;
      end
      if (!u_dut.local_read_select) fail("EXIT answer never selected at the port");

      // Answer presented at once, or held for as long as the rails ask
      for (int unsigned cycle_held = 0; cycle_held < 6; cycle_held++) begin
        if (core_rsp.r_valid == held) begin
          fail($sformatf("hold rails %b, mode %s: R valid %0d", 2'(rails), mode.name(),
                         core_rsp.r_valid));
        end
        if (err_ctrl_copy != disagree) begin
          fail($sformatf("hold rails %b: control copy error %0d", 2'(rails), err_ctrl_copy));
        end
        if (!held) break;
        step();
      end
      if (held && read_txn.answered) fail("EXIT answer taken while held");

      {gate_hold, gate_hold_n} = 2'b01;
      step();
      if (err_ctrl_copy) fail("control copy error after the rails were restored");
      drain();
      if (!read_txn.answered) fail("EXIT answer not delivered after the hold");
    end
    ctrl_copy_planted = 1'b0;
  endtask

  // WIN_BASE moves in the cycles after a free write's handover, while the write waits in the
  // firewall stage. The write keeps the decode of its handover, whether the move takes its
  // address into the window or out of it.
  task automatic test_win_base_move();
    port_txn txn;
    axi_ax_t ax;
    granule_t old_base;
    granule_t new_base;
    int unsigned waited;
    set_mode(PORT_FREE, 2'b01);
    fw_set = '0;
    p_source_valid = 100;
    p_noc_ready = 100;
    for (int i = 0; i < 12; i++) begin
      old_base = win_base;
      new_base = old_base ^ granule_t'(1 + rng.below(255));
      ax = make_ax(2, 1'b1);
      ax.addr[39:12] = (i % 2 == 0) ? new_base : old_base;
      ax.addr[11:0] = WIN_OFS_REQUEST;
      txn = add_write(ax, 2);
      waited = 0;
      while (!txn.handed && waited < 100) begin
        step();
        waited++;
      end
      if (!txn.handed) fail("write not taken");
      step(i % 3);
      win_base = new_base;
      drain();
      if (txn.dest != ((i % 2 == 0) ? DEST_NOC : DEST_WINDOW)) fail("write predicted wrongly");
    end
    random_regions();
  endtask

  // The join's reset step clears the port, held and drained, while its source is in warm
  // reset. A local write answer not yet taken is dropped, and so is a local write still
  // waiting for its data, together with its W routing entry.
  task automatic test_clear_drops_writes();
    port_txn txn;
    int unsigned waited;
    set_mode(PORT_FREE, 2'b01);
    p_source_valid = 100;

    // Answered, B not taken
    for (int i = 0; i < 4; i++) begin
      axi_ax_t ax;
      p_source_ready = 0;
      ax = make_ax(2, 1'b1);
      ax.addr[11:0] = (i % 2 == 0) ? WIN_OFS_REQUEST : WIN_OFS_STATUS;
      txn = add_write(ax, 2);
      waited = 0;
      while (!u_dut.local_write_select && waited < 100) begin
        step();
        waited++;
      end
      if (!u_dut.local_write_select) fail("local write answer not presented");
      clear_port(3);
      expect_b.delete();
      local_writes.delete();
      p_source_ready = 100;
      step(20);
      if (stat.write_hold) fail("write hold after the clear");
      drain();
    end

    // Waiting for its data, then a write to the interconnect whose W must not be swallowed
    w_first = 1'b0;
    for (int i = 0; i < 4; i++) begin
      axi_ax_t ax;
      w_dropped = 1'b1;
      ax = make_ax(2, 1'b1);
      ax.addr[11:0] = WIN_OFS_REQUEST;
      txn = add_write(ax, 2);
      waited = 0;
      while (!u_dut.local_write_busy && waited < 100) begin
        step();
        waited++;
      end
      if (!u_dut.local_write_busy) fail("local write not taken");
      clear_port(3);
      expect_b.delete();
      local_writes.delete();
      source_w_queue.delete();
      source_w  = null;
      w_dropped = 1'b0;
      void'(add_write(make_ax(0, 1'b0), 0));
      drain();
    end
  endtask

  task automatic clear_port(int unsigned cycles);
    ctrl.hold  = 1'b1;
    ctrl.clear = 1'b1;
    step(cycles);
    ctrl.clear = 1'b0;
    ctrl.hold  = 1'b0;
  endtask

  task automatic test_refuse_all();
    set_mode(PORT_FREE, 2'b01);
    refuse_all = 1'b1;
    random_traffic(60, 10);
    drain();
    refuse_all = 1'b0;
    set_mode(PORT_PAIR, 2'b10);
    refuse_all = 1'b1;
    random_traffic(60, 10);
    drain();
    refuse_all = 1'b0;
  endtask

  task automatic test_soak();
    port_mode_e mode;
    logic [1:0] lock_value;
    for (int i = 0; i < 24; i++) begin
      case (rng.below(
          4
      ))
        0: mode = PORT_FREE;
        1: mode = PORT_PAIR;
        2: mode = VOTED_EN ? PORT_VOTED : PORT_PAIR;
        default: mode = PORT_FREE;
      endcase
      lock_value = rng.chance(80) ? (mode == PORT_FREE ? 2'b01 : 2'b10) : 2'(rng.below(4));
      set_mode(mode, lock_value);
      win_base = rng.chance(50) ? WIN_BASE_RESET : granule_t'(rng.next());
      status   = win_status_t'(rng.next());
      random_regions();
      p_noc_ready = 30 + rng.below(71);
      p_source_ready = 30 + rng.below(71);
      p_source_valid = 30 + rng.below(71);
      response_delay = rng.below(20);
      w_first = rng.chance(50);
      random_traffic(250, 10);
      if (rng.chance(40)) begin
        flush_source(1 + rng.below(6), rng.chance(50));
        random_traffic(30, 10);
      end
      drain();
    end
  endtask

  // Sequence
  initial begin
    logic [63:0] seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    $display("tb: port %0d, voted path %0d, seed %0d", PORT_INDEX, VOTED_EN, seed);
    cycle = 0;
    errors = 0;
    next_tag = 0;
    test_name = "reset";
    default_settings();
    ctrl = '{mode: PORT_FREE, hold: 1'b0, flush: 1'b0, clear: 1'b0};
    lock = 2'b01;
    model_mode = PORT_FREE;
    model_lock = 2'b01;
    win_base = WIN_BASE_RESET;
    status = win_status_t'(rng.next());
    refuse_all = 1'b0;
    model_refuse_all = 1'b0;
    stop_traffic = 1'b0;
    random_regions();
    stimulus_on_vote = 1'b0;
    source_in_reset = 1'b0;
    flush_epoch = 1'b0;
    fw_copy_forced = 1'b0;
    parity_expect = 1'b0;
    ctrl_flip = '0;
    parity_flip = '0;
    status_flip = '0;
    ctrl_copy_planted = 1'b0;

    // Valids and readys stay low in reset whatever both sides drive
    reset_junk = 1'b1;
    rst_n = 1'b0;
    begin_test("reset");
    step(10);
    reset_junk = 1'b0;
    step();
    rst_n = 1'b1;
    step(2);
    end_test();

    begin_test("free random");
    test_random(PORT_FREE, 2'b01, 300);
    end_test();

    begin_test("pair random");
    test_random(PORT_PAIR, 2'b10, 300);
    end_test();

    begin_test("pair with a broken lock pair");
    test_random(PORT_PAIR, 2'b11, 100);
    test_random(PORT_PAIR, 2'b00, 100);
    test_random(PORT_PAIR, 2'b01, 100);
    end_test();

    begin_test("voted source");
    if (VOTED_EN) test_random(PORT_VOTED, 2'b10, 300);
    else test_voted_absent();
    end_test();

    begin_test("quiet");
    test_quiet();
    end_test();

    begin_test("latency");
    test_latency();
    end_test();

    begin_test("refused then allowed, same ID");
    test_refused_then_allowed();
    end_test();

    begin_test("W ahead of AW");
    test_w_first();
    end_test();

    begin_test("outstanding limit, free");
    test_limits(PORT_FREE, 2'b01);
    end_test();

    begin_test("outstanding limit, pair");
    test_limits(PORT_PAIR, 2'b10);
    end_test();

    begin_test("window answers");
    test_window_answers();
    end_test();

    begin_test("window read behind a waiting window write");
    test_write_presented_first();
    end_test();

    begin_test("local answer ordering");
    test_ordering();
    end_test();

    begin_test("stalled AW, pair flush");
    test_stalled_flush(PORT_PAIR, 2'b10, 1'b0);
    end_test();

    begin_test("stalled AW, free flush");
    test_stalled_flush(PORT_FREE, 2'b01, 1'b1);
    end_test();

    if (VOTED_EN) begin
      begin_test("stalled AW, voted flush");
      test_stalled_flush(PORT_VOTED, 2'b10, 1'b1);
      end_test();
    end

    begin_test("stalled AW, exit hold");
    test_stalled_hold();
    end_test();

    begin_test("stalled AW, pair to free");
    test_stalled_bypass_off(PORT_PAIR, 1'b0);
    end_test();

    begin_test("stalled AW, pair lock rails");
    test_stalled_bypass_off(PORT_PAIR, 1'b1);
    end_test();

    if (VOTED_EN) begin
      begin_test("stalled AW, voted lock rails");
      test_stalled_bypass_off(PORT_VOTED, 1'b1);
      end_test();
    end

    begin_test("dropped W beat, pair");
    test_dropped_w(PORT_PAIR, 2'b10);
    end_test();

    begin_test("dropped W beat, free");
    test_dropped_w(PORT_FREE, 2'b01);
    end_test();

    begin_test("random flush, free");
    test_random_flush(PORT_FREE, 2'b01);
    end_test();

    begin_test("random flush, pair");
    test_random_flush(PORT_PAIR, 2'b10);
    end_test();

    begin_test("random hold, free");
    test_hold_random(PORT_FREE, 2'b01);
    end_test();

    begin_test("random hold, pair");
    test_hold_random(PORT_PAIR, 2'b10);
    end_test();

    begin_test("outgoing parity");
    test_parity();
    end_test();

    begin_test("firewall copy disagreement");
    test_fw_copy();
    end_test();

    begin_test("firewall stage occupancy");
    test_fw_occupancy();
    end_test();

    begin_test("control parity, free");
    test_ctrl_parity(PORT_FREE, 2'b01);
    end_test();

    begin_test("control parity, pair");
    test_ctrl_parity(PORT_PAIR, 2'b10);
    end_test();

    begin_test("answer hold rails, free");
    test_hold_rails(PORT_FREE, 2'b01);
    end_test();

    begin_test("answer hold rails, pair");
    test_hold_rails(PORT_PAIR, 2'b10);
    end_test();

    if (VOTED_EN) begin
      begin_test("answer hold rails, voted");
      test_hold_rails(PORT_VOTED, 2'b10);
      end_test();
    end

    begin_test("refuse all");
    test_refuse_all();
    end_test();

    begin_test("window base move behind a free write");
    test_win_base_move();
    end_test();

    begin_test("clear drops local write answers");
    test_clear_drops_writes();
    end_test();

    begin_test("soak");
    test_soak();
    end_test();

    // Scenarios the tests are meant to reach
    begin_test("scenario counts");
    $display("tb: stalls AR %0d AW %0d W %0d, orphan copies %0d, fillers %0d, refused %0d",
             seen_stall[0], seen_stall[1], seen_stall[2], seen_orphan, seen_filler, seen_refused);
    $display("tb: window JOIN %0d EXIT %0d REQUEST %0d STATUS %0d SELFTEST %0d ILLEGAL %0d",
             seen_window[WIN_JOIN], seen_window[WIN_EXIT], seen_window[WIN_REQUEST],
             seen_window[WIN_STATUS], seen_window[WIN_SELFTEST], seen_window[WIN_ILLEGAL]);
    $display("tb: W ahead of AW %0d, copies taken during hold %0d, parity flags %0d", seen_w_ahead,
             seen_hold_copy, seen_parity);
    if (seen_stall[0] == 0 || seen_stall[1] == 0 || seen_stall[2] == 0 || seen_orphan == 0 ||
        seen_filler == 0 || seen_refused == 0 || seen_w_ahead == 0 || seen_hold_copy == 0 ||
        seen_parity == 0)
      fail("a scenario was never reached");
    foreach (seen_window[op])
    if (seen_window[op] == 0) fail("a window operation was never answered");
    end_test();

    $display("tb: %0d cycles, %0d errors", cycle, errors);
    $display("port: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb: failures");
    $finish;
  end

endmodule
