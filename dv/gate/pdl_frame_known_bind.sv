// Known-output check on the frame, for the netlist and the RTL alike
bind pdl_frame pdl_frame_known_checker u_known_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .frame_core_rsp_o       (frame_core_rsp_o),
    .frame_port_req_o       (frame_port_req_o),
    .frame_core_reset_o     (frame_core_reset_o),
    .frame_core_halt_req_o  (frame_core_halt_req_o),
    .frame_core_meip_o      (frame_core_meip_o),
    .frame_core_mtip_o      (frame_core_mtip_o),
    .frame_core_msip_o      (frame_core_msip_o),
    .frame_sm_integrity_o   (frame_sm_integrity_o),
    .frame_sm_availability_o(frame_sm_availability_o),
    .frame_sm_lock_o        (frame_sm_lock_o),
    .frame_sm_phase_o       (frame_sm_phase_o),
    .frame_apb_rsp_o        (frame_apb_rsp_o)
);
