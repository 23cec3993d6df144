// Firewall stage of a free port's write address path
//
// An AW runs through three registers: capture, the region bound comparisons and the
// decision, from which it is forwarded. Empty slots collapse, so the stage takes one
// address per cycle while the port keeps taking them out. Two copies decide (allow_t_o from
// the true copy, allow_c_o from the complement copy), and a pair that is not complementary
// shows on err_copy_o in every cycle.
module pdl_fw_stage
  import pdl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    flush_i,
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  axi_ax_t in_ax_i,
    input  ax_par_t in_par_i,
    input  logic    in_window_i,
    output logic    out_valid_o,
    input  logic    out_ready_i,
    output axi_ax_t out_ax_o,
    output ax_par_t out_par_o,
    output logic    out_window_o,
    output logic    allow_t_o,
    output logic    allow_c_o,
    input  fw_set_t fw_active_i,
    input  logic    fw_refuse_all_i,
    output logic    busy_o,
    output logic    err_copy_o
);

  typedef struct packed {
    axi_ax_t ax;
    ax_par_t par;
    logic window;
  } stage_entry_t;

  logic capture_valid_q;
  logic compare_valid_q;
  logic decide_valid_q;
  stage_entry_t capture_q;
  stage_entry_t compare_q;
  stage_entry_t decide_q;

  logic capture_load;
  logic compare_load;
  logic decide_load;
  logic decide_pop;

  // Stage advance, a slot is filled whenever it is empty or its content moves on. The capture
  // registers load whenever they may, valid or not, to keep the input valid off their enables.
  assign decide_pop   = decide_valid_q && out_ready_i;
  assign decide_load  = compare_valid_q && (!decide_valid_q || decide_pop);
  assign compare_load = capture_valid_q && (!compare_valid_q || decide_load);
  assign in_ready_o   = !capture_valid_q || compare_load;
  assign capture_load = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      decide_valid_q  <= 1'b0;
    end else if (flush_i) begin
      capture_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
      decide_valid_q  <= 1'b0;
    end else begin
      if (capture_load || compare_load) capture_valid_q <= capture_load;
      if (compare_load || decide_load) compare_valid_q <= compare_load;
      if (decide_load || decide_pop) decide_valid_q <= decide_load;
    end
  end

  // First cycle of a captured AW
  // Both decision copies compare its bounds in this cycle and hold the result while it waits
  // in the capture slot, so the active set of the cycle after the handover decides even if a
  // firewall copy comes before the AW moves on.
  logic capture_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_fresh_q <= 1'b0;
    end else begin
      capture_fresh_q <= capture_load && !flush_i;
    end
  end

  // Payload with its parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
      compare_q <= '0;
      decide_q  <= '0;
    end else begin
      if (in_ready_o) capture_q <= '{ax: in_ax_i, par: in_par_i, window: in_window_i};
      if (compare_load) compare_q <= capture_q;
      if (decide_load) decide_q <= compare_q;
    end
  end

  // Decision copies
  (* keep_hierarchy *)
  pdl_port_fw_decision #(
      .COMPLEMENT(1'b0)
  ) u_decision_true (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .capture_i      (in_ready_o),
      .fresh_i        (capture_fresh_q),
      .compare_i      (compare_load),
      .decide_i       (decide_load),
      .granule_i      (in_ax_i.addr[AXI_ADDR_W-1:12]),
      .fw_active_i    (fw_active_i),
      .fw_refuse_all_i(fw_refuse_all_i),
      .decision_o     (allow_t_o)
  );

  (* keep_hierarchy *)
  pdl_port_fw_decision #(
      .COMPLEMENT(1'b1)
  ) u_decision_complement (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .capture_i      (in_ready_o),
      .fresh_i        (capture_fresh_q),
      .compare_i      (compare_load),
      .decide_i       (decide_load),
      .granule_i      (in_ax_i.addr[AXI_ADDR_W-1:12]),
      .fw_active_i    (fw_active_i),
      .fw_refuse_all_i(fw_refuse_all_i),
      .decision_o     (allow_c_o)
  );

  assign out_valid_o = decide_valid_q;
  assign out_ax_o = decide_q.ax;
  assign out_par_o = decide_q.par;
  assign out_window_o = decide_q.window;
  assign busy_o = capture_valid_q || compare_valid_q || decide_valid_q;
  assign err_copy_o = allow_t_o == allow_c_o;

endmodule
