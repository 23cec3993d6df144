// Port unit with a free source, free controls and a free interconnect
module pdl_port_harness
  import pdl_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0,
    parameter bit          VOTED_EN   = 1'b1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  axi_req_t          core_req_i,
    input  req_par_t          core_par_i,
    input  axi_req_t          vote_req_i,
    input  req_par_t          vote_par_i,
    input  logic              vote_ar_win_i,
    input  logic              vote_aw_win_i,
    input  axi_rsp_t          noc_rsp_i,
    input  port_ctrl_t        ctrl_i,
    input  logic        [1:0] lock_i,
    input  granule_t          win_base_i,
    input  fw_set_t           fw_active_i,
    input  logic              fw_refuse_all_i,
    input  win_status_t       status_i,
    input  win_rsp_t          seq_win_i,
    input  win_rsp_t          err_win_i,
    input  logic              hold_i,
    output axi_rsp_t          source_rsp_o,
    output axi_req_t          noc_req_o,
    output win_req_t          win_o,
    output port_stat_t        stat_o
);

  pdl_port #(
      .PORT_INDEX(PORT_INDEX),
      .VOTED_EN  (VOTED_EN)
  ) u_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_port_req_i     (core_req_i),
      .desk_port_par_i     (core_par_i),
      .port_core_rsp_o     (source_rsp_o),
      .vote_port_req_i     (vote_req_i),
      .vote_port_par_i     (vote_par_i),
      .vote_port_ar_win_i  (vote_ar_win_i),
      .vote_port_aw_win_i  (vote_aw_win_i),
      .port_noc_req_o      (noc_req_o),
      .noc_port_rsp_i      (noc_rsp_i),
      .seq_port_ctrl_i     (ctrl_i),
      .seq_port_ctrl_par_i (port_ctrl_parity(ctrl_i, status_i)),
      .seq_port_lock_i     (lock_i),
      .regs_port_win_base_i(win_base_i),
      .fw_port_active_i    (fw_active_i),
      .fw_port_refuse_all_i(fw_refuse_all_i),
      .seq_port_status_i   (status_i),
      .port_ctrl_win_o     (win_o),
      .seq_port_win_i      (seq_win_i),
      .err_port_win_i      (err_win_i),
      .err_port_hold_i     (hold_i),
      .err_port_hold_n_i   (~hold_i),
      .port_ctrl_stat_o    (stat_o),
      .port_err_parity_o   (),
      .port_err_fw_copy_o  (),
      .port_err_fw_parity_o(),
      .port_err_ctrl_copy_o(),
      .port_ctrl_win_par_o ()
  );

  // Request source of the port
  axi_req_t source_req;

  assign source_req = (VOTED_EN && ctrl_i.mode == PORT_VOTED) ? vote_req_i : core_req_i;

