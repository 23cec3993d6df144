// APB requester of the register-block testbenches. The including module declares req and rsp
// and starts each transfer from a falling edge.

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
