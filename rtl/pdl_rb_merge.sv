// Read tracker and merge of a locked port. Every read issued at the manager port is kept
// with its ID, next beat address and drain generation; each registered R beat finds the
// oldest read of its ID, looks its line up in the epoch buffer and leaves with the
// buffered bytes in place. Per-generation read counts retire the clean copies of drains.
module pdl_rb_merge
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // R channel of the manager port
    input  logic           port_merge_r_valid_i,
    input  axi_r_t         port_merge_r_i,
    // Front
    input  rb_read_issue_t front_merge_issue_i,
    output rb_merge_stat_t merge_front_stat_o,
    output rb_r_beat_t     merge_front_r_o,
    input  logic           front_merge_r_ready_i,
    // Epoch buffer
    output rb_lookup_req_t merge_buffer_lookup_o,
    input  rb_lookup_rsp_t buffer_merge_lookup_i,
    // Drain generations
    output rb_gen_stat_t   merge_gen_o,
    input  rb_pass_t       drain_merge_pass_i,
    // Own errors
    output rb_err_vec_t    merge_regs_err_o
);

endmodule
