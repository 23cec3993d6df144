// Assertions on the voted AXI path
// The checker takes whole bundles and uses a few fields of each
/* verilator lint_off UNUSEDSIGNAL */
module pdl_vote_checker
  import pdl_pkg::*;
#(
    // Request payload held per slot: AW, W and AR with their parity
    parameter int unsigned HELD_W = 2 * AX_BITS + W_BITS + 2 * AX_PAR_W + W_PAR_W
) (
    input logic clk_i,
    input logic rst_ni,
    input vote_ctrl_t ctrl_i,
    input logic open_i,
    input logic [2:0] push_i,
    input granule_t win_base_i,
    input axi_ax_t ar_push_i,
    input axi_ax_t aw_push_i,
    input logic ar_push_window_i,
    input logic aw_push_window_i,
    input slot_t select_i,
    input logic [MAX_SLOTS-1:0][2:0] held_valid_i,
    input logic [MAX_SLOTS-1:0][HELD_W-1:0] held_payload_i,
    input logic [2:0][VOTE_PTR_W:0] request_occupancy_i,
    input logic [2:0][4:1] ready_stage_i,
    input logic [2:0][2:0] inflight_i,
    input logic [2:0][2:0] inflight_n_i,
    input logic [2:0][4:1] stage_n_i,
    input logic [2:0][VOTE_PTR_W:0] request_write_i,
    input logic [2:0][VOTE_PTR_W:0] request_write_n_i,
    input logic [2:0][VOTE_PTR_W:0] request_read_i,
    input logic [2:0][VOTE_PTR_W:0] request_read_n_i,
    input logic [2:0][VOTE_PTR_W:0] request_occupancy_n_i,
    input logic [1:0] response_write_strobe_i,
    input logic [1:0][VOTE_PTR_W:0] response_occupancy_i,
    input logic [1:0][VOTE_PTR_W:0] response_occupancy_n_i,
    input logic [1:0][VOTE_PTR_W:0] response_write_i,
    input logic [1:0][VOTE_PTR_W:0] response_write_n_i,
    input logic [1:0][VOTE_PTR_W:0] response_late_i,
    input logic [1:0][VOTE_PTR_W:0] response_late_n_i,
    input logic [1:0][VOTE_PTR_W:0] response_free_i,
    input logic [1:0][VOTE_PTR_W:0] response_free_n_i,
    input logic [1:0][MAX_SLOTS-1:0][VOTE_PTR_W:0] response_read_i,
    input logic [1:0][MAX_SLOTS-1:0][VOTE_PTR_W:0] response_read_n_i,
    input axi_req_t port_req_i,
    input req_par_t port_par_i,
    input axi_rsp_t port_rsp_i,
    input axi_rsp_t [MAX_SLOTS-1:0] view_i,
    input logic [MAX_SLOTS-1:0] member_r_ready_i,
    input logic [MAX_SLOTS-1:0] member_b_ready_i
);
  /* verilator lint_on UNUSEDSIGNAL */
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned CHANNEL_AR = 0;
  localparam int unsigned CHANNEL_W = 1;
  localparam int unsigned CHANNEL_AW = 2;

  int   failures = 0;
  logic selected_backed;

  // Computed outside the properties so that the assertions see sampled values
  always_comb begin
    selected_backed = 1'b0;
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      if (k != 32'(select_i) && select_i < 2'd3 && ctrl_i.live[k] &&
          held_valid_i[k] == held_valid_i[select_i] &&
          held_payload_i[k] == held_payload_i[select_i]) begin
        selected_backed = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Occupancy and credit invariant
  for (genvar ch = 0; ch < 3; ch++) begin : g_channel
    a_request_depth :
    assert property (request_occupancy_i[ch] <= (VOTE_PTR_W + 1)'(VOTE_DEPTH))
    else begin
      failures++;
      $error("request buffer %0d above depth", ch);
    end

    a_credit :
    assert property (32'(request_occupancy_i[ch]) + $countones(ready_stage_i[ch]) <= VOTE_DEPTH)
    else begin
      failures++;
      $error("channel %0d: occupancy plus in-flight readys above depth", ch);
    end

    a_inflight_count :
    assert property (32'(inflight_i[ch]) == $countones(ready_stage_i[ch]))
    else begin
      failures++;
      $error("channel %0d: in-flight count does not match the ready stages", ch);
    end

    a_credit_copy :
    assert property (inflight_i[ch] == ~inflight_n_i[ch] && ready_stage_i[ch] == ~stage_n_i[ch])
    else begin
      failures++;
      $error("channel %0d: credit copies disagree", ch);
    end

    a_request_copy :
    assert property (request_write_i[ch] == ~request_write_n_i[ch] &&
                     request_read_i[ch] == ~request_read_n_i[ch] &&
                     request_occupancy_i[ch] == ~request_occupancy_n_i[ch])
    else begin
      failures++;
      $error("request buffer %0d: pointer copies disagree", ch);
    end

    a_request_count :
    assert property (request_occupancy_i[ch] == request_write_i[ch] - request_read_i[ch])
    else begin
      failures++;
      $error("request buffer %0d: occupancy does not match the pointers", ch);
    end

    // A push is a handshake of a member in a majority: some other live member holds the same
    a_push_majority :
    assert property (push_i[ch] |-> held_valid_i[select_i][ch] && ready_stage_i[ch][4] &&
                     selected_backed)
    else begin
      failures++;
      $error("channel %0d pushed without a matching live member", ch);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_response
    a_response_depth :
    assert property (response_occupancy_i[b] <= (VOTE_PTR_W + 1)'(VOTE_DEPTH))
    else begin
      failures++;
      $error("response buffer %0d above depth", b);
    end

    a_response_copy :
    assert property (response_write_i[b] == ~response_write_n_i[b] &&
                     response_late_i[b] == ~response_late_n_i[b] &&
                     response_free_i[b] == ~response_free_n_i[b] &&
                     response_occupancy_i[b] == ~response_occupancy_n_i[b] &&
                     response_read_i[b] == ~response_read_n_i[b])
    else begin
      failures++;
      $error("response buffer %0d: pointer copies disagree", b);
    end

    a_response_count :
    assert property (response_occupancy_i[b] == response_write_i[b] - response_free_i[b])
    else begin
      failures++;
      $error("response buffer %0d: occupancy does not match the pointers", b);
    end

    // Beats come only from a port that carries the group in that cycle: the path is open and
    // the owner has not left the port in the exit tail
    a_response_from_group_port :
    assert property (response_write_strobe_i[b] |-> open_i && !ctrl_i.port_free)
    else begin
      failures++;
      $error("response buffer %0d took a beat from a port that no longer carries the group", b);
    end
  end

  // Port side stability
  a_aw_stable :
  assert property (open_i && port_req_i.aw_valid && !port_rsp_i.aw_ready |=>
                   port_req_i.aw_valid && $stable(
      port_req_i.aw
  ) && $stable(
      port_par_i.aw
  ))
  else begin
    failures++;
    $error("voted AW changed before it was accepted");
  end

  a_w_stable :
  assert property (open_i && port_req_i.w_valid && !port_rsp_i.w_ready |=>
                   port_req_i.w_valid && $stable(
      port_req_i.w
  ) && $stable(
      port_par_i.w
  ))
  else begin
    failures++;
    $error("voted W changed before it was accepted");
  end

  a_ar_stable :
  assert property (open_i && port_req_i.ar_valid && !port_rsp_i.ar_ready |=>
                   port_req_i.ar_valid && $stable(
      port_req_i.ar
  ) && $stable(
      port_par_i.ar
  ))
  else begin
    failures++;
    $error("voted AR changed before it was accepted");
  end

  // Member side stability of the response views
  for (genvar k = 0; k < MAX_SLOTS; k++) begin : g_view
    a_r_view_stable :
    assert property (open_i && view_i[k].r_valid && !member_r_ready_i[k] ##1
                     open_i && ctrl_i.live[k] |->
                     view_i[k].r_valid && $stable(
        view_i[k].r
    ))
    else begin
      failures++;
      $error("R view of slot %0d changed before it was taken", k);
    end

    a_b_view_stable :
    assert property (open_i && view_i[k].b_valid && !member_b_ready_i[k] ##1
                     open_i && ctrl_i.live[k] |->
                     view_i[k].b_valid && $stable(
        view_i[k].b
    ))
    else begin
      failures++;
      $error("B view of slot %0d changed before it was taken", k);
    end

    a_view_live :
    assert property (!ctrl_i.live[k] |-> !view_i[k].r_valid && !view_i[k].b_valid)
    else begin
      failures++;
      $error("slot %0d is not live but sees a response", k);
    end
  end

  // Nothing reaches the port or the members while closed
  a_closed :
  assert property (!open_i |-> push_i == '0)
  else begin
    failures++;
    $error("push while the path is closed");
  end

  // Window decode with the base of member 0's handover, four cycles before the push
  localparam int unsigned PUSH_DELAY = 4;

  granule_t [PUSH_DELAY:1] base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) base_q <= '{default: WIN_BASE_RESET};
    else base_q <= {base_q[PUSH_DELAY-1:1], win_base_i};
  end

  a_ar_window_at_handover :
  assert property (push_i[CHANNEL_AR] |->
      ar_push_window_i == window_hit(ar_push_i.addr, base_q[PUSH_DELAY]))
  else begin
    failures++;
    $error("voted AR decoded with the wrong window base");
  end

  a_aw_window_at_handover :
  assert property (push_i[CHANNEL_AW] |->
      aw_push_window_i == window_hit(aw_push_i.addr, base_q[PUSH_DELAY]))
  else begin
    failures++;
    $error("voted AW decoded with the wrong window base");
  end

  c_full_credit :
  cover property (request_occupancy_i[CHANNEL_AR] == (VOTE_PTR_W + 1)'(VOTE_DEPTH));
  c_aw_stall :
  cover property (port_req_i.aw_valid && !port_rsp_i.aw_ready && push_i[CHANNEL_AW]);
  c_w_push :
  cover property (push_i[CHANNEL_W]);

endmodule

bind pdl_vote_path pdl_vote_checker u_vote_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctrl_i(seq_vote_ctrl_i),
    .open_i(open_path),
    .push_i(push),
    .win_base_i(regs_vote_win_base_i),
    .ar_push_i(selected_payload.ar),
    .aw_push_i(selected_payload.aw),
    .ar_push_window_i(selected_window.ar),
    .aw_push_window_i(selected_window.aw),
    .select_i(voter_path_select_i),
    .held_valid_i(slot_valid_s4_q),
    .held_payload_i(slot_payload_s4_q),
    .request_occupancy_i(request_occupancy),
    .ready_stage_i(channel_stage),
    .inflight_i({
      g_credit[2].u_credit.inflight_q,
      g_credit[1].u_credit.inflight_q,
      g_credit[0].u_credit.inflight_q
    }),
    .inflight_n_i({
      g_credit[2].u_credit.inflight_n_q,
      g_credit[1].u_credit.inflight_n_q,
      g_credit[0].u_credit.inflight_n_q
    }),
    .stage_n_i({
      g_credit[2].u_credit.stage_n_q, g_credit[1].u_credit.stage_n_q, g_credit[0].u_credit.stage_n_q
    }),
    .request_write_i({u_aw_buffer.write_q, u_w_buffer.write_q, u_ar_buffer.write_q}),
    .request_write_n_i({u_aw_buffer.write_n_q, u_w_buffer.write_n_q, u_ar_buffer.write_n_q}),
    .request_read_i({u_aw_buffer.read_q, u_w_buffer.read_q, u_ar_buffer.read_q}),
    .request_read_n_i({u_aw_buffer.read_n_q, u_w_buffer.read_n_q, u_ar_buffer.read_n_q}),
    .request_occupancy_n_i({
      u_aw_buffer.occupancy_n_q, u_w_buffer.occupancy_n_q, u_ar_buffer.occupancy_n_q
    }),
    .response_write_strobe_i({u_b_buffer.write, u_r_buffer.write}),
    .response_occupancy_i({u_b_buffer.occupancy_q, u_r_buffer.occupancy_q}),
    .response_occupancy_n_i({u_b_buffer.occupancy_n_q, u_r_buffer.occupancy_n_q}),
    .response_write_i({u_b_buffer.write_q, u_r_buffer.write_q}),
    .response_write_n_i({u_b_buffer.write_n_q, u_r_buffer.write_n_q}),
    .response_late_i({u_b_buffer.write_late_q, u_r_buffer.write_late_q}),
    .response_late_n_i({u_b_buffer.write_late_n_q, u_r_buffer.write_late_n_q}),
    .response_free_i({u_b_buffer.free_q, u_r_buffer.free_q}),
    .response_free_n_i({u_b_buffer.free_n_q, u_r_buffer.free_n_q}),
    .response_read_i({u_b_buffer.read_q, u_r_buffer.read_q}),
    .response_read_n_i({u_b_buffer.read_n_q, u_r_buffer.read_n_q}),
    .port_req_i(vote_port_req_o),
    .port_par_i(vote_port_par_o),
    .port_rsp_i(group_rsp),
    .view_i(vote_repl_view_o),
    .member_r_ready_i(r_member_ready),
    .member_b_ready_i(b_member_ready)
);
