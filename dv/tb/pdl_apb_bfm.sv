// APB4 requester
module pdl_apb_bfm
  import pdl_pkg::*;
  import pdl_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);
  timeunit 1ns;
  timeprecision 1ps;

  bit [63:0] rng;
  bit busy;
  longint unsigned last_access;

  initial begin
    req_o = '0;
    rng = test_seed(64'h0a0b_0c0d);
  end

  // One transfer: setup phase, then access phases until PREADY
  task automatic transfer(input logic [11:0] addr, input logic write, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waits;
    logic ready;
    while (busy) @(posedge clk_i);
    busy = 1;
    req_o.paddr <= addr;
    req_o.pwrite <= write;
    req_o.pwdata <= write ? wdata : 32'(rng_next(rng));
    req_o.pstrb <= write ? strb : 4'h0;
    req_o.pprot <= 3'(rng_next(rng));
    req_o.psel <= 1;
    req_o.penable <= 0;
    @(posedge clk_i);
    req_o.penable <= 1;
    waits = 0;

    // Sample the response on the falling edge. Read after the rising edge, it showed the value
    // of the next cycle in Verilator, which resumes this task after the design's flops.
    do begin
      @(negedge clk_i);
      ready = rsp_i.pready;
      rdata = rsp_i.prdata;
      slverr = rsp_i.pslverr;
      @(posedge clk_i);
      waits++;
    end while (ready !== 1'b1 && waits < 16);
    if (waits != 1) tb_error($sformatf("APB access to %h took %0d wait states", addr, waits - 1));
    last_access = cycle;
    req_o.psel <= 0;
    req_o.penable <= 0;
    req_o.pwdata <= 32'(rng_next(rng));
    busy = 0;
  endtask

  // Serve the transfers the tests queue
  initial begin
    forever begin
      pdl_apb_item item;
      while (apb_queue.size() == 0 || apb_hold) @(negedge clk_i);
      item = apb_queue.pop_front();
      transfer(item.addr, item.write, item.data, item.strb, item.rdata, item.slverr);
      item.done = 1;
    end
  end

endmodule
