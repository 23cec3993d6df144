// Epoch buffer: set-associative lines of 16 bytes with per-byte valid masks, tags and line
// states in flops and SECDED-coded data in sixteen register-file banks, one row bank per
// way. Stores allocate and fill lines, merge lookups and drains read them through the
// banks' read port, and a discard or a retired drain generation invalidates lines at once.
module pdl_rb_buffer
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned BUFFER_LINES = RB_BUFFER_LINES,
    parameter int unsigned BUFFER_WAYS  = RB_BUFFER_WAYS
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Stores
    input  rb_store_req_t   front_buffer_store_i,
    output logic            buffer_front_store_ready_o,
    output rb_store_done_t  buffer_front_store_done_o,
    // Merge lookups
    input  rb_lookup_req_t  merge_buffer_lookup_i,
    output rb_lookup_rsp_t  buffer_merge_lookup_o,
    input  rb_gen_stat_t    merge_buffer_gen_i,
    // Drain reads
    input  rb_drain_req_t   drain_buffer_req_i,
    output logic            buffer_drain_ready_o,
    output rb_drain_line_t  buffer_drain_line_o,
    // Epoch controller
    input  logic            epoch_buffer_discard_i,
    output rb_buffer_stat_t buffer_epoch_stat_o,
    // Own errors
    output rb_err_vec_t     buffer_regs_err_o
);

endmodule
