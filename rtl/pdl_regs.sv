// APB register block, zero wait states. Writes act in the access phase; commands leave as
// one-cycle pulses in the following cycle, together with the configuration they may read.
// Refused accesses get PSLVERR and change nothing.
module pdl_regs
  import pdl_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    // PPROT is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t  apb_regs_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t  regs_apb_rsp_o,
    output cfg_t      regs_cfg_o,
    output cmd_t      regs_cmd_o,
    // Shared struct: the snapshot and the boundary and regroup pulses are not shown
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_stat_t seq_regs_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  err_stat_t err_regs_stat_i,
    input  fw_stat_t  fw_regs_stat_i
);

  // Word addresses
  localparam logic [9:0] ADDR_ID = 10'h000;
  localparam logic [9:0] ADDR_VERSION = 10'h001;
  localparam logic [9:0] ADDR_WIN_BASE = 10'h002;
  localparam logic [9:0] ADDR_RESTORE_LO = 10'h003;
  localparam logic [9:0] ADDR_RESTORE_HI = 10'h004;
  localparam logic [9:0] ADDR_ELIGIBLE = 10'h005;
  localparam logic [9:0] ADDR_JOIN_CFG = 10'h006;
  localparam logic [9:0] ADDR_JOIN_CMD = 10'h007;
  localparam logic [9:0] ADDR_JOIN_STATUS = 10'h008;
  localparam logic [9:0] ADDR_GROUP_STATUS = 10'h009;
  localparam logic [9:0] ADDR_GROUP0 = 10'h00A;
  localparam logic [9:0] ADDR_GROUP1 = 10'h00B;
  localparam logic [9:0] ADDR_TIMER_FIRST = 10'h00C;
  localparam logic [9:0] ADDR_TIMER_LAST = 10'h011;
  localparam logic [9:0] ADDR_HEARTBEAT = 10'h012;
  localparam logic [9:0] ADDR_CYCLE_LO = 10'h013;
  localparam logic [9:0] ADDR_CYCLE_HI = 10'h014;
  localparam logic [9:0] ADDR_ERR_STATUS = 10'h018;
  localparam logic [9:0] ADDR_ERR_PORT = 10'h019;
  localparam logic [9:0] ADDR_ERR_FIRST = 10'h01A;
  localparam logic [9:0] ADDR_ERR_STAMP_LO = 10'h01B;
  localparam logic [9:0] ADDR_ERR_STAMP_HI = 10'h01C;
  localparam logic [9:0] ADDR_SAFE_RELEASE = 10'h020;
  localparam logic [9:0] ADDR_ISOLATED = 10'h021;
  localparam logic [9:0] ADDR_ISO_RELEASE = 10'h022;
  localparam logic [9:0] ADDR_SELFTEST_EXP_LO = 10'h023;
  localparam logic [9:0] ADDR_SELFTEST_EXP_HI = 10'h024;
  localparam logic [9:0] ADDR_SELFTEST_STATUS = 10'h025;
  localparam logic [9:0] ADDR_CST_CTRL = 10'h028;
  localparam logic [9:0] ADDR_CST_STATUS = 10'h029;
  localparam logic [9:0] ADDR_FW_CTRL = 10'h030;
  localparam logic [9:0] ADDR_FW_STATUS = 10'h031;
  localparam logic [3:0] REGION_PAGE = 4'h1;

  localparam logic [31:0] ID_VALUE = 32'h5044_4C53;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [TIMER_W-1:0] TIMER_RESET_VALUE = TIMER_W'(1024);

  // Byte-enable merge for RW fields
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] value;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      value[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8]
                                                  : old_value[byte_index*8+:8];
    end
    return value;
  endfunction

  // Registers
  granule_t win_base_q;
  logic [31:0] restore_lo_q;
  logic [7:0] restore_hi_q;
  core_mask_t eligible_q;
  logic [1:0] trigger_size_q;
  logic trigger_enable_q;
  logic [NUM_TIMERS-1:0][TIMER_W-1:0] timer_q;
  logic [HEARTBEAT_W-1:0] heartbeat_q;
  logic [15:0] cycle_high_q;
  logic [63:0] selftest_expect_q;
  logic [2:0] cst_entry_q;
  fw_region_t [NUM_REGIONS-1:0] shadow_q;
  logic [NUM_REGIONS-1:0] shadow_parity_q;
  cmd_t cmd_q;

  // Access decode
  logic access;
  logic write;
  logic [9:0] word;

  // Timer limits read as eight words so that every index of the read is in range
  logic [7:0][TIMER_W-1:0] timer_all;

  assign timer_all = (8 * TIMER_W)'(timer_q);

  logic region_hit;
  logic [3:0] region;
  logic [1:0] region_field;
  logic [31:0] wdata;
  logic [3:0] strobe;

  assign access = apb_regs_req_i.psel && apb_regs_req_i.penable;
  assign write = apb_regs_req_i.pwrite;
  assign word = apb_regs_req_i.paddr[11:2];
  assign region_hit = word[9:6] == REGION_PAGE;
  assign region = word[5:2];
  assign region_field = word[1:0];
  assign wdata = apb_regs_req_i.pwdata;
  assign strobe = apb_regs_req_i.pstrb;

  // ISO_RELEASE check
  core_mask_t iso_refused;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      iso_refused[core] = !seq_regs_stat_i.table_q.core[core].isolated;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        if (seq_regs_stat_i.table_q.group[group].state != GROUP_NONE
            && seq_regs_stat_i.table_q.group[group].port == core_idx_t'(core)) begin
          iso_refused[core] = 1'b1;
        end
      end
    end
  end

  // Groups that SAFE_RELEASE may name
  logic [NUM_GROUPS-1:0] group_safe;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      group_safe[group] = seq_regs_stat_i.table_q.group[group].state == GROUP_SAFE;
    end
  end

  // Read data and errors
  logic [31:0] read_data;
  logic mapped;
  logic read_only;
  logic write_refused;

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    write_refused = 1'b0;

    if (region_hit) begin
      unique case (region_field)
        2'd0: read_data = 32'(shadow_q[region].base);
        2'd1: read_data = 32'(shadow_q[region].limit);
        2'd2: read_data = 32'(shadow_q[region].enable);
        default: mapped = 1'b0;
      endcase
      write_refused = fw_regs_stat_i.pending;
    end else if (word >= ADDR_TIMER_FIRST && word <= ADDR_TIMER_LAST) begin
      read_data = 32'(timer_all[3'(word-ADDR_TIMER_FIRST)]);
    end else begin
      unique case (word)
        ADDR_ID: begin
          read_data = ID_VALUE;
          read_only = 1'b1;
        end
        ADDR_VERSION: begin
          read_data = VERSION_VALUE;
          read_only = 1'b1;
        end
        ADDR_WIN_BASE: read_data = 32'(win_base_q);
        ADDR_RESTORE_LO: read_data = restore_lo_q;
        ADDR_RESTORE_HI: read_data = 32'(restore_hi_q);
        ADDR_ELIGIBLE: read_data = 32'(eligible_q);
        ADDR_JOIN_CFG: read_data = 32'({trigger_enable_q, 2'b00, trigger_size_q});
        ADDR_JOIN_CMD: read_data = '0;
        ADDR_JOIN_STATUS: begin
          read_data[1:0] = seq_regs_stat_i.join_state;
          read_data[7:4] = seq_regs_stat_i.call;
          read_data[11:8] = seq_regs_stat_i.arrived;
          read_data[15:12] = seq_regs_stat_i.accepted;
          read_data[17:16] = seq_regs_stat_i.join_size;
          read_data[24] = seq_regs_stat_i.join_refused;
          read_data[25] = seq_regs_stat_i.join_opened;
          read_only = 1'b1;
        end
        ADDR_GROUP_STATUS: begin
          for (int unsigned core = 0; core < NUM_CORES; core++) begin
            read_data[core*8+0] = seq_regs_stat_i.table_q.core[core].member;
            read_data[core*8+1] = seq_regs_stat_i.table_q.core[core].group_id;
            read_data[core*8+2+:2] = seq_regs_stat_i.table_q.core[core].slot;
            read_data[core*8+4] = seq_regs_stat_i.table_q.core[core].isolated;
            read_data[core*8+5] = seq_regs_stat_i.untested[core];
            read_data[core*8+6] = seq_regs_stat_i.held[core];
          end
          read_only = 1'b1;
        end
        ADDR_GROUP0, ADDR_GROUP1: begin
          group_entry_t entry;
          entry = seq_regs_stat_i.table_q.group[word[0]];
          read_data[2:0] = entry.state;
          read_data[7:4] = entry.members;
          read_data[9:8] = entry.size;
          read_data[13:12] = entry.port;
          read_only = 1'b1;
        end
        ADDR_HEARTBEAT: read_data = heartbeat_q;
        ADDR_CYCLE_LO: begin
          read_data = err_regs_stat_i.cycle[31:0];
          read_only = 1'b1;
        end
        ADDR_CYCLE_HI: begin
          read_data = 32'(cycle_high_q);
          read_only = 1'b1;
        end
        ADDR_ERR_STATUS: read_data = 32'({err_regs_stat_i.sticky[NUM_ERR_SRC-1:1], 1'b0});
        ADDR_ERR_PORT: begin
          read_data[3:0]  = err_regs_stat_i.integrity;
          read_data[11:8] = err_regs_stat_i.availability;
        end
        ADDR_ERR_FIRST: begin
          read_data[4:0] = err_regs_stat_i.first_source;
          read_data[9:8] = err_regs_stat_i.first_core;
          read_data[31]  = err_regs_stat_i.first_valid;
        end
        ADDR_ERR_STAMP_LO: begin
          read_data = err_regs_stat_i.first_stamp[31:0];
          read_only = 1'b1;
        end
        ADDR_ERR_STAMP_HI: begin
          read_data = 32'(err_regs_stat_i.first_stamp[STAMP_W-1:32]);
          read_only = 1'b1;
        end
        ADDR_SAFE_RELEASE: read_data = '0;
        ADDR_ISOLATED: begin
          for (int unsigned core = 0; core < NUM_CORES; core++) begin
            read_data[core] = seq_regs_stat_i.table_q.core[core].isolated;
          end
          read_data[11:8] = seq_regs_stat_i.untested;
          read_only = 1'b1;
        end
        ADDR_ISO_RELEASE: begin
          read_data = '0;
          write_refused = |(wdata[NUM_CORES-1:0] & iso_refused);
        end
        ADDR_SELFTEST_EXP_LO: read_data = selftest_expect_q[31:0];
        ADDR_SELFTEST_EXP_HI: read_data = selftest_expect_q[63:32];
        ADDR_SELFTEST_STATUS: begin
          read_data[3:0] = err_regs_stat_i.selftest_pass;
          read_data[11:8] = err_regs_stat_i.selftest_fail;
          read_only = 1'b1;
        end
        ADDR_CST_CTRL: read_data = 32'(cst_entry_q);
        ADDR_CST_STATUS: begin
          read_data[3:0] = {
            err_regs_stat_i.cst_refused,
            err_regs_stat_i.cst_fail,
            err_regs_stat_i.cst_pass,
            err_regs_stat_i.cst_busy
          };
          read_only = 1'b1;
        end
        ADDR_FW_CTRL: read_data = 32'(fw_regs_stat_i.pending);
        ADDR_FW_STATUS: begin
          read_data[1:0] = {fw_regs_stat_i.parity_error, fw_regs_stat_i.pending};
          read_only = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  logic error;
  logic write_done;
  logic read_done;

  assign error = !mapped || (write && (read_only || write_refused));
  assign write_done = access && write && !error;
  assign read_done = access && !write && !error;

  // The read data is zero at every unmapped address, so PRDATA does not wait for the decode
  // of mapped
  assign regs_apb_rsp_o = '{
          prdata: (access && !write) ? read_data : '0,
          pready: 1'b1,
          pslverr: access && error
      };

  // Register writes
  function automatic logic [TIMER_W-1:0] clamp_timer(logic [TIMER_W-1:0] value);
    return (value < TIMER_W'(TIMER_MIN)) ? TIMER_W'(TIMER_MIN) : value;
  endfunction

  function automatic logic [HEARTBEAT_W-1:0] clamp_heartbeat(logic [31:0] value);
    if (value != '0 && value < HEARTBEAT_MIN) return HEARTBEAT_W'(HEARTBEAT_MIN);
    return value;
  endfunction

  // Region after a write, and its parity for the firewall copy
  fw_region_t region_written;

  always_comb begin
    region_written = shadow_q[region];
    unique case (region_field)
      2'd0: region_written.base = granule_t'(merge(32'(shadow_q[region].base), wdata, strobe));
      2'd1: region_written.limit = granule_t'(merge(32'(shadow_q[region].limit), wdata, strobe));
      2'd2: if (strobe[0]) region_written.enable = wdata[0];
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_base_q <= WIN_BASE_RESET;
      restore_lo_q <= '0;
      restore_hi_q <= '0;
      eligible_q <= '1;
      trigger_size_q <= 2'd2;
      trigger_enable_q <= 1'b0;
      timer_q <= {NUM_TIMERS{TIMER_RESET_VALUE}};
      heartbeat_q <= '0;
      selftest_expect_q <= '0;
      cst_entry_q <= '0;
      shadow_q <= '0;
      shadow_parity_q <= '0;
    end else if (access && write) begin
      // Each register below is writable, so its own address decode stands in for the error
      // decode of the whole map. Region writes wait while the shadow set is pending.
      if (region_hit) begin
        if (!fw_regs_stat_i.pending) begin
          shadow_q[region] <= region_written;
          shadow_parity_q[region] <= fw_region_parity(region_written);
        end
      end else if (word >= ADDR_TIMER_FIRST && word <= ADDR_TIMER_LAST) begin
        timer_q[word-ADDR_TIMER_FIRST] <=
            clamp_timer(TIMER_W'(merge(32'(timer_all[3'(word-ADDR_TIMER_FIRST)]), wdata, strobe)));
      end else begin
        unique case (word)
          ADDR_WIN_BASE: win_base_q <= granule_t'(merge(32'(win_base_q), wdata, strobe));
          ADDR_RESTORE_LO: restore_lo_q <= merge(restore_lo_q, wdata, strobe);
          ADDR_RESTORE_HI: if (strobe[0]) restore_hi_q <= wdata[7:0];
          ADDR_ELIGIBLE: if (strobe[0]) eligible_q <= wdata[NUM_CORES-1:0];
          ADDR_JOIN_CFG:
          if (strobe[0]) begin
            trigger_size_q   <= wdata[1:0];
            trigger_enable_q <= wdata[4];
          end
          ADDR_HEARTBEAT: heartbeat_q <= clamp_heartbeat(merge(heartbeat_q, wdata, strobe));
          ADDR_SELFTEST_EXP_LO:
          selftest_expect_q[31:0] <= merge(selftest_expect_q[31:0], wdata, strobe);
          ADDR_SELFTEST_EXP_HI:
          selftest_expect_q[63:32] <= merge(selftest_expect_q[63:32], wdata, strobe);
          ADDR_CST_CTRL: if (strobe[0]) cst_entry_q <= wdata[2:0];
          default: ;
        endcase
      end
    end
  end

  // CYCLE_HI latch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_high_q <= '0;
    end else if (read_done && !region_hit && word == ADDR_CYCLE_LO) begin
      cycle_high_q <= err_regs_stat_i.cycle[STAMP_W-1:32];
    end
  end

  // Commands
  cmd_t cmd_d;

  always_comb begin
    cmd_d = '0;
    if (write_done && !region_hit) begin
      unique case (word)
        ADDR_JOIN_CMD: begin
          cmd_d.join_start = 1'b1;
          cmd_d.join_size  = wdata[1:0];
        end
        ADDR_ERR_STATUS: cmd_d.err_clear = {wdata[NUM_ERR_SRC-1:1], 1'b0};
        ADDR_ERR_PORT: begin
          cmd_d.integrity_clear = wdata[3:0];
          cmd_d.availability_clear = wdata[11:8];
        end
        ADDR_ERR_FIRST: cmd_d.first_clear = wdata[31];
        ADDR_SAFE_RELEASE: cmd_d.safe_release = wdata[NUM_GROUPS-1:0] & group_safe;
        ADDR_ISO_RELEASE: cmd_d.iso_release = wdata[NUM_CORES-1:0];
        ADDR_CST_CTRL: cmd_d.cst_start = wdata[8];
        ADDR_FW_CTRL: cmd_d.fw_commit = wdata[0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_d;
    end
  end

  assign regs_cmd_o = cmd_q;

  // Heartbeat restart, in step with the new window
  logic heartbeat_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heartbeat_restart_q <= 1'b0;
    end else begin
      heartbeat_restart_q <= write_done && !region_hit && word == ADDR_HEARTBEAT;
    end
  end

  // Configuration
  assign regs_cfg_o = '{
          win_base: win_base_q,
          restore_vector: {restore_hi_q, restore_lo_q},
          eligible: eligible_q,
          trigger_enable: trigger_enable_q,
          trigger_size: trigger_size_q,
          timer_limit: timer_q,
          heartbeat: heartbeat_q,
          heartbeat_restart: heartbeat_restart_q,
          selftest_expect: selftest_expect_q,
          cst_entry: cst_entry_q,
          shadow: shadow_q,
          shadow_parity: shadow_parity_q
      };

endmodule
