// Credit ready of one voted request channel
module pdl_vote_credit
  import pdl_pkg::*;
#(
    parameter int unsigned STAGES = 4
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                open_i,
    input  logic                hold_i,
    input  logic [VOTE_PTR_W:0] occupancy_i,
    output logic                ready_o,
    output logic [    STAGES:1] ready_stage_o,
    output logic                push_ready_o,
    output logic                copy_error_o
);

  localparam int unsigned COUNT_W = $clog2(STAGES + 1);
  localparam int unsigned SUM_W = VOTE_PTR_W + 2;

  logic [STAGES:1] stage_q;
  logic [STAGES:1] stage_n_q;
  logic [COUNT_W-1:0] inflight_q;
  logic [COUNT_W-1:0] inflight_d;
  logic [COUNT_W-1:0] inflight_n_q;
  logic [COUNT_W-1:0] inflight_n_d;
  logic [SUM_W-1:0] committed;

  // Entries taken plus ready-high cycles not yet at the push stage
  assign committed = SUM_W'(occupancy_i) + SUM_W'(inflight_q);
  assign ready_o = open_i && !hold_i && (committed < SUM_W'(VOTE_DEPTH));

  // Count of ready-high cycles in flight
  assign inflight_d = open_i ? inflight_q + COUNT_W'(ready_o) - COUNT_W'(stage_q[STAGES]) : '0;
  assign inflight_n_d = open_i ? inflight_n_q - COUNT_W'(ready_o) + COUNT_W'(!stage_n_q[STAGES]) :
      '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      stage_n_q    <= '1;
      inflight_q   <= '0;
      inflight_n_q <= '1;
    end else begin
      stage_q      <= open_i ? {stage_q[STAGES-1:1], ready_o} : '0;
      stage_n_q    <= open_i ? {stage_n_q[STAGES-1:1], !ready_o} : '1;
      inflight_q   <= inflight_d;
      inflight_n_q <= inflight_n_d;
    end
  end

  assign ready_stage_o = stage_q;
  assign push_ready_o  = stage_q[STAGES] & ~stage_n_q[STAGES];

  pdl_vote_rail #(
      .WIDTH(STAGES + COUNT_W)
  ) u_rail (
      .true_i      ({stage_q, inflight_q}),
      .complement_i({stage_n_q, inflight_n_q}),
      .error_o     (copy_error_o)
  );

endmodule
