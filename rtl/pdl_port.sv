// Port unit between one request source and one interconnect port
//
// Reads, a locked port's writes and every response pass straight through, with only
// registered selects, the window decode, the holds and the W routing in the path. A free
// port's write addresses go through the firewall stage. Window accesses and refused
// writes are answered locally behind the port's earlier transactions, and a beat shown to
// the interconnect but not taken is copied and driven from the copy until it is taken.
module pdl_port
  import pdl_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0,
    parameter bit          VOTED_EN   = 1'b0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  axi_req_t          core_port_req_i,
    input  req_par_t          desk_port_par_i,
    output axi_rsp_t          port_core_rsp_o,
    input  axi_req_t          vote_port_req_i,
    input  req_par_t          vote_port_par_i,
    input  logic              vote_port_ar_win_i,
    input  logic              vote_port_aw_win_i,
    output axi_req_t          port_noc_req_o,
    input  axi_rsp_t          noc_port_rsp_i,
    input  port_ctrl_t        seq_port_ctrl_i,
    input  logic              seq_port_ctrl_par_i,
    input  logic        [1:0] seq_port_lock_i,
    input  granule_t          regs_port_win_base_i,
    input  fw_set_t           fw_port_active_i,
    input  logic              fw_port_refuse_all_i,
    input  win_status_t       seq_port_status_i,
    output win_req_t          port_ctrl_win_o,
    output logic              port_ctrl_win_par_o,
    input  win_rsp_t          seq_port_win_i,
    input  win_rsp_t          err_port_win_i,
    input  logic              err_port_hold_i,
    input  logic              err_port_hold_n_i,
    output port_stat_t        port_ctrl_stat_o,
    output logic              port_err_parity_o,
    output logic              port_err_fw_copy_o,
    output logic              port_err_fw_parity_o,
    output logic              port_err_ctrl_copy_o,
    output logic              port_win_ready_o
);

  if (VOTED_EN && PORT_INDEX > 1) begin : gen_bad_index
    $error("pdl_port: only ports 0 and 1 carry a voted path");
  end

  localparam int unsigned RECORD_DEPTH = MAX_OUTSTANDING + 1;
  localparam int unsigned OWED_W = 13;

  typedef enum logic [1:0] {
    W_TO_NOC   = 2'd0,
    W_TO_LOCAL = 2'd1,
    W_SWALLOW  = 2'd2
  } w_dest_e;

  typedef struct packed {
    w_dest_e dest;
    logic [7:0] len;
  } w_record_t;

  // Mode decode, from controls that the sequencer drives straight from registers
  logic live_q;
  logic sink_q;
  logic voted;
  logic source_on;
  logic bypass;
  logic sinking;
  logic accept;
  logic open;

  assign voted = VOTED_EN && seq_port_ctrl_i.mode == PORT_VOTED;
  assign source_on = live_q && (seq_port_ctrl_i.mode == PORT_FREE ||
                                seq_port_ctrl_i.mode == PORT_PAIR || voted);
  assign bypass = (seq_port_ctrl_i.mode == PORT_PAIR || voted) && seq_port_lock_i == 2'b10;
  assign sinking = seq_port_ctrl_i.flush || sink_q;
  assign open = source_on && !sinking;
  assign accept = open && !seq_port_ctrl_i.hold;

  // Source
  axi_req_t source_req;
  req_par_t source_par;

  assign source_req = voted ? vote_port_req_i : core_port_req_i;
  assign source_par = voted ? vote_port_par_i : desk_port_par_i;

  // Shared state
  logic [OUTSTANDING_W-1:0] read_count_q;
  logic [OUTSTANDING_W-1:0] read_count_d;
  logic [OUTSTANDING_W-1:0] write_count_q;
  logic [OUTSTANDING_W-1:0] write_count_d;
  logic [OUTSTANDING_W-1:0] reads_open_q;
  logic [OUTSTANDING_W-1:0] reads_open_d;
  logic [OUTSTANDING_W-1:0] writes_open_q;
  logic [OUTSTANDING_W-1:0] writes_open_d;
  logic [OWED_W-1:0] owed_q;
  logic [OWED_W-1:0] owed_d;
  logic read_room_q;
  logic write_room_q;
  logic stalled;
  logic busy;

  logic local_read_busy;
  logic local_read_select;
  logic local_read_beat;
  axi_r_t local_r;
  logic local_write_busy;
  logic local_write_select;
  logic local_write_beat;
  axi_b_t local_b;

  logic ar_copy_valid_q;
  logic ar_copy_owned_q;
  axi_ax_t ar_copy_q;
  ax_par_t ar_copy_par_q;
  logic aw_copy_valid_q;
  logic aw_copy_owned_q;
  axi_ax_t aw_copy_q;
  ax_par_t aw_copy_par_q;
  logic w_copy_valid_q;
  logic w_copy_owned_q;
  axi_w_t w_copy_q;
  w_par_t w_copy_par_q;

  // Window decode
  logic ar_window;
  logic aw_window;

  // The port's own core is free or a pair leader in slot 0, so its handover is its group's and
  // it is decoded here with the base of that cycle. A voted request comes decoded by the voted
  // path with the base of member 0's handover, which may be cycles older.
  logic core_ar_window;
  logic core_aw_window;

  assign core_ar_window = window_hit(core_port_req_i.ar.addr, regs_port_win_base_i);
  assign core_aw_window = window_hit(core_port_req_i.aw.addr, regs_port_win_base_i);
  assign ar_window = voted ? vote_port_ar_win_i : core_ar_window;
  assign aw_window = voted ? vote_port_aw_win_i : core_aw_window;

  // AR channel
  logic ar_open;
  logic ar_fresh;
  logic ar_local_take;
  logic ar_ready;

  // No read is taken while the sequencer clears the local read, it would be dropped with it
  assign ar_open = accept && !ar_copy_valid_q && !local_read_busy && !seq_port_ctrl_i.clear;
  assign ar_fresh = ar_open && source_req.ar_valid && !ar_window && read_room_q;
  assign ar_local_take = ar_open && source_req.ar_valid && ar_window && read_room_q;

  always_comb begin
    if (ar_copy_valid_q) ar_ready = noc_port_rsp_i.ar_ready && ar_copy_owned_q && !sinking;
    else ar_ready = ar_open && read_room_q && (ar_window || noc_port_rsp_i.ar_ready);
  end

  // The AR ready of a window read, without the address decode, for the exit arrivals
  assign port_win_ready_o = !ar_copy_valid_q && ar_open && read_room_q;

  // No write is taken while the local write is busy or cleared, it would be dropped with it
  logic local_write_free;

  assign local_write_free = !local_write_busy && !seq_port_ctrl_i.clear;

  // AW channel, direct when locked. It waits for an empty firewall stage, so the two paths
  // never push in the same cycle even if the mode changes under traffic.
  logic aw_copy_source;
  logic fw_out_valid;
  logic fw_busy;
  logic aw_direct;
  logic aw_direct_fresh;
  logic aw_direct_local;

  assign aw_direct = bypass && accept && !aw_copy_valid_q && local_write_free && !fw_busy &&
      source_req.aw_valid;
  assign aw_direct_fresh = aw_direct && !aw_window && write_room_q;
  assign aw_direct_local = aw_direct && aw_window && write_room_q;

  // AW channel through the firewall stage when free
  logic fw_in_valid;
  logic fw_in_ready;
  logic fw_out_ready;
  axi_ax_t fw_out_ax;
  ax_par_t fw_out_par;
  logic fw_allow_t;
  logic fw_allow_c;
  logic fw_out_window;
  logic fw_to_noc;
  logic fw_pop;
  logic fw_fresh;
  logic fw_local_take;
  logic fw_err_copy;

  // An AW counts as outstanding from the moment the stage takes it, so its exit needs no room
  assign fw_in_valid = !bypass && accept && !aw_copy_source && local_write_free &&
      write_room_q && source_req.aw_valid;

  // Forward only when both rails allow, the window is answered here whatever the rails say
  assign fw_to_noc = fw_allow_t && !fw_allow_c && !fw_out_window;
  assign fw_out_ready = live_q && !sinking && local_write_free && (!fw_to_noc || !aw_copy_valid_q);
  assign fw_pop = fw_out_valid && fw_out_ready;
  assign fw_fresh = fw_pop && fw_to_noc;
  assign fw_local_take = fw_pop && !fw_to_noc;

  pdl_fw_stage u_fw_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (sinking),
      .in_valid_i     (fw_in_valid),
      .in_ready_o     (fw_in_ready),
      .in_ax_i        (source_req.aw),
      .in_par_i       (source_par.aw),
      .in_window_i    (aw_window),
      .in_window_c_i  (!aw_window),
      .out_valid_o    (fw_out_valid),
      .out_ready_i    (fw_out_ready),
      .out_ax_o       (fw_out_ax),
      .out_par_o      (fw_out_par),
      .out_window_o   (fw_out_window),
      .allow_t_o      (fw_allow_t),
      .allow_c_o      (fw_allow_c),
      .fw_active_i    (fw_port_active_i),
      .fw_refuse_all_i(fw_port_refuse_all_i),
      .busy_o         (fw_busy),
      .err_copy_o     (fw_err_copy),
      .err_parity_o   (port_err_fw_parity_o)
  );

  // Stage occupancy seen from the port's handshakes. It must agree with the stage's busy flag
  // in every cycle, which catches a stage input or reset that both control copies share.
  logic [1:0] fw_entries_q;
  logic [1:0] fw_entries_d;
  logic fw_entries_error_q;

  always_comb begin
    fw_entries_d = fw_entries_q;
    if (fw_in_valid && fw_in_ready) fw_entries_d = fw_entries_d + 2'd1;
    if (fw_pop) fw_entries_d = fw_entries_d - 2'd1;
    if (sinking) fw_entries_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_entries_q <= '0;
      fw_entries_error_q <= 1'b0;
    end else begin
      fw_entries_q <= fw_entries_d;
      fw_entries_error_q <= (fw_entries_q != '0) != fw_busy;
    end
  end

  assign port_err_fw_copy_o = fw_err_copy || fw_entries_error_q;

  logic aw_fresh;
  logic aw_ready;
  axi_ax_t aw_fresh_ax;
  ax_par_t aw_fresh_par;

  assign aw_fresh = aw_direct_fresh || fw_fresh;
  assign aw_fresh_ax = fw_out_valid ? fw_out_ax : source_req.aw;
  assign aw_fresh_par = fw_out_valid ? fw_out_par : source_par.aw;

  // A direct AW that waits in the copy still belongs to the source after the bypass turns
  // off. It was counted and routed when first shown, so we answer it from the copy and keep it
  // out of the firewall stage, or it would leave a second time.
  assign aw_copy_source = aw_copy_valid_q && aw_copy_owned_q;

  always_comb begin
    if (aw_copy_source) aw_ready = noc_port_rsp_i.aw_ready && !sinking;
    else if (!bypass) aw_ready = accept && local_write_free && write_room_q && fw_in_ready;
    else if (aw_copy_valid_q) aw_ready = 1'b0;
    else
      aw_ready = accept && local_write_free && !fw_busy && write_room_q &&
          (aw_window || noc_port_rsp_i.aw_ready);
  end

  // W routing record, one entry per AW in the order their destinations were fixed
  logic record_push;
  logic record_pop;
  logic record_drop;
  logic record_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads it, the depth covers every AW that can be open
  logic record_full;
  // verilator lint_on UNUSEDSIGNAL
  w_record_t record_in;
  w_record_t record_head;
  logic [7:0] record_beat_q;
  logic [7:0] record_beat_d;

  logic route_push;
  w_record_t route_push_entry;
  logic route_valid;
  w_record_t route;
  logic route_last;
  logic route_to_noc;

  assign route_push = aw_fresh || aw_direct_local || fw_local_take;

  // Destination of the AW being pushed, if one is, decoded without the push conditions
  always_comb begin
    route_push_entry.len = aw_fresh_ax.len;
    if (!fw_out_valid) route_push_entry.dest = aw_window ? W_TO_LOCAL : W_TO_NOC;
    else if (fw_to_noc) route_push_entry.dest = W_TO_NOC;
    else route_push_entry.dest = fw_out_window ? W_TO_LOCAL : W_SWALLOW;
  end

  // A beat may follow an AW whose destination is fixed in this very cycle
  assign route_valid = !record_empty || route_push;
  assign route = record_empty ? route_push_entry : record_head;
  assign route_last = record_beat_q == route.len;

  // Kept flat because it sits between the AW decode and WVALID at the interconnect
  assign route_to_noc = record_empty ? aw_fresh : record_head.dest == W_TO_NOC;

  // W channel
  logic   w_open;
  logic   w_fresh;
  logic   w_consume;
  logic   w_ready;
  axi_w_t w_filler;

  assign w_open   = open && !w_copy_valid_q;
  assign w_filler = '{data: '0, strb: '0, last: route_last};

  always_comb begin
    if (w_copy_valid_q) begin
      w_fresh   = 1'b0;
      w_consume = 1'b0;
    end else if (sinking) begin
      // Open bursts are completed with zero strobes, local entries are dropped
      w_fresh   = !record_empty && record_head.dest == W_TO_NOC;
      w_consume = !record_empty;
    end else begin
      w_fresh   = w_open && source_req.w_valid && route_to_noc;
      w_consume = w_open && source_req.w_valid && route_valid;
    end
  end

  always_comb begin
    if (w_copy_valid_q) w_ready = noc_port_rsp_i.w_ready && w_copy_owned_q && !sinking;
    else w_ready = w_open && route_valid && (!route_to_noc || noc_port_rsp_i.w_ready);
  end

  // The clear drops the local write and its record entry with it. It follows the join's
  // drain, so that entry is the only one left.
  assign record_drop = seq_port_ctrl_i.clear && !sinking && !record_empty &&
      record_head.dest != W_TO_NOC;

  assign record_in = route_push_entry;
  assign record_push = route_push && !(record_empty && w_consume && route_last);
  assign record_pop = (!record_empty && w_consume && route_last) || record_drop;

  always_comb begin
    record_beat_d = record_beat_q;
    if (w_consume) record_beat_d = route_last ? 8'd0 : record_beat_q + 8'd1;
    if (record_drop) record_beat_d = 8'd0;
  end

  pdl_fifo #(
      .T    (w_record_t),
      .DEPTH(RECORD_DEPTH)
  ) u_record (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (record_push),
      .data_i (record_in),
      .pop_i  (record_pop),
      .data_o (record_head),
      .empty_o(record_empty),
      .full_o (record_full)
  );

  // Interconnect side
  logic ar_out_valid;
  logic aw_out_valid;
  logic w_out_valid;
  axi_w_t w_out;
  w_par_t w_out_par;
  ax_par_t ar_out_par;
  ax_par_t aw_out_par;
  logic r_take;
  logic b_take;

  assign ar_out_valid = ar_copy_valid_q || ar_fresh;
  assign aw_out_valid = aw_copy_valid_q || aw_fresh;
  assign w_out_valid  = w_copy_valid_q || w_fresh;

  always_comb begin
    if (w_copy_valid_q) begin
      w_out = w_copy_q;
      w_out_par = w_copy_par_q;
    end else if (sinking) begin
      w_out = w_filler;
      w_out_par = w_parity(w_filler);
    end else begin
      w_out = source_req.w;
      w_out_par = source_par.w;
    end
  end

  assign ar_out_par = ar_copy_valid_q ? ar_copy_par_q : source_par.ar;
  assign aw_out_par = aw_copy_valid_q ? aw_copy_par_q : aw_fresh_par;

  assign r_take = live_q && (sinking || (source_on && !local_read_select && source_req.r_ready));
  assign b_take = live_q && (sinking || (source_on && !local_write_select && source_req.b_ready));

  always_comb begin
    port_noc_req_o.aw_valid = aw_out_valid;
    port_noc_req_o.aw = aw_copy_valid_q ? aw_copy_q : aw_fresh_ax;
    port_noc_req_o.w_valid = w_out_valid;
    port_noc_req_o.w = w_out;
    port_noc_req_o.ar_valid = ar_out_valid;
    port_noc_req_o.ar = ar_copy_valid_q ? ar_copy_q : source_req.ar;
    port_noc_req_o.r_ready = r_take;
    port_noc_req_o.b_ready = b_take;
  end

  // A group's local read answer is not presented while an error of the group is judged and
  // not yet taken up by its reaction, so that the error wins over an EXIT answer of the same
  // cycle. A beat already presented stays until it is taken, as AXI asks. The hold comes in
  // two rails from two forms of the gate, and either one holds the answer.
  logic answer_shown_q;
  logic answer_held;

  assign answer_held = (err_port_hold_i || !err_port_hold_n_i) &&
      (seq_port_ctrl_i.mode == PORT_PAIR || voted) && !answer_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_shown_q <= 1'b0;
    end else begin
      answer_shown_q <= open && local_read_select && !answer_held && !source_req.r_ready;
    end
  end

  // Source side
  always_comb begin
    port_core_rsp_o.aw_ready = aw_ready;
    port_core_rsp_o.w_ready = w_ready;
    port_core_rsp_o.ar_ready = ar_ready;
    port_core_rsp_o.r_valid = open && (local_read_select ? !answer_held : noc_port_rsp_i.r_valid);
    port_core_rsp_o.r = local_read_select ? local_r : noc_port_rsp_i.r;
    port_core_rsp_o.b_valid = open && (local_write_select || noc_port_rsp_i.b_valid);
    port_core_rsp_o.b = local_write_select ? local_b : noc_port_rsp_i.b;
  end

  assign local_read_beat  = open && local_read_select && !answer_held && source_req.r_ready;
  assign local_write_beat = open && local_write_select && source_req.b_ready;

  // Stalled beat copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_copy_valid_q <= 1'b0;
      ar_copy_owned_q <= 1'b0;
      aw_copy_valid_q <= 1'b0;
      aw_copy_owned_q <= 1'b0;
      w_copy_valid_q  <= 1'b0;
      w_copy_owned_q  <= 1'b0;
    end else begin
      if (ar_copy_valid_q) begin
        if (noc_port_rsp_i.ar_ready) ar_copy_valid_q <= 1'b0;
        ar_copy_owned_q <= ar_copy_owned_q && source_req.ar_valid && !sinking;
      end else if (ar_fresh && !noc_port_rsp_i.ar_ready) begin
        ar_copy_valid_q <= 1'b1;
        ar_copy_owned_q <= 1'b1;
      end

      if (aw_copy_valid_q) begin
        if (noc_port_rsp_i.aw_ready) aw_copy_valid_q <= 1'b0;
        aw_copy_owned_q <= aw_copy_owned_q && source_req.aw_valid && !sinking;
      end else if (aw_fresh && !noc_port_rsp_i.aw_ready) begin
        aw_copy_valid_q <= 1'b1;
        aw_copy_owned_q <= !fw_out_valid;
      end

      if (w_copy_valid_q) begin
        if (noc_port_rsp_i.w_ready) w_copy_valid_q <= 1'b0;
        w_copy_owned_q <= w_copy_owned_q && source_req.w_valid && !sinking;
      end else if (w_fresh && !noc_port_rsp_i.w_ready) begin
        w_copy_valid_q <= 1'b1;
        w_copy_owned_q <= !sinking;
      end
    end
  end

  // Copy registers load while the interconnect holds ready low, so their enables stay off
  // the long decode paths
  always_ff @(posedge clk_i) begin
    if (!ar_copy_valid_q && !noc_port_rsp_i.ar_ready) begin
      ar_copy_q <= source_req.ar;
      ar_copy_par_q <= source_par.ar;
    end
    if (!aw_copy_valid_q && !noc_port_rsp_i.aw_ready) begin
      aw_copy_q <= aw_fresh_ax;
      aw_copy_par_q <= aw_fresh_par;
    end
    if (!w_copy_valid_q && !noc_port_rsp_i.w_ready) begin
      w_copy_q <= w_out;
      w_copy_par_q <= w_out_par;
    end
  end

  // Outstanding counters
  // read_count_q and write_count_q hold what is at the interconnect and drive busy and the
  // ordering of local answers. reads_open_q and writes_open_q also hold local answers and the
  // firewall stage, and set the limit toward the source. We count a locked request when it is
  // first shown, which can be before its handshake, so the limit errs on the safe side.
  // The owed beat count takes its operands from registers and so runs one cycle late. It
  // only ever adds to busy while the write count is already nonzero, so the lag is harmless.
  logic r_last_fire;
  logic b_fire;
  logic read_taken;
  logic read_noc_done;
  logic read_local_done;
  logic write_taken;
  logic write_noc_done;
  logic write_local_done;
  logic owed_new_q;
  logic [7:0] owed_len_q;
  logic owed_sub_q;

  assign r_last_fire = noc_port_rsp_i.r_valid && r_take && noc_port_rsp_i.r.last;
  assign b_fire = noc_port_rsp_i.b_valid && b_take;

  // Source view
  assign read_taken = ar_fresh || ar_local_take;
  assign read_noc_done = r_last_fire && !sinking && read_count_q != '0;
  assign read_local_done = local_read_busy &&
      (seq_port_ctrl_i.clear || (local_read_beat && local_r.last));
  assign write_taken = aw_direct_fresh || aw_direct_local || (fw_in_valid && fw_in_ready);
  assign write_noc_done = b_fire && !sinking && write_count_q != '0;
  assign write_local_done = local_write_busy && (seq_port_ctrl_i.clear || local_write_beat);

  always_comb begin
    read_count_d = read_count_q;
    if (ar_fresh) read_count_d = read_count_d + 1'b1;
    if (r_last_fire && read_count_q != '0) read_count_d = read_count_d - 1'b1;

    write_count_d = write_count_q;
    if (aw_fresh) write_count_d = write_count_d + 1'b1;
    if (b_fire && write_count_q != '0) write_count_d = write_count_d - 1'b1;

    // A sinking port answers nobody, so its source view drops to what the interconnect owes
    if (sinking) begin
      reads_open_d  = read_count_d;
      writes_open_d = write_count_d;
    end else begin
      reads_open_d = reads_open_q + OUTSTANDING_W'(read_taken) - OUTSTANDING_W'(read_noc_done) -
          OUTSTANDING_W'(read_local_done);
      writes_open_d = writes_open_q + OUTSTANDING_W'(write_taken) -
          OUTSTANDING_W'(write_noc_done) - OUTSTANDING_W'(write_local_done);
    end

    owed_d = owed_q + OWED_W'(owed_len_q) + OWED_W'(owed_new_q) - OWED_W'(owed_sub_q);
  end

  // Flush leaves the port sinking until everything it had started is finished
  logic idle;

  assign idle = !busy && record_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      sink_q        <= 1'b0;
      read_count_q  <= '0;
      write_count_q <= '0;
      reads_open_q  <= '0;
      writes_open_q <= '0;
      owed_q        <= '0;
      owed_new_q    <= 1'b0;
      owed_len_q    <= '0;
      owed_sub_q    <= 1'b0;
      read_room_q   <= 1'b0;
      write_room_q  <= 1'b0;
      record_beat_q <= '0;
    end else begin
      live_q        <= 1'b1;
      sink_q        <= seq_port_ctrl_i.flush || (sink_q && !idle);
      read_count_q  <= read_count_d;
      write_count_q <= write_count_d;
      reads_open_q  <= reads_open_d;
      writes_open_q <= writes_open_d;
      owed_q        <= owed_d;
      owed_new_q    <= aw_fresh;
      owed_len_q    <= aw_fresh ? aw_fresh_ax.len : 8'd0;
      owed_sub_q    <= w_fresh;
      read_room_q   <= reads_open_d < OUTSTANDING_W'(MAX_OUTSTANDING);
      write_room_q  <= writes_open_d < OUTSTANDING_W'(MAX_OUTSTANDING);
      record_beat_q <= record_beat_d;
    end
  end

  // Local answers
  pdl_port_local u_local (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (sinking),
      .clear_i           (seq_port_ctrl_i.clear),
      .read_take_i       (ar_local_take),
      .read_ax_i         (source_req.ar),
      .reads_idle_i      (read_count_d == '0),
      .read_beat_i       (local_read_beat),
      .read_busy_o       (local_read_busy),
      .read_select_o     (local_read_select),
      .read_beat_o       (local_r),
      .write_take_i      (aw_direct_local || fw_local_take),
      .write_ax_i        (aw_fresh_ax),
      .write_refused_i   (fw_local_take && !fw_out_window),
      .write_data_valid_i(w_consume && !sinking && route.dest != W_TO_NOC),
      .write_data_last_i (route_last),
      .write_data_i      (source_req.w.data),
      .writes_idle_i     (write_count_d == '0),
      .write_beat_i      (local_write_beat),
      .write_busy_o      (local_write_busy),
      .write_select_o    (local_write_select),
      .write_beat_o      (local_b),
      .seq_port_status_i (seq_port_status_i),
      .port_ctrl_win_o   (port_ctrl_win_o),
      .seq_port_win_i    (seq_port_win_i),
      .err_port_win_i    (err_port_win_i)
  );

  // The sequencer checks the window request against this parity, so a stuck request bit
  // between here and its two table copies shows as an error
  assign port_ctrl_win_par_o = win_parity(port_ctrl_win_o);

  // Outgoing payload parity
  logic aw_parity_bad;
  logic w_parity_bad;
  logic ar_parity_bad;
  logic fw_out_parity_bad;
  logic parity_error_q;

  assign aw_parity_bad = aw_out_valid && ax_parity(port_noc_req_o.aw) != aw_out_par;
  assign w_parity_bad  = w_out_valid && w_parity(w_out) != w_out_par;
  assign ar_parity_bad = ar_out_valid && ax_parity(port_noc_req_o.ar) != ar_out_par;

  // The firewall stage's output is checked in every cycle, not only as it leaves, so an AW
  // that waits there is caught early. Its decide slot holds only handed-over AWs or its reset
  // value. The capture slot does not qualify, since it also loads idle cycles, whose parity
  // comes from the gated payload.
  assign fw_out_parity_bad = ax_parity(fw_out_ax) != fw_out_par;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_error_q <= 1'b0;
    else parity_error_q <= aw_parity_bad || w_parity_bad || ar_parity_bad || fw_out_parity_bad;
  end

  assign port_err_parity_o = parity_error_q;

  // Sequencer controls and STATUS word against the parity formed from its copy B. The
  // sequencer's own output compare reads these nets ahead of their branch to us. The answer
  // hold rails must be complementary in every cycle.
  logic ctrl_parity_error_q;
  logic hold_rail_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_parity_error_q <= 1'b0;
      hold_rail_error_q <= 1'b0;
    end else begin
      ctrl_parity_error_q <= port_ctrl_parity(seq_port_ctrl_i, seq_port_status_i) !=
          seq_port_ctrl_par_i;
      hold_rail_error_q <= err_port_hold_i == err_port_hold_n_i;
    end
  end

  assign port_err_ctrl_copy_o = ctrl_parity_error_q || hold_rail_error_q;

  // Status
  assign stalled = ar_copy_valid_q || aw_copy_valid_q || w_copy_valid_q;
  assign busy = read_count_q != '0 || write_count_q != '0 || owed_q != '0 || fw_busy || stalled;

  always_comb begin
    port_ctrl_stat_o.busy = busy;
    port_ctrl_stat_o.read_hold = local_read_busy;
    port_ctrl_stat_o.write_hold = local_write_busy;
    port_ctrl_stat_o.source_stalled = stalled;
  end

endmodule
