// Behavioural voted port: request readys, W routing and in-order R and B answers
module vote_port_model
  import pdl_pkg::*;
  import vote_tb_pkg::*;
(
    input  logic      clk_i,
    input  logic      clear_i,
    input  port_cfg_t cfg_i,
    input  axi_req_t  req_i,
    output axi_rsp_t  rsp_o,
    output int        error_count_o,
    output logic      idle_o
);
  timeunit 1ns;
  timeprecision 1ps;

  typedef struct {
    axi_ax_t     ax;
    int unsigned due;
  } read_t;

  typedef struct {
    axi_b_t      b;
    int unsigned due;
  } answer_t;

  int unsigned cycle;
  logic [2:0] ready_q;
  int unsigned owed_beats;
  int unsigned w_beat;
  int unsigned r_beat;
  read_t reads[$];
  axi_ax_t writes[$];
  answer_t answers[$];
  logic aw_fire;
  logic w_fire;
  logic r_valid_q;
  axi_r_t r_q;
  logic b_valid_q;
  axi_b_t b_q;
  int errors;

  function automatic axi_data_t read_data(axi_ax_t ax, int unsigned beat);
    return {ax.addr[31:0] ^ 32'hA5A5_0000, beat, 24'(ax.addr[39:16]), 2'b0, ax.id, ax.addr[31:0]};
  endfunction

  // Readys do not look at the valids, except for the W routing rule
  assign aw_fire = req_i.aw_valid && ready_q[2];
  assign w_fire = req_i.w_valid && ready_q[1] && (owed_beats > 0 || aw_fire);

  assign rsp_o.aw_ready = ready_q[2];
  assign rsp_o.w_ready = ready_q[1] && (owed_beats > 0 || aw_fire);
  assign rsp_o.ar_ready = ready_q[0];
  assign rsp_o.r_valid = r_valid_q;
  assign rsp_o.r = r_q;
  assign rsp_o.b_valid = b_valid_q;
  assign rsp_o.b = b_q;

  initial begin
    cycle = 0;
    errors = 0;
    ready_q = '0;
    owed_beats = 0;
    w_beat = 0;
    r_beat = 0;
    r_valid_q = 1'b0;
    b_valid_q = 1'b0;
    r_q = '0;
    b_q = '0;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (clear_i) begin
      ready_q <= '0;
      owed_beats <= 0;
      w_beat <= 0;
      r_beat <= 0;
      reads.delete();
      writes.delete();
      answers.delete();
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      logic [31:0] draw;
      logic [2:0] ready_d;
      int unsigned next_r_beat;
      draw = $urandom;
      case (cfg_i.mode)
        PORT_READY_ALWAYS: ready_d = '1;
        PORT_READY_RANDOM: begin
          for (int ch = 0; ch < 3; ch++) begin
            ready_d[ch] = percent_hit(draw >> (ch * 9), cfg_i.ready_percent);
          end
        end
        default: begin
          for (int ch = 0; ch < 3; ch++) begin
            ready_d[ch] = ((cycle + 32'(ch) * 5) % (2 * 32'(cfg_i.stall_cycles))) >=
                32'(cfg_i.stall_cycles);
          end
        end
      endcase
      ready_q <= ready_d;

      // Requests
      if (req_i.ar_valid && ready_q[0]) begin
        reads.push_back('{ax: req_i.ar, due: cycle + ($urandom % (32'(cfg_i.delay_max) + 1))});
      end
      if (aw_fire) writes.push_back(req_i.aw);
      owed_beats <= owed_beats + (aw_fire ? 32'(req_i.aw.len) + 1 : 0) - (w_fire ? 1 : 0);
      if (w_fire) begin
        if (writes.size() == 0) begin
          $display("%0t port model: W beat without a known AW", $time);
          errors <= errors + 1;
        end else begin
          if (req_i.w.last != (w_beat == 32'(writes[0].len))) begin
            $display("%0t port model: W last does not match the burst length", $time);
            errors <= errors + 1;
          end
          if (req_i.w.last) begin
            answers.push_back('{
                              b: '{
                                  id: writes[0].id,
                                  resp: writes[0].addr[4] ? AXI_RESP_SLVERR : AXI_RESP_OKAY
                              },
                              due: cycle + ($urandom % (32'(cfg_i.delay_max) + 1))});
            void'(writes.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end

      // R beats in order, held until taken
      next_r_beat = r_beat;
      if (r_valid_q && req_i.r_ready) begin
        if (r_q.last) begin
          void'(reads.pop_front());
          next_r_beat = 0;
        end else begin
          next_r_beat = r_beat + 1;
        end
      end
      r_beat <= next_r_beat;
      if (!r_valid_q || req_i.r_ready) begin
        if (reads.size() > 0 && reads[0].due <= cycle) begin
          r_valid_q <= 1'b1;
          r_q.id <= reads[0].ax.id;
          r_q.data <= read_data(reads[0].ax, next_r_beat);
          r_q.resp <= reads[0].ax.addr[4] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          r_q.last <= next_r_beat == 32'(reads[0].ax.len);
        end else begin
          r_valid_q <= 1'b0;
        end
      end

      // B answers in order
      if (b_valid_q && req_i.b_ready) void'(answers.pop_front());
      if (!b_valid_q || req_i.b_ready) begin
        if (answers.size() > 0 && answers[0].due <= cycle) begin
          b_valid_q <= 1'b1;
          b_q <= answers[0].b;
        end else begin
          b_valid_q <= 1'b0;
        end
      end
    end
  end

  // Sampled between edges, once the queues have settled
  always @(negedge clk_i) begin
    idle_o <= reads.size() == 0 && writes.size() == 0 && answers.size() == 0 && !r_valid_q &&
        !b_valid_q && owed_beats == 0;
  end

  assign error_count_o = errors;

endmodule
