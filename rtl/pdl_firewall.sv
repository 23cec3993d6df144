// Firewall region sets. APB writes the shadow set; FW_CTRL.PENDING asks for a copy into the
// active set. The commit pulse is the first cycle of PENDING, so the copy is made at the end
// of that cycle while no group exists or a boundary occurs, and otherwise at the next group
// boundary. Each active region takes the parity that the register block formed when the
// shadow region was written, so a fault on the shadow set between the two shows here too. A
// mismatch refuses every free-port write until the next copy.
module pdl_firewall
  import pdl_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Shared struct: we read the shadow set and its parity only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t       regs_fw_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       regs_fw_commit_i,
    input  logic       seq_fw_boundary_i,
    input  logic       seq_fw_group_exists_i,
    output fw_set_t    fw_active_o,
    output logic       fw_refuse_all_o,
    output fw_stat_t   fw_stat_o,
    output err_flags_t fw_err_o
);

  // Commit
  logic pending_q;
  logic pending;
  logic copy;

  assign pending = pending_q || regs_fw_commit_i;
  assign copy = pending && (!seq_fw_group_exists_i || seq_fw_boundary_i);

  // Active set and its parity
  fw_region_t [NUM_REGIONS-1:0] active_q;
  logic [NUM_REGIONS-1:0] parity_q;
  logic [NUM_REGIONS-1:0] parity_now;
  logic parity_error_q;

  always_comb begin
    for (int unsigned region = 0; region < NUM_REGIONS; region++) begin
      parity_now[region] = fw_region_parity(active_q[region]);
    end
  end

  // Writes to the shadow set are refused while PENDING is set, so a commit that arrives
  // in the copy cycle names the set being copied and is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      active_q <= '0;
      parity_q <= '0;
      parity_error_q <= 1'b0;
    end else begin
      pending_q <= !copy && pending;
      if (copy) begin
        active_q <= regs_fw_cfg_i.shadow;
        parity_q <= regs_fw_cfg_i.shadow_parity;
      end
      parity_error_q <= !copy && (parity_error_q || parity_now != parity_q);
    end
  end

  assign fw_active_o = '{region: active_q, parity: parity_q};
  assign fw_refuse_all_o = parity_error_q;
  assign fw_stat_o = '{pending: pending_q, parity_error: parity_error_q};

  always_comb begin
    fw_err_o = '0;
    fw_err_o[ERR_FW_PARITY] = {NUM_CORES{parity_error_q}};
  end

endmodule
