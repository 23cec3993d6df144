// APB register block of the rollback unit, zero wait states. Writes take effect at the end
// of the access phase, refused accesses get PSLVERR and change nothing. The block also keeps
// the counters, the drain bus-error record, the sticky own errors with the first one and its
// cycle stamp, and forms the STATUS word that the front answers window reads with.
module pdl_rb_regs
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // PPROT is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t       apb_regs_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t       regs_apb_rsp_o,
    // Configuration, STATUS word and interrupt
    output rb_cfg_t        regs_cfg_o,
    output rb_status_t     regs_front_status_o,
    output logic           regs_epoch_err_active_o,
    output logic           regs_plat_irq_o,
    // Unit state
    input  rb_epoch_stat_t epoch_regs_stat_i,
    input  rb_bus_err_t    drain_regs_bus_err_i,
    // Own errors of each unit
    input  rb_err_vec_t    front_regs_err_i,
    input  rb_err_vec_t    buffer_regs_err_i,
    input  rb_err_vec_t    merge_regs_err_i,
    input  rb_err_vec_t    drain_regs_err_i,
    input  rb_err_vec_t    epoch_regs_err_i
);

  localparam int unsigned HALF_W = STAMP_W / 2;
  localparam int unsigned HIGH_W = STAMP_W - 32;
  localparam int unsigned VECTOR_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned SOURCE_W = $bits(rb_err_src_e);

  // Sources 1 and up; bit 0 stands for no source and never sets
  localparam rb_err_vec_t ERR_SOURCES = ~rb_err_vec_t'(1);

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

  // Access decode
  logic access;
  logic write;
  logic [APB_ADDR_W-1:0] offset;
  logic [31:0] wdata;
  logic [3:0] strobe;

  assign access = apb_regs_req_i.psel && apb_regs_req_i.penable;
  assign write  = apb_regs_req_i.pwrite;
  assign offset = {apb_regs_req_i.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata  = apb_regs_req_i.pwdata;
  assign strobe = apb_regs_req_i.pstrb;

  // Configuration registers
  logic arm_enable_q;
  logic [2:0] drain_prot_q;
  granule_t win_base_q;
  logic [31:0] vector_lo_q;
  logic [VECTOR_HI_W-1:0] vector_hi_q;
  logic [RB_COUNT_W-1:0] limit_q;
  logic [RB_NUM_IRQ-1:0] irq_enable_q;

  // Counters and records
  logic [RB_NUM_IRQ-1:0] irq_status_q;
  logic [RB_COUNTER_W-1:0] commits_q;
  logic [RB_COUNTER_W-1:0] rollbacks_q;
  logic [RB_COUNTER_W-1:0] overflows_q;
  rb_bus_err_t bus_err_q;
  rb_err_vec_t err_status_q;
  logic first_valid_q;
  rb_err_src_e first_source_q;
  logic [STAMP_W-1:0] first_stamp_q;
  logic [HIGH_W-1:0] cycle_latch_q;
  logic irq_q;

  // Cycle counter
  // The low half reports its wrap one cycle ahead, so the two halves count without a
  // 48-bit carry chain.
  logic [HALF_W-1:0] cycle_low_q;
  logic [HALF_W-1:0] cycle_high_q;
  logic cycle_wrap_q;
  logic [STAMP_W-1:0] cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_low_q  <= '0;
      cycle_high_q <= '0;
      cycle_wrap_q <= 1'b0;
    end else begin
      cycle_low_q <= cycle_low_q + HALF_W'(1);
      if (cycle_wrap_q) cycle_high_q <= cycle_high_q + HALF_W'(1);
      cycle_wrap_q <= cycle_low_q == {{(HALF_W - 1) {1'b1}}, 1'b0};
    end
  end

  assign cycle = {cycle_high_q, cycle_low_q};

  // STATUS word
  rb_status_t status;

  always_comb begin
    status = '0;
    status.commits = commits_q[15:0];
    status.bus_error = irq_status_q[RB_IRQ_BUS_ERROR];
    status.own_error = err_status_q != '0;
    status.irrevocable_seen = epoch_regs_stat_i.irrevocable_seen;
    status.overflow_seen = epoch_regs_stat_i.overflow_seen;
    status.count = epoch_regs_stat_i.count;
    status.empty = epoch_regs_stat_i.empty;
    status.revocable = epoch_regs_stat_i.revocable;
    status.armed = epoch_regs_stat_i.armed;
    status.state = epoch_regs_stat_i.state;
  end

  // Read data and errors
  logic [31:0] read_data;
  logic mapped;
  logic read_only;

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (offset)
      RB_REG_ID: begin
        read_data = RB_ID_VALUE;
        read_only = 1'b1;
      end
      RB_REG_VERSION: begin
        read_data = RB_VERSION_VALUE;
        read_only = 1'b1;
      end
      RB_REG_CTRL: begin
        read_data[0]   = arm_enable_q;
        read_data[6:4] = drain_prot_q;
      end
      RB_REG_WIN_BASE: read_data = 32'(win_base_q);
      RB_REG_VECTOR_LO: read_data = vector_lo_q;
      RB_REG_VECTOR_HI: read_data = 32'(vector_hi_q);
      RB_REG_ROLLBACK_LIMIT: read_data = 32'(limit_q);
      RB_REG_EPOCH: begin
        read_data = status[31:0];
        read_only = 1'b1;
      end
      RB_REG_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      RB_REG_IRQ_STATUS: read_data = 32'(irq_status_q);
      RB_REG_COMMITS: begin
        read_data = commits_q;
        read_only = 1'b1;
      end
      RB_REG_ROLLBACKS: begin
        read_data = rollbacks_q;
        read_only = 1'b1;
      end
      RB_REG_OVERFLOWS: begin
        read_data = overflows_q;
        read_only = 1'b1;
      end
      RB_REG_BUS_ERR_LO: begin
        read_data = bus_err_q.addr[31:0];
        read_only = 1'b1;
      end
      RB_REG_BUS_ERR_HI: begin
        read_data = 32'(bus_err_q.addr[AXI_ADDR_W-1:32]);
        read_only = 1'b1;
      end
      RB_REG_BUS_ERR_INFO: begin
        read_data[1:0] = bus_err_q.resp;
        read_data[31]  = bus_err_q.valid;
      end
      RB_REG_ERR_STATUS: read_data = 32'(err_status_q);
      RB_REG_ERR_FIRST: begin
        read_data[SOURCE_W-1:0] = first_source_q;
        read_data[31] = first_valid_q;
      end
      RB_REG_ERR_STAMP_LO: begin
        read_data = first_stamp_q[31:0];
        read_only = 1'b1;
      end
      RB_REG_ERR_STAMP_HI: begin
        read_data = 32'(first_stamp_q[STAMP_W-1:32]);
        read_only = 1'b1;
      end
      RB_REG_CYCLE_LO: begin
        read_data = cycle[31:0];
        read_only = 1'b1;
      end
      RB_REG_CYCLE_HI: begin
        read_data = 32'(cycle_latch_q);
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  logic error;
  logic write_done;
  logic read_done;

  assign error = !mapped || (write && read_only);
  assign write_done = access && write && !error;
  assign read_done = access && !write && !error;

  assign regs_apb_rsp_o = '{
          prdata: (access && !write) ? read_data : '0,
          pready: 1'b1,
          pslverr: access && error
      };

  // Writes to the W1C registers
  logic irq_status_write;
  logic bus_err_info_write;
  logic err_status_write;
  logic err_first_write;

  assign irq_status_write = write_done && offset == RB_REG_IRQ_STATUS;
  assign bus_err_info_write = write_done && offset == RB_REG_BUS_ERR_INFO;
  assign err_status_write = write_done && offset == RB_REG_ERR_STATUS;
  assign err_first_write = write_done && offset == RB_REG_ERR_FIRST;

  // Configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_enable_q <= 1'b0;
      drain_prot_q <= RB_DRAIN_PROT_RESET;
      win_base_q <= RB_WIN_BASE_RESET;
      vector_lo_q <= '0;
      vector_hi_q <= '0;
      limit_q <= RB_LIMIT_RESET;
      irq_enable_q <= '0;
    end else if (write_done) begin
      unique case (offset)
        RB_REG_CTRL: begin
          if (strobe[0]) begin
            arm_enable_q <= wdata[0];
            drain_prot_q <= wdata[6:4];
          end
        end
        RB_REG_WIN_BASE: win_base_q <= granule_t'(merge(32'(win_base_q), wdata, strobe));
        RB_REG_VECTOR_LO: vector_lo_q <= merge(vector_lo_q, wdata, strobe);
        RB_REG_VECTOR_HI: if (strobe[0]) vector_hi_q <= wdata[VECTOR_HI_W-1:0];
        RB_REG_ROLLBACK_LIMIT: if (strobe[0]) limit_q <= wdata[RB_COUNT_W-1:0];
        RB_REG_IRQ_ENABLE: if (strobe[0]) irq_enable_q <= wdata[RB_NUM_IRQ-1:0];
        default: ;
      endcase
    end
  end

  assign regs_cfg_o = '{
          arm_enable: arm_enable_q,
          drain_prot: drain_prot_q,
          win_base: win_base_q,
          vector: {vector_hi_q, vector_lo_q},
          limit: limit_q
      };

  // Event counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q <= '0;
    end else if (epoch_regs_stat_i.commit_done) begin
      commits_q <= commits_q + RB_COUNTER_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollbacks_q <= '0;
    end else if (epoch_regs_stat_i.rollback) begin
      rollbacks_q <= rollbacks_q + RB_COUNTER_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflows_q <= '0;
    end else if (epoch_regs_stat_i.overflow) begin
      overflows_q <= overflows_q + RB_COUNTER_W'(1);
    end
  end

  // Drain bus-error record, first one while valid is clear
  logic bus_err_clear;
  logic bus_err_open;

  assign bus_err_clear = bus_err_info_write && wdata[31];
  assign bus_err_open  = !bus_err_q.valid || bus_err_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_q <= '0;
    end else if (drain_regs_bus_err_i.valid && bus_err_open) begin
      bus_err_q <= drain_regs_bus_err_i;
    end else if (bus_err_clear) begin
      bus_err_q.valid <= 1'b0;
    end
  end

  // Own errors
  rb_err_vec_t err_new;
  rb_err_vec_t err_clear;
  logic err_any;

  assign err_new = (front_regs_err_i | buffer_regs_err_i | merge_regs_err_i | drain_regs_err_i
                    | epoch_regs_err_i) & ERR_SOURCES;
  assign err_any = err_new != '0;
  assign err_clear = err_status_write ? rb_err_vec_t'(wdata) & ERR_SOURCES : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
    end else begin
      err_status_q <= err_new | (err_status_q & ~err_clear);
    end
  end

  // First own error: the lowest source of its cycle, stamped with that cycle
  rb_err_src_e err_lowest;

  always_comb begin
    err_lowest = RB_ERR_NONE;
    for (int source = RB_NUM_ERR_SRC - 1; source >= 1; source--) begin
      if (err_new[source]) err_lowest = rb_err_src_e'(source);
    end
  end

  logic first_clear;
  logic first_open;

  assign first_clear = err_first_write && wdata[31];
  assign first_open  = !first_valid_q || first_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      first_source_q <= RB_ERR_NONE;
      first_stamp_q  <= '0;
    end else if (err_any && first_open) begin
      first_valid_q  <= 1'b1;
      first_source_q <= err_lowest;
      first_stamp_q  <= cycle;
    end else if (first_clear) begin
      first_valid_q <= 1'b0;
    end
  end

  // Interrupt status, write 1 to clear; a new occurrence wins over the clear
  logic [RB_NUM_IRQ-1:0] irq_set;
  logic [RB_NUM_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[RB_IRQ_OVERFLOW] = epoch_regs_stat_i.overflow;
    irq_set[RB_IRQ_BUS_ERROR] = drain_regs_bus_err_i.valid;
    irq_set[RB_IRQ_OWN_ERROR] = err_any;
  end

  assign irq_clear = irq_status_write ? wdata[RB_NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_set | (irq_status_q & ~irq_clear);
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // CYCLE_HI latch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_latch_q <= '0;
    end else if (read_done && offset == RB_REG_CYCLE_LO) begin
      cycle_latch_q <= cycle[STAMP_W-1:32];
    end
  end

  assign regs_front_status_o = status;
  assign regs_epoch_err_active_o = err_status_q != '0;
  assign regs_plat_irq_o = irq_q;

endmodule
