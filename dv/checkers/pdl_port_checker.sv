// Assertions of the port unit, bound to pdl_port
module pdl_port_checker
  import pdl_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input axi_req_t                       source_req,
    input axi_rsp_t                       port_core_rsp_o,
    input axi_req_t                       port_noc_req_o,
    input axi_rsp_t                       noc_port_rsp_i,
    input port_ctrl_t                     seq_port_ctrl_i,
    input logic                           source_on,
    input logic                           bypass,
    input logic                           voted,
    input logic                           sinking,
    input granule_t                       regs_port_win_base_i,
    input logic                           vote_port_ar_win_i,
    input logic                           vote_port_aw_win_i,
    input fw_set_t                        fw_port_active_i,
    input logic                           fw_port_refuse_all_i,
    input logic                           fw_in_valid,
    input logic                           fw_in_ready,
    input logic                           fw_fresh,
    input logic                           fw_pop,
    input logic                           fw_allow_t,
    input logic                           fw_allow_c,
    input logic                           ar_fresh,
    input logic                           aw_fresh,
    input logic                           w_fresh,
    input logic                           ar_local_take,
    input logic                           aw_direct_local,
    input logic                           ar_copy_valid_q,
    input logic                           aw_copy_valid_q,
    input logic                           w_copy_valid_q,
    input logic                           ar_copy_owned_q,
    input logic                           aw_copy_owned_q,
    input logic                           w_copy_owned_q,
    input logic       [OUTSTANDING_W-1:0] read_count_q,
    input logic       [OUTSTANDING_W-1:0] write_count_q,
    input logic       [OUTSTANDING_W-1:0] reads_open_q,
    input logic       [OUTSTANDING_W-1:0] writes_open_q,
    input logic                           fw_busy,
    input logic       [             12:0] owed_q,
    input logic                           local_read_busy,
    input logic                           local_write_busy,
    input logic                           local_read_select,
    input logic                           local_write_select,
    input logic                           record_push,
    input logic                           record_pop,
    input logic                           record_full,
    input logic                           record_empty,
    input win_req_t                       port_ctrl_win_o,
    input win_rsp_t                       seq_port_win_i,
    input win_rsp_t                       err_port_win_i
);
  timeunit 1ns;
  timeprecision 1ps;

  // Shadow state kept apart from the design
  logic [7:0] noc_reads_q;
  logic [7:0] noc_writes_q;
  logic [7:0] source_reads_q;
  logic [7:0] source_writes_q;
  logic source_ar_fire;
  logic source_aw_fire;
  logic source_r_last_fire;
  logic source_b_fire;
  logic [OUTSTANDING_W-1:0] writes_outside_fw;
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic w_new;
  logic [12:0] owed_open_q;
  logic ar_new;
  logic aw_new;
  logic [7:0] fw_steady_q;
  fw_set_t fw_active_q;
  logic fw_refuse_all_q;
  port_mode_e mode_q;
  logic steady;
  logic source_steady;
  logic out_of_reset_q;
  logic sinks_ready_q;

  assign ar_new = port_noc_req_o.ar_valid && !ar_wait_q;
  assign aw_new = port_noc_req_o.aw_valid && !aw_wait_q;
  assign w_new = port_noc_req_o.w_valid && !w_wait_q;
  assign steady = source_on && !sinking && seq_port_ctrl_i.mode == mode_q;
  assign source_steady = steady && !seq_port_ctrl_i.clear;

  assign source_ar_fire = source_req.ar_valid && port_core_rsp_o.ar_ready;
  assign source_aw_fire = source_req.aw_valid && port_core_rsp_o.aw_ready;
  assign source_r_last_fire = port_core_rsp_o.r_valid && source_req.r_ready &&
      port_core_rsp_o.r.last;
  assign source_b_fire = port_core_rsp_o.b_valid && source_req.b_ready;
  assign writes_outside_fw = write_count_q + OUTSTANDING_W'(local_write_busy);

  // Checks run from the first cycle after the reset, and reset is only used asynchronously
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  // The port's own state leaves reset at the first edge, so a flush from the sequencer's
  // reset controls sinks from the second cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sinks_ready_q <= 1'b0;
    else sinks_ready_q <= out_of_reset_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noc_reads_q     <= '0;
      noc_writes_q    <= '0;
      source_reads_q  <= '0;
      source_writes_q <= '0;
      ar_wait_q       <= 1'b0;
      aw_wait_q       <= 1'b0;
      w_wait_q        <= 1'b0;
      owed_open_q     <= '0;
      fw_steady_q     <= '0;
      fw_active_q     <= '0;
      fw_refuse_all_q <= 1'b0;
      mode_q          <= PORT_FREE;
    end else begin
      ar_wait_q <= port_noc_req_o.ar_valid && !noc_port_rsp_i.ar_ready;
      aw_wait_q <= port_noc_req_o.aw_valid && !noc_port_rsp_i.aw_ready;
      w_wait_q <= port_noc_req_o.w_valid && !noc_port_rsp_i.w_ready;
      owed_open_q <= owed_open_q + (aw_new ? 13'(port_noc_req_o.aw.len) + 13'd1 : 13'd0) -
          13'(w_new);
      noc_reads_q <= noc_reads_q + 8'(ar_new) - 8'(noc_port_rsp_i.r_valid &&
          port_noc_req_o.r_ready && noc_port_rsp_i.r.last && noc_reads_q != 0);
      noc_writes_q <= noc_writes_q + 8'(aw_new) - 8'(noc_port_rsp_i.b_valid &&
          port_noc_req_o.b_ready && noc_writes_q != 0);

      // A flushed source is owed nothing, and cleared local answers are dropped
      if (sinking) begin
        source_reads_q  <= '0;
        source_writes_q <= '0;
      end else begin
        source_reads_q <= source_reads_q + 8'(source_ar_fire) - 8'(source_r_last_fire &&
            source_reads_q != 0) - 8'(seq_port_ctrl_i.clear && local_read_busy &&
            !(source_r_last_fire && local_read_select) && source_reads_q != 0);
        source_writes_q <= source_writes_q + 8'(source_aw_fire) - 8'(source_b_fire &&
            source_writes_q != 0) - 8'(seq_port_ctrl_i.clear && local_write_busy &&
            !(source_b_fire && local_write_select) && source_writes_q != 0);
      end

      mode_q <= seq_port_ctrl_i.mode;
      fw_active_q <= fw_port_active_i;
      fw_refuse_all_q <= fw_port_refuse_all_i;
      if (fw_port_active_i != fw_active_q || fw_port_refuse_all_i != fw_refuse_all_q)
        fw_steady_q <= '0;
      else if (fw_steady_q != 8'hFF) fw_steady_q <= fw_steady_q + 8'd1;
    end
  end

  // Firewall stage mirror
  // An AW is judged on the active set of the cycle after its handover, so it goes stale when
  // the set changes from the second cycle after the handover on. Each AW in the stage has a
  // young bit for its first cycle and a stale bit, in stage order.
  localparam int unsigned FW_DEPTH = 4;

  // Each AW also keeps its window decode under the base of its handover cycle.
  logic fw_set_changed;
  logic [FW_DEPTH-1:0] fw_young_q;
  logic [FW_DEPTH-1:0] fw_stale_q;
  logic [FW_DEPTH-1:0] fw_window_q;
  logic [2:0] fw_count_q;
  logic fw_head_stale;

  assign fw_set_changed = fw_port_active_i != fw_active_q;
  assign fw_head_stale  = fw_stale_q[0] || (fw_set_changed && !fw_young_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_young_q  <= '0;
      fw_stale_q  <= '0;
      fw_window_q <= '0;
      fw_count_q  <= '0;
    end else if (sinking) begin
      fw_young_q  <= '0;
      fw_stale_q  <= '0;
      fw_window_q <= '0;
      fw_count_q  <= '0;
    end else begin
      logic [FW_DEPTH-1:0] young;
      logic [FW_DEPTH-1:0] stale;
      logic [FW_DEPTH-1:0] window;
      logic [2:0] count;
      young = '0;
      stale = '0;
      window = fw_window_q;
      for (int unsigned i = 0; i < FW_DEPTH; i++) begin
        stale[i] = fw_stale_q[i] || (fw_set_changed && !fw_young_q[i]);
      end
      count = fw_count_q;
      if (fw_pop) begin
        stale  = stale >> 1;
        window = window >> 1;
        count  = count - 3'd1;
      end
      if (fw_in_valid && fw_in_ready && count < 3'(FW_DEPTH)) begin
        young[count[1:0]] = 1'b1;
        stale[count[1:0]] = 1'b0;
        window[count[1:0]] = voted ? vote_port_aw_win_i :
            window_hit(source_req.aw.addr, regs_port_win_base_i);
        count = count + 3'd1;
      end
      fw_young_q  <= young;
      fw_stale_q  <= stale;
      fw_window_q <= window;
      fw_count_q  <= count;
    end
  end

  // Region hit of an address against an active set
  // The set is an argument so that the assertion passes its sampled value. A body that read
  // the port directly would see the set after a copy at the same edge.
  function automatic logic region_hit(fw_set_t active, granule_t granule);
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      if (active.region[r].enable && granule >= active.region[r].base &&
          granule <= active.region[r].limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Interconnect side, which includes the stalled-copy rule
  noc_aw_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      port_noc_req_o.aw_valid && !noc_port_rsp_i.aw_ready
      |=> port_noc_req_o.aw_valid && $stable(
      port_noc_req_o.aw
  ));

  noc_w_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      port_noc_req_o.w_valid && !noc_port_rsp_i.w_ready
      |=> port_noc_req_o.w_valid && $stable(
      port_noc_req_o.w
  ));

  noc_ar_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      port_noc_req_o.ar_valid && !noc_port_rsp_i.ar_ready
      |=> port_noc_req_o.ar_valid && $stable(
      port_noc_req_o.ar
  ));

  noc_r_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      noc_port_rsp_i.r_valid && !port_noc_req_o.r_ready
      |=> noc_port_rsp_i.r_valid && $stable(
      noc_port_rsp_i.r
  ));

  noc_b_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      noc_port_rsp_i.b_valid && !port_noc_req_o.b_ready
      |=> noc_port_rsp_i.b_valid && $stable(
      noc_port_rsp_i.b
  ));

  // Source side, while the source is neither in reset nor being switched. The condition is
  // part of the property rather than a disable because simulators differ in when they read a
  // disable condition.
  source_aw_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_steady && source_req.aw_valid && !port_core_rsp_o.aw_ready
      |=> !source_steady || (source_req.aw_valid && $stable(
      source_req.aw
  )));

  source_w_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_steady && source_req.w_valid && !port_core_rsp_o.w_ready
      |=> !source_steady || (source_req.w_valid && $stable(
      source_req.w
  )));

  source_ar_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_steady && source_req.ar_valid && !port_core_rsp_o.ar_ready
      |=> !source_steady || (source_req.ar_valid && $stable(
      source_req.ar
  )));

  source_r_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_steady && port_core_rsp_o.r_valid && !source_req.r_ready
      |=> !source_steady || (port_core_rsp_o.r_valid && $stable(
      port_core_rsp_o.r
  )));

  source_b_stable :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_steady && port_core_rsp_o.b_valid && !source_req.b_ready
      |=> !source_steady || (port_core_rsp_o.b_valid && $stable(
      port_core_rsp_o.b
  )));

  // Frame reset, and the first cycle after it
  quiet_in_reset :
  assert property (@(posedge clk_i) !out_of_reset_q |-> !port_noc_req_o.aw_valid &&
      !port_noc_req_o.w_valid && !port_noc_req_o.ar_valid && !port_noc_req_o.r_ready &&
      !port_noc_req_o.b_ready && !port_core_rsp_o.aw_ready && !port_core_rsp_o.w_ready &&
      !port_core_rsp_o.ar_ready && !port_core_rsp_o.r_valid && !port_core_rsp_o.b_valid);

  // Counters
  read_count_in_range :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) read_count_q <= OUTSTANDING_W'(MAX_OUTSTANDING));

  write_count_in_range :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) write_count_q <= OUTSTANDING_W'(MAX_OUTSTANDING));

  owed_in_range :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) owed_q <= 13'(MAX_OUTSTANDING * 256));

  noc_reads_limit :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) noc_reads_q <= 8'(MAX_OUTSTANDING));

  noc_writes_limit :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) noc_writes_q <= 8'(MAX_OUTSTANDING));

  read_count_matches :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) 8'(read_count_q) == noc_reads_q);

  write_count_matches :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) 8'(write_count_q) == noc_writes_q);

  // Source-side limit, counted from the handshake until the response is handed back
  source_reads_limit :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_ar_fire |-> source_reads_q < 8'(MAX_OUTSTANDING));

  source_writes_limit :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      source_aw_fire |-> source_writes_q < 8'(MAX_OUTSTANDING));

  // The design may count a locked request before its handshake but never later
  reads_open_covers_source :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) 8'(reads_open_q) >= source_reads_q);

  writes_open_covers_source :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) 8'(writes_open_q) >= source_writes_q);

  reads_open_parts :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      reads_open_q == read_count_q + OUTSTANDING_W'(local_read_busy));

  // The firewall stage holds one to three addresses while busy
  writes_open_parts :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      writes_open_q >= writes_outside_fw + OUTSTANDING_W'(fw_busy) &&
      writes_open_q <= writes_outside_fw + OUTSTANDING_W'(fw_busy) * 3);

  w_beat_is_owed :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      w_new |-> owed_open_q != '0 || aw_new);

  owed_count_matches :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) ##2 owed_q == $past(
      owed_open_q, 1
  ));

  // Window accesses and refused writes stay inside. An access is decoded with the base of
  // its handover: a core's direct access in the cycle it is first shown, a write through the
  // firewall stage as it entered the stage, and a voted access as the voted path decoded it.
  logic ar_window_at_handover;
  logic aw_window_at_handover;

  assign ar_window_at_handover = voted ? vote_port_ar_win_i :
      window_hit(port_noc_req_o.ar.addr, regs_port_win_base_i);

  always_comb begin
    if (fw_fresh) aw_window_at_handover = fw_window_q[0];
    else if (voted) aw_window_at_handover = vote_port_aw_win_i;
    else aw_window_at_handover = window_hit(port_noc_req_o.aw.addr, regs_port_win_base_i);
  end

  window_read_stays :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      ar_new |-> !ar_window_at_handover);

  window_write_stays :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      aw_new |-> !aw_window_at_handover);

  refused_write_stays :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) fw_fresh |-> fw_allow_t && !fw_allow_c);

  region_write_stays :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      fw_fresh && fw_steady_q >= 8'd4 |-> !fw_port_refuse_all_i);

  // A write whose set has not changed since it was judged must not lie in a region
  region_write_judged :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      fw_fresh && !fw_head_stale |-> !region_hit(
      fw_port_active_i, port_noc_req_o.aw.addr[AXI_ADDR_W-1:12]
  ));

  fw_mirror_matches :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) (fw_count_q != '0) == fw_busy);

  write_waits_for_local_answer :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) aw_fresh |-> !local_write_busy);

  read_waits_for_local_answer :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) ar_fresh |-> !local_read_busy);

  // Local answers behind everything outstanding
  local_read_ordered :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      local_read_select |-> noc_reads_q == '0 && !noc_port_rsp_i.r_valid);

  local_write_ordered :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      local_write_select |-> noc_writes_q == '0 && !noc_port_rsp_i.b_valid);

  // A presented window access stays until it is answered, dropped by a flush or cleared
  window_presentation_held :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      port_ctrl_win_o.valid && !seq_port_win_i.valid && !err_port_win_i.valid &&
      !seq_port_ctrl_i.flush && !seq_port_ctrl_i.clear |=> port_ctrl_win_o.valid &&
      port_ctrl_win_o.op == $past(
      port_ctrl_win_o.op
  ) && port_ctrl_win_o.data == $past(
      port_ctrl_win_o.data
  ));

  // Holds, quiet mode and flush
  hold_takes_nothing_new :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      seq_port_ctrl_i.hold |-> !ar_fresh && !ar_local_take && !aw_direct_local &&
      !(fw_in_valid && fw_in_ready) && !(bypass && aw_fresh));

  quiet_takes_nothing :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      seq_port_ctrl_i.mode == PORT_QUIET |-> !ar_fresh && !ar_local_take &&
      !aw_direct_local && !fw_in_valid && !(bypass && aw_fresh) && !port_core_rsp_o.r_valid &&
      !port_core_rsp_o.b_valid);

  flush_sinks :
  assert property (@(posedge clk_i) disable iff (!sinks_ready_q)
      sinking |-> !port_core_rsp_o.r_valid && !port_core_rsp_o.b_valid &&
      port_noc_req_o.r_ready && port_noc_req_o.b_ready && !ar_fresh && !(bypass && aw_fresh) &&
      !fw_fresh);

  flush_fills_with_zero_strobes :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      sinking && w_fresh |-> port_noc_req_o.w.strb == '0);

  flush_drops_local_answers :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      seq_port_ctrl_i.flush |=> !local_read_busy && !local_write_busy);

  clear_drops_local_answers :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      seq_port_ctrl_i.clear |=> !local_read_busy && !local_write_busy);

  // Copies appear only behind a beat the interconnect did not take
  ar_copy_after_stall :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) $rose(
      ar_copy_valid_q
  ) |-> $past(
      port_noc_req_o.ar_valid && !noc_port_rsp_i.ar_ready
  ));

  aw_copy_after_stall :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) $rose(
      aw_copy_valid_q
  ) |-> $past(
      port_noc_req_o.aw_valid && !noc_port_rsp_i.aw_ready
  ));

  w_copy_after_stall :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) $rose(
      w_copy_valid_q
  ) |-> $past(
      port_noc_req_o.w_valid && !noc_port_rsp_i.w_ready
  ));

  // A copy the source still holds is answered with the interconnect's handshake, whatever
  // the bypass does meanwhile, and never enters the firewall stage a second time
  owned_ar_copy_answered :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      ar_copy_valid_q && ar_copy_owned_q && !sinking |->
      port_core_rsp_o.ar_ready == noc_port_rsp_i.ar_ready);

  owned_aw_copy_answered :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      aw_copy_valid_q && aw_copy_owned_q && !sinking |-> !fw_in_valid &&
      port_core_rsp_o.aw_ready == noc_port_rsp_i.aw_ready);

  owned_w_copy_answered :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q)
      w_copy_valid_q && w_copy_owned_q && !sinking |->
      port_core_rsp_o.w_ready == noc_port_rsp_i.w_ready);

  // W routing record
  record_no_overflow :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) record_push |-> !record_full);

  record_no_underflow :
  assert property (@(posedge clk_i) disable iff (!out_of_reset_q) record_pop |-> !record_empty);

