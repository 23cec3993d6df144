// Assertions on the epoch buffer's pipelines and the handshakes with its neighbours
// The checker takes whole request structs and uses a few fields
/* verilator lint_off UNUSEDSIGNAL */
module pdl_rb_buffer_pipe_checker
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned WAYS = RB_BUFFER_WAYS,
    parameter int unsigned SETS = RB_BUFFER_LINES / RB_BUFFER_WAYS
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input rb_store_req_t              front_buffer_store_i,
    input logic                       buffer_front_store_ready_o,
    input rb_store_done_t             buffer_front_store_done_o,
    input rb_lookup_req_t             merge_buffer_lookup_i,
    input rb_lookup_rsp_t             buffer_merge_lookup_o,
    input rb_drain_req_t              drain_buffer_req_i,
    input logic                       buffer_drain_ready_o,
    input rb_drain_line_t             buffer_drain_line_o,
    input logic                       epoch_buffer_discard_i,
    input logic                       store_accept,
    input logic                       store_alloc,
    input logic                       drain_take,
    input logic [WAYS-1:0]            s1_used,
    input logic [WAYS-1:0]            s1_match,
    input logic [WAYS-1:0]            r2_match,
    input logic [$clog2(WAYS > 1 ? WAYS : 2)-1:0] s1_way,
    input logic [SETS-1:0][WAYS-1:0]  dirty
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

  // The front holds a store until it is taken
  a_store_held :
  assert property (front_buffer_store_i.valid && !buffer_front_store_ready_o
                   |=> front_buffer_store_i.valid && $stable(front_buffer_store_i))
  else $error("store withdrawn or changed before it was taken");

  // One completion per taken store, in the next cycle
  a_store_done :
  assert property (buffer_front_store_done_o.valid == $past(store_accept))
  else $error("store completion without a taken store, or a taken store without one");

  a_store_done_last :
  assert property (store_accept |=> buffer_front_store_done_o.last == $past(front_buffer_store_i.last))
  else $error("store completion with the wrong last flag");

  // A line is in one way at most
  a_store_one_match :
  assert property (front_buffer_store_i.valid |-> $onehot0(s1_match))
  else $error("a store line matches more than one way");

  a_lookup_one_match :
  assert property ($onehot0(r2_match))
  else $error("a lookup line matches more than one way");

  a_alloc_free_way :
  assert property (store_accept && store_alloc && !epoch_buffer_discard_i |-> !s1_used[s1_way])
  else $error("allocation of a way in use");

  // Lookups and drain reads answer in the next cycle, and a lookup keeps the read port
  a_lookup_answer :
  assert property (buffer_merge_lookup_o.valid == $past(merge_buffer_lookup_i.valid))
  else $error("lookup response out of step with its request");

  a_drain_answer :
  assert property (buffer_drain_line_o.valid == $past(drain_take))
  else $error("drain line out of step with its pick");

  a_drain_behind_lookup :
  assert property (drain_take |-> !merge_buffer_lookup_i.valid)
  else $error("drain pick in a cycle with a lookup");

  a_drain_mask :
  assert property (buffer_drain_line_o.valid |-> buffer_drain_line_o.strb != '0)
  else $error("drained line with an empty mask");

  // A discard leaves no dirty line
  a_discard_clears :
  assert property (epoch_buffer_discard_i |=> dirty == '0)
  else $error("dirty line after a discard");

  // Bytes outside the mask come out as zero
  a_lookup_zero :
  assert property (buffer_merge_lookup_o.valid
                   |-> (buffer_merge_lookup_o.parity & ~buffer_merge_lookup_o.mask) == '0)
  else $error("lookup parity outside the mask");

endmodule

bind pdl_rb_buffer pdl_rb_buffer_pipe_checker #(
    .WAYS(BUFFER_WAYS),
    .SETS(SETS)
) u_pipe_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .front_buffer_store_i      (front_buffer_store_i),
    .buffer_front_store_ready_o(buffer_front_store_ready_o),
    .buffer_front_store_done_o (buffer_front_store_done_o),
    .merge_buffer_lookup_i     (merge_buffer_lookup_i),
    .buffer_merge_lookup_o     (buffer_merge_lookup_o),
    .drain_buffer_req_i        (drain_buffer_req_i),
    .buffer_drain_ready_o      (buffer_drain_ready_o),
    .buffer_drain_line_o       (buffer_drain_line_o),
    .epoch_buffer_discard_i    (epoch_buffer_discard_i),
    .store_accept              (store_accept),
    .store_alloc               (store_alloc),
    .drain_take                (drain_take),
    .s1_used                   (s1_used),
    .s1_match                  (s1_match),
    .r2_match                  (r2_match),
    .s1_way                    (s1_way),
    .dirty                     (dirty)
);
