// One copy of the firewall write decision and of the stage control, in true or complement form
//
// Each copy keeps its own valid flags, fresh flag and load enables, its own captured granule,
// bound comparisons and decision flop, so the two copies share only the stage's inputs and
// the active set. Instances are kept apart in synthesis. The comparisons of a fresh capture
// are also held, so an AW that waits in the capture slot moves on with the result against
// the set of the cycle after its handover.
module pdl_port_fw_decision
  import pdl_pkg::*;
#(
    parameter bit COMPLEMENT = 1'b0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           flush_i,
    input  logic           in_valid_i,
    input  logic           out_ready_i,
    input  granule_t       granule_i,
    // verilator lint_off UNUSEDSIGNAL
    // The active set parity is checked by the stage
    input  fw_set_t        fw_active_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           fw_refuse_all_i,
    output fw_stage_ctrl_t ctrl_o,
    output logic           decision_o
);

  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned CAPTURE = 2;
  localparam int unsigned COMPARE = 1;
  localparam int unsigned DECIDE = 0;

  // Stage control
  // Flags are stored in the copy's form and used in true form below.
  logic [NUM_SLOTS-1:0] valid_stored_q;
  logic [NUM_SLOTS-1:0] valid_enable;
  logic [NUM_SLOTS-1:0] valid_load;
  logic [NUM_SLOTS-1:0] valid;
  logic fresh_stored_q;
  logic fresh;
  fw_stage_ctrl_t ctrl;

  assign valid = valid_stored_q ^ {NUM_SLOTS{COMPLEMENT}};
  assign fresh = fresh_stored_q ^ COMPLEMENT;

  // A slot is filled whenever it is empty or its content moves on
  assign ctrl.capture_valid = valid[CAPTURE];
  assign ctrl.compare_valid = valid[COMPARE];
  assign ctrl.decide_valid = valid[DECIDE];
  assign ctrl.fresh = fresh;
  assign ctrl.decide_pop = valid[DECIDE] && out_ready_i;
  assign ctrl.decide_load = valid[COMPARE] && (!valid[DECIDE] || ctrl.decide_pop);
  assign ctrl.compare_load = valid[CAPTURE] && (!valid[COMPARE] || ctrl.decide_load);
  assign ctrl.capture_enable = !valid[CAPTURE] || ctrl.compare_load;
  assign ctrl.capture_load = in_valid_i && ctrl.capture_enable;

  assign valid_enable[CAPTURE] = ctrl.capture_load || ctrl.compare_load;
  assign valid_enable[COMPARE] = ctrl.compare_load || ctrl.decide_load;
  assign valid_enable[DECIDE] = ctrl.decide_load || ctrl.decide_pop;
  assign valid_load[CAPTURE] = ctrl.capture_load;
  assign valid_load[COMPARE] = ctrl.compare_load;
  assign valid_load[DECIDE] = ctrl.decide_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_stored_q <= {NUM_SLOTS{COMPLEMENT}};
    end else if (flush_i) begin
      valid_stored_q <= {NUM_SLOTS{COMPLEMENT}};
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        if (valid_enable[slot]) valid_stored_q[slot] <= valid_load[slot] ^ COMPLEMENT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_stored_q <= COMPLEMENT;
    else fresh_stored_q <= (ctrl.capture_load && !flush_i) ^ COMPLEMENT;
  end

  assign ctrl_o = COMPLEMENT ? ~ctrl : ctrl;

  // Decision
  granule_t granule_q;
  logic [NUM_REGIONS-1:0] lower_held_q;
  logic [NUM_REGIONS-1:0] upper_held_q;
  logic [NUM_REGIONS-1:0] lower_q;
  logic [NUM_REGIONS-1:0] upper_q;
  logic [NUM_REGIONS-1:0] lower_d;
  logic [NUM_REGIONS-1:0] upper_d;
  logic decision_q;
  logic decision_d;

  if (!COMPLEMENT) begin : gen_true
    // lower: enabled and at or above base, upper: at or below limit
    always_comb begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        lower_d[r] = fw_active_i.region[r].enable && granule_q >= fw_active_i.region[r].base;
        upper_d[r] = granule_q <= fw_active_i.region[r].limit;
      end
    end

    assign decision_d = !(|(lower_q & upper_q)) && !fw_refuse_all_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) granule_q <= '0;
      else if (ctrl.capture_enable) granule_q <= granule_i;
    end
  end else begin : gen_complement
    // Granule held inverted: lower means disabled or below base, upper means above limit
    always_comb begin
      for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
        lower_d[r] = !fw_active_i.region[r].enable || granule_q > ~fw_active_i.region[r].base;
        upper_d[r] = granule_q < ~fw_active_i.region[r].limit;
      end
    end

    assign decision_d = !(&(lower_q | upper_q)) || fw_refuse_all_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) granule_q <= '1;
      else if (ctrl.capture_enable) granule_q <= ~granule_i;
    end
  end

  // Comparison and decision registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_held_q <= {NUM_REGIONS{COMPLEMENT}};
      upper_held_q <= {NUM_REGIONS{COMPLEMENT}};
      lower_q      <= {NUM_REGIONS{COMPLEMENT}};
      upper_q      <= {NUM_REGIONS{COMPLEMENT}};
      decision_q   <= COMPLEMENT;
    end else begin
      if (fresh) begin
        lower_held_q <= lower_d;
        upper_held_q <= upper_d;
      end
      if (ctrl.compare_load) begin
        lower_q <= fresh ? lower_d : lower_held_q;
        upper_q <= fresh ? upper_d : upper_held_q;
      end
      if (ctrl.decide_load) decision_q <= decision_d;
    end
  end

  assign decision_o = decision_q;

endmodule
