// Unit testbench of the firewall region sets behind the register block, with a port's
// firewall stage deciding on the active set
module tb_pdl_firewall;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  `include "pdl_unit_harness.svh"
  `include "pdl_regs_harness.svh"

  logic boundary;
  logic group_exists;
  fw_set_t active;
  logic refuse_all;
  err_flags_t fw_err;

  pdl_firewall u_firewall (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .regs_fw_cfg_i        (cfg),
      .regs_fw_commit_i     (cmd.fw_commit),
      .seq_fw_boundary_i    (boundary),
      .seq_fw_group_exists_i(group_exists),
      .fw_active_o          (active),
      .fw_refuse_all_o      (refuse_all),
      .fw_stat_o            (fw_stat),
      .fw_err_o             (fw_err)
  );

  // Firewall stage of one free port
  logic stage_in_valid;
  logic stage_in_ready;
  axi_ax_t stage_in_ax;
  logic stage_out_valid;
  logic stage_out_ready;
  axi_ax_t stage_out_ax;
  // The parity and window side bands pass through and are checked by the port testbench
  /* verilator lint_off UNUSEDSIGNAL */
  ax_par_t stage_out_par;
  logic stage_out_window;
  logic stage_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stage_allow_t;
  logic stage_allow_c;
  logic stage_err_copy;
  logic stage_err_parity;

  pdl_fw_stage u_stage (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (1'b0),
      .in_valid_i     (stage_in_valid),
      .in_ready_o     (stage_in_ready),
      .in_ax_i        (stage_in_ax),
      .in_par_i       ('0),
      .in_window_i    (1'b0),
      .in_window_c_i  (1'b1),
      .out_valid_o    (stage_out_valid),
      .out_ready_i    (stage_out_ready),
      .out_ax_o       (stage_out_ax),
      .out_par_o      (stage_out_par),
      .out_window_o   (stage_out_window),
      .allow_t_o      (stage_allow_t),
      .allow_c_o      (stage_allow_c),
      .fw_active_i    (active),
      .fw_refuse_all_i(refuse_all),
      .busy_o         (stage_busy),
      .err_copy_o     (stage_err_copy),
      .err_parity_o   (stage_err_parity)
  );

  // Stage model
  // An AW is judged against the active set of the cycle after its handover, however long it
  // then waits. While the parity error refuses everything the decision is not predicted.
  typedef struct {
    axi_ax_t ax;
    int unsigned handed;
    bit allow;
    bit known;
  } stage_txn_t;

  stage_txn_t stage_queue[$];
  bit stage_judge_due = 0;
  bit stage_on = 0;
  int unsigned stage_checked = 0;
  int unsigned stage_refused = 0;
  int unsigned stage_held = 0;
  stage_txn_t stage_last;

  function automatic bit region_hit(fw_region_t [NUM_REGIONS-1:0] regions, granule_t granule);
    for (int region = 0; region < NUM_REGIONS; region++) begin
      if (regions[region].enable && granule >= regions[region].base
          && granule <= regions[region].limit) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // The stage flags a bad active set a cycle after it shows
  bit stage_parity_expect = 0;
  bit stage_fault = 0;
  bit stage_parity_on = 0;

  always @(posedge clk) begin
    if (rst_n && stage_parity_on) begin
      bit bad;
      bad = 0;
      for (int region = 0; region < NUM_REGIONS; region++) begin
        if (^u_stage.active_set.region[region] != u_stage.active_set.parity[region]) bad = 1;
      end
      check(stage_err_parity == stage_parity_expect, $sformatf(
            "stage set parity flag %0d, expected %0d", stage_err_parity, stage_parity_expect));
      stage_parity_expect = bad;
    end
  end

  always @(posedge clk) begin
    if (rst_n && stage_on && !stage_fault) begin
      check(!stage_err_copy, "firewall stage copies disagree");
      if (stage_out_valid) check(stage_allow_t != stage_allow_c, "decision rails not complementary");
      if (refuse_all) begin
        foreach (stage_queue[index]) stage_queue[index].known = 0;
      end
      if (stage_out_valid && stage_out_ready) begin
        stage_txn_t txn;
        check(stage_queue.size() != 0, "firewall stage gave an AW it was not handed");
        txn = stage_queue.pop_front();
        check(stage_out_ax == txn.ax, "firewall stage gave the AWs out of order");
        if (txn.known) begin
          check(stage_allow_t == txn.allow, $sformatf(
                "AW of granule %h handed over in %0d: allow %0d, expected %0d", txn.ax.addr[39:12],
                txn.handed, stage_allow_t, txn.allow));
          stage_checked++;
          if (!txn.allow) stage_refused++;
          if (cycle > txn.handed + 4) stage_held++;
        end
        stage_last = txn;
        stage_last.allow = stage_allow_t;
      end
      if (stage_judge_due) begin
        stage_queue[$].allow = !region_hit(active.region, stage_queue[$].ax.addr[39:12]);
        stage_judge_due = 0;
      end
      if (stage_in_valid && stage_in_ready) begin
        stage_queue.push_back('{ax: stage_in_ax, handed: cycle, allow: 0, known: !refuse_all});
        stage_judge_due = 1;
      end
    end
  end

  // Stage traffic: addresses mostly at the edges of the shadow and active regions, and
  // stretches of full backpressure
  bit stage_random = 0;
  int unsigned stage_stall = 0;

  function automatic axi_ax_t stage_pick();
    axi_ax_t ax;
    fw_region_t region;
    ax = axi_ax_t'({$urandom, $urandom, $urandom});
    region = $urandom_range(1) ? model_shadow[$urandom_range(15)] : model_active[$urandom_range(15)];
    unique case ($urandom_range(4))
      0: ax.addr[39:12] = region.base;
      1: ax.addr[39:12] = region.limit;
      2: ax.addr[39:12] = region.base - 1;
      3: ax.addr[39:12] = region.limit + 1;
      default: ;
    endcase
    return ax;
  endfunction

  always @(negedge clk) begin
    if (stage_random) begin
      if (!stage_in_valid || stage_in_ready) begin
        stage_in_valid = $urandom_range(2) != 0;
        stage_in_ax = stage_pick();
      end
      if (stage_stall != 0) begin
        stage_stall--;
        stage_out_ready = 0;
      end else if ($urandom_range(60) == 0) begin
        stage_stall = $urandom_range(5, 40);
        stage_out_ready = 0;
      end else begin
        stage_out_ready = $urandom_range(3) != 0;
      end
    end
  end

  // Waits for the stage to empty under a ready output
  task automatic stage_drain();
    stage_in_valid  = 0;
    stage_out_ready = 1;
    repeat (6) @(negedge clk);
    check(stage_queue.size() == 0, "firewall stage did not drain");
  endtask

  // Hands over one AW at this falling edge and returns at the next one
  task automatic stage_hand(input granule_t granule, output int unsigned handed);
    stage_in_valid = 1;
    stage_in_ax = axi_ax_t'({$urandom, $urandom, $urandom});
    stage_in_ax.addr[39:12] = granule;
    #1 check(stage_in_ready, "firewall stage not ready");
    handed = cycle;
    @(negedge clk);
    stage_in_valid = 0;
  endtask

  // Model: shadow set from accepted writes, PENDING from commits, copy when no group exists
  // or at a boundary. PENDING is set from the cycle after the FW_CTRL access phase, the cycle
  // of the commit pulse, and FW_STATUS shows it from the cycle after that.
  fw_region_t [NUM_REGIONS-1:0] model_shadow;
  fw_region_t [NUM_REGIONS-1:0] model_active;
  bit model_pending;
  bit model_parity_error;
  int unsigned copies;
  bit monitor_on = 0;
  bit corrupted_set = 0;

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      bit copy;
      check(active.region == model_active, "active set differs from the model");
      check(fw_stat.pending == model_pending, $sformatf(
            "pending %0d, model %0d", fw_stat.pending, model_pending));
      check(refuse_all == model_parity_error && fw_stat.parity_error == model_parity_error,
            "parity error flag");
      check(
          fw_err == (model_parity_error ? err_flags_t'({NUM_CORES{1'b1}}) << (NUM_CORES * ERR_FW_PARITY)
                                          : err_flags_t'(0)),
          "ERR_FW_PARITY flags");
      for (int region = 0; region < NUM_REGIONS; region++) begin
        check(active.parity[region] == ^active.region[region] || corrupted_set,
              "stored parity of a region");
      end
      copy = (model_pending || cmd.fw_commit) && (!group_exists || boundary);
      if (copy) begin
        model_active = model_shadow;
        model_parity_error = 0;
        corrupted_set = 0;
        copies++;
      end
      model_pending = !copy && (model_pending || cmd.fw_commit);
    end
  end

  // APB requester; pending_at_access is the model's PENDING in the access phase
  bit pending_at_access;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output bit slverr);
    @(negedge clk);
    apb_setup(write, addr, data, write ? 4'hF : 4'h0);
    pending_at_access = model_pending;
    apb_complete(read_data, slverr);
    if (write && !pending_at_access && addr >= 12'h100) begin
      int region;
      region = (addr - 12'h100) / 16;
      unique case (addr[3:2])
        2'd0: model_shadow[region].base = granule_t'(data);
        2'd1: model_shadow[region].limit = granule_t'(data);
        2'd2: model_shadow[region].enable = data[0];
        default: ;
      endcase
    end
    apb_release();
  endtask

  task automatic shadow_write(input int region, input int field, input logic [31:0] data);
    logic [31:0] read_data;
    bit slverr;
    apb_access(1, 12'h100 + 12'(16 * region + 4 * field), data, read_data, slverr);
    check(slverr == pending_at_access, $sformatf(
          "shadow write PSLVERR %0d with pending %0d", slverr, pending_at_access));
  endtask

  task automatic commit();
    logic [31:0] read_data;
    bit slverr;
    apb_access(1, 12'h0C0, 32'h1, read_data, slverr);
    check(!slverr, "FW_CTRL write refused");
  endtask

  task automatic check_reset_state(input string when);
    check(fw_stat == '0, $sformatf(
          "FW_STATUS pending %0d parity error %0d %s", fw_stat.pending, fw_stat.parity_error, when
          ));
    check(!refuse_all && fw_err == '0, $sformatf("parity error flags %s", when));
    check(active.region == '0, $sformatf("active set not empty %s", when));
  endtask

  task automatic pulse_boundary();
    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
  endtask

  initial begin
    logic [31:0] read_data;
    bit slverr;
    fw_set_t active_before;
    int unsigned commit_cycle;

    req = '0;
    seq_stat = '0;
    err_stat = '0;
    boundary = 1'b0;
    model_shadow = '0;
    model_active = '0;
    model_pending = 0;
    model_parity_error = 0;
    copies = 0;

    stage_in_valid = 0;
    stage_in_ax = '0;
    stage_out_ready = 1;

    // Reset state. We hold group_exists high across the reset so that a PENDING set by the
    // reset would stick until a boundary instead of clearing with a copy in the first cycle.
    group_exists = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check_reset_state("in reset");
    end
    rst_n = 1'b1;
    #1 check_reset_state("in the first cycle after reset");
    @(negedge clk);
    monitor_on = 1;
    stage_parity_on = 1;
    check_reset_state("in the second cycle after reset");

    // Nothing pending, so region writes are taken at once
    apb_access(0, 12'h0C4, 0, read_data, slverr);
    check(read_data == 32'h0 && !slverr, $sformatf("FW_STATUS %h after reset", read_data));
    shadow_write(0, 0, 32'h0000_0040);

    // Half-written region: base, boundary, limit; nothing moves without PENDING
    shadow_write(3, 0, 32'h0000_1000);
    pulse_boundary();
    shadow_write(3, 1, 32'h0000_1FFF);
    shadow_write(3, 2, 32'h1);
    pulse_boundary();
    repeat (3) @(negedge clk);
    check(active.region == '0, "active set changed without PENDING");

    // PENDING with a group: wait for the boundary, refuse shadow writes meanwhile
    commit();
    repeat (5) @(negedge clk);
    check(fw_stat.pending && active.region == '0, "copy while a group exists");
    shadow_write(3, 1, 32'h0000_2FFF);
    apb_access(0, 12'h0C4, 0, read_data, slverr);
    check(read_data == 32'h1 && !slverr, "FW_STATUS while pending");
    apb_access(0, 12'h104 + 12'h20, 0, read_data, slverr);
    check(!slverr, "shadow read refused while pending");
    pulse_boundary();
    @(negedge clk);
    check(!fw_stat.pending && active.region[3].limit == 28'h1FFF && active.region[3].enable,
          "boundary did not copy");

    // PENDING without a group: copied at the end of the cycle after the access phase
    group_exists = 1'b0;
    shadow_write(7, 0, 32'h0ABC_D000);
    active_before = active;
    @(negedge clk);
    req.psel   = 1'b1;
    req.pwrite = 1'b1;
    req.paddr  = 12'h0C0;
    req.pwdata = 32'h1;
    req.pstrb  = 4'h0;
    @(negedge clk);
    req.penable  = 1'b1;
    commit_cycle = cycle;
    @(negedge clk);
    req = '0;
    check(cmd.fw_commit, "commit pulse");
    check(active == active_before, "copy before PENDING");
    @(negedge clk);
    check(!fw_stat.pending && active.region[7].base == 28'h0ABC_D000, $sformatf(
          "copy not at the end of the cycle after the access phase in %0d", commit_cycle));

    // PENDING written in the cycle of a boundary: the boundary does not take it, and the
    // copy waits for the next one
    group_exists = 1'b1;
    shadow_write(7, 0, 32'h0ABC_E000);
    active_before = active;
    @(negedge clk);
    req.psel   = 1'b1;
    req.pwrite = 1'b1;
    req.paddr  = 12'h0C0;
    req.pwdata = 32'h1;
    req.pstrb  = 4'hF;
    @(negedge clk);
    req.penable = 1'b1;
    boundary = 1'b1;
    @(negedge clk);
    req = '0;
    boundary = 1'b0;
    repeat (3) @(negedge clk);
    check(fw_stat.pending && active == active_before, "boundary of the access phase copied");
    pulse_boundary();
    @(negedge clk);
    check(!fw_stat.pending && active.region[7].base == 28'h0ABC_E000, "next boundary did not copy");

    // PENDING written in the cycle before a boundary: the boundary of the commit pulse copies
    shadow_write(7, 0, 32'h0ABC_F000);
    active_before = active;
    @(negedge clk);
    req.psel   = 1'b1;
    req.pwrite = 1'b1;
    req.paddr  = 12'h0C0;
    req.pwdata = 32'h1;
    req.pstrb  = 4'hF;
    @(negedge clk);
    req.penable = 1'b1;
    @(negedge clk);
    req = '0;
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
    check(!fw_stat.pending && active.region[7].base == 28'h0ABC_F000,
          "boundary in the first cycle of PENDING did not copy");

    // An AW handed over before the copy keeps the old set's decision while it waits in a
    // stalled stage, and one handed over in the copy cycle or later gets the new set's
    stage_on = 1;
    begin
      granule_t granule;
      int unsigned handed[4];
      int unsigned copy_cycle;
      group_exists = 1'b0;
      granule = 28'h0ABC_F777;
      shadow_write(7, 1, 32'h0ABC_FFFF);
      shadow_write(7, 2, 32'h1);
      check(!region_hit(active.region, granule), "granule protected before the copy");
      @(negedge clk);
      stage_out_ready = 0;
      stage_hand(granule, handed[0]);
      req.psel   = 1'b1;
      req.pwrite = 1'b1;
      req.paddr  = 12'h0C0;
      req.pwdata = 32'h1;
      req.pstrb  = 4'hF;
      stage_hand(granule, handed[1]);
      req.penable = 1'b1;
      // The stage is full behind this one, so it waits in the capture slot
      stage_hand(granule, handed[2]);
      req = '0;
      copy_cycle = cycle;
      check(cmd.fw_commit, "commit pulse of the stage case");
      #1 check(!stage_in_ready, "firewall stage not full");
      repeat (10) @(negedge clk);
      check(region_hit(active.region, granule), "granule not protected after the copy");
      stage_out_ready = 1;
      @(negedge clk);
      stage_out_ready = 0;
      stage_hand(granule, handed[3]);
      stage_out_ready = 1;
      repeat (8) @(negedge clk);
      check(stage_queue.size() == 0, "stage case did not drain");
      check(handed[2] == copy_cycle - 1 && stage_held >= 3, "stage case did not wait");
      check(stage_last.handed == handed[3] && !stage_last.allow,
            "AW handed over after the copy was not refused");
      stage_drain();

      // Handed over in the copy cycle itself
      shadow_write(7, 2, 32'h0);
      @(negedge clk);
      req.psel   = 1'b1;
      req.pwrite = 1'b1;
      req.paddr  = 12'h0C0;
      req.pwdata = 32'h1;
      req.pstrb  = 4'hF;
      @(negedge clk);
      req.penable = 1'b1;
      @(negedge clk);
      req = '0;
      check(cmd.fw_commit, "commit pulse of the copy cycle case");
      stage_hand(granule, handed[0]);
      stage_drain();
      check(stage_last.handed == handed[0] && stage_last.allow,
            "AW handed over in the copy cycle was not decided by the new set");
    end

    // Group forming while pending
    group_exists = 1'b1;
    shadow_write(9, 2, 32'h1);
    commit();
    repeat (10) @(negedge clk);
    check(fw_stat.pending, "pending lost");
    group_exists = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(!fw_stat.pending && active.region[9].enable, "copy after the group left");

    // Parity error on the active set, cleared by the next copy
    begin
      fw_region_t [NUM_REGIONS-1:0] corrupted;
      corrupted = u_firewall.active_q;
      corrupted[5].limit[17] = ~corrupted[5].limit[17];
      @(negedge clk);
      force u_firewall.active_q = corrupted;
      corrupted_set = 1;
      model_active  = corrupted;
      @(negedge clk);
      release u_firewall.active_q;
      model_parity_error = 1;
      @(negedge clk);
      check(refuse_all, "parity error not flagged");
      apb_access(0, 12'h0C4, 0, read_data, slverr);
      check(read_data[1], "FW_STATUS parity error");
      repeat (20) @(negedge clk);
      check(refuse_all, "parity error must hold until the next copy");
      commit();
      repeat (3) @(negedge clk);
      check(!refuse_all, "copy did not clear the parity error");
    end

    // A shadow bit stuck at the firewall's input is copied with the parity the register
    // block formed, so the copy raises the parity error
    begin
      fw_region_t [NUM_REGIONS-1:0] stuck;
      group_exists = 1'b0;
      stuck = cfg.shadow;
      stuck[2].base[4] = ~stuck[2].base[4];
      @(negedge clk);
      monitor_on = 0;
      force u_firewall.regs_fw_cfg_i.shadow = stuck;
      commit();
      repeat (2) @(negedge clk);
      check(refuse_all && fw_stat.parity_error && fw_err[ERR_FW_PARITY] == '1,
            "stuck shadow input copied without a parity error");
      check(active.region[2] == stuck[2], "stuck shadow input not copied");
      release u_firewall.regs_fw_cfg_i.shadow;
      commit();
      repeat (2) @(negedge clk);
      check(!refuse_all && active.region == model_shadow,
            "copy of the good shadow set did not clear the parity error");
      model_active = model_shadow;
      model_pending = 0;
      model_parity_error = 0;
      monitor_on = 1;
    end

    // A bad active set at one stage's input, seen by that stage alone
    begin
      fw_set_t bad_set;
      @(negedge clk);
      bad_set = active;
      bad_set.region[11].limit[0] = ~bad_set.region[11].limit[0];
      force u_stage.active_set = bad_set;
      @(negedge clk);
      #1 check(stage_err_parity && !refuse_all && fw_err == '0,
               "stage did not flag a bad active set at its input");
      release u_stage.active_set;
      @(negedge clk);
      @(negedge clk);
      check(!stage_err_parity, "stage set parity flag after the fault was removed");
    end

    // Stuck control of the complement copy, and a window pair that is not complementary
    begin
      fw_stage_ctrl_t stuck_ctrl;
      int unsigned handed;
      stage_fault = 1;
      @(negedge clk);
      stuck_ctrl = u_stage.ctrl_complement;
      force u_stage.ctrl_complement = stuck_ctrl;
      stage_out_ready = 0;
      stage_hand(28'h0000_0123, handed);
      @(negedge clk);
      check(stage_err_copy, "stuck complement control not flagged");
      release u_stage.ctrl_complement;
      stage_out_ready = 1;
      repeat (6) @(negedge clk);
      check(!stage_err_copy, "copy error after the control fault was removed");

      force u_stage.decide_q.window_c = u_stage.decide_q.window;
      @(negedge clk);
      @(negedge clk);
      check(stage_err_copy, "window pair without its complement not flagged");
      release u_stage.decide_q.window_c;
      stage_hand(28'h0000_0124, handed);
      repeat (6) @(negedge clk);
      check(!stage_err_copy, "copy error after the window fault was removed");
      stage_fault = 0;
    end

    // Random traffic, with AWs through the stage
    stage_random = 1;
    repeat (3000) begin
      unique case ($urandom_range(
          9
      ))
        0, 1, 2, 3: shadow_write($urandom_range(15), $urandom_range(2), $urandom);
        4: commit();
        5: pulse_boundary();
        6: begin
          @(negedge clk);
          group_exists = $urandom_range(1);
        end
        7: begin
          int region;
          int field;
          region = $urandom_range(15);
          field  = $urandom_range(2);
          apb_access(0, 12'h100 + 12'(16 * region + 4 * field), 0, read_data, slverr);
          check(!slverr, "shadow read refused");
          check(
              read_data == (field == 0 ? 32'(model_shadow[region].base)
                            : field == 1 ? 32'(model_shadow[region].limit)
                            : 32'(model_shadow[region].enable)),
              "shadow read data");
        end
        default: repeat ($urandom_range(1, 5)) @(negedge clk);
      endcase
    end

    stage_random = 0;
    stage_drain();
    repeat (5) @(negedge clk);
    check(copies > 100, $sformatf("only %0d copies", copies));
    check(stage_checked > 1000 && stage_refused > 100 && stage_held > 100, $sformatf(
          "stage decisions: %0d checked, %0d refused, %0d held", stage_checked, stage_refused,
          stage_held));
    $display("tb_pdl_firewall: %0d copies, stage decisions %0d checked, %0d refused, %0d held",
             copies, stage_checked, stage_refused, stage_held);
    finish_unit("tb_pdl_firewall");
  end

endmodule
