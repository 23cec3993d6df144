// Layout unit: input replication beside the output deskew
module pdl_unit_replicate
  import pdl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  axi_rsp_t   [NUM_CORES-1:0]       port_repl_rsp_i,
    input  core_sig_t  [NUM_CORES-1:0]       plat_repl_sig_i,
    input  logic       [          2:0]       vote_repl_ready_i,
    input  core_mask_t                       port_win_ready_i,
    input  axi_rsp_t   [MAX_SLOTS-1:0]       vote_repl_view_i,
    input  core_ctrl_t [NUM_CORES-1:0]       seq_repl_ctrl_i,
    input  axi_addr_t  [NUM_CORES-1:0]       plat_repl_vector_i,
    input  axi_addr_t                        regs_repl_restore_i,
    input  logic       [NUM_CORES-1:0][63:0] plat_repl_hart_id_i,
    output axi_rsp_t   [NUM_CORES-1:0]       repl_core_rsp_o,
    output core_sig_t  [NUM_CORES-1:0]       repl_core_sig_o,
    output axi_addr_t  [NUM_CORES-1:0]       repl_core_vector_o,
    output logic       [NUM_CORES-1:0][63:0] repl_core_hart_id_o,
    output core_mask_t                       repl_err_parity_o,
    output core_mask_t                       repl_err_rail_o,
    output core_mask_t                       repl_win_ready_o,
    input  core_out_t  [NUM_CORES-1:0]       core_desk_out_i,
    input  core_ctrl_t [NUM_CORES-1:0]       seq_desk_ctrl_i,
    output req_par_t   [NUM_CORES-1:0]       desk_port_par_o,
    output core_cmp_t  [NUM_CORES-1:0]       desk_cmp_o
);

  pdl_replicate u_replicate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .port_repl_rsp_i    (port_repl_rsp_i),
      .plat_repl_sig_i    (plat_repl_sig_i),
      .vote_repl_ready_i  (vote_repl_ready_i),
      .vote_repl_view_i   (vote_repl_view_i),
      .seq_repl_ctrl_i    (seq_repl_ctrl_i),
      .plat_repl_vector_i (plat_repl_vector_i),
      .regs_repl_restore_i(regs_repl_restore_i),
      .plat_repl_hart_id_i(plat_repl_hart_id_i),
      .repl_core_rsp_o    (repl_core_rsp_o),
      .repl_core_sig_o    (repl_core_sig_o),
      .repl_core_vector_o (repl_core_vector_o),
      .repl_core_hart_id_o(repl_core_hart_id_o),
      .repl_err_parity_o  (repl_err_parity_o),
      .repl_err_rail_o    (repl_err_rail_o),
      .port_win_ready_i   (port_win_ready_i),
      .repl_win_ready_o   (repl_win_ready_o)
  );

  pdl_deskew u_deskew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .core_desk_out_i(core_desk_out_i),
      .seq_desk_ctrl_i(seq_desk_ctrl_i),
      .desk_port_par_o(desk_port_par_o),
      .desk_cmp_o     (desk_cmp_o)
  );

endmodule