`ifdef FORMAL
  // Reset in the first step only
  logic formal_started_q = 1'b0;

  always_ff @(posedge clk_i) formal_started_q <= 1'b1;

  always_comb assume (rst_ni == formal_started_q);

  // Sources keep AXI's rules: a request not taken stays, unchanged, until its source is
  // flushed or replaced
  typedef enum logic [1:0] {
    SOURCE_CORE,
    SOURCE_VOTE,
    SOURCE_NONE
  } source_e;

  source_e source;
  source_e source_q;
  axi_req_t source_req_q;
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;

  always_comb begin
    case (ctrl_i.mode)
      PORT_FREE, PORT_PAIR: source = SOURCE_CORE;
      PORT_VOTED: source = VOTED_EN ? SOURCE_VOTE : SOURCE_NONE;
      default: source = SOURCE_NONE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    source_q <= source;
    source_req_q <= source_req;
    ar_wait_q <= source_req.ar_valid && !source_rsp_o.ar_ready;
    aw_wait_q <= source_req.aw_valid && !source_rsp_o.aw_ready;
    w_wait_q <= source_req.w_valid && !source_rsp_o.w_ready;
  end

  always_comb begin
    if (formal_started_q && source == source_q && !ctrl_i.flush) begin
      if (ar_wait_q) assume (source_req.ar_valid && source_req.ar == source_req_q.ar);
      if (aw_wait_q) assume (source_req.aw_valid && source_req.aw == source_req_q.aw);
      if (w_wait_q) assume (source_req.w_valid && source_req.w == source_req_q.w);
    end
  end

  // Sequencer contract: the source is replaced only while the port is flushed or has
  // nothing open, which the join drain and the exit answer make sure of
  always_comb begin
    if (formal_started_q && source != source_q) begin
      assume (ctrl_i.flush || (!stat_o.busy && !stat_o.read_hold && !stat_o.write_hold));
    end
  end

  // The join's reset step clears a held port after its drain
  always_comb begin
    if (formal_started_q && ctrl_i.clear) assume (ctrl_i.flush || (ctrl_i.hold && !stat_o.busy));
  end

  // A voted request keeps its window decode while it waits
  logic vote_ar_win_q;
  logic vote_aw_win_q;

  always_ff @(posedge clk_i) begin
    vote_ar_win_q <= vote_ar_win_i;
    vote_aw_win_q <= vote_aw_win_i;
  end

  always_comb begin
    if (formal_started_q && source == SOURCE_VOTE && source_q == SOURCE_VOTE && !ctrl_i.flush) begin
      if (ar_wait_q) assume (vote_ar_win_i == vote_ar_win_q);
      if (aw_wait_q) assume (vote_aw_win_i == vote_aw_win_q);
    end
  end

  // Bursts are well formed: WLAST comes with beat AxLEN+1 of the burst the port routes it to
  always_comb begin
    if (u_port.w_consume && !u_port.sinking) assume (source_req.w.last == u_port.route_last);
  end

  // W routing record as the properties need it: entries per kind
  localparam int unsigned RECORD_DEPTH = MAX_OUTSTANDING + 1;

  logic [4:0] record_noc;
  logic [4:0] record_local;
  logic [RECORD_DEPTH-1:0][9:0] record_entries;

  always_comb begin
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) record_entries[i] = u_port.u_record.entry_q[i];
  end

  always_comb begin
    record_noc   = '0;
    record_local = '0;
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      logic [9:0] entry;
      logic [4:0] offset;

      entry = u_port.u_record.entry_q[i];
      offset = (5'(i) >= u_port.u_record.read_ptr_q) ? 5'(i) - u_port.u_record.read_ptr_q :
          5'(i) + 5'(RECORD_DEPTH) - u_port.u_record.read_ptr_q;
      if (offset < u_port.u_record.count_q) begin
        if (entry[9:8] == 2'd0) begin
          record_noc = record_noc + 5'd1;
        end else begin
          record_local = record_local + 5'd1;
        end
      end
    end

  end

  pdl_port_props u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .source_req_i(source_req),
      .source_rsp_i(source_rsp_o),
      .noc_req_i(noc_req_o),
      .noc_rsp_i(noc_rsp_i),
      .flush_i(ctrl_i.flush),
      .clear_i(ctrl_i.clear),
      .read_count_i(u_port.read_count_q),
      .write_count_i(u_port.write_count_q),
      .ar_copy_i(u_port.ar_copy_valid_q),
      .aw_copy_i(u_port.aw_copy_valid_q),
      .sinking_i(u_port.sinking),
      .sink_q_i(u_port.sink_q),
      .ar_copy_owned_i(u_port.ar_copy_owned_q),
      .aw_copy_owned_i(u_port.aw_copy_owned_q),
      .w_copy_owned_i(u_port.w_copy_owned_q),
      .source_ar_wait_i(ar_wait_q),
      .source_aw_wait_i(aw_wait_q),
      .source_w_wait_i(w_wait_q),
      .w_copy_i(u_port.w_copy_valid_q),
      .w_copy_last_i(u_port.w_copy_valid_q && u_port.w_copy_q.last),
      .local_read_i(u_port.local_read_busy),
      .local_read_select_i(u_port.local_read_select),
      .local_write_i(u_port.local_write_busy),
      .local_write_done_i(u_port.u_local.write_q.data_done),
      .local_write_answered_i(u_port.u_local.write_q.answered),
      .local_write_select_i(u_port.local_write_select),
      .local_read_answered_i(u_port.u_local.read_q.answered),
      .fw_stage_count_i(2'(u_port.u_fw_stage.ctrl_true.capture_valid) +
                        2'(u_port.u_fw_stage.ctrl_true.compare_valid) +
                        2'(u_port.u_fw_stage.ctrl_true.decide_valid)),
      .reads_open_i(u_port.reads_open_q),
      .writes_open_i(u_port.writes_open_q),
      .read_room_i(u_port.read_room_q),
      .write_room_i(u_port.write_room_q),
      .record_count_i(u_port.u_record.count_q),
      .record_read_i(u_port.u_record.read_ptr_q),
      .record_write_i(u_port.u_record.write_ptr_q),
      .record_beat_i(u_port.record_beat_q),
      .record_head_len_i(u_port.record_head.len),
      .record_noc_i(record_noc),
      .record_local_i(record_local),
      .record_entries_i(record_entries)
  );
`endif

endmodule
