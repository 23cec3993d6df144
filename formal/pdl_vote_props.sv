// Proof properties of the vote: a push carries what two live members agreed on
module pdl_vote_props
  import pdl_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input core_cmp_t  [NUM_CORES-1:0] desk_cmp_i,
    input vote_ctrl_t                 ctrl_i,
    input logic                       aw_push_i,
    input axi_ax_t                    aw_push_ax_i,
    input ax_par_t                    aw_push_par_i,
    input logic                       w_push_i,
    input axi_w_t                     w_push_w_i,
    input w_par_t                     w_push_par_i,
    input logic                       ar_push_i,
    input axi_ax_t                    ar_push_ax_i,
    input ax_par_t                    ar_push_par_i
);

  // Member bundles of the last two cycles and live flags of the last four, in slot order
  core_cmp_t [MAX_SLOTS-1:0] slot_now;
  core_cmp_t [MAX_SLOTS-1:0] slot_1_q;
  core_cmp_t [MAX_SLOTS-1:0] slot_2_q;
  logic [MAX_SLOTS-1:0] live_1_q;
  logic [MAX_SLOTS-1:0] live_2_q;
  logic [MAX_SLOTS-1:0] live_3_q;
  logic [MAX_SLOTS-1:0] live_4_q;
  logic [MAX_SLOTS-1:0] live_driven;

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) slot_now[k] = desk_cmp_i[ctrl_i.member[k]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_1_q <= '0;
      slot_2_q <= '0;
      live_1_q <= '0;
      live_2_q <= '0;
      live_3_q <= '0;
      live_4_q <= '0;
    end else begin
      slot_1_q <= slot_now;
      slot_2_q <= slot_1_q;
      live_1_q <= ctrl_i.live;
      live_2_q <= live_1_q;
      live_3_q <= live_2_q;
      live_4_q <= live_3_q;
    end
  end

  // Slot k drove the aligned bundle 2-k cycles before it reached the deskew output, and it
  // counts if it was live then. A member released in the exit tail after driving its last
  // outputs still backs them.
  assign live_driven = {live_2_q[2], live_3_q[1], live_4_q[0]};

  // A push is backed when two members live at their drive cycles hold the same bundle and
  // that bundle carries the pushed beat
  logic aw_backed;
  logic w_backed;
  logic ar_backed;

  always_comb begin
    aw_backed = 1'b0;
    w_backed  = 1'b0;
    ar_backed = 1'b0;
    for (int unsigned j = 0; j < MAX_SLOTS; j++) begin
      for (int unsigned k = j + 1; k < MAX_SLOTS; k++) begin
        if (live_driven[j] && live_driven[k] && slot_2_q[j] == slot_2_q[k]) begin
          if (slot_2_q[j].bundle.req.aw_valid && slot_2_q[j].bundle.req.aw == aw_push_ax_i &&
              slot_2_q[j].par.payload.aw == aw_push_par_i) begin
            aw_backed = 1'b1;
          end
          if (slot_2_q[j].bundle.req.w_valid && slot_2_q[j].bundle.req.w == w_push_w_i &&
              slot_2_q[j].par.payload.w == w_push_par_i) begin
            w_backed = 1'b1;
          end
          if (slot_2_q[j].bundle.req.ar_valid && slot_2_q[j].bundle.req.ar == ar_push_ax_i &&
              slot_2_q[j].par.payload.ar == ar_push_par_i) begin
            ar_backed = 1'b1;
          end
        end
      end
    end
  end

  aw_push_has_majority :
  assert property (@(posedge clk_i) !rst_ni || !aw_push_i || aw_backed);

  w_push_has_majority :
  assert property (@(posedge clk_i) !rst_ni || !w_push_i || w_backed);

  ar_push_has_majority :
  assert property (@(posedge clk_i) !rst_ni || !ar_push_i || ar_backed);

  // Reachability of the checks above
  aw_push_reached :
  cover property (@(posedge clk_i) rst_ni && aw_push_i);

  w_push_reached :
  cover property (@(posedge clk_i) rst_ni && w_push_i);

  ar_push_reached :
  cover property (@(posedge clk_i) rst_ni && ar_push_i);

endmodule
