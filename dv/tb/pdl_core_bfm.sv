// Pin wrapper of one behavioral core
module pdl_core_bfm
  import pdl_pkg::*;
  import pdl_tb_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input  logic             clk_i,
    input  axi_rsp_t         rsp_i,
    input  logic             reset_i,
    input  logic             halt_req_i,
    input  logic             meip_i,
    input  logic             mtip_i,
    input  logic             msip_i,
    input  axi_addr_t        reset_vector_i,
    input  logic      [63:0] hart_id_i,
    output axi_req_t         req_o,
    output logic             halted_o,
    output logic             wfi_o
);
  timeunit 1ns;
  timeprecision 1ps;

  pdl_core_model model;
  inject_e inject_kind;
  longint unsigned inject_cycle;

  initial begin
    model = new(INDEX);
    cores[INDEX] = model;
    inject_kind = INJECT_NONE;
    req_o = model.req;
    halted_o = 0;
    wfi_o = 0;
  end

  // Flip a state bit of this core at the edge that ends the given cycle
  function automatic void schedule(inject_e kind, longint unsigned when);
    inject_kind = kind;
    inject_cycle = when;
  endfunction

  always @(posedge clk_i) begin
    if (inject_kind != INJECT_NONE && cycle + 1 == inject_cycle) begin
      model.hook(inject_kind);
      inject_kind = INJECT_NONE;
    end
    model.step(rsp_i, reset_i, halt_req_i, meip_i, mtip_i, msip_i, reset_vector_i, hart_id_i);
    req_o <= model.req;
    halted_o <= model.halted;
    wfi_o <= model.wfi;
  end

endmodule
