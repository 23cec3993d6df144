// Every control output of the frame is known from the first clock edge after reset release
module pdl_frame_known_checker
  import pdl_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input axi_rsp_t   [NUM_CORES-1:0]      frame_core_rsp_o,
    input axi_req_t   [NUM_CORES-1:0]      frame_port_req_o,
    input core_mask_t                      frame_core_reset_o,
    input core_mask_t                      frame_core_halt_req_o,
    input core_mask_t                      frame_core_meip_o,
    input core_mask_t                      frame_core_mtip_o,
    input core_mask_t                      frame_core_msip_o,
    input logic       [NUM_CORES-1:0][1:0] frame_sm_integrity_o,
    input logic       [NUM_CORES-1:0][1:0] frame_sm_availability_o,
    input logic       [NUM_CORES-1:0][1:0] frame_sm_lock_o,
    input logic       [          1:0]      frame_sm_phase_o,
    input apb_rsp_t                        frame_apb_rsp_o
);
  timeunit 1ns;
  timeprecision 1ps;

  core_mask_t  rsp_control[5];
  core_mask_t  req_control[5];
  int unsigned checked_q;

  // Handshakes of the core and port links
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      rsp_control[0][core] = frame_core_rsp_o[core].aw_ready;
      rsp_control[1][core] = frame_core_rsp_o[core].w_ready;
      rsp_control[2][core] = frame_core_rsp_o[core].ar_ready;
      rsp_control[3][core] = frame_core_rsp_o[core].r_valid;
      rsp_control[4][core] = frame_core_rsp_o[core].b_valid;
      req_control[0][core] = frame_port_req_o[core].aw_valid;
      req_control[1][core] = frame_port_req_o[core].w_valid;
      req_control[2][core] = frame_port_req_o[core].ar_valid;
      req_control[3][core] = frame_port_req_o[core].r_ready;
      req_control[4][core] = frame_port_req_o[core].b_ready;
    end
  end

  // Checked at every clock edge with the reset released, the first one included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 0;
    end else begin
      checked_q <= checked_q + 1;
      for (int field = 0; field < 5; field++) begin
        if ($isunknown(rsp_control[field]) || $isunknown(req_control[field])) begin
          $error("known check: unknown AXI handshake %0d at edge %0d after reset: %b %b", field,
                 checked_q, rsp_control[field], req_control[field]);
        end
      end
      if ($isunknown(
              {
                frame_core_reset_o,
                frame_core_halt_req_o,
                frame_core_meip_o,
                frame_core_mtip_o,
                frame_core_msip_o
              }
          )) begin
        $error("known check: unknown reset, halt or interrupt line at edge %0d after reset",
               checked_q);
      end
      if ($isunknown(
              {frame_sm_integrity_o, frame_sm_availability_o, frame_sm_lock_o, frame_sm_phase_o}
          )) begin
        $error("known check: unknown safety-manager pin at edge %0d after reset", checked_q);
      end
      if ($isunknown(frame_apb_rsp_o.pready)) begin
        $error("known check: unknown APB ready at edge %0d after reset", checked_q);
      end
    end
  end

  final begin
    $display("KNOWN CHECK edges=%0d", checked_q);
  end

endmodule
