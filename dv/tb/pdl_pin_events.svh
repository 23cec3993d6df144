// Pin events that the corner-case tests check for, sampled like the scoreboard samples

typedef struct packed {
  longint unsigned at;
  axi_addr_t addr;
  axi_id_t id;
  logic [63:0] data;
} pin_event_t;

pin_event_t core_ar_taken[NUM_CORES][$];
pin_event_t core_aw_shown[NUM_CORES][$];
pin_event_t core_aw_taken[NUM_CORES][$];
pin_event_t core_r_taken[NUM_CORES][$];
pin_event_t port_ar_taken[NUM_CORES][$];
pin_event_t port_r_taken[NUM_CORES][$];
pin_event_t port_b_taken[NUM_CORES][$];
pin_event_t port_r_held[NUM_CORES][$];
longint unsigned reset_fell[NUM_CORES][$];
longint unsigned meip_rose[NUM_CORES][$];
longint unsigned flag_rose[NUM_CORES][$];
longint unsigned drain_held_beat[NUM_CORES][$];
int unsigned port_bursts[NUM_CORES][4];
core_mask_t event_reset_q;
core_mask_t event_meip_q;
core_mask_t event_flag_q;
core_mask_t event_aw_waiting;

function automatic void events_clear();
  for (int c = 0; c < NUM_CORES; c++) begin
    core_ar_taken[c].delete();
    core_aw_shown[c].delete();
    core_aw_taken[c].delete();
    core_r_taken[c].delete();
    port_ar_taken[c].delete();
    port_r_taken[c].delete();
    port_b_taken[c].delete();
    port_r_held[c].delete();
    reset_fell[c].delete();
    meip_rose[c].delete();
    flag_rose[c].delete();
    drain_held_beat[c].delete();
    for (int k = 0; k < 4; k++) port_bursts[c][k] = 0;
  end
endfunction

function automatic pin_event_t pin_event(axi_addr_t addr, axi_id_t id, logic [63:0] data);
  return '{cycle, addr, id, data};
endfunction

always @(posedge clk) begin
  if (rst_ni === 1'b1) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      axi_req_t req;
      axi_rsp_t rsp;
      req = core_frame_req[c];
      rsp = frame_core_rsp[c];
      if (req.ar_valid && rsp.ar_ready) core_ar_taken[c].push_back(pin_event(req.ar.addr, req.ar.id, 0));
      if (req.aw_valid && !event_aw_waiting[c]) core_aw_shown[c].push_back(pin_event(req.aw.addr, req.aw.id, 0));
      if (req.aw_valid && rsp.aw_ready) core_aw_taken[c].push_back(pin_event(req.aw.addr, req.aw.id, 0));
      event_aw_waiting[c] = req.aw_valid && !rsp.aw_ready;
      if (rsp.r_valid && req.r_ready) core_r_taken[c].push_back(pin_event(0, rsp.r.id, rsp.r.data[63:0]));
      if (frame_port_req[c].ar_valid && port_frame_rsp[c].ar_ready)
        port_ar_taken[c].push_back(pin_event(frame_port_req[c].ar.addr, frame_port_req[c].ar.id, 0));
      if (frame_port_req[c].ar_valid && port_frame_rsp[c].ar_ready && frame_port_req[c].ar.len != 0)
        port_bursts[c][frame_port_req[c].ar.burst]++;
      if (frame_port_req[c].aw_valid && port_frame_rsp[c].aw_ready && frame_port_req[c].aw.len != 0)
        port_bursts[c][frame_port_req[c].aw.burst]++;
      if (port_frame_rsp[c].r_valid && frame_port_req[c].r_ready)
        port_r_taken[c].push_back(pin_event(0, port_frame_rsp[c].r.id, port_frame_rsp[c].r.data[63:0]));
      if (port_frame_rsp[c].r_valid && !req.r_ready)
        port_r_held[c].push_back(pin_event(0, port_frame_rsp[c].r.id, 0));
      if (port_frame_rsp[c].b_valid && frame_port_req[c].b_ready)
        port_b_taken[c].push_back(pin_event(0, port_frame_rsp[c].b.id, 0));
      if (event_reset_q[c] === 1'b1 && frame_core_reset[c] === 1'b0) reset_fell[c].push_back(cycle);
      if (event_meip_q[c] === 1'b0 && frame_core_meip[c] === 1'b1) meip_rose[c].push_back(cycle);
      if (event_flag_q[c] === 1'b0 && (core_frame_halted[c] | core_frame_wfi[c]) === 1'b1)
        flag_rose[c].push_back(cycle);
      if (model.join_state == JOIN_DRAIN && model.join_accepted[c] && rsp.r_valid && !req.r_ready)
        drain_held_beat[c].push_back(cycle);
    end
  end
  event_reset_q <= frame_core_reset;
  event_meip_q <= frame_core_meip;
  event_flag_q <= core_frame_halted | core_frame_wfi;
end

// Cycle a core was released from its group: the one after it took its EXIT SUCCESS answer
function automatic longint unsigned exit_release_cycle(int unsigned core);
  foreach (cores[core].answers[i])
    if (cores[core].answers[i].tag == TAG_EXIT && cores[core].answers[i].data[63:0] == WIN_CODE_SUCCESS)
      return cores[core].answers[i].when + 1;
  return 0;
endfunction

function automatic bit window_offset(axi_addr_t addr, logic [11:0] offset);
  return addr[AXI_ADDR_W-1:12] == rom_window && addr[11:3] == offset[11:3];
endfunction
