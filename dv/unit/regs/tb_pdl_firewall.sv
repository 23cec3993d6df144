// Unit testbench of the firewall region sets behind the register block
module tb_pdl_firewall;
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

  // Model: shadow set from accepted writes, PENDING from commits, copy when no group exists
  // or at a boundary
  fw_region_t [NUM_REGIONS-1:0] model_shadow;
  fw_region_t [NUM_REGIONS-1:0] model_active;
  bit model_pending;
  bit model_parity_error;
  bit commit_next;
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
      copy = model_pending && (!group_exists || boundary);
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

    // PENDING without a group: copied in the next cycle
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
    check(active == active_before, "copy active_before PENDING");
    @(negedge clk);
    check(fw_stat.pending && active == active_before, "PENDING not shown for one cycle");
    @(negedge clk);
    check(!fw_stat.pending && active.region[7].base == 28'h0ABC_D000, $sformatf(
          "copy not in the cycle after PENDING (commit access in %0d)", commit_cycle));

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

    // Random traffic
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

    repeat (5) @(negedge clk);
    check(copies > 100, $sformatf("only %0d copies", copies));
    $display("tb_pdl_firewall: %0d copies", copies);
    finish_unit("tb_pdl_firewall");
  end

endmodule
