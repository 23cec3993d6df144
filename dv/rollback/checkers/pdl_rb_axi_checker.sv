// AXI4 handshake assertions on one link of the rollback unit, bound twice into pdl_rollback
// The checker takes whole structs and reads the fields its properties need, and it samples
// the unit's reset on the clock to check what the unit drives during reset
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module pdl_rb_axi_checker
  import pdl_pkg::*;
#(
    // The unit is the manager of the link (interconnect side), else its subordinate
    parameter bit UNIT_MANAGER = 1'b1
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t req,
    input axi_rsp_t rsp,
    // The unit presents every W beat after its AW (the locked path); a free port passes W
    // beats as the group sends them
    input logic     ordered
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

    // W bursts on the locked path: a beat only for an AW presented before or with it, WLAST
    // on the last beat. An AW counts from the cycle it is first presented, because the
    // interconnect may take the beats first. The lengths of AWs whose bursts are not yet
    // complete wait in order. The path changes only with nothing outstanding, so the record
    // restarts on a free port.
    localparam int unsigned DEPTH = 32;
    localparam int unsigned INDEX_W = $clog2(DEPTH);

    logic [DEPTH-1:0][8:0] beats_q;
    logic [INDEX_W-1:0] head_q;
    logic [INDEX_W:0] count_q;
    logic [8:0] sent_q;
    logic aw_wait_q;
    logic aw_new;
    logic w_fire;
    logic [8:0] expected;

    assign aw_new   = req.aw_valid && !aw_wait_q;
    assign w_fire   = req.w_valid && rsp.w_ready;
    assign expected = (count_q != '0) ? beats_q[head_q] : 9'(req.aw.len) + 9'd1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_q   <= '0;
        head_q    <= '0;
        count_q   <= '0;
        sent_q    <= '0;
        aw_wait_q <= 1'b0;
      end else if (!ordered) begin
        aw_wait_q <= req.aw_valid && !rsp.aw_ready;
        head_q <= '0;
        count_q <= '0;
        sent_q <= '0;
      end else begin
        logic [INDEX_W:0] count;
        aw_wait_q <= req.aw_valid && !rsp.aw_ready;
        count = count_q;
        if (aw_new) begin
          beats_q[INDEX_W'(head_q+INDEX_W'(count))] <= 9'(req.aw.len) + 9'd1;
          count = count + 1'b1;
        end
        if (w_fire) begin
          if (req.w.last) begin
            sent_q <= '0;
            head_q <= head_q + 1'b1;
            count = count - 1'b1;
          end else begin
            sent_q <= sent_q + 9'd1;
          end
        end
        count_q <= count;
      end
    end

    a_w_after_aw :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        ordered && w_fire |-> count_q != '0 || aw_new);

    a_w_last :
    assert property (@(posedge clk_i) disable iff (!checking_q)
        ordered && w_fire |-> req.w.last == (sent_q + 9'd1 == expected));

    a_aw_queue_room :
    assert property (@(posedge clk_i) disable iff (!checking_q) count_q < (INDEX_W + 1)'(DEPTH));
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
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req    (rb_port_req_o),
    .rsp    (port_rb_rsp_i),
    .ordered(epoch_front_ctrl.locked_path)
);

bind pdl_rollback pdl_rb_axi_checker #(
    .UNIT_MANAGER(1'b0)
) u_rb_group_axi_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req    (frame_rb_req_i),
    .rsp    (rb_frame_rsp_o),
    .ordered(1'b0)
);
