// Voted AXI path of the triple. The members' aligned request bundles are held beside the
// compare pipeline and, when the voter finds a majority, the selected member's AW, W and AR
// handshakes are pushed into per-channel buffers whose registered heads drive the voted port.
// Readys toward the members come from credits so that they never depend on the port, and the
// port's R and B beats are buffered and shown to each member through its own read pointer.
module pdl_vote_path
  import pdl_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  vote_ctrl_t                 seq_vote_ctrl_i,
    input  core_cmp_t  [NUM_CORES-1:0] desk_vote_cmp_i,
    input  logic                       voter_path_push_i,
    input  slot_t                      voter_path_select_i,
    input  logic                       voter_path_push_n_i,
    input  slot_t                      voter_path_select_n_i,
    input  axi_req_t   [NUM_CORES-1:0] core_vote_req_i,
    input  granule_t                   regs_vote_win_base_i,
    output axi_req_t                   vote_port_req_o,
    output req_par_t                   vote_port_par_o,
    output logic                       vote_port_ar_win_o,
    output logic                       vote_port_aw_win_o,
    input  axi_rsp_t   [          1:0] port_vote_rsp_i,
    input  port_stat_t [          1:0] port_vote_stat_i,
    output logic       [          2:0] vote_repl_ready_o,
    output axi_rsp_t   [MAX_SLOTS-1:0] vote_repl_view_o,
    output logic                       vote_seq_busy_o,
    output err_flags_t                 vote_err_o
);

  // Cycles from member 0's handover to the push
  localparam int unsigned VOTE_STAGES = 4;

  localparam int unsigned CHANNEL_AR = 0;
  localparam int unsigned CHANNEL_W = 1;
  localparam int unsigned CHANNEL_AW = 2;
  localparam int unsigned NUM_CHANNELS = 3;

  typedef logic [VOTE_PTR_W:0] count_t;

  typedef struct packed {
    axi_ax_t aw;
    ax_par_t aw_par;
    axi_w_t  w;
    w_par_t  w_par;
    axi_ax_t ar;
    ax_par_t ar_par;
  } vote_payload_t;

  typedef logic [NUM_CHANNELS-1:0] channel_mask_t;

  typedef struct packed {
    logic aw;
    logic ar;
  } window_t;

  function automatic logic two_or_more(logic [MAX_SLOTS-1:0] value);
    return (value[0] & value[1]) | (value[0] & value[2]) | (value[1] & value[2]);
  endfunction

  function automatic channel_mask_t request_valid(logic aw_valid, logic w_valid, logic ar_valid);
    channel_mask_t valid;
    valid[CHANNEL_AW] = aw_valid;
    valid[CHANNEL_W]  = w_valid;
    valid[CHANNEL_AR] = ar_valid;
    return valid;
  endfunction

  logic active;
  logic open_path;
  logic [MAX_SLOTS-1:0] live;
  axi_rsp_t port_rsp;
  axi_rsp_t group_rsp;
  // Busy and the stalled flag of the port are the sequencer's
  /* verilator lint_off UNUSEDSIGNAL */
  port_stat_t port_stat;
  /* verilator lint_on UNUSEDSIGNAL */
  core_mask_t group_cores;

  vote_payload_t [MAX_SLOTS-1:0] slot_payload_s2;
  channel_mask_t [MAX_SLOTS-1:0] slot_valid_s2;
  vote_payload_t [MAX_SLOTS-1:0] slot_payload_s3_q;
  channel_mask_t [MAX_SLOTS-1:0] slot_valid_s3_q;
  vote_payload_t [MAX_SLOTS-1:0] slot_payload_s4_q;
  channel_mask_t [MAX_SLOTS-1:0] slot_valid_s4_q;
  window_t [MAX_SLOTS-1:0] slot_window_s4_q;
  vote_payload_t selected_payload;
  channel_mask_t selected_valid;
  window_t selected_window;

  channel_mask_t hold;
  channel_mask_t credit_ready;
  channel_mask_t push_ready;
  channel_mask_t push;
  channel_mask_t pop_ready;
  channel_mask_t head_valid;
  channel_mask_t [VOTE_STAGES:1] ready_stage;
  logic [NUM_CHANNELS-1:0][VOTE_STAGES:1] channel_stage;
  count_t [NUM_CHANNELS-1:0] request_occupancy;
  channel_mask_t request_parity_error;
  channel_mask_t request_index_error;
  channel_mask_t request_copy_error;
  channel_mask_t credit_copy_error;

  logic [MAX_SLOTS-1:0] r_member_ready;
  logic [MAX_SLOTS-1:0] b_member_ready;
  logic [MAX_SLOTS-1:0] r_view_valid;
  logic [MAX_SLOTS-1:0] b_view_valid;
  logic [MAX_SLOTS-1:0][R_BITS-1:0] r_view_payload;
  logic [MAX_SLOTS-1:0][B_BITS-1:0] b_view_payload;
  logic r_port_ready;
  logic b_port_ready;
  count_t r_occupancy;
  count_t b_occupancy;
  logic [1:0] response_parity_error;
  logic [1:0] response_index_error;
  logic [1:0] response_copy_error;

  channel_mask_t lead_valid;
  channel_mask_t second_valid;
  logic lead_handover;
  logic lead_handover_q;
  logic second_handover;
  logic pipeline_busy;

  assign active = seq_vote_ctrl_i.active;
  assign open_path = seq_vote_ctrl_i.active && !seq_vote_ctrl_i.flush;
  assign live = seq_vote_ctrl_i.live;
  assign port_rsp = port_vote_rsp_i[seq_vote_ctrl_i.port];
  assign port_stat = port_vote_stat_i[seq_vote_ctrl_i.port];

  // Once the owner has left in the exit tail, its port answers the free owner. The group's
  // other members are live for up to two more cycles, so we take no beat and no ready from
  // that port from the owner's release cycle on.
  always_comb begin
    group_rsp = port_rsp;
    if (seq_vote_ctrl_i.port_free) begin
      group_rsp.aw_ready = 1'b0;
      group_rsp.w_ready  = 1'b0;
      group_rsp.ar_ready = 1'b0;
      group_rsp.r_valid  = 1'b0;
      group_rsp.b_valid  = 1'b0;
    end
  end

  // Member bundles at the deskew output (t+2)
  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      core_cmp_t bundle;
      bundle = desk_vote_cmp_i[seq_vote_ctrl_i.member[k]];
      slot_payload_s2[k] = '{
          aw: bundle.bundle.req.aw,
          aw_par: bundle.par.payload.aw,
          w: bundle.bundle.req.w,
          w_par: bundle.par.payload.w,
          ar: bundle.bundle.req.ar,
          ar_par: bundle.par.payload.ar
      };
      slot_valid_s2[k] = open_path ? request_valid(
          bundle.bundle.req.aw_valid, bundle.bundle.req.w_valid, bundle.bundle.req.ar_valid) : '0;
    end
  end

  // Held beside compare stages 1 and 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_s3_q <= '0;
      slot_valid_s4_q <= '0;
    end else begin
      slot_valid_s3_q <= slot_valid_s2;
      slot_valid_s4_q <= open_path ? slot_valid_s3_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_path) begin
      slot_payload_s3_q <= slot_payload_s2;
      slot_payload_s4_q <= slot_payload_s3_q;
    end
  end

  // Window decode with the base of member 0's handover cycle, which a WIN_BASE write after
  // the handover must not change
  localparam int unsigned BASE_DELAY = 3;

  granule_t [BASE_DELAY:1] win_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_base_q <= '{default: WIN_BASE_RESET};
    end else begin
      win_base_q <= {win_base_q[BASE_DELAY-1:1], regs_vote_win_base_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_path) begin
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        slot_window_s4_q[k].ar <= window_hit(slot_payload_s3_q[k].ar.addr, win_base_q[BASE_DELAY]);
        slot_window_s4_q[k].aw <= window_hit(slot_payload_s3_q[k].aw.addr, win_base_q[BASE_DELAY]);
      end
    end
  end

  // Selected member at t+4
  always_comb begin
    case (voter_path_select_i)
      2'd0: begin
        selected_payload = slot_payload_s4_q[0];
        selected_valid   = slot_valid_s4_q[0];
        selected_window  = slot_window_s4_q[0];
      end
      2'd1: begin
        selected_payload = slot_payload_s4_q[1];
        selected_valid   = slot_valid_s4_q[1];
        selected_window  = slot_window_s4_q[1];
      end
      default: begin
        selected_payload = slot_payload_s4_q[2];
        selected_valid   = slot_valid_s4_q[2];
        selected_window  = slot_window_s4_q[2];
      end
    endcase
  end

  // Holds at the credit source. The port's write hold stops AW only, since a pending window
  // write still needs its W beats.
  assign hold[CHANNEL_AW] = port_stat.write_hold || seq_vote_ctrl_i.hold_write;
  assign hold[CHANNEL_W]  = seq_vote_ctrl_i.hold_write;
  assign hold[CHANNEL_AR] = port_stat.read_hold || seq_vote_ctrl_i.hold_read;

  // Credits
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_credit
    pdl_vote_credit #(
        .STAGES(VOTE_STAGES)
    ) u_credit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .open_i       (open_path),
        .hold_i       (hold[ch]),
        .occupancy_i  (request_occupancy[ch]),
        .ready_o      (credit_ready[ch]),
        .ready_stage_o(channel_stage[ch]),
        .push_ready_o (push_ready[ch]),
        .copy_error_o (credit_copy_error[ch])
    );
  end

  always_comb begin
    for (int unsigned s = 1; s <= VOTE_STAGES; s++) begin
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        ready_stage[s][ch] = channel_stage[ch][s];
      end
    end
  end

  assign vote_repl_ready_o = credit_ready;

  // Pushes, only for a handshake as member 0 saw it, and only when both voter copies push
  logic voter_push;
  logic voter_rail_error;

  assign voter_push = voter_path_push_i && !voter_path_push_n_i;
  assign voter_rail_error = (voter_path_push_i == voter_path_push_n_i) ||
      (voter_path_select_i != ~voter_path_select_n_i);
  assign push = (voter_push && open_path) ? (selected_valid & push_ready) : '0;

  // Request buffers. The address buffers carry the window decode beside the payload.
  // verilator lint_off UNUSEDSIGNAL
  // A W beat has no window decode
  logic w_head_window;
  // verilator lint_on UNUSEDSIGNAL
  pdl_vote_request_buffer #(
      .PAYLOAD_W(AX_BITS),
      .PARITY_W (AX_PAR_W),
      .WINDOW_EN(1'b1)
  ) u_aw_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!open_path),
      .push_i        (push[CHANNEL_AW]),
      .push_payload_i(selected_payload.aw),
      .push_parity_i (selected_payload.aw_par),
      .push_window_i (selected_window.aw),
      .port_ready_i  (pop_ready[CHANNEL_AW]),
      .head_valid_o  (head_valid[CHANNEL_AW]),
      .head_payload_o(vote_port_req_o.aw),
      .head_parity_o (vote_port_par_o.aw),
      .head_window_o (vote_port_aw_win_o),
      .occupancy_o   (request_occupancy[CHANNEL_AW]),
      .parity_error_o(request_parity_error[CHANNEL_AW]),
      .index_error_o (request_index_error[CHANNEL_AW]),
      .copy_error_o  (request_copy_error[CHANNEL_AW])
  );

  pdl_vote_request_buffer #(
      .PAYLOAD_W(W_BITS),
      .PARITY_W (W_PAR_W)
  ) u_w_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!open_path),
      .push_i        (push[CHANNEL_W]),
      .push_payload_i(selected_payload.w),
      .push_parity_i (selected_payload.w_par),
      .push_window_i (1'b0),
      .port_ready_i  (pop_ready[CHANNEL_W]),
      .head_valid_o  (head_valid[CHANNEL_W]),
      .head_payload_o(vote_port_req_o.w),
      .head_parity_o (vote_port_par_o.w),
      .head_window_o (w_head_window),
      .occupancy_o   (request_occupancy[CHANNEL_W]),
      .parity_error_o(request_parity_error[CHANNEL_W]),
      .index_error_o (request_index_error[CHANNEL_W]),
      .copy_error_o  (request_copy_error[CHANNEL_W])
  );

  pdl_vote_request_buffer #(
      .PAYLOAD_W(AX_BITS),
      .PARITY_W (AX_PAR_W),
      .WINDOW_EN(1'b1)
  ) u_ar_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!open_path),
      .push_i        (push[CHANNEL_AR]),
      .push_payload_i(selected_payload.ar),
      .push_parity_i (selected_payload.ar_par),
      .push_window_i (selected_window.ar),
      .port_ready_i  (pop_ready[CHANNEL_AR]),
      .head_valid_o  (head_valid[CHANNEL_AR]),
      .head_payload_o(vote_port_req_o.ar),
      .head_parity_o (vote_port_par_o.ar),
      .head_window_o (vote_port_ar_win_o),
      .occupancy_o   (request_occupancy[CHANNEL_AR]),
      .parity_error_o(request_parity_error[CHANNEL_AR]),
      .index_error_o (request_index_error[CHANNEL_AR]),
      .copy_error_o  (request_copy_error[CHANNEL_AR])
  );

  assign pop_ready[CHANNEL_AW] = group_rsp.aw_ready;
  assign pop_ready[CHANNEL_W] = group_rsp.w_ready;
  assign pop_ready[CHANNEL_AR] = group_rsp.ar_ready;

  assign vote_port_req_o.aw_valid = head_valid[CHANNEL_AW];
  assign vote_port_req_o.w_valid = head_valid[CHANNEL_W];
  assign vote_port_req_o.ar_valid = head_valid[CHANNEL_AR];
  assign vote_port_req_o.r_ready = r_port_ready;
  assign vote_port_req_o.b_ready = b_port_ready;

  // Response buffers
  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      r_member_ready[k] = core_vote_req_i[seq_vote_ctrl_i.member[k]].r_ready;
      b_member_ready[k] = core_vote_req_i[seq_vote_ctrl_i.member[k]].b_ready;
    end
  end

  pdl_vote_response_buffer #(
      .PAYLOAD_W(R_BITS),
      .PARITY_W (R_PAR_W)
  ) u_r_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!open_path),
      .sink_i        (active && seq_vote_ctrl_i.flush),
      .live_i        (live),
      .port_valid_i  (group_rsp.r_valid),
      .port_payload_i(group_rsp.r),
      .port_ready_o  (r_port_ready),
      .member_ready_i(r_member_ready),
      .view_valid_o  (r_view_valid),
      .view_payload_o(r_view_payload),
      .occupancy_o   (r_occupancy),
      .parity_error_o(response_parity_error[0]),
      .index_error_o (response_index_error[0]),
      .copy_error_o  (response_copy_error[0])
  );

  pdl_vote_response_buffer #(
      .PAYLOAD_W(B_BITS),
      .PARITY_W (B_PAR_W)
  ) u_b_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (!open_path),
      .sink_i        (active && seq_vote_ctrl_i.flush),
      .live_i        (live),
      .port_valid_i  (group_rsp.b_valid),
      .port_payload_i(group_rsp.b),
      .port_ready_o  (b_port_ready),
      .member_ready_i(b_member_ready),
      .view_valid_o  (b_view_valid),
      .view_payload_o(b_view_payload),
      .occupancy_o   (b_occupancy),
      .parity_error_o(response_parity_error[1]),
      .index_error_o (response_index_error[1]),
      .copy_error_o  (response_copy_error[1])
  );

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      vote_repl_view_o[k] = '{
          aw_ready: 1'b0,
          w_ready: 1'b0,
          ar_ready: 1'b0,
          r_valid: r_view_valid[k],
          r: r_view_payload[k],
          b_valid: b_view_valid[k],
          b: b_view_payload[k]
      };
    end
  end

  // Outstanding work. Member 0 and member 1 handovers are counted before they reach the
  // deskew output, because the sequencer may decide an exit in the same cycle.
  assign lead_valid = request_valid(
      core_vote_req_i[seq_vote_ctrl_i.member[0]].aw_valid,
      core_vote_req_i[seq_vote_ctrl_i.member[0]].w_valid,
      core_vote_req_i[seq_vote_ctrl_i.member[0]].ar_valid
  );
  assign second_valid = request_valid(
      core_vote_req_i[seq_vote_ctrl_i.member[1]].aw_valid,
      core_vote_req_i[seq_vote_ctrl_i.member[1]].w_valid,
      core_vote_req_i[seq_vote_ctrl_i.member[1]].ar_valid
  );
  assign lead_handover = live[0] && |(lead_valid & credit_ready);
  assign second_handover = live[1] && |(second_valid & ready_stage[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_handover_q <= 1'b0;
    end else begin
      lead_handover_q <= open_path && lead_handover;
    end
  end

  // From the deskew output on, a handshake counts only where two live members share it, so a
  // stray valid of a member about to be outvoted does not keep the group busy.
  always_comb begin
    pipeline_busy = lead_handover || lead_handover_q || second_handover;
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      logic [MAX_SLOTS-1:0] at_s2;
      logic [MAX_SLOTS-1:0] at_s3;
      logic [MAX_SLOTS-1:0] at_s4;
      for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
        at_s2[k] = live[k] && slot_valid_s2[k][ch] && ready_stage[2][ch];
        at_s3[k] = live[k] && slot_valid_s3_q[k][ch] && ready_stage[3][ch];
        at_s4[k] = live[k] && slot_valid_s4_q[k][ch] && ready_stage[4][ch];
      end
      if (two_or_more(at_s2) || two_or_more(at_s3) || two_or_more(at_s4)) pipeline_busy = 1'b1;
    end
  end

  assign vote_seq_busy_o = open_path && (pipeline_busy ||
      (request_occupancy[CHANNEL_AW] != '0) || (request_occupancy[CHANNEL_W] != '0) ||
      (request_occupancy[CHANNEL_AR] != '0) || (r_occupancy != '0) || (b_occupancy != '0));

  // Error flags
  always_comb begin
    group_cores = '0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      group_cores[seq_vote_ctrl_i.member[k]] = 1'b1;
    end
    if (!active) group_cores = '0;
  end

  always_comb begin
    vote_err_o = '0;
    if (|{request_parity_error, response_parity_error}) vote_err_o[ERR_PAR_BUFFER] = group_cores;
    if (|{request_index_error, response_index_error}) vote_err_o[ERR_BUF_INDEX] = group_cores;
    if (|{request_copy_error, credit_copy_error, response_copy_error, voter_rail_error}) begin
      vote_err_o[ERR_CTRL_COPY] = active ? group_cores : '1;
    end
  end

endmodule
