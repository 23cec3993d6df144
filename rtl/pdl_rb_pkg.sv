// Widths, types and constants of the checkpoint and rollback unit
package pdl_rb_pkg;

  import pdl_pkg::*;

  // Defaults of the top parameters
  localparam int unsigned RB_CONFIRM_CYCLES = 5;
  localparam int unsigned RB_BUFFER_LINES = 512;
  localparam int unsigned RB_BUFFER_WAYS = 4;

  // Cycles from the arm pair's fall until a forced drain or irrevocable beat may show
  localparam int unsigned RB_ARM_SETTLE_CYCLES = 4;

  // Quiet cycles that end a discard
  localparam int unsigned RB_QUIET_CYCLES = 8;

  // Counter widths
  localparam int unsigned RB_CONFIRM_W = 4;
  localparam int unsigned RB_COUNT_W = 4;
  localparam int unsigned RB_COUNTER_W = 32;

  // Lines
  localparam int unsigned RB_LINE_BYTES = AXI_STRB_W;
  localparam int unsigned RB_OFFSET_W = 4;
  localparam int unsigned RB_LINE_ADDR_W = AXI_ADDR_W - RB_OFFSET_W;

  typedef logic [RB_LINE_ADDR_W-1:0] rb_line_addr_t;
  typedef logic [RB_LINE_BYTES-1:0] rb_byte_par_t;

  // Data array: one SECDED(13,8) code per byte, four bytes per macro column bank
  localparam int unsigned RB_CODE_W = 13;
  localparam int unsigned RB_LINE_CODE_W = RB_LINE_BYTES * RB_CODE_W;
  localparam int unsigned RB_RAM_DEPTH = 128;
  localparam int unsigned RB_RAM_ADDR_W = 7;
  localparam int unsigned RB_RAM_WIDTH = 64;
  localparam int unsigned RB_BANK_BYTES = 4;
  localparam int unsigned RB_COLUMN_BANKS = RB_LINE_BYTES / RB_BANK_BYTES;

  typedef logic [RB_CODE_W-1:0] rb_code_t;
  typedef logic [RB_RAM_ADDR_W-1:0] rb_ram_addr_t;
  typedef logic [RB_RAM_WIDTH-1:0] rb_ram_word_t;

  // Queues and trackers
  localparam int unsigned RB_TRACK_DEPTH = 16;
  localparam int unsigned RB_TRACK_IDX_W = 4;
  localparam int unsigned RB_ROUTE_DEPTH = 8;
  localparam int unsigned RB_BQUEUE_DEPTH = 8;
  localparam int unsigned RB_HOLD_W_DEPTH = 8;
  localparam int unsigned RB_ROUT_DEPTH = 4;
  localparam int unsigned RB_DRAIN_DEPTH = 4;

  // Drain generations
  localparam int unsigned RB_GEN_W = 2;
  localparam int unsigned RB_NUM_GEN = 4;

  typedef logic [RB_GEN_W-1:0] rb_gen_t;

  // Attributes of the unit's own drain writes
  localparam axi_id_t RB_DRAIN_ID = axi_id_t'(6'h3F);
  localparam logic [2:0] RB_DRAIN_SIZE = 3'd4;
  localparam logic [3:0] RB_DRAIN_CACHE = 4'b0011;

  // Window
  localparam granule_t RB_WIN_BASE_RESET = granule_t'(28'hFFF_FFFE);
  localparam logic [11:0] RB_WIN_OFS_COMMIT = 12'h000;
  localparam logic [11:0] RB_WIN_OFS_STATUS = 12'h008;

  typedef enum logic [1:0] {
    RB_WIN_COMMIT  = 2'd0,
    RB_WIN_STATUS  = 2'd1,
    RB_WIN_ILLEGAL = 2'd2
  } rb_win_op_e;

  // Request sorting
  typedef enum logic [1:0] {
    RB_SORT_BUFFER      = 2'd0,
    RB_SORT_PASS        = 2'd1,
    RB_SORT_IRREVOCABLE = 2'd2,
    RB_SORT_LOCAL       = 2'd3
  } rb_sort_e;

  // Epoch states
  typedef enum logic [2:0] {
    RB_EPOCH_FREE      = 3'd0,
    RB_EPOCH_FIXED     = 3'd1,
    RB_EPOCH_REVOCABLE = 3'd2,
    RB_EPOCH_COMMIT    = 3'd3,
    RB_EPOCH_FORCE     = 3'd4,
    RB_EPOCH_DISCARD   = 3'd5,
    RB_EPOCH_UNLOCK    = 3'd6
  } rb_epoch_state_e;

  typedef enum logic [1:0] {
    RB_DRAIN_COMMIT = 2'd0,
    RB_DRAIN_FORCE  = 2'd1,
    RB_DRAIN_UNLOCK = 2'd2
  } rb_drain_kind_e;

  // Own error sources, in the bit order of ERR_STATUS
  typedef enum logic [3:0] {
    RB_ERR_NONE        = 4'd0,
    RB_ERR_ECC         = 4'd1,
    RB_ERR_DRAIN_ECC   = 4'd2,
    RB_ERR_TAG_PARITY  = 4'd3,
    RB_ERR_DATA_PARITY = 4'd4,
    RB_ERR_CTRL_FRONT  = 4'd5,
    RB_ERR_CTRL_MERGE  = 4'd6,
    RB_ERR_CTRL_DRAIN  = 4'd7,
    RB_ERR_CTRL_EPOCH  = 4'd8,
    RB_ERR_LOCK_CODE   = 4'd9,
    RB_ERR_EVENT_CODE  = 4'd10,
    RB_ERR_PHASE       = 4'd11
  } rb_err_src_e;

  localparam int unsigned RB_NUM_ERR_SRC = 12;

  typedef logic [RB_NUM_ERR_SRC-1:0] rb_err_vec_t;

  // Store of one W beat into the epoch buffer, front to buffer
  typedef struct packed {
    logic valid;
    logic last;
    rb_line_addr_t line;
    axi_data_t data;
    axi_strb_t strb;
    rb_byte_par_t parity;
  } rb_store_req_t;

  // One store completed, in store order, buffer to front
  typedef struct packed {
    logic valid;
    logic last;
  } rb_store_done_t;

  // Merge lookup, merge to buffer in stage R1
  typedef struct packed {
    logic valid;
    rb_line_addr_t line;
    rb_gen_t gen;
  } rb_lookup_req_t;

  // Buffered bytes for the beat, buffer to merge in stage R2
  typedef struct packed {
    logic valid;
    axi_data_t data;
    axi_strb_t mask;
    rb_byte_par_t parity;
  } rb_lookup_rsp_t;

  // Read of the next dirty line, drain to buffer
  typedef struct packed {
    logic valid;
    rb_gen_t gen;
  } rb_drain_req_t;

  // Line read for a drain, buffer to drain
  typedef struct packed {
    logic valid;
    rb_line_addr_t line;
    axi_data_t data;
    axi_strb_t strb;
    rb_byte_par_t parity;
    logic uncorrectable;
  } rb_drain_line_t;

  // Drain generations, merge to buffer and drain
  typedef struct packed {
    rb_gen_t current;
    logic next_free;
    logic retire;
    rb_gen_t retire_gen;
  } rb_gen_stat_t;

  // Drain pass, drain to merge
  typedef struct packed {
    logic active;
    logic finish;
  } rb_pass_t;

  // Buffer state for the epoch controller
  typedef struct packed {
    logic dirty;
    logic overflow;
    logic wait_clean;
  } rb_buffer_stat_t;

  // Pass command, epoch to drain
  typedef struct packed {
    logic start;
    rb_drain_kind_e kind;
  } rb_drain_cmd_t;

  // Pass state, drain to epoch
  typedef struct packed {
    logic busy;
    logic presented;
    logic finish;
    logic bus_error;
    logic ecc_stop;
  } rb_drain_stat_t;

  // Drain bus error record, drain to registers
  typedef struct packed {
    logic valid;
    axi_addr_t addr;
    logic [1:0] resp;
  } rb_bus_err_t;

  // Manager-port write channel of the drain, drain to front
  typedef struct packed {
    logic active;
    logic aw_valid;
    axi_ax_t aw;
    logic w_valid;
    axi_w_t w;
    logic b_ready;
  } rb_drain_port_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
  } rb_port_drain_t;

  // Read issued at the manager port, front to merge
  typedef struct packed {
    logic valid;
    logic merge;
    axi_ax_t ar;
  } rb_read_issue_t;

  // Tracker state, merge to front. Full and almost full (at most one entry free) are
  // registered.
  typedef struct packed {
    logic full;
    logic almost_full;
    logic outstanding;
    logic r_ready;
  } rb_merge_stat_t;

  // Merged R beat, merge to front. Irrevocable last marks the last beat of the read issued
  // from the front's read slot.
  typedef struct packed {
    logic valid;
    axi_r_t r;
    rb_byte_par_t parity;
    logic irrevocable_last;
  } rb_r_beat_t;

  // Front state for the epoch controller
  typedef struct packed {
    logic write_seen;
    logic request_seen;
    logic commit;
    logic irrevocable_read;
    logic irrevocable_write;
    logic irrevocable_passed;
    logic older_owed;
    logic pass_idle;
    logic locked_idle;
    logic quiet;
    logic store_pending;
    logic buffer_pending;
  } rb_front_stat_t;

  // Front controls from the epoch controller
  typedef struct packed {
    rb_epoch_state_e state;
    logic locked_path;
    logic hold;
    logic hold_write;
    logic release_read;
    logic release_write;
    logic discard;
    logic sink;
    logic commit_answer;
    logic commit_error;
    logic stable;
  } rb_epoch_ctrl_t;

  // Epoch state for the registers
  typedef struct packed {
    rb_epoch_state_e state;
    logic armed;
    logic revocable;
    logic empty;
    logic [RB_COUNT_W-1:0] count;
    logic overflow_seen;
    logic irrevocable_seen;
    logic commit_done;
    logic rollback;
    logic overflow;
  } rb_epoch_stat_t;

  // Epoch controller counts
  localparam int unsigned RB_SETTLE_W = $clog2(RB_ARM_SETTLE_CYCLES + 1);
  localparam int unsigned RB_QUIET_W = $clog2(RB_QUIET_CYCLES + 1);

  // One copy of the epoch controller's state, in true form. The controls, the drain command
  // and the pins are flops of this record.
  typedef struct packed {
    logic [1:0] since_reset;
    logic [1:0] phase_last;
    logic locked;
    rb_epoch_ctrl_t ctrl;
    rb_drain_cmd_t drain;
    logic before_revocable;
    logic target_revocable;
    logic pass;
    logic pass_bus_error;
    logic pass_ecc;
    logic discard_after;
    logic commit_pending;
    logic blocked;
    logic overflow_last;
    logic commit_overflow;
    logic [RB_CONFIRM_W-1:0] confirm;
    logic [RB_SETTLE_W-1:0] settle;
    logic [RB_QUIET_W-1:0] quiet;
    logic [RB_COUNT_W-1:0] count;
    logic overflow_seen;
    logic irrevocable_seen;
    logic commit_done;
    logic rollback;
    logic arm;
    logic empty;
    logic phase;
  } rb_epoch_copy_t;

  // Lock, phase and event pairs as sampled
  typedef struct packed {
    logic [1:0] lock;
    logic [1:0] phase;
    logic [1:0] event_code;
  } rb_epoch_pins_t;

  // Pin code errors and the overflow of this cycle, which go to the register block without a
  // register of their own
  typedef struct packed {
    logic lock_code;
    logic event_code;
    logic phase;
    logic overflow;
  } rb_epoch_report_t;

  // STATUS window word and the EPOCH register (bits 31:0)
  typedef struct packed {
    logic [31:0] reserved_high;
    logic [15:0] commits;
    logic bus_error;
    logic own_error;
    logic irrevocable_seen;
    logic overflow_seen;
    logic [RB_COUNT_W-1:0] count;
    logic [1:0] reserved_low;
    logic empty;
    logic revocable;
    logic armed;
    rb_epoch_state_e state;
  } rb_status_t;

  // Configuration from the register block
  typedef struct packed {
    logic arm_enable;
    logic [2:0] drain_prot;
    granule_t win_base;
    axi_addr_t vector;
    logic [RB_COUNT_W-1:0] limit;
  } rb_cfg_t;

  // Register map, byte offsets
  localparam logic [11:0] RB_REG_ID = 12'h000;
  localparam logic [11:0] RB_REG_VERSION = 12'h004;
  localparam logic [11:0] RB_REG_CTRL = 12'h008;
  localparam logic [11:0] RB_REG_WIN_BASE = 12'h00C;
  localparam logic [11:0] RB_REG_VECTOR_LO = 12'h010;
  localparam logic [11:0] RB_REG_VECTOR_HI = 12'h014;
  localparam logic [11:0] RB_REG_ROLLBACK_LIMIT = 12'h018;
  localparam logic [11:0] RB_REG_EPOCH = 12'h01C;
  localparam logic [11:0] RB_REG_IRQ_ENABLE = 12'h020;
  localparam logic [11:0] RB_REG_IRQ_STATUS = 12'h024;
  localparam logic [11:0] RB_REG_COMMITS = 12'h030;
  localparam logic [11:0] RB_REG_ROLLBACKS = 12'h034;
  localparam logic [11:0] RB_REG_OVERFLOWS = 12'h038;
  localparam logic [11:0] RB_REG_BUS_ERR_LO = 12'h040;
  localparam logic [11:0] RB_REG_BUS_ERR_HI = 12'h044;
  localparam logic [11:0] RB_REG_BUS_ERR_INFO = 12'h048;
  localparam logic [11:0] RB_REG_ERR_STATUS = 12'h050;
  localparam logic [11:0] RB_REG_ERR_FIRST = 12'h054;
  localparam logic [11:0] RB_REG_ERR_STAMP_LO = 12'h058;
  localparam logic [11:0] RB_REG_ERR_STAMP_HI = 12'h05C;
  localparam logic [11:0] RB_REG_CYCLE_LO = 12'h060;
  localparam logic [11:0] RB_REG_CYCLE_HI = 12'h064;

  localparam logic [31:0] RB_ID_VALUE = 32'h5044_5242;
  localparam logic [31:0] RB_VERSION_VALUE = 32'h0001_0000;
  localparam logic [RB_COUNT_W-1:0] RB_LIMIT_RESET = RB_COUNT_W'(2);
  localparam logic [2:0] RB_DRAIN_PROT_RESET = 3'b010;

  // IRQ_ENABLE and IRQ_STATUS bits
  localparam int unsigned RB_IRQ_OVERFLOW = 0;
  localparam int unsigned RB_IRQ_BUS_ERROR = 1;
  localparam int unsigned RB_IRQ_OWN_ERROR = 2;
  localparam int unsigned RB_NUM_IRQ = 3;

  // Byte parity of a data word, even per byte
  function automatic rb_byte_par_t rb_data_parity(axi_data_t data);
    rb_byte_par_t parity;
    for (int unsigned i = 0; i < RB_LINE_BYTES; i++) parity[i] = ^data[i*8+:8];
    return parity;
  endfunction

  // Line of a byte address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rb_line_addr_t rb_line(axi_addr_t addr);
    return addr[AXI_ADDR_W-1:RB_OFFSET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SECDED(13,8) code of one byte: Hamming check bits at positions 1, 2, 4 and 8 of
  // the 12-bit word, the overall parity in bit 12
  function automatic rb_code_t rb_ecc_encode(logic [7:0] data);
    logic [12:1] word;
    rb_code_t code;
    word = '0;
    word[3] = data[0];
    word[5] = data[1];
    word[6] = data[2];
    word[7] = data[3];
    word[9] = data[4];
    word[10] = data[5];
    word[11] = data[6];
    word[12] = data[7];
    word[1] = word[3] ^ word[5] ^ word[7] ^ word[9] ^ word[11];
    word[2] = word[3] ^ word[6] ^ word[7] ^ word[10] ^ word[11];
    word[4] = word[5] ^ word[6] ^ word[7] ^ word[12];
    word[8] = word[9] ^ word[10] ^ word[11] ^ word[12];
    code = {^word, word};
    return code;
  endfunction

  // Step of a burst's beat address, formed once per burst so a beat needs only the add. A
  // beat is at most the 16-byte data width, so a larger AxSIZE, which AXI does not allow on
  // this bus, steps by 16. A WRAP window is at most 16 beats of 16 bytes.
  typedef struct packed {
    logic [1:0] burst;
    logic [RB_OFFSET_W-1:0] size_mask;
    logic [7:0] wrap_mask;
    logic [RB_OFFSET_W:0] increment;
  } rb_beat_step_t;

  function automatic rb_beat_step_t rb_beat_step(logic [7:0] len, logic [2:0] size,
                                                 logic [1:0] burst);
    logic [2:0] beat_size;
    rb_beat_step_t step;
    beat_size = (size > 3'(RB_OFFSET_W)) ? 3'(RB_OFFSET_W) : size;
    step.burst = burst;
    step.size_mask = ~(RB_OFFSET_W'('1) << beat_size);
    step.wrap_mask = (len << beat_size) | 8'(step.size_mask);
    step.increment = (RB_OFFSET_W + 1)'(1) << beat_size;
    return step;
  endfunction

  // Address of the next beat of a burst. A burst never crosses 4 KiB, so only bits 11:0
  // step, and a WRAP burst's length is a power of two.
  function automatic axi_addr_t rb_next_beat(axi_addr_t addr, rb_beat_step_t step);
    logic [11:0] after;
    axi_addr_t next;
    after = (addr[11:0] & ~12'(step.size_mask)) + 12'(step.increment);
    next  = addr;
    if (step.burst == AXI_BURST_INCR) next[11:0] = after;
    else if (step.burst == AXI_BURST_WRAP)
      next[7:0] = (addr[7:0] & ~step.wrap_mask) | (after[7:0] & step.wrap_mask);
    return next;
  endfunction

endpackage
