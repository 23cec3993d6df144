// Frame ports that show the effect of a fault and its detection
bind pdl_frame pdl_fs_probe #(
    .IN_W (1),
    .PORTS(1'b1),
    .OUT_W($bits(frame_port_req_o))
) u_fs_port_req (
    .clk_i(clk_i),
    .in_i (rst_ni),
    .out_i(frame_port_req_o)
);

bind pdl_frame pdl_fs_probe #(
    .IN_W (1),
    .PORTS(1'b1),
    .OUT_W($bits(frame_core_rsp_o))
) u_fs_core_rsp (
    .clk_i(clk_i),
    .in_i (rst_ni),
    .out_i(frame_core_rsp_o)
);

bind pdl_frame pdl_fs_probe #(
    .IN_W(1),
    .PORTS(1'b1),
    .OUT_W($bits(
        {frame_sm_phase_o, frame_sm_lock_o, frame_sm_integrity_o, frame_sm_availability_o}
    ))
) u_fs_sm_pins (
    .clk_i(clk_i),
    .in_i (rst_ni),
    .out_i({frame_sm_phase_o, frame_sm_lock_o, frame_sm_integrity_o, frame_sm_availability_o})
);
