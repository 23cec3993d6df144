// Safety-manager monitor: checks the dual-rail pins every cycle and decodes them
module pdl_sm_monitor
  import pdl_pkg::*;
  import pdl_tb_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [NUM_CORES-1:0][1:0] integrity_i,
    input logic [NUM_CORES-1:0][1:0] availability_i,
    input logic [NUM_CORES-1:0][1:0] lock_i,
    input logic [           1:0]      phase_i
);
  timeunit 1ns;
  timeprecision 1ps;

  logic phase_q;
  logic running_q;

  function automatic string pair_text(logic [1:0] value);
    return $sformatf("%b", value);
  endfunction

  always @(posedge clk_i) begin
    sm_view_t view;
    view = '0;
    if (rst_ni !== 1'b1) begin
      if (phase_i !== 2'b01) tb_error($sformatf("phase pair %b during reset", phase_i));
      for (int p = 0; p < NUM_CORES; p++) begin
        if (integrity_i[p] !== 2'b01 || availability_i[p] !== 2'b01 || lock_i[p] !== 2'b01)
          tb_error($sformatf("port %0d pins %b %b %b during reset, expected 01", p,
                             integrity_i[p], availability_i[p], lock_i[p]));
      end
      running_q <= 0;
      phase_q <= 0;
      view.lock_valid = '1;
    end else begin
      logic [1:0] healthy;
      healthy = {phase_i[1], ~phase_i[1]};
      if (phase_i[1] === phase_i[0] || $isunknown(phase_i))
        tb_error($sformatf("phase pair %b is not complementary", phase_i));
      if (running_q && phase_i[1] === phase_q)
        tb_error($sformatf("phase pair %b did not alternate", phase_i));
      view.phase = phase_i[1];
      for (int p = 0; p < NUM_CORES; p++) begin
        if (integrity_i[p] === 2'b00) view.integrity[p] = 1;
        else if (integrity_i[p] !== healthy)
          tb_error($sformatf("port %0d integrity pair %b with phase %b", p, integrity_i[p],
                             phase_i));
        if (availability_i[p] === 2'b00) view.availability[p] = 1;
        else if (availability_i[p] !== healthy)
          tb_error($sformatf("port %0d availability pair %b with phase %b", p,
                             availability_i[p], phase_i));
        if (lock_i[p] === healthy) begin
          view.lock_valid[p] = 1;
        end else if (lock_i[p] === ~healthy) begin
          view.lock_valid[p] = 1;
          view.locked[p] = 1;
        end else begin
          tb_error($sformatf("port %0d lock pair %b with phase %b", p, lock_i[p], phase_i));
        end
      end
      running_q <= 1;
      phase_q <= phase_i[1];
    end
    sm_view = view;
  end

endmodule
