// Assertions on the drain's write channel, its B count and its pass state
// The checker takes whole request structs and uses a few fields
/* verilator lint_off UNUSEDSIGNAL */
module pdl_rb_drain_pipe_checker
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input rb_drain_cmd_t  epoch_drain_cmd_i,
    input rb_drain_stat_t drain_epoch_stat_o,
    input rb_drain_req_t  drain_buffer_req_o,
    input logic           buffer_drain_ready_i,
    input rb_drain_line_t buffer_drain_line_i,
    input rb_drain_port_t drain_front_port_o,
    input rb_port_drain_t front_drain_port_i,
    input logic           port_drain_b_valid_i
);
  /* verilator lint_on UNUSEDSIGNAL */
  timeunit 1ns;
  timeprecision 1ps;

  // Properties with $past start one cycle after the reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !started_q);

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = drain_front_port_o.aw_valid && front_drain_port_i.aw_ready;
  assign w_fire  = drain_front_port_o.w_valid && front_drain_port_i.w_ready;
  assign b_fire  = port_drain_b_valid_i && drain_front_port_o.b_ready;

  // Own count of writes whose AW or W, or B, is still to come
  int aw_count;
  int w_count;
  int b_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(aw_fire);
      w_count  <= w_count + int'(w_fire);
      b_count  <= b_count + int'(b_fire);
    end
  end

  // AXI: a valid stays until its handshake, with its payload
  a_aw_held :
  assert property (drain_front_port_o.aw_valid && !front_drain_port_i.aw_ready
                   |=> drain_front_port_o.aw_valid && $stable(drain_front_port_o.aw))
  else $error("drain AW withdrawn or changed before its handshake");

  a_w_held :
  assert property (drain_front_port_o.w_valid && !front_drain_port_i.w_ready
                   |=> drain_front_port_o.w_valid && $stable(drain_front_port_o.w))
  else $error("drain W withdrawn or changed before its handshake");

  // AW and W of a line appear together
  a_together :
  assert property (aw_count == w_count && (drain_front_port_o.aw_valid || drain_front_port_o.w_valid)
                   |-> drain_front_port_o.aw_valid && drain_front_port_o.w_valid)
  else $error("drain AW and W of one line not presented together");

  a_attributes :
  assert property (drain_front_port_o.aw_valid
                   |-> drain_front_port_o.aw.id == RB_DRAIN_ID && drain_front_port_o.aw.len == '0
                       && drain_front_port_o.aw.size == RB_DRAIN_SIZE
                       && drain_front_port_o.aw.burst == AXI_BURST_INCR
                       && drain_front_port_o.aw.cache == RB_DRAIN_CACHE)
  else $error("drain AW attributes");

  a_presented_in_pass :
  assert property (drain_front_port_o.aw_valid || drain_front_port_o.w_valid
                   |-> drain_front_port_o.active)
  else $error("drain write outside a pass");

  // BREADY only while a drain write waits for its B
  a_b_ready :
  assert property (drain_front_port_o.b_ready == (b_count < (aw_count < w_count ? aw_count : w_count)))
  else $error("drain BREADY does not follow its outstanding writes");

  // A pass ends only once every B is back, and only with a finish
  a_finish_quiet :
  assert property (drain_epoch_stat_o.finish |-> aw_count == w_count && b_count == aw_count)
  else $error("pass ended with writes outstanding");

  a_busy_ends_with_finish :
  assert property ($fell(drain_epoch_stat_o.busy) |-> drain_epoch_stat_o.finish)
  else $error("pass ended without a finish");

  // Lines come only for picks
  a_line_for_pick :
  assert property (buffer_drain_line_i.valid
                   |-> $past(drain_buffer_req_o.valid && buffer_drain_ready_i))
  else $error("drain line without a pick");

endmodule

bind pdl_rb_drain pdl_rb_drain_pipe_checker u_pipe_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .epoch_drain_cmd_i   (epoch_drain_cmd_i),
    .drain_epoch_stat_o  (drain_epoch_stat_o),
    .drain_buffer_req_o  (drain_buffer_req_o),
    .buffer_drain_ready_i(buffer_drain_ready_i),
    .buffer_drain_line_i (buffer_drain_line_i),
    .drain_front_port_o  (drain_front_port_o),
    .front_drain_port_i  (front_drain_port_i),
    .port_drain_b_valid_i(port_drain_b_valid_i)
);
