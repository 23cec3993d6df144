// Behavioural member core: a deterministic AXI manager driven by its own random stream
module vote_member
  import pdl_pkg::*;
  import vote_tb_pkg::*;
(
    input  logic               clk_i,
    input  logic               held_i,
    input  logic        [31:0] seed_i,
    input  member_cfg_t        cfg_i,
    input  fault_t             fault_i,
    input  logic        [ 2:0] ready_i,
    output core_out_t          out_o,
    output logic               running_o,
    output logic        [15:0] cycle_o,
    output logic               idle_o
);
  timeunit 1ns;
  timeprecision 1ps;

  typedef struct {
    axi_ax_t     ax;
    int unsigned ready_cycle;
  } pending_aw_t;

  logic [31:0] random_q;
  logic [15:0] cycle_q;
  logic running_q;
  int unsigned reads_left;
  int unsigned writes_left;
  core_out_t base_q;
  pending_aw_t aw_queue[$];
  axi_w_t w_queue[$];

  function automatic axi_ax_t random_ax(logic [31:0] first, logic [31:0] second,
                                        logic [2:0] max_len);
    axi_ax_t ax;
    ax.id = first[5:0];
    ax.addr = {first[31:24], second[31:4], 4'h0};
    ax.len = 8'(first[10:8] % (32'(max_len) + 1));
    ax.size = 3'd3;
    ax.burst = 2'b01;
    ax.lock = 1'b0;
    ax.cache = first[15:12];
    ax.prot = first[18:16];
    ax.qos = first[22:19];
    ax.region = second[3:0];
    return ax;
  endfunction

  always @(posedge clk_i) begin
    if (held_i) begin
      random_q <= seed_i;
      cycle_q <= '0;
      running_q <= 1'b0;
      reads_left <= 32'(cfg_i.reads);
      writes_left <= 32'(cfg_i.writes);
      base_q <= '0;
      aw_queue.delete();
      w_queue.delete();
    end else begin
      logic [31:0] draw[8];
      core_out_t next;
      draw[0] = xorshift(random_q);
      for (int i = 1; i < 8; i++) draw[i] = xorshift(draw[i-1]);
      random_q <= draw[7];
      next = base_q;

      // Own view of the credit readys
      if (base_q.req.ar_valid && ready_i[0]) next.req.ar_valid = 1'b0;
      if (base_q.req.w_valid && ready_i[1]) next.req.w_valid = 1'b0;
      if (base_q.req.aw_valid && ready_i[2]) next.req.aw_valid = 1'b0;

      // Reads
      if (!next.req.ar_valid && reads_left > 0 && percent_hit(draw[0], cfg_i.ar_percent)) begin
        next.req.ar_valid = 1'b1;
        next.req.ar = random_ax(draw[1], draw[2], cfg_i.max_len);
        reads_left <= reads_left - 1;
      end

      // Writes: the AW may wait aw_delay cycles behind its data
      if (writes_left > 0 && aw_queue.size() < 4 && percent_hit(draw[3], cfg_i.aw_percent)) begin
        pending_aw_t pending;
        pending.ax = random_ax(draw[4], draw[5], cfg_i.max_len);
        pending.ready_cycle = 32'(cycle_q) + 32'(cfg_i.aw_delay);
        aw_queue.push_back(pending);
        for (int beat = 0; beat <= 32'(pending.ax.len); beat++) begin
          axi_w_t w;
          w.data = {draw[6], draw[5], draw[4] ^ 32'(beat), 32'(cycle_q)};
          w.strb = draw[6][15:0];
          w.last = beat == 32'(pending.ax.len);
          w_queue.push_back(w);
        end
        writes_left <= writes_left - 1;
      end

      if (!next.req.aw_valid && aw_queue.size() > 0 && aw_queue[0].ready_cycle <= 32'(cycle_q) &&
          percent_hit(
              draw[7], cfg_i.valid_percent
          )) begin
        next.req.aw_valid = 1'b1;
        next.req.aw = aw_queue[0].ax;
        void'(aw_queue.pop_front());
      end

      if (!next.req.w_valid && w_queue.size() > 0 && percent_hit(
              {draw[7][15:0], draw[7][31:16]}, cfg_i.valid_percent
          )) begin
        next.req.w_valid = 1'b1;
        next.req.w = w_queue.pop_front();
      end

      next.req.r_ready = percent_hit(draw[1] ^ draw[6], cfg_i.r_ready_percent);
      next.req.b_ready = percent_hit(draw[2] ^ draw[6], cfg_i.b_ready_percent);
      next.halted = 1'b0;
      next.wfi = !next.req.ar_valid && !next.req.aw_valid && !next.req.w_valid;

      base_q <= next;
      cycle_q <= cycle_q + 1'b1;
      running_q <= 1'b1;
    end
  end

  // Output faults do not touch the member's own state
  always_comb begin
    out_o = base_q;
    if (running_q && fault_i.kind != FAULT_NONE && cycle_q >= fault_i.cycle &&
        32'(cycle_q) < 32'(fault_i.cycle) + 32'(fault_i.length)) begin
      if (fault_i.kind == FAULT_CORRUPT) begin
        out_o.halted = base_q.halted ^ fault_i.flip[0];
        out_o.wfi = base_q.wfi ^ fault_i.flip[1];
        if (base_q.req.ar_valid) out_o.req.ar.addr[3] = !base_q.req.ar.addr[3];
        if (base_q.req.aw_valid) out_o.req.aw.addr[3] = !base_q.req.aw.addr[3];
        if (base_q.req.w_valid) out_o.req.w.data[0] = !base_q.req.w.data[0];
      end else if (!base_q.req.ar_valid) begin
        out_o.req.ar_valid = 1'b1;
        out_o.req.ar = '0;
        out_o.req.ar.addr = 40'h00_DEAD_0000;
      end
    end
  end

  // Sampled between edges, once the queues have settled
  always @(negedge clk_i) begin
    idle_o <= reads_left == 0 && writes_left == 0 && aw_queue.size() == 0 &&
        w_queue.size() == 0 && !base_q.req.ar_valid && !base_q.req.aw_valid && !base_q.req.w_valid;
  end
  assign running_o = running_q;
  assign cycle_o   = cycle_q;

endmodule
