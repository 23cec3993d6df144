// Drain of the epoch buffer for commits, forced drains and unlocks. A pass reads one dirty
// line per cycle, writes it as one 16-byte beat with its byte mask as strobes under the
// unit's own ID, counts the B responses and records the first bus error.
module pdl_rb_drain
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // Epoch controller
    input  rb_drain_cmd_t  epoch_drain_cmd_i,
    output rb_drain_stat_t drain_epoch_stat_o,
    // Epoch buffer
    output rb_drain_req_t  drain_buffer_req_o,
    input  logic           buffer_drain_ready_i,
    input  rb_drain_line_t buffer_drain_line_i,
    input  logic           buffer_drain_dirty_i,
    // Drain generations
    input  rb_gen_stat_t   merge_drain_gen_i,
    output rb_pass_t       drain_merge_pass_o,
    // Manager port write channel, through the front
    output rb_drain_port_t drain_front_port_o,
    input  rb_port_drain_t front_drain_port_i,
    input  logic           port_drain_b_valid_i,
    input  axi_b_t         port_drain_b_i,
    // Registers
    input  rb_cfg_t        regs_drain_cfg_i,
    output rb_bus_err_t    drain_regs_bus_err_o,
    output rb_err_vec_t    drain_regs_err_o
);

endmodule
