// Register block under test and its APB requester, shared by the register-block testbenches.
// Each transfer starts from a falling edge.

  apb_req_t req;
  apb_rsp_t rsp;
  cfg_t cfg;
  cmd_t cmd;
  seq_stat_t seq_stat;
  err_stat_t err_stat;
  fw_stat_t fw_stat;

  pdl_regs u_regs (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_regs_req_i (req),
      .regs_apb_rsp_o (rsp),
      .regs_cfg_o     (cfg),
      .regs_cmd_o     (cmd),
      .seq_regs_stat_i(seq_stat),
      .err_regs_stat_i(err_stat),
      .fw_regs_stat_i (fw_stat)
  );

  task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe);
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = data;
    req.pstrb = strobe;
    @(negedge clk);
    req.penable = 1'b1;
  endtask

  // Access phase: PREADY is always high, so the transfer completes at the next rising edge
  task automatic apb_complete(output logic [31:0] read_data, output bit slverr);
    @(posedge clk);
    read_data = rsp.prdata;
    slverr = rsp.pslverr;
  endtask

  task automatic apb_release();
    @(negedge clk);
    req.psel = 1'b0;
    req.penable = 1'b0;
  endtask
