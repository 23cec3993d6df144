// Unit testbench of the APB register block against a register-map model
module tb_pdl_regs;
  timeunit 1ns;
  timeprecision 1ps;

  import pdl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RANDOM_ACCESSES = 6000;

  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_RW_W1S
  } access_e;

  `include "pdl_unit_harness.svh"
  `include "pdl_regs_harness.svh"

  // Register map
  function automatic access_e access_of(logic [11:0] addr);
    if (addr[1:0] != 2'b00) addr[1:0] = 2'b00;
    if (addr >= 12'h100 && addr <= 12'h1FF) return (addr[3:2] == 2'b11) ? ACCESS_NONE : ACCESS_RW;
    unique case (addr)
      12'h000, 12'h004, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h04C, 12'h050, 12'h06C, 12'h070,
          12'h084, 12'h094, 12'h0A4, 12'h0C4:
      return ACCESS_RO;
      12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h040,
          12'h044, 12'h048, 12'h08C, 12'h090:
      return ACCESS_RW;
      12'h01C, 12'h080, 12'h088: return ACCESS_WO;
      12'h060, 12'h064, 12'h068: return ACCESS_W1C;
      12'h0A0, 12'h0C0: return ACCESS_RW_W1S;
      default: return ACCESS_NONE;
    endcase
  endfunction

  // Writable bits of the RW fields
  function automatic logic [31:0] rw_mask(logic [11:0] addr);
    if (addr >= 12'h100 && addr <= 12'h1FF) return (addr[3:2] == 2'b10) ? 32'h1 : 32'h0FFF_FFFF;
    unique case (addr)
      12'h008: return 32'h0FFF_FFFF;
      12'h00C, 12'h048, 12'h08C, 12'h090: return 32'hFFFF_FFFF;
      12'h010: return 32'hFF;
      12'h014: return 32'hF;
      12'h018: return 32'h13;
      12'h030, 12'h034, 12'h038, 12'h03C, 12'h040, 12'h044: return 32'hFFFF;
      12'h0A0: return 32'h7;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_of(logic [11:0] addr);
    unique case (addr)
      12'h008: return 32'h0FFF_FFFF;
      12'h014: return 32'hF;
      12'h018: return 32'h2;
      12'h030, 12'h034, 12'h038, 12'h03C, 12'h040, 12'h044: return 32'd1024;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit is_timer(logic [11:0] addr);
    return addr >= 12'h030 && addr <= 12'h044;
  endfunction

  function automatic bit is_region(logic [11:0] addr);
    return addr >= 12'h100 && addr <= 12'h1FF;
  endfunction

  // Model state
  logic [31:0] model_rw[logic [11:0]];
  logic [15:0] model_cycle_high;

  task automatic model_reset();
    model_rw.delete();
    for (int addr = 0; addr < 12'h200; addr += 4) begin
      if (access_of(12'(addr)) == ACCESS_RW || access_of(12'(addr)) == ACCESS_RW_W1S) begin
        model_rw[12'(addr)] = reset_of(12'(addr));
      end
    end
    model_cycle_high = '0;
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] value;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      value[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8]
                                                  : old_value[byte_index*8+:8];
    end
    return value;
  endfunction

  // Expected read data
  function automatic logic [31:0] expected_read(logic [11:0] addr);
    logic [31:0] value;
    value = '0;
    if (access_of(addr) == ACCESS_RW || access_of(addr) == ACCESS_RW_W1S) begin
      value = model_rw[addr];
    end
    unique case (addr)
      12'h000: value = 32'h5044_4C53;
      12'h004: value = 32'h0001_0000;
      12'h020: begin
        value[1:0] = seq_stat.join_state;
        value[7:4] = seq_stat.call;
        value[11:8] = seq_stat.arrived;
        value[15:12] = seq_stat.accepted;
        value[17:16] = seq_stat.join_size;
        value[24] = seq_stat.join_refused;
        value[25] = seq_stat.join_opened;
      end
      12'h024: begin
        for (int core = 0; core < NUM_CORES; core++) begin
          value[8*core] = seq_stat.table_q.core[core].member;
          value[8*core+1] = seq_stat.table_q.core[core].group_id;
          value[8*core+2+:2] = seq_stat.table_q.core[core].slot;
          value[8*core+4] = seq_stat.table_q.core[core].isolated;
          value[8*core+5] = seq_stat.untested[core];
          value[8*core+6] = seq_stat.held[core];
        end
      end
      12'h028, 12'h02C: begin
        group_entry_t group;
        group = seq_stat.table_q.group[addr[2]];
        value[2:0] = group.state;
        value[7:4] = group.members;
        value[9:8] = group.size;
        value[13:12] = group.port;
      end
      12'h04C: value = err_stat.cycle[31:0];
      12'h050: value = 32'(model_cycle_high);
      12'h060: value = 32'(err_stat.sticky) & 32'h007F_FFFE;
      12'h064: value = {20'h0, err_stat.availability, 4'h0, err_stat.integrity};
      12'h068: begin
        value[4:0] = err_stat.first_source;
        value[9:8] = err_stat.first_core;
        value[31]  = err_stat.first_valid;
      end
      12'h06C: value = err_stat.first_stamp[31:0];
      12'h070: value = 32'(err_stat.first_stamp[47:32]);
      12'h084: begin
        for (int core = 0; core < NUM_CORES; core++) begin
          value[core] = seq_stat.table_q.core[core].isolated;
        end
        value[11:8] = seq_stat.untested;
      end
      12'h094: value = {20'h0, err_stat.selftest_fail, 4'h0, err_stat.selftest_pass};
      12'h0A4:
      value = {
        28'h0, err_stat.cst_refused, err_stat.cst_fail, err_stat.cst_pass, err_stat.cst_busy
      };
      12'h0C0: value = 32'(fw_stat.pending);
      12'h0C4: value = {30'h0, fw_stat.parity_error, fw_stat.pending};
      default: ;
    endcase
    return value;
  endfunction

  function automatic bit iso_refused(logic [3:0] cores);
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!cores[core]) continue;
      if (!seq_stat.table_q.core[core].isolated) return 1;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (seq_stat.table_q.group[group].state != GROUP_NONE
            && seq_stat.table_q.group[group].port == core) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Expected error and effect of a write; updates the model
  function automatic bit model_write(input logic [11:0] addr, input logic [31:0] data,
                                     input logic [3:0] strobe, output cmd_t command);
    access_e access;
    command = '0;
    access = access_of(addr);
    addr[1:0] = 2'b00;
    if (access == ACCESS_NONE || access == ACCESS_RO) return 1;
    if (is_region(addr) && fw_stat.pending) return 1;
    if (addr == 12'h088 && iso_refused(data[3:0])) return 1;
    if (access == ACCESS_RW || access == ACCESS_RW_W1S) begin
      logic [31:0] value;
      value = merge(model_rw[addr], data, strobe) & rw_mask(addr);
      if (is_timer(addr) && value < 32) value = 32;
      if (addr == 12'h048 && value != 0 && value < 64) value = 64;
      model_rw[addr] = value;
    end
    unique case (addr)
      12'h01C: begin
        command.join_start = 1'b1;
        command.join_size  = data[1:0];
      end
      12'h060: command.err_clear = data[NUM_ERR_SRC-1:0] & ~NUM_ERR_SRC'(1);
      12'h064: begin
        command.integrity_clear = data[3:0];
        command.availability_clear = data[11:8];
      end
      12'h068: command.first_clear = data[31];
      12'h080: begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          command.safe_release[group] = data[group]
              && seq_stat.table_q.group[group].state == GROUP_SAFE;
        end
      end
      12'h088: command.iso_release = data[3:0];
      12'h0A0: command.cst_start = data[8];
      12'h0C0: command.fw_commit = data[0];
      default: ;
    endcase
    return 0;
  endfunction

  // Expected configuration
  function automatic cfg_t model_cfg();
    cfg_t value;
    value.win_base = granule_t'(model_rw[12'h008]);
    value.restore_vector = {model_rw[12'h010][7:0], model_rw[12'h00C]};
    value.eligible = model_rw[12'h014][3:0];
    value.trigger_enable = model_rw[12'h018][4];
    value.trigger_size = model_rw[12'h018][1:0];
    for (int timer = 0; timer < NUM_TIMERS; timer++) begin
      value.timer_limit[timer] = model_rw[12'h030+4*timer][15:0];
    end
    value.heartbeat = model_rw[12'h048];
    value.heartbeat_restart = 1'b0;
    value.selftest_expect = {model_rw[12'h090], model_rw[12'h08C]};
    value.cst_entry = model_rw[12'h0A0][2:0];
    for (int region = 0; region < NUM_REGIONS; region++) begin
      value.shadow[region].base   = granule_t'(model_rw[12'h100+16*region]);
      value.shadow[region].limit  = granule_t'(model_rw[12'h104+16*region]);
      value.shadow[region].enable = model_rw[12'h108+16*region][0];
      value.shadow_parity[region] = ^value.shadow[region];
    end
    return value;
  endfunction

  // Configuration without the restart pulse
  function automatic cfg_t cfg_setting(cfg_t value);
    value.heartbeat_restart = 1'b0;
    return value;
  endfunction

  // Command monitor: every command is one cycle, in the cycle after its access phase, and so
  // is the heartbeat restart of a HEARTBEAT write
  cmd_t expected_cmds[int unsigned];
  bit expected_restarts[int unsigned];
  int unsigned commands_seen;
  int unsigned restarts_seen;
  bit restart_due;

  always @(posedge clk) begin
    if (rst_n) begin
      if (expected_cmds.exists(cycle)) begin
        check(cmd == expected_cmds[cycle], $sformatf(
              "command %h, expected %h", cmd, expected_cmds[cycle]));
        if (cmd != '0) commands_seen++;
        expected_cmds.delete(cycle);
      end else begin
        check(cmd == '0, $sformatf("command %h outside its cycle", cmd));
      end
      restart_due = expected_restarts.exists(cycle);
      check(cfg.heartbeat_restart == restart_due, $sformatf(
            "heartbeat restart %0d, expected %0d", cfg.heartbeat_restart, restart_due));
      if (cfg.heartbeat_restart) restarts_seen++;
      expected_restarts.delete(cycle);
      check(rsp.pready, "PREADY low");
      if (!(req.psel && req.penable)) check(!rsp.pslverr, "PSLVERR outside an access phase");
    end
  end

  // APB requester
  bit back_to_back;
  logic [STAMP_W-1:0] access_cycle_value;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit slverr);
    if (!back_to_back) @(negedge clk);
    req.pprot = 3'($urandom);
    apb_setup(write, addr, data, strobe);
    apb_complete(read_data, slverr);
    access_cycle_value = err_stat.cycle;
    apb_release();
    req.pwrite = 1'($urandom);
    req.paddr = 12'($urandom);
    req.pwdata = $urandom;
  endtask

  task automatic write_check(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe);
    bit expect_error;
    bit slverr;
    logic [31:0] read_data;
    cmd_t command;
    int unsigned access_cycle;
    expect_error = model_write(addr, data, strobe, command);
    access_cycle = cycle + (back_to_back ? 1 : 2);
    expected_cmds[access_cycle+1] = command;
    if (!expect_error && {addr[11:2], 2'b00} == 12'h048) expected_restarts[access_cycle+1] = 1;
    apb_access(1, addr, data, strobe, read_data, slverr);
    check(slverr == expect_error, $sformatf(
          "write %h data %h strobe %b: PSLVERR %0d expected %0d",
          addr,
          data,
          strobe,
          slverr,
          expect_error
          ));
    check(cycle == access_cycle + 1, "access took the wrong number of cycles");
    check(cfg_setting(cfg) == model_cfg(), $sformatf("configuration after write %h", addr));
  endtask

  task automatic read_check(input logic [11:0] addr);
    bit slverr;
    logic [31:0] read_data;
    logic [31:0] expected;
    bit mapped;
    mapped = access_of(addr) != ACCESS_NONE;
    apb_access(0, addr, $urandom, 4'h0, read_data, slverr);
    expected = mapped ? expected_read({addr[11:2], 2'b00}) : 32'h0;
    if (addr[11:2] == 10'h013) begin
      expected = access_cycle_value[31:0];
      model_cycle_high = access_cycle_value[47:32];
    end
    check(slverr == !mapped, $sformatf("read %h: PSLVERR %0d", addr, slverr));
    check(read_data === expected, $sformatf("read %h: %h expected %h", addr, read_data, expected));
  endtask

  task automatic randomize_status();
    seq_stat = {$urandom, $urandom, $urandom, $urandom};
    err_stat = {$urandom, $urandom, $urandom, $urandom, $urandom};
    fw_stat  = 2'($urandom);
  endtask

  // Free-running cycle value, started near a 32-bit wrap so that CYCLE_HI moves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_stat.cycle <= 48'h0000_FFFF_FF00;
    else err_stat.cycle <= err_stat.cycle + 1;
  end

  initial begin
    logic [31:0] read_data;
    bit slverr;

    req = '0;
    seq_stat = '0;
    err_stat = '0;
    fw_stat = '0;
    commands_seen = 0;
    back_to_back = 0;
    model_reset();

    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(cfg == model_cfg(), "configuration after reset");
    check(cmd == '0, "command after reset");

    // Reset values and read of every word address
    randomize_status();
    for (int addr = 0; addr < 4096; addr += 4) read_check(12'(addr));

    // Write of every word address with random data and strobes, then read back
    for (int addr = 0; addr < 4096; addr += 4) begin
      randomize_status();
      fw_stat.pending = 1'b0;
      write_check(12'(addr), $urandom, 4'($urandom));
      read_check(12'(addr));
    end

    // Clamps
    for (int timer = 0; timer < NUM_TIMERS; timer++) begin
      logic [11:0] addr;
      addr = 12'h030 + 12'(4 * timer);
      write_check(addr, 32'd0, 4'hF);
      read_check(addr);
      check(cfg.timer_limit[timer] == 16'd32, "timer 0 must store 32");
      write_check(addr, 32'd31, 4'hF);
      check(cfg.timer_limit[timer] == 16'd32, "timer 31 must store 32");
      write_check(addr, 32'd32, 4'hF);
      check(cfg.timer_limit[timer] == 16'd32, "timer 32 must store 32");
      write_check(addr, 32'd33, 4'hF);
      check(cfg.timer_limit[timer] == 16'd33, "timer 33 must store 33");
      write_check(addr, 32'hABCD_FFFF, 4'hF);
      check(cfg.timer_limit[timer] == 16'hFFFF, "timer keeps bits 15:0");
      write_check(addr, 32'h0000_0400, 4'hF);
      write_check(addr, 32'h0000_0000, 4'b0010);
      check(cfg.timer_limit[timer] == 16'd32, "strobed write to 0 must store 32");
      write_check(addr, 32'h0000_1205, 4'b0001);
      read_check(addr);
    end
    begin
      logic [11:0] addr;
      addr = 12'h048;
      begin
        write_check(addr, 32'd0, 4'hF);
        check(cfg.heartbeat == 0, "heartbeat 0 must stay 0");
        write_check(addr, 32'd1, 4'hF);
        check(cfg.heartbeat == 64, "heartbeat 1 must store 64");
        write_check(addr, 32'd63, 4'hF);
        check(cfg.heartbeat == 64, "heartbeat 63 must store 64");
        write_check(addr, 32'd64, 4'hF);
        check(cfg.heartbeat == 64, "heartbeat 64 must store 64");
        write_check(addr, 32'd65, 4'hF);
        check(cfg.heartbeat == 65, "heartbeat 65 must store 65");
        write_check(addr, 32'h0100_0000, 4'hF);
        write_check(addr, 32'h0000_0005, 4'b0001);
        check(cfg.heartbeat == 32'h0100_0005, "strobed heartbeat write");
        write_check(addr, 32'h0000_0000, 4'b1000);
        check(cfg.heartbeat == 64, "strobed heartbeat write of 5 must store 64");
      end
    end

    // Commands ignore PSTRB and leave as one-cycle pulses
    write_check(12'h01C, 32'h3, 4'h0);
    write_check(12'h060, 32'hFFFF_FFFF, 4'h0);
    write_check(12'h064, 32'h0000_0F0F, 4'h0);
    write_check(12'h068, 32'h8000_0000, 4'h0);
    write_check(12'h0A0, 32'h0000_0105, 4'h0);
    check(cfg.cst_entry == model_rw[12'h0A0][2:0], "CST entry ignores a zero strobe");
    write_check(12'h0C0, 32'h1, 4'h0);
    back_to_back = 1;
    repeat (10) write_check(12'h01C, 32'($urandom_range(3)), 4'($urandom));
    back_to_back = 0;

    // SAFE_RELEASE names only groups in the safe state
    for (int state0 = 0; state0 < 7; state0++) begin
      seq_stat.table_q.group[0].state = group_state_e'(state0);
      seq_stat.table_q.group[1].state = group_state_e'(6 - state0);
      write_check(12'h080, 32'h3, 4'hF);
    end

    // ISO_RELEASE: an isolated core whose port still carries a group is refused
    seq_stat = '0;
    seq_stat.table_q.core[0].isolated = 1'b1;
    seq_stat.table_q.core[2].isolated = 1'b1;
    seq_stat.table_q.group[1].state = GROUP_LOCKED;
    seq_stat.table_q.group[1].members = 4'b0010;
    seq_stat.table_q.group[1].port = 2'd0;
    write_check(12'h088, 32'h1, 4'hF);
    check(iso_refused(4'h1), "core 0 carries a group and must be refused");
    write_check(12'h088, 32'h4, 4'hF);
    check(!iso_refused(4'h4), "core 2 is isolated and free");
    write_check(12'h088, 32'h6, 4'hF);
    check(iso_refused(4'h6), "core 1 is not isolated");
    seq_stat.table_q.group[1].state = GROUP_NONE;
    write_check(12'h088, 32'h5, 4'hF);
    check(!iso_refused(4'h5), "both released once the group is gone");
    write_check(12'h088, 32'h0, 4'hF);

    repeat (200) begin
      randomize_status();
      if ($urandom_range(1)) begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          seq_stat.table_q.group[group].state = GROUP_NONE;
        end
      end
      write_check(12'h088, 32'($urandom_range(15)), 4'($urandom));
    end

    // Shadow writes while PENDING
    fw_stat.pending = 1'b1;
    for (int addr = 12'h100; addr < 12'h200; addr += 4) begin
      write_check(12'(addr), $urandom, 4'hF);
      read_check(12'(addr));
    end
    fw_stat.pending = 1'b0;

    // CYCLE_HI latch
    for (int round = 0; round < 4; round++) begin
      read_check(12'h04C);
      repeat ($urandom_range(100, 300)) @(negedge clk);
      read_check(12'h050);
      #1;
      check(rsp.prdata == 0 && !rsp.pslverr, "PRDATA outside an access phase");
    end
    check(model_cycle_high != 16'h0000, "cycle never crossed 32 bits");

    // Unaligned addresses decode to their word
    write_check(12'h00D, 32'h1234_5678, 4'hF);
    read_check(12'h00F);

    // Random traffic
    for (int access = 0; access < RANDOM_ACCESSES; access ++) begin
      logic [11:0] addr;
      if ($urandom_range(9) == 0) randomize_status();
      if ($urandom_range(3) == 0) addr = 12'h100 + 12'($urandom_range(255));
      else addr = 12'($urandom_range(12'h0C8));
      addr[1:0] = 2'b00;
      back_to_back = $urandom_range(1);
      if ($urandom_range(1)) write_check(addr, $urandom, 4'($urandom));
      else read_check(addr);
    end
    back_to_back = 0;

    repeat (5) @(negedge clk);
    check(commands_seen > 100, $sformatf("only %0d commands seen", commands_seen));
    check(restarts_seen > 10, $sformatf("only %0d heartbeat restarts seen", restarts_seen));
    $display("tb_pdl_regs: %0d commands", commands_seen);
    finish_unit("tb_pdl_regs");
  end

endmodule
