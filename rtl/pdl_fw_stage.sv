// Firewall stage of a free port's write address path
//
// An AW runs through three registers: capture, the region bound comparisons and the
// decision, from which it is forwarded. Empty slots collapse, so the stage takes one
// address per cycle while the port keeps taking them out. Two copies decide (allow_t_o from
// the true copy, allow_c_o from the complement copy), each with its own copy of the stage
// control. A pair that is not complementary, a control or window copy that disagrees, shows
// on err_copy_o, and a region of the active set whose parity fails shows on err_parity_o.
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
    input  logic    in_window_c_i,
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
    output logic    err_copy_o,
    output logic    err_parity_o
);

  // The window bit is carried twice, the second in complement form, as the payload parity
  // does not cover it
  typedef struct packed {
    axi_ax_t ax;
    ax_par_t par;
    logic window;
    logic window_c;
  } stage_entry_t;

  localparam stage_entry_t ENTRY_RESET = '{ax: '0, par: '0, window: 1'b0, window_c: 1'b1};

  // Active set as both decision copies and the parity check read it
  fw_set_t active_set;

  assign active_set = fw_active_i;

  // Decision copies, each with its own control
  fw_stage_ctrl_t ctrl_true;
  fw_stage_ctrl_t ctrl_complement;

  (* keep_hierarchy *)
  pdl_port_fw_decision #(
      .COMPLEMENT(1'b0)
  ) u_decision_true (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .in_valid_i     (in_valid_i),
      .out_ready_i    (out_ready_i),
      .granule_i      (in_ax_i.addr[AXI_ADDR_W-1:12]),
      .fw_active_i    (active_set),
      .fw_refuse_all_i(fw_refuse_all_i),
      .ctrl_o         (ctrl_true),
      .decision_o     (allow_t_o)
  );

  (* keep_hierarchy *)
  pdl_port_fw_decision #(
      .COMPLEMENT(1'b1)
  ) u_decision_complement (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .in_valid_i     (in_valid_i),
      .out_ready_i    (out_ready_i),
      .granule_i      (in_ax_i.addr[AXI_ADDR_W-1:12]),
      .fw_active_i    (active_set),
      .fw_refuse_all_i(fw_refuse_all_i),
      .ctrl_o         (ctrl_complement),
      .decision_o     (allow_c_o)
  );

  // Payload with its parity, moved by the true copy's control. The capture registers load
  // whenever they may, valid or not, to keep the input valid off their enables.
  stage_entry_t capture_q;
  stage_entry_t compare_q;
  stage_entry_t decide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= ENTRY_RESET;
      compare_q <= ENTRY_RESET;
      decide_q  <= ENTRY_RESET;
    end else begin
      if (ctrl_true.capture_enable) begin
        capture_q <= '{
            ax: in_ax_i,
            par: in_par_i,
            window: in_window_i,
            window_c: in_window_c_i
        };
      end
      if (ctrl_true.compare_load) compare_q <= capture_q;
      if (ctrl_true.decide_load) decide_q <= compare_q;
    end
  end

  assign in_ready_o = ctrl_true.capture_enable;
  assign out_valid_o = ctrl_true.decide_valid;
  assign out_ax_o = decide_q.ax;
  assign out_par_o = decide_q.par;
  assign out_window_o = decide_q.window;
  assign busy_o = ctrl_true.capture_valid || ctrl_true.compare_valid || ctrl_true.decide_valid;

  // Copy and parity checks, registered off the request path
  // The output window pair is checked in every cycle. The decide slot only ever holds entries
  // that were handed over, or its reset value, and both carry a complementary pair.
  logic copy_error_q;
  logic parity_error_q;
  logic [NUM_REGIONS-1:0] region_parity_bad;

  always_comb begin
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      region_parity_bad[region] = fw_region_parity(active_set.region[region]) !=
          active_set.parity[region];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) copy_error_q <= 1'b0;
    else copy_error_q <= ctrl_true != ~ctrl_complement || decide_q.window == decide_q.window_c;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_error_q <= 1'b0;
    else parity_error_q <= |region_parity_bad;
  end

  assign err_copy_o   = allow_t_o == allow_c_o || copy_error_q;
  assign err_parity_o = parity_error_q;

endmodule
