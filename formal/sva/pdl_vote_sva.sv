// Vote majority and voted buffer order as concurrent assertions, bound to the vote harness
module pdl_vote_sva
  import pdl_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input core_cmp_t   [NUM_CORES-1:0] desk_cmp_i,
    input entry_mask_t                 cmp_enable_i,
    input logic                        test_active_i,
    input logic        [          2:0] test_entry_i,
    input vote_ctrl_t                  ctrl_i,
    input logic        [          2:0] clear_i,
    input logic        [          2:0] push_i,
    input axi_ax_t                     aw_push_i,
    input ax_par_t                     aw_push_par_i,
    input axi_w_t                      w_push_i,
    input w_par_t                      w_push_par_i,
    input axi_ax_t                     ar_push_i,
    input ax_par_t                     ar_push_par_i,
    input axi_req_t                    head_i,
    input req_par_t                    head_par_i,
    input logic        [          2:0] port_ready_i
);

  // Channels in the order AW, W, AR
  localparam int unsigned NUM_CHANNELS = 3;
  localparam int unsigned NUM_CHECKS = 2 * NUM_CHANNELS;

  typedef logic [W_BITS+W_PAR_W-1:0] beat_t;

  int unsigned hits[NUM_CHECKS] = '{default: 0};
  int unsigned failures[NUM_CHECKS] = '{default: 0};
  int unsigned assumption_failures = 0;

  default clocking cb @(posedge clk_i);
  endclocking

  // Beat a bundle carries on a channel, widened to the W beat
  function automatic beat_t channel_beat(core_cmp_t bundle, int unsigned channel);
    case (channel)
      0: return beat_t'({W_BITS'(bundle.bundle.req.aw), W_PAR_W'(bundle.par.payload.aw)});
      1: return beat_t'({bundle.bundle.req.w, bundle.par.payload.w});
      default: return beat_t'({W_BITS'(bundle.bundle.req.ar), W_PAR_W'(bundle.par.payload.ar)});
    endcase
  endfunction

  function automatic logic channel_valid(core_cmp_t bundle, int unsigned channel);
    case (channel)
      0: return bundle.bundle.req.aw_valid;
      1: return bundle.bundle.req.w_valid;
      default: return bundle.bundle.req.ar_valid;
    endcase
  endfunction

  // Pushed and presented beats per channel
  logic  [NUM_CHANNELS-1:0] head_valid_i;
  beat_t [NUM_CHANNELS-1:0] pushed;
  beat_t [NUM_CHANNELS-1:0] head_beat;

  assign pushed[0] = beat_t'({W_BITS'(aw_push_i), W_PAR_W'(aw_push_par_i)});
  assign pushed[1] = beat_t'({w_push_i, w_push_par_i});
  assign pushed[2] = beat_t'({W_BITS'(ar_push_i), W_PAR_W'(ar_push_par_i)});
  assign head_valid_i = {head_i.ar_valid, head_i.w_valid, head_i.aw_valid};
  assign head_beat[0] = beat_t'({W_BITS'(head_i.aw), W_PAR_W'(head_par_i.aw)});
  assign head_beat[1] = beat_t'({head_i.w, head_par_i.w});
  assign head_beat[2] = beat_t'({W_BITS'(head_i.ar), W_PAR_W'(head_par_i.ar)});

  // Members two cycles ago, when the pushed beat was at the deskew output
  core_cmp_t [MAX_SLOTS-1:0] slot_now;
  core_cmp_t [MAX_SLOTS-1:0] slot_1_q;
  core_cmp_t [MAX_SLOTS-1:0] slot_aligned;
  logic [MAX_SLOTS-1:0] live_1_q;
  logic [MAX_SLOTS-1:0] live_aligned;
  logic [MAX_SLOTS-1:0] live_3_q;
  logic [MAX_SLOTS-1:0] live_4_q;
  logic [MAX_SLOTS-1:0] live_driven;
  logic [NUM_CHANNELS-1:0] backed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_1_q <= '0;
      slot_aligned <= '0;
      live_1_q <= '0;
      live_aligned <= '0;
      live_3_q <= '0;
      live_4_q <= '0;
    end else begin
      slot_1_q <= slot_now;
      slot_aligned <= slot_1_q;
      live_1_q <= ctrl_i.live;
      live_aligned <= live_1_q;
      live_3_q <= live_aligned;
      live_4_q <= live_3_q;
    end
  end

  // Each slot counts if it was live when it drove the aligned bundle, 2-k cycles earlier
  assign live_driven = {live_aligned[2], live_3_q[1], live_4_q[0]};

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) slot_now[k] = desk_cmp_i[ctrl_i.member[k]];
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      backed[ch] = 1'b0;
      for (int unsigned j = 0; j < MAX_SLOTS; j++) begin
        for (int unsigned k = j + 1; k < MAX_SLOTS; k++) begin
          if (live_driven[j] && live_driven[k] && slot_aligned[j] == slot_aligned[k] &&
              channel_valid(
                  slot_aligned[j], ch
              ) && channel_beat(
                  slot_aligned[j], ch
              ) == pushed[ch])
            backed[ch] = 1'b1;
        end
      end
    end
  end

  // Reference queues of pushed beats
  beat_t queue[NUM_CHANNELS][$];
  logic [NUM_CHANNELS-1:0] expect_valid;
  beat_t [NUM_CHANNELS-1:0] expect_beat;
  logic [NUM_CHANNELS-1:0] write;

  assign write = push_i & ~clear_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) queue[ch].delete();
      expect_valid <= '0;
      expect_beat  <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (clear_i[ch]) begin
          queue[ch].delete();
        end else begin
          if (head_valid_i[ch] && port_ready_i[ch] && queue[ch].size() != 0) begin
            void'(queue[ch].pop_front());
          end
          if (write[ch]) queue[ch].push_back(pushed[ch]);
        end
        expect_valid[ch] <= queue[ch].size() != 0;
        expect_beat[ch]  <= (queue[ch].size() != 0) ? queue[ch][0] : '0;
        if (write[ch]) hits[ch]++;
        if (head_valid_i[ch]) hits[NUM_CHANNELS+ch]++;
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    push_has_majority :
    assert property (disable iff (!rst_ni) write[ch] |-> backed[ch])
    else begin
      failures[ch]++;
      $error("channel %0d: push without two agreeing live members", ch);
    end

    head_is_oldest_push :
    assert property (disable iff (!rst_ni)
        head_valid_i[ch] |-> expect_valid[ch] && head_beat[ch] == expect_beat[ch])
    else begin
      failures[NUM_CHANNELS+ch]++;
      $error("channel %0d: port request is not the oldest pushed beat", ch);
    end
  end

  // Environment of the proof
  logic active_q;
  vote_ctrl_t ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ctrl_q   <= '0;
    end else begin
      active_q <= ctrl_i.active;
      ctrl_q   <= ctrl_i;
    end
  end

  members_fixed :
  assume property (disable iff (!rst_ni) !ctrl_i.active || (
      ctrl_i.member[0] != ctrl_i.member[1] && ctrl_i.member[0] != ctrl_i.member[2] &&
      ctrl_i.member[1] != ctrl_i.member[2] && (!active_q || (ctrl_i.member == ctrl_q.member &&
      (ctrl_i.live & ~ctrl_q.live) == '0 && (!ctrl_q.port_free || ctrl_i.port_free)))))
  else begin
    assumption_failures++;
    $error("members changed while the vote is active");
  end

  test_skips_enabled_entries :
  assume property (disable iff (!rst_ni)
      !(test_active_i && test_entry_i < 3'(NUM_ENTRIES) && cmp_enable_i[test_entry_i]))
  else begin
    assumption_failures++;
    $error("comparator self-test on an enabled entry");
  end

endmodule

bind pdl_vote_harness pdl_vote_sva u_vote_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .desk_cmp_i(desk_cmp_i),
    .cmp_enable_i(cmp_enable_i),
    .test_active_i(test_active_i),
    .test_entry_i(test_entry_i),
    .ctrl_i(vote_ctrl_i),
    .clear_i({
      u_vote_path.u_ar_buffer.clear_i,
      u_vote_path.u_w_buffer.clear_i,
      u_vote_path.u_aw_buffer.clear_i
    }),
    .push_i({
      u_vote_path.u_ar_buffer.push_i, u_vote_path.u_w_buffer.push_i, u_vote_path.u_aw_buffer.push_i
    }),
    .aw_push_i(u_vote_path.u_aw_buffer.push_payload_i),
    .aw_push_par_i(u_vote_path.u_aw_buffer.push_parity_i),
    .w_push_i(u_vote_path.u_w_buffer.push_payload_i),
    .w_push_par_i(u_vote_path.u_w_buffer.push_parity_i),
    .ar_push_i(u_vote_path.u_ar_buffer.push_payload_i),
    .ar_push_par_i(u_vote_path.u_ar_buffer.push_parity_i),
    .head_i(vote_req_o),
    .head_par_i(vote_par_o),
    .port_ready_i({
      port_rsp_i[vote_ctrl_i.port].ar_ready,
      port_rsp_i[vote_ctrl_i.port].w_ready,
      port_rsp_i[vote_ctrl_i.port].aw_ready
    } & {3{!vote_ctrl_i.port_free}})
);