endmodule

bind pdl_port pdl_port_checker u_pdl_port_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .source_req          (source_req),
    .port_core_rsp_o     (port_core_rsp_o),
    .port_noc_req_o      (port_noc_req_o),
    .noc_port_rsp_i      (noc_port_rsp_i),
    .seq_port_ctrl_i     (seq_port_ctrl_i),
    .source_on           (source_on),
    .bypass              (bypass),
    .voted               (voted),
    .sinking             (sinking),
    .regs_port_win_base_i(regs_port_win_base_i),
    .vote_port_ar_win_i  (vote_port_ar_win_i),
    .vote_port_aw_win_i  (vote_port_aw_win_i),
    .fw_port_active_i    (fw_port_active_i),
    .fw_port_refuse_all_i(fw_port_refuse_all_i),
    .fw_in_valid         (fw_in_valid),
    .fw_in_ready         (fw_in_ready),
    .fw_fresh            (fw_fresh),
    .fw_pop              (fw_pop),
    .fw_allow_t          (fw_allow_t),
    .fw_allow_c          (fw_allow_c),
    .ar_fresh            (ar_fresh),
    .aw_fresh            (aw_fresh),
    .w_fresh             (w_fresh),
    .ar_local_take       (ar_local_take),
    .aw_direct_local     (aw_direct_local),
    .ar_copy_valid_q     (ar_copy_valid_q),
    .aw_copy_valid_q     (aw_copy_valid_q),
    .w_copy_valid_q      (w_copy_valid_q),
    .ar_copy_owned_q     (ar_copy_owned_q),
    .aw_copy_owned_q     (aw_copy_owned_q),
    .w_copy_owned_q      (w_copy_owned_q),
    .read_count_q        (read_count_q),
    .write_count_q       (write_count_q),
    .reads_open_q        (reads_open_q),
    .writes_open_q       (writes_open_q),
    .fw_busy             (fw_busy),
    .owed_q              (owed_q),
    .local_read_busy     (local_read_busy),
    .local_write_busy    (local_write_busy),
    .local_read_select   (local_read_select),
    .local_write_select  (local_write_select),
    .record_push         (record_push),
    .record_pop          (record_pop),
    .record_full         (record_full),
    .record_empty        (record_empty),
    .port_ctrl_win_o     (port_ctrl_win_o),
    .seq_port_win_i      (seq_port_win_i),
    .err_port_win_i      (err_port_win_i)
);
