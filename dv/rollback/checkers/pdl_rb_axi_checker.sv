// AXI4 handshake assertions on one link of the rollback unit, bound twice into pdl_rollback
// The checker takes whole structs and reads the fields its properties need, and it samples
// the unit's reset on the clock to check what the unit drives during reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module pdl_rb_axi_checker
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    // The unit is the manager of the link (interconnect side), else its subordinate
    parameter bit UNIT_MANAGER = 1'b1
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t req,
    input axi_rsp_t rsp
);
  timeunit 1ns; timeprecision 1ps;

  // Checks run from the first cycle after reset, so no property reads rst_ni as data
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  if (UNIT_MANAGER) begin : gen_manager
    // Requests the unit presents
    a_aw_held :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        req.aw_valid && !rsp.aw_ready |=> req.aw_valid && $stable(
        req.aw
    ));

    a_w_held :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        req.w_valid && !rsp.w_ready |=> req.w_valid && $stable(
        req.w
    ));

    a_ar_held :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        req.ar_valid && !rsp.ar_ready |=> req.ar_valid && $stable(
        req.ar
    ));

    a_valid_known :
    assert property (@(posedge clk_i) disable iff (!checking_q) !$isunknown(
        {req.aw_valid, req.w_valid, req.ar_valid, req.r_ready, req.b_ready}
    ));

    // Bursts the unit presents: AxSIZE within the data width, an INCR burst inside its 4 KiB
    // page, a WRAP burst of 2, 4, 8 or 16 beats from an address aligned to AxSIZE
    for (genvar channel = 0; channel < 2; channel++) begin : gen_burst
      axi_ax_t ax;
      logic ax_new;
      logic [12:0] incr_end;

      assign ax = channel == 0 ? req.aw : req.ar;
      assign ax_new = channel == 0 ? req.aw_valid : req.ar_valid;
      assign incr_end = 13'(ax.addr[11:0]) + ((13'(ax.len) + 13'd1) << ax.size);

      a_size_width :
      assert property (@(posedge clk_i) disable iff (!checking_q) ax_new |-> ax.size <= 3'($clog2(
          AXI_STRB_W
      )));

      a_incr_page :
      assert property (@(posedge clk_i) disable iff (!checking_q)
          ax_new && ax.burst == AXI_BURST_INCR |-> incr_end <= 13'd4096);

      a_wrap_shape :
      assert property (@(posedge clk_i) disable iff (!checking_q)
          ax_new && ax.burst == AXI_BURST_WRAP |-> ax.len inside {8'd1, 8'd3, 8'd7, 8'd15}
          && (ax.addr[3:0] & ~(4'hF << ax.size)) == 4'h0);

      a_burst_kind :
      assert property (@(posedge clk_i) disable iff (!checking_q) ax_new |-> ax.burst != 2'b11);
    end

    // W bursts. AXI lets a manager present W beats before, with or after their AW, so the
    // check pairs the beats with the AWs in order at their handshakes. The lengths and
    // addresses of AWs whose bursts are not complete wait in one queue, and the beat counts
    // of bursts completed before their AW wait in another. A burst has WLAST on exactly its
    // last beat, at most 256 beats, and strobes only on the byte lanes of its beat address,
    // which is followed for bursts whose AW came no later than their first beat. A free port
    // has up to 255 writes outstanding.
    localparam int unsigned DEPTH = 256;
    localparam int unsigned INDEX_W = $clog2(DEPTH);

    logic [DEPTH-1:0][8:0] aw_beats_q;
    axi_addr_t [DEPTH-1:0] aw_addr_q;
    logic [DEPTH-1:0][2:0] aw_size_q;
    logic [DEPTH-1:0][7:0] aw_len_q;
    logic [DEPTH-1:0][1:0] aw_burst_q;
    logic [INDEX_W-1:0] aw_head_q;
    logic [INDEX_W:0] aw_count_q;
    logic [DEPTH-1:0][8:0] w_beats_q;
    logic [INDEX_W-1:0] w_head_q;
    logic [INDEX_W:0] w_count_q;
    logic [8:0] sent_q;
    axi_addr_t beat_addr_q;
    rb_beat_step_t beat_step_q;
    logic [2:0] beat_size_q;
    logic lanes_known_q;

    logic aw_fire;
    logic w_fire;
    logic aw_known;
    logic [8:0] expected;
    axi_addr_t beat_addr;
    logic [2:0] beat_size;
    rb_beat_step_t beat_step;
    logic lanes_known;
    logic [3:0] lane_first;
    logic [3:0] lane_base;
    logic [4:0] lane_end;
    logic [AXI_STRB_W-1:0] lanes;

    assign aw_fire  = req.aw_valid && rsp.aw_ready;
    assign w_fire   = req.w_valid && rsp.w_ready;

    // The AW of the burst in progress, if it is known by this cycle
    assign aw_known = aw_count_q != '0 || (aw_fire && w_count_q == '0);
    assign expected = (aw_count_q != '0) ? aw_beats_q[aw_head_q] : 9'(req.aw.len) + 9'd1;

    // Beat address: from the AW for a burst's first beat, else the one followed so far
    always_comb begin
      beat_addr   = beat_addr_q;
      beat_size   = beat_size_q;
      beat_step   = beat_step_q;
      lanes_known = lanes_known_q;
      if (sent_q == '0) begin
        lanes_known = aw_known;
        if (aw_count_q != '0) begin
          beat_addr = aw_addr_q[aw_head_q];
          beat_size = aw_size_q[aw_head_q];
          beat_step =
              rb_beat_step(aw_len_q[aw_head_q], aw_size_q[aw_head_q], aw_burst_q[aw_head_q]);
        end else begin
          beat_addr = req.aw.addr;
          beat_size = req.aw.size;
          beat_step = rb_beat_step(req.aw.len, req.aw.size, req.aw.burst);
        end
      end
      lane_first = beat_addr[3:0];
      lane_base = 4'hF << beat_size;
      lane_end = 5'(lane_first & lane_base) + (5'd1 << beat_size);
      lanes = '0;
      for (int unsigned lane = 0; lane < AXI_STRB_W; lane++)
      if (5'(lane) >= 5'(lane_first) && 5'(lane) < lane_end) lanes[lane] = 1'b1;
    end

    // Only the pointers and counts are reset, because an entry is read only while counted
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_head_q     <= '0;
        aw_count_q    <= '0;
        w_head_q      <= '0;
        w_count_q     <= '0;
        sent_q        <= '0;
        beat_addr_q   <= '0;
        beat_step_q   <= '0;
        beat_size_q   <= '0;
        lanes_known_q <= 1'b0;
      end else begin
        logic [INDEX_W:0] aw_count;
        logic [INDEX_W:0] w_count;
        aw_count = aw_count_q;
        w_count  = w_count_q;

        // An AW takes the oldest burst completed ahead of it, or waits for its beats. Each
        // queue takes at most one entry a cycle, at its tail from the last cycle.
        if (aw_fire) begin
          if (w_count_q != '0) begin
            w_head_q <= w_head_q + 1'b1;
            w_count = w_count - 1'b1;
          end else begin
            aw_beats_q[INDEX_W'(aw_head_q+INDEX_W'(aw_count_q))] <= 9'(req.aw.len) + 9'd1;
            aw_addr_q[INDEX_W'(aw_head_q+INDEX_W'(aw_count_q))]  <= req.aw.addr;
            aw_size_q[INDEX_W'(aw_head_q+INDEX_W'(aw_count_q))]  <= req.aw.size;
            aw_len_q[INDEX_W'(aw_head_q+INDEX_W'(aw_count_q))]   <= req.aw.len;
            aw_burst_q[INDEX_W'(aw_head_q+INDEX_W'(aw_count_q))] <= req.aw.burst;
            aw_count = aw_count + 1'b1;
          end
        end

        if (w_fire) begin
          lanes_known_q <= lanes_known;
          beat_size_q   <= beat_size;
          beat_step_q   <= beat_step;
          beat_addr_q   <= rb_next_beat(beat_addr, beat_step);
          if (req.w.last) begin
            sent_q <= '0;
            if (aw_count != '0) begin
              aw_head_q <= aw_head_q + 1'b1;
              aw_count = aw_count - 1'b1;
            end else begin
              w_beats_q[INDEX_W'(w_head_q+INDEX_W'(w_count_q))] <= sent_q + 9'd1;
              w_count = w_count + 1'b1;
            end
          end else begin
            sent_q <= sent_q + 9'd1;
          end
        end
        aw_count_q <= aw_count;
        w_count_q  <= w_count;
      end
    end

    a_w_last :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        w_fire && aw_known |-> req.w.last == (sent_q + 9'd1 == expected));

    a_w_burst_length :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        w_fire && !aw_known |-> req.w.last || sent_q < 9'd255);

    a_aw_after_burst :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        aw_fire && w_count_q != '0 |-> 9'(req.aw.len) + 9'd1 == w_beats_q[w_head_q]);

    a_aw_during_burst :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        aw_fire && w_count_q == '0 && aw_count_q == '0 && !w_fire |-> sent_q <= 9'(req.aw.len));

    a_w_strobe_lanes :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        w_fire && lanes_known |-> (req.w.strb & ~lanes) == '0);

    a_burst_queue_room :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        aw_count_q < (INDEX_W + 1)'(DEPTH) && w_count_q < (INDEX_W + 1)'(DEPTH));
  end else begin : gen_subordinate
    // Responses the unit presents
    a_r_held :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        rsp.r_valid && !req.r_ready |=> rsp.r_valid && $stable(
        rsp.r
    ));

    a_b_held :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        rsp.b_valid && !req.b_ready |=> rsp.b_valid && $stable(
        rsp.b
    ));

    a_valid_known :
    assert property (@(posedge clk_i) disable iff (!checking_q) !$isunknown(
        {rsp.aw_ready, rsp.w_ready, rsp.ar_ready, rsp.r_valid, rsp.b_valid}
    ));

    // Every response answers a request taken before it
    logic [15:0] reads_q;
    logic [15:0] writes_q;
    logic r_last_fire;
    logic b_fire;

    assign r_last_fire = rsp.r_valid && req.r_ready && rsp.r.last;
    assign b_fire = rsp.b_valid && req.b_ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reads_q  <= '0;
        writes_q <= '0;
      end else begin
        reads_q  <= reads_q + 16'(req.ar_valid && rsp.ar_ready) - 16'(r_last_fire);
        writes_q <= writes_q + 16'(req.aw_valid && rsp.aw_ready) - 16'(b_fire);
      end
    end

    a_r_for_read :
    assert property (@(posedge clk_i) disable iff (!checking_q) rsp.r_valid |-> reads_q != '0);

    a_b_for_write :
    assert property (@(posedge clk_i) disable iff (!checking_q) rsp.b_valid |-> writes_q != '0);
  end

  // Reset: every valid and ready the unit drives is low, from the first edge under reset,
  // which resets a register whose reset was low from time zero
  logic reset_edge_q;

  always_ff @(posedge clk_i) reset_edge_q <= !rst_ni;

  if (UNIT_MANAGER) begin : gen_manager_reset
    a_quiet_in_reset :
    assert property (@(posedge clk_i) !rst_ni && reset_edge_q |-> !req.aw_valid
        && !req.w_valid && !req.ar_valid && !req.r_ready && !req.b_ready);
  end else begin : gen_subordinate_reset
    a_quiet_in_reset :
    assert property (@(posedge clk_i) !rst_ni && reset_edge_q |-> !rsp.aw_ready
        && !rsp.w_ready && !rsp.ar_ready && !rsp.r_valid && !rsp.b_valid);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind pdl_rollback pdl_rb_axi_checker #(
    .UNIT_MANAGER(1'b1)
) u_rb_port_axi_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req   (rb_port_req_o),
    .rsp   (port_rb_rsp_i)
);

bind pdl_rollback pdl_rb_axi_checker #(
    .UNIT_MANAGER(1'b0)
) u_rb_group_axi_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req   (frame_rb_req_i),
    .rsp   (rb_frame_rsp_o)
);
