// Port transaction accounting as concurrent assertions, bound to the port harness
module pdl_port_sva
  import pdl_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input axi_req_t                       source_req_i,
    input axi_rsp_t                       source_rsp_i,
    input axi_req_t                       noc_req_i,
    input axi_rsp_t                       noc_rsp_i,
    input port_ctrl_t                     ctrl_i,
    input port_stat_t                     stat_i,
    input logic       [OUTSTANDING_W-1:0] read_count_i,
    input logic       [OUTSTANDING_W-1:0] write_count_i,
    input logic                           ar_copy_i,
    input logic                           aw_copy_i,
    input logic                           local_read_i,
    input logic                           local_read_select_i,
    input logic                           local_write_i,
    input logic                           local_write_select_i,
    input logic                           w_consume_i,
    input logic                           sinking_i,
    input logic                           route_last_i,
    input logic                           voted_en_i
);

  localparam int unsigned NUM_CHECKS = 10;

  int unsigned hits[NUM_CHECKS] = '{default: 0};
  int unsigned failures[NUM_CHECKS] = '{default: 0};
  int unsigned assumption_failures = 0;

  default clocking cb @(posedge clk_i);
  endclocking

  // Handshakes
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

  // Ledgers of the interconnect and of the source since its last flush
  int   noc_reads;
  int   noc_writes;
  int   noc_done;
  int   source_reads;
  int   source_writes;
  int   bursts;
  logic read_dropped;
  logic write_dropped;
  logic aw_new;
  logic w_new;

  assign read_dropped  = ctrl_i.clear && local_read_i && !(source_r_last && local_read_select_i);
  assign write_dropped = ctrl_i.clear && local_write_i && !(source_b && local_write_select_i);
  logic aw_wait_q;
  logic w_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      aw_wait_q <= noc_req_i.aw_valid && !noc_rsp_i.aw_ready;
      w_wait_q  <= noc_req_i.w_valid && !noc_rsp_i.w_ready;
    end
  end

  assign aw_new = noc_req_i.aw_valid && !aw_wait_q;
  assign w_new  = noc_req_i.w_valid && !w_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noc_reads <= 0;
      noc_writes <= 0;
      noc_done <= 0;
      source_reads <= 0;
      source_writes <= 0;
      bursts <= 0;
    end else begin
      noc_reads <= noc_reads + int'(noc_ar) - int'(noc_r_last);
      noc_writes <= noc_writes + int'(noc_aw) - int'(noc_b);
      noc_done <= noc_done + int'(noc_w && noc_req_i.w.last) - int'(noc_b);
      bursts <= bursts + int'(aw_new) - int'(w_new && noc_req_i.w.last);
      if (ctrl_i.flush) begin
        source_reads  <= 0;
        source_writes <= 0;
      end else begin
        source_reads  <= source_reads + int'(source_ar) - int'(source_r_last) - int'(read_dropped);
        source_writes <= source_writes + int'(source_aw) - int'(source_b) - int'(write_dropped);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (noc_req_i.ar_valid && !noc_rsp_i.ar_ready) hits[0]++;
      if (noc_req_i.aw_valid && !noc_rsp_i.aw_ready) hits[1]++;
      if (noc_req_i.w_valid && !noc_rsp_i.w_ready) hits[2]++;
      if (noc_ar || noc_r_last) hits[3]++;
      if (noc_aw || noc_b) hits[4]++;
      if (source_r_last) hits[5]++;
      if (source_b) hits[6]++;
      if (w_new) hits[7]++;
      if (ctrl_i.flush || ctrl_i.clear) hits[8]++;
      if (w_new) hits[9]++;
    end
  end

  // Stalled beats stay
  ar_stall_held :
  assert property (disable iff (!rst_ni)
      noc_req_i.ar_valid && !noc_rsp_i.ar_ready |=> noc_req_i.ar_valid && $stable(
      noc_req_i.ar
  ))
  else begin
    failures[0]++;
    $error("AR withdrawn or changed while stalled");
  end

  aw_stall_held :
  assert property (disable iff (!rst_ni)
      noc_req_i.aw_valid && !noc_rsp_i.aw_ready |=> noc_req_i.aw_valid && $stable(
      noc_req_i.aw
  ))
  else begin
    failures[1]++;
    $error("AW withdrawn or changed while stalled");
  end

  w_stall_held :
  assert property (disable iff (!rst_ni)
      noc_req_i.w_valid && !noc_rsp_i.w_ready |=> noc_req_i.w_valid && $stable(
      noc_req_i.w
  ))
  else begin
    failures[2]++;
    $error("W withdrawn or changed while stalled");
  end

  // Outstanding counters
  read_count_exact :
  assert property (disable iff (!rst_ni) int'(read_count_i) == noc_reads + int'(ar_copy_i))
  else begin
    failures[3]++;
    $error("read count %0d, interconnect has %0d open", read_count_i, noc_reads);
  end

  write_count_exact :
  assert property (disable iff (!rst_ni) int'(write_count_i) == noc_writes + int'(aw_copy_i))
  else begin
    failures[4]++;
    $error("write count %0d, interconnect has %0d open", write_count_i, noc_writes);
  end

  // One completion per request toward the source
  read_completion_single :
  assert property (disable iff (!rst_ni) source_r_last |-> source_reads > 0)
  else begin
    failures[5]++;
    $error("R last handed to the source with no read open");
  end

  write_completion_single :
  assert property (disable iff (!rst_ni) source_b |-> source_writes > 0)
  else begin
    failures[6]++;
    $error("B handed to the source with no write open");
  end

  // WLAST comes with beat AxLEN+1 of every burst. The simulator follows all of them, the
  // proof one picked at random.
  int unsigned burst_len[$];
  int unsigned burst_beat;
  logic w_on_beat;

  always_comb begin
    int unsigned length;
    length = (burst_len.size() != 0) ? burst_len[0] : int'(noc_req_i.aw.len);
    w_on_beat = noc_req_i.w.last == (burst_beat == length);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_len.delete();
      burst_beat = 0;
    end else begin
      if (aw_new) burst_len.push_back(int'(noc_req_i.aw.len));
      if (w_new && noc_req_i.w.last) begin
        if (burst_len.size() != 0) void'(burst_len.pop_front());
        burst_beat = 0;
      end else if (w_new) begin
        burst_beat++;
      end
    end
  end

  w_last_on_beat :
  assert property (disable iff (!rst_ni) w_new |-> w_on_beat)
  else begin
    failures[7]++;
    $error("WLAST at the interconnect off beat AxLEN+1 of its burst");
  end

  w_burst_after_aw :
  assert property (disable iff (!rst_ni) w_new |-> bursts > 0 || aw_new)
  else begin
    failures[9]++;
    $error("W beat at the interconnect with no burst open");
  end

  // Every check above ran through flushes and clears
  flush_seen :
  cover property (disable iff (!rst_ni) ctrl_i.flush);

  // Environment of the proof: a legal interconnect, sources that keep AXI's rules and well
  // formed bursts, and a source replaced only while the port is flushed or idle
  typedef enum logic [1:0] {
    SOURCE_CORE,
    SOURCE_VOTE,
    SOURCE_NONE
  } source_e;

  source_e source;
  source_e source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) source_q <= SOURCE_NONE;
    else source_q <= source;
  end

  always_comb begin
    case (ctrl_i.mode)
      PORT_FREE, PORT_PAIR: source = SOURCE_CORE;
      PORT_VOTED: source = voted_en_i ? SOURCE_VOTE : SOURCE_NONE;
      default: source = SOURCE_NONE;
    endcase
  end

  interconnect_answers_open :
  assume property (disable iff (!rst_ni)
      (!noc_rsp_i.r_valid || noc_reads > 0) && (!noc_rsp_i.b_valid || (noc_writes > 0 && noc_done > 0)))
  else begin
    assumption_failures++;
    $error("interconnect answers nothing open");
  end

  interconnect_holds_r :
  assume property (disable iff (!rst_ni)
      noc_rsp_i.r_valid && !noc_req_i.r_ready |=> noc_rsp_i.r_valid && $stable(
      noc_rsp_i.r
  ))
  else begin
    assumption_failures++;
    $error("interconnect withdrew R");
  end

  interconnect_holds_b :
  assume property (disable iff (!rst_ni)
      noc_rsp_i.b_valid && !noc_req_i.b_ready |=> noc_rsp_i.b_valid && $stable(
      noc_rsp_i.b
  ))
  else begin
    assumption_failures++;
    $error("interconnect withdrew B");
  end

  source_holds_requests :
  assume property (disable iff (!rst_ni)
      (source_req_i.ar_valid && !source_rsp_i.ar_ready) ##1 (source == source_q && !ctrl_i.flush)
      |-> source_req_i.ar_valid && $stable(
      source_req_i.ar
  ))
  else begin
    assumption_failures++;
    $error("source withdrew AR");
  end

  source_holds_writes :
  assume property (disable iff (!rst_ni)
      (source_req_i.aw_valid && !source_rsp_i.aw_ready) ##1 (source == source_q && !ctrl_i.flush)
      |-> source_req_i.aw_valid && $stable(
      source_req_i.aw
  ))
  else begin
    assumption_failures++;
    $error("source withdrew AW");
  end

  source_holds_data :
  assume property (disable iff (!rst_ni)
      (source_req_i.w_valid && !source_rsp_i.w_ready) ##1 (source == source_q && !ctrl_i.flush)
      |-> source_req_i.w_valid && $stable(
      source_req_i.w
  ))
  else begin
    assumption_failures++;
    $error("source withdrew W");
  end

  source_replaced_when_idle :
  assume property (disable iff (!rst_ni)
      source != source_q |-> ctrl_i.flush || (!stat_i.busy && !stat_i.read_hold &&
      !stat_i.write_hold))
  else begin
    assumption_failures++;
    $error("source replaced while the port had work open");
  end

  clear_after_drain :
  assume property (disable iff (!rst_ni)
      ctrl_i.clear |-> ctrl_i.flush || (ctrl_i.hold && !stat_i.busy))
  else begin
    assumption_failures++;
    $error("port cleared while it had work open");
  end

  bursts_well_formed :
  assume property (disable iff (!rst_ni)
      w_consume_i && !sinking_i |-> source_req_i.w.last == route_last_i)
  else begin
    assumption_failures++;
    $error("source WLAST does not match its burst");
  end

endmodule

bind pdl_port_harness pdl_port_sva u_port_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .source_req_i        (source_req),
    .source_rsp_i        (source_rsp_o),
    .noc_req_i           (noc_req_o),
    .noc_rsp_i           (noc_rsp_i),
    .ctrl_i              (ctrl_i),
    .stat_i              (stat_o),
    .read_count_i        (u_port.read_count_q),
    .write_count_i       (u_port.write_count_q),
    .ar_copy_i           (u_port.ar_copy_valid_q),
    .aw_copy_i           (u_port.aw_copy_valid_q),
    .local_read_i        (u_port.local_read_busy),
    .local_read_select_i (u_port.local_read_select),
    .local_write_i       (u_port.local_write_busy),
    .local_write_select_i(u_port.local_write_select),
    .w_consume_i         (u_port.w_consume),
    .sinking_i           (u_port.sinking),
    .route_last_i        (u_port.route_last),
    .voted_en_i          (VOTED_EN)
);
