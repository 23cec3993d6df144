// Proof properties of the port unit: nothing lost, duplicated or withdrawn on its way through
module pdl_port_props
  import pdl_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input axi_req_t                          source_req_i,
    input axi_rsp_t                          source_rsp_i,
    input axi_req_t                          noc_req_i,
    input axi_rsp_t                          noc_rsp_i,
    input logic                              flush_i,
    input logic                              clear_i,
    input logic     [OUTSTANDING_W-1:0]      read_count_i,
    input logic     [OUTSTANDING_W-1:0]      write_count_i,
    input logic                              ar_copy_i,
    input logic                              aw_copy_i,
    // Port state, for the inductive step only
    input logic                              sinking_i,
    input logic                              sink_q_i,
    input logic                              ar_copy_owned_i,
    input logic                              aw_copy_owned_i,
    input logic                              w_copy_owned_i,
    input logic                              source_ar_wait_i,
    input logic                              source_aw_wait_i,
    input logic                              source_w_wait_i,
    input logic                              w_copy_i,
    input logic                              w_copy_last_i,
    input logic                              local_read_i,
    input logic                              local_read_select_i,
    input logic                              local_write_i,
    input logic                              local_write_done_i,
    input logic                              local_write_answered_i,
    input logic                              local_write_select_i,
    input logic                              local_read_answered_i,
    input logic     [              1:0]      fw_stage_count_i,
    input logic     [OUTSTANDING_W-1:0]      reads_open_i,
    input logic     [OUTSTANDING_W-1:0]      writes_open_i,
    input logic                              read_room_i,
    input logic                              write_room_i,
    input logic     [              4:0]      record_count_i,
    input logic     [              4:0]      record_read_i,
    input logic     [              4:0]      record_write_i,
    input logic     [              7:0]      record_beat_i,
    input logic     [              7:0]      record_head_len_i,
    input logic     [              4:0]      record_noc_i,
    input logic     [              4:0]      record_local_i,
    input logic     [MAX_OUTSTANDING:0][9:0] record_entries_i
);

  localparam int unsigned LEDGER_W = 6;

  typedef logic [LEDGER_W-1:0] ledger_t;

  // Handshakes on both sides
  logic noc_ar;
  logic noc_aw;
  logic noc_w;
  logic noc_r_last;
  logic noc_b;
  logic source_ar;
  logic source_aw;
  logic source_r_last;
  logic source_b;

  assign noc_ar = noc_req_i.ar_valid && noc_rsp_i.ar_ready;
  assign noc_aw = noc_req_i.aw_valid && noc_rsp_i.aw_ready;
  assign noc_w = noc_req_i.w_valid && noc_rsp_i.w_ready;
  assign noc_r_last = noc_rsp_i.r_valid && noc_req_i.r_ready && noc_rsp_i.r.last;
  assign noc_b = noc_rsp_i.b_valid && noc_req_i.b_ready;
  assign source_ar = source_req_i.ar_valid && source_rsp_i.ar_ready;
  assign source_aw = source_req_i.aw_valid && source_rsp_i.aw_ready;
  assign source_r_last = source_rsp_i.r_valid && source_req_i.r_ready && source_rsp_i.r.last;
  assign source_b = source_rsp_i.b_valid && source_req_i.b_ready;

  // Ledgers: transactions open at the interconnect, and open toward the source since its
  // last flush. A local answer dropped by a clear is never given, so it leaves the source's
  // ledger there.
  logic read_dropped;
  logic write_dropped;

  assign read_dropped  = clear_i && local_read_i && !(source_r_last && local_read_select_i);
  assign write_dropped = clear_i && local_write_i && !(source_b && local_write_select_i);

  ledger_t noc_reads_q;
  ledger_t noc_writes_q;
  ledger_t source_reads_q;
  ledger_t source_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noc_reads_q <= '0;
      noc_writes_q <= '0;
      source_reads_q <= '0;
      source_writes_q <= '0;
    end else begin
      noc_reads_q  <= noc_reads_q + ledger_t'(noc_ar) - ledger_t'(noc_r_last);
      noc_writes_q <= noc_writes_q + ledger_t'(noc_aw) - ledger_t'(noc_b);
      if (flush_i) begin
        source_reads_q  <= '0;
        source_writes_q <= '0;
      end else begin
        source_reads_q  <= source_reads_q + ledger_t'(source_ar) - ledger_t'(source_r_last) -
            ledger_t'(read_dropped);
        source_writes_q <= source_writes_q + ledger_t'(source_aw) - ledger_t'(source_b) -
            ledger_t'(write_dropped);
      end
    end
  end

  // Interconnect: answers only what is open and holds a response until it is taken
  logic   r_wait_q;
  logic   b_wait_q;
  axi_r_t r_q;
  axi_b_t b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_wait_q <= 1'b0;
      b_wait_q <= 1'b0;
    end else begin
      r_wait_q <= noc_rsp_i.r_valid && !noc_req_i.r_ready;
      b_wait_q <= noc_rsp_i.b_valid && !noc_req_i.b_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    r_q <= noc_rsp_i.r;
    b_q <= noc_rsp_i.b;
  end

  // Write bursts whose last beat was taken and whose B has not come yet
  ledger_t noc_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) noc_done_q <= '0;
    else noc_done_q <= noc_done_q + ledger_t'(noc_w && noc_req_i.w.last) - ledger_t'(noc_b);
  end

  always_comb begin
    if (rst_ni) begin
      assume (!noc_rsp_i.r_valid || noc_reads_q != '0);
      assume (!noc_rsp_i.b_valid || (noc_writes_q != '0 && noc_done_q != '0));
      assume (!r_wait_q || (noc_rsp_i.r_valid && noc_rsp_i.r == r_q));
      assume (!b_wait_q || (noc_rsp_i.b_valid && noc_rsp_i.b == b_q));
    end
  end

  // Stalled beats at the interconnect
  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  axi_ax_t ar_q;
  axi_ax_t aw_q;
  axi_w_t w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      ar_wait_q <= noc_req_i.ar_valid && !noc_rsp_i.ar_ready;
      aw_wait_q <= noc_req_i.aw_valid && !noc_rsp_i.aw_ready;
      w_wait_q  <= noc_req_i.w_valid && !noc_rsp_i.w_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_q <= noc_req_i.ar;
    aw_q <= noc_req_i.aw;
    w_q  <= noc_req_i.w;
  end

  ar_stall_held :
  assert property (@(posedge clk_i) !rst_ni || !ar_wait_q ||
      (noc_req_i.ar_valid && noc_req_i.ar == ar_q));

  aw_stall_held :
  assert property (@(posedge clk_i) !rst_ni || !aw_wait_q ||
      (noc_req_i.aw_valid && noc_req_i.aw == aw_q));

  w_stall_held :
  assert property (@(posedge clk_i) !rst_ni || !w_wait_q ||
      (noc_req_i.w_valid && noc_req_i.w == w_q));

  // Outstanding counters, a stalled first presentation counted from its first cycle
  read_count_exact :
  assert property (@(posedge clk_i) !rst_ni ||
      ledger_t'(read_count_i) == noc_reads_q + ledger_t'(ar_copy_i));

  write_count_exact :
  assert property (@(posedge clk_i) !rst_ni ||
      ledger_t'(write_count_i) == noc_writes_q + ledger_t'(aw_copy_i));

  // At most one completion toward the source per request it handed over
  read_completion_single :
  assert property (@(posedge clk_i) !rst_ni || !source_r_last || source_reads_q != '0);

  write_completion_single :
  assert property (@(posedge clk_i) !rst_ni || !source_b || source_writes_q != '0);

  // W bursts follow a known AW, each first presentation of an AW opens a burst
  logic aw_new;
  logic w_new;
  ledger_t bursts_q;

  assign aw_new = noc_req_i.aw_valid && !aw_wait_q;
  assign w_new  = noc_req_i.w_valid && !w_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + ledger_t'(aw_new) - ledger_t'(w_new && noc_req_i.w.last);
    end
  end

  w_burst_after_aw :
  assert property (@(posedge clk_i) !rst_ni || !w_new || bursts_q != '0 || aw_new);

  // One burst is picked at random when its AW is first shown, and its WLAST must come with
  // beat AxLEN+1 and on no other beat. Any burst can be the picked one, so with the burst
  // count above this holds for every beat. Bursts ahead of the picked one are counted by
  // their WLAST.
  (* anyseq *) logic track_pick;
  logic track_q;
  ledger_t ahead_q;
  logic [7:0] track_len_q;
  logic [7:0] track_beat_q;
  logic [4:0] track_slot_q;
  logic track_start;
  logic track_now;
  logic track_done;
  logic [7:0] now_len;
  logic [7:0] now_beat;

  assign track_start = aw_new && track_pick && !track_q;
  assign track_now = track_q ? ahead_q == '0 : (track_start && bursts_q == '0);
  assign track_done = track_now && w_new && noc_req_i.w.last;
  assign now_len = track_q ? track_len_q : noc_req_i.aw.len;
  assign now_beat = track_q ? track_beat_q : 8'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      ahead_q <= '0;
      track_len_q <= '0;
      track_beat_q <= '0;
      track_slot_q <= '0;
    end else if (track_q || track_start) begin
      if (track_start) begin
        track_len_q  <= noc_req_i.aw.len;
        track_slot_q <= record_write_i;
      end
      track_q <= !track_done;
      ahead_q <= (track_start ? bursts_q : ahead_q) -
          ledger_t'(!track_now && w_new && noc_req_i.w.last);
      track_beat_q <= now_beat + 8'(track_now && w_new);
    end
  end

  w_last_on_beat :
  assert property (@(posedge clk_i) !rst_ni || !(track_now && w_new) ||
      noc_req_i.w.last == (now_beat == now_len));

  picked_burst_reached :
  cover property (@(posedge clk_i) rst_ni && track_q && track_done && now_len != '0);

  // Reachability of the checks above
  stalled_beats_reached :
  cover property (@(posedge clk_i) rst_ni && ar_wait_q && aw_wait_q && w_wait_q);

  completions_reached :
  cover property (@(posedge clk_i) rst_ni && source_r_last && source_b);

  flushed_completion_reached :
  cover property (@(posedge clk_i) rst_ni && sink_q_i && noc_r_last && noc_b);

  // Invariants for the inductive step
`ifdef PORT_INVARIANTS
  localparam int unsigned RECORD_DEPTH = MAX_OUTSTANDING + 1;

  copies_follow_stalls :
  assert property (@(posedge clk_i) !rst_ni || (ar_wait_q == ar_copy_i &&
      aw_wait_q == aw_copy_i && w_wait_q == w_copy_i));

  owned_copies_wait_at_source :
  assert property (@(posedge clk_i) !rst_ni || (
      (!ar_copy_i || !ar_copy_owned_i || source_ar_wait_i) &&
      (!aw_copy_i || !aw_copy_owned_i || source_aw_wait_i) &&
      (!w_copy_i || !w_copy_owned_i || source_w_wait_i)));

  sinking_holds_nothing :
  assert property (@(posedge clk_i) !rst_ni || !sink_q_i ||
      (!local_read_i && !local_write_i && fw_stage_count_i == '0));

  counters_in_range :
  assert property (@(posedge clk_i) !rst_ni || (
      reads_open_i == read_count_i + OUTSTANDING_W'(local_read_i) &&
      writes_open_i == write_count_i + OUTSTANDING_W'(fw_stage_count_i) +
          OUTSTANDING_W'(local_write_i) &&
      reads_open_i <= OUTSTANDING_W'(MAX_OUTSTANDING) &&
      writes_open_i <= OUTSTANDING_W'(MAX_OUTSTANDING) &&
      (!read_room_i || reads_open_i < OUTSTANDING_W'(MAX_OUTSTANDING)) &&
      (!write_room_i || writes_open_i < OUTSTANDING_W'(MAX_OUTSTANDING))));

  ledgers_in_range :
  assert property (@(posedge clk_i) !rst_ni || (
      noc_reads_q <= ledger_t'(MAX_OUTSTANDING) && noc_writes_q <= ledger_t'(MAX_OUTSTANDING) &&
      source_reads_q <= ledger_t'(MAX_OUTSTANDING + 1) &&
      source_writes_q <= ledger_t'(MAX_OUTSTANDING + 4)));

  source_reads_match :
  assert property (@(posedge clk_i) !rst_ni || (sink_q_i ? source_reads_q == '0 :
      source_reads_q + ledger_t'(ar_copy_i && ar_copy_owned_i) ==
      ledger_t'(read_count_i) + ledger_t'(local_read_i)));

  source_writes_match :
  assert property (@(posedge clk_i) !rst_ni || (sink_q_i ? source_writes_q == '0 :
      source_writes_q + ledger_t'(aw_copy_i && aw_copy_owned_i) ==
      ledger_t'(write_count_i) + ledger_t'(fw_stage_count_i) + ledger_t'(local_write_i)));

  local_slots_consistent :
  assert property (@(posedge clk_i) !rst_ni || (
      (!local_write_select_i || (local_write_i && local_write_answered_i)) &&
      (!local_write_answered_i || local_write_done_i) &&
      (!local_read_select_i || (local_read_i && local_read_answered_i))));

  record_pointers :
  assert property (@(posedge clk_i) !rst_ni || (
      record_count_i <= 5'(RECORD_DEPTH) && record_read_i < 5'(RECORD_DEPTH) &&
      record_write_i < 5'(RECORD_DEPTH) && record_count_i == record_noc_i + record_local_i &&
      (6'(record_read_i) + 6'(record_count_i) == 6'(record_write_i) ||
       6'(record_read_i) + 6'(record_count_i) == 6'(record_write_i) + 6'(RECORD_DEPTH)) &&
      (record_count_i == '0 ? record_beat_i == '0 : record_beat_i <= record_head_len_i)));

  record_matches_bursts :
  assert property (@(posedge clk_i) !rst_ni || bursts_q == ledger_t'(record_noc_i));

  record_bounded :
  assert property (@(posedge clk_i) !rst_ni || (ledger_t'(write_count_i) ==
      ledger_t'(record_noc_i) + ledger_t'(w_copy_last_i) + noc_done_q &&
      (sinking_i || record_local_i <= 5'(local_write_i && !local_write_done_i))));

  done_in_range :
  assert property (@(posedge clk_i) !rst_ni || noc_done_q <= ledger_t'(MAX_OUTSTANDING));

  // The picked burst sits in the W routing record behind as many interconnect bursts as it
  // counts ahead, and shares its beat count while it is the head
  logic [4:0] track_offset;
  logic [4:0] track_ahead_record;

  always_comb begin
    track_offset = (track_slot_q >= record_read_i) ? track_slot_q - record_read_i :
        track_slot_q + 5'(RECORD_DEPTH) - record_read_i;
    track_ahead_record = '0;
    for (int unsigned i = 0; i < RECORD_DEPTH; i++) begin
      logic [4:0] offset;
      offset = (5'(i) >= record_read_i) ? 5'(i) - record_read_i :
          5'(i) + 5'(RECORD_DEPTH) - record_read_i;
      if (offset < track_offset && record_entries_i[i][9:8] == 2'd0) begin
        track_ahead_record = track_ahead_record + 5'd1;
      end
    end
  end

  track_in_record :
  assert property (@(posedge clk_i) !rst_ni || !track_q || (
      track_slot_q < 5'(RECORD_DEPTH) && track_offset < record_count_i &&
      record_entries_i[track_slot_q] == {2'd0, track_len_q} &&
      ahead_q == ledger_t'(track_ahead_record) &&
      track_beat_q == (track_offset == '0 ? record_beat_i : 8'd0)));
`endif

endmodule
