// Shared widths, types and constants of the lockstep frame
package pdl_pkg;

  // Cluster size
  localparam int unsigned NUM_CORES = 4;
  localparam int unsigned CORE_IDX_W = 2;
  localparam int unsigned NUM_GROUPS = 2;
  localparam int unsigned NUM_ENTRIES = 6;
  localparam int unsigned MAX_SLOTS = 3;

  typedef logic [CORE_IDX_W-1:0] core_idx_t;
  typedef logic [NUM_CORES-1:0] core_mask_t;
  typedef logic [1:0] slot_t;
  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;

  // AXI4 widths
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // AW and AR payload
  typedef struct packed {
    axi_id_t id;
    axi_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    axi_data_t data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  // Manager-to-subordinate signals of one AXI4 link
  typedef struct packed {
    logic aw_valid;
    axi_ax_t aw;
    logic w_valid;
    axi_w_t w;
    logic ar_valid;
    axi_ax_t ar;
    logic r_ready;
    logic b_ready;
  } axi_req_t;

  // Subordinate-to-manager signals of one AXI4 link
  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic ar_ready;
    logic r_valid;
    axi_r_t r;
    logic b_valid;
    axi_b_t b;
  } axi_rsp_t;

  // Byte-field parity widths
  localparam int unsigned AX_BITS = $bits(axi_ax_t);
  localparam int unsigned W_BITS = $bits(axi_w_t);
  localparam int unsigned R_BITS = $bits(axi_r_t);
  localparam int unsigned B_BITS = $bits(axi_b_t);
  localparam int unsigned AX_PAR_W = (AX_BITS + 7) / 8;
  localparam int unsigned W_PAR_W = (W_BITS + 7) / 8;
  localparam int unsigned R_PAR_W = (R_BITS + 7) / 8;
  localparam int unsigned B_PAR_W = (B_BITS + 7) / 8;

  typedef logic [AX_PAR_W-1:0] ax_par_t;
  typedef logic [W_PAR_W-1:0] w_par_t;
  typedef logic [R_PAR_W-1:0] r_par_t;
  typedef logic [B_PAR_W-1:0] b_par_t;

  // Even parity over each byte of the payload, the last field padded with zeros
  function automatic ax_par_t ax_parity(axi_ax_t value);
    logic [AX_PAR_W*8-1:0] padded;
    ax_par_t parity;
    padded = {{(AX_PAR_W * 8 - AX_BITS) {1'b0}}, value};
    for (int unsigned i = 0; i < AX_PAR_W; i++) parity[i] = ^padded[i*8+:8];
    return parity;
  endfunction

  function automatic w_par_t w_parity(axi_w_t value);
    logic [W_PAR_W*8-1:0] padded;
    w_par_t parity;
    padded = {{(W_PAR_W * 8 - W_BITS) {1'b0}}, value};
    for (int unsigned i = 0; i < W_PAR_W; i++) parity[i] = ^padded[i*8+:8];
    return parity;
  endfunction

  function automatic r_par_t r_parity(axi_r_t value);
    logic [R_PAR_W*8-1:0] padded;
    r_par_t parity;
    padded = {{(R_PAR_W * 8 - R_BITS) {1'b0}}, value};
    for (int unsigned i = 0; i < R_PAR_W; i++) parity[i] = ^padded[i*8+:8];
    return parity;
  endfunction

  function automatic b_par_t b_parity(axi_b_t value);
    b_par_t parity;
    parity[0] = ^value;
    return parity;
  endfunction

  // Parity that travels with a request from the core to the port
  typedef struct packed {
    ax_par_t aw;
    w_par_t w;
    ax_par_t ar;
  } req_par_t;

  // Core output bundle, compared between members
  typedef struct packed {
    axi_req_t req;
    logic halted;
    logic wfi;
  } core_out_t;

  // Parity of the compared bundle: the three payloads and one bit over the control bits
  typedef struct packed {
    req_par_t payload;
    logic control;
  } core_out_par_t;

  typedef struct packed {
    core_out_t bundle;
    core_out_par_t par;
  } core_cmp_t;

  localparam int unsigned CMP_W = $bits(core_cmp_t);
  typedef logic [CMP_W-1:0] cmp_vec_t;

  // Platform inputs of one core that reach it through the replication
  typedef struct packed {
    logic meip;
    logic mtip;
    logic msip;
    logic halt_req;
  } core_sig_t;

  // Input bundle of one port as replicated to group members
  typedef struct packed {
    axi_rsp_t rsp;
    core_sig_t sig;
  } core_in_t;

  localparam int unsigned SIG_W = $bits(core_sig_t);

  // Reserved window
  localparam int unsigned WIN_BASE_W = AXI_ADDR_W - 12;
  typedef logic [WIN_BASE_W-1:0] granule_t;
  localparam granule_t WIN_BASE_RESET = granule_t'(28'hFFF_FFFF);

  localparam logic [11:0] WIN_OFS_JOIN = 12'h000;
  localparam logic [11:0] WIN_OFS_EXIT = 12'h008;
  localparam logic [11:0] WIN_OFS_REQUEST = 12'h010;
  localparam logic [11:0] WIN_OFS_STATUS = 12'h018;
  localparam logic [11:0] WIN_OFS_SELFTEST = 12'h020;

  typedef enum logic [2:0] {
    WIN_JOIN     = 3'd0,
    WIN_EXIT     = 3'd1,
    WIN_REQUEST  = 3'd2,
    WIN_STATUS   = 3'd3,
    WIN_SELFTEST = 3'd4,
    WIN_ILLEGAL  = 3'd5
  } win_op_e;

  // Window decode of one access, bits 2:0 of the offset ignored
  function automatic win_op_e win_decode(logic [11:3] word, logic [7:0] len, logic [2:0] size,
                                         logic write);
    if (len != 8'd0 || size > 3'd3) return WIN_ILLEGAL;
    if (!write) begin
      if (word == WIN_OFS_JOIN[11:3]) return WIN_JOIN;
      if (word == WIN_OFS_EXIT[11:3]) return WIN_EXIT;
      if (word == WIN_OFS_STATUS[11:3]) return WIN_STATUS;
    end else begin
      if (word == WIN_OFS_REQUEST[11:3]) return WIN_REQUEST;
      if (word == WIN_OFS_SELFTEST[11:3]) return WIN_SELFTEST;
    end
    return WIN_ILLEGAL;
  endfunction

  // Read data codes of JOIN and EXIT answers
  localparam logic [63:0] WIN_CODE_SUCCESS = 64'h0;
  localparam logic [63:0] WIN_CODE_REJECT = 64'h1;
  localparam logic [63:0] WIN_CODE_BUSY = 64'h2;

  // A window access waiting for its answer, port to control units
  typedef struct packed {
    logic valid;
    win_op_e op;
    logic [63:0] data;
  } win_req_t;

  // Even parity that a window request carries beside it from the port to the sequencer
  function automatic logic win_parity(win_req_t request);
    return ^request;
  endfunction

  // One-cycle answer, control units to port
  typedef struct packed {
    logic valid;
    logic error;
    logic [63:0] data;
  } win_rsp_t;

  // STATUS read word
  typedef struct packed {
    logic [53:0] reserved;
    logic call;
    logic locked;
    logic isolated;
    logic [1:0] slot;
    logic group_id;
    logic [1:0] size;
    core_idx_t core;
  } win_status_t;

  // Port unit controls from the sequencer and error reaction
  typedef enum logic [1:0] {
    PORT_FREE  = 2'd0,
    PORT_PAIR  = 2'd1,
    PORT_VOTED = 2'd2,
    PORT_QUIET = 2'd3
  } port_mode_e;

  typedef struct packed {
    port_mode_e mode;
    logic hold;
    logic flush;
    logic clear;
  } port_ctrl_t;

  // Port unit state seen by the control units
  typedef struct packed {
    logic busy;
    logic read_hold;
    logic write_hold;
    logic source_stalled;
  } port_stat_t;

  // Reset vector source of a core
  typedef enum logic [1:0] {
    VEC_OWN     = 2'd0,
    VEC_RESTORE = 2'd1,
    VEC_OWNER   = 2'd2
  } vec_sel_e;

  // Per-core datapath controls, registered decodes of the group table
  typedef struct packed {
    core_idx_t source;
    slot_t slot;
    logic voted;
    logic warm_reset;
    // An exit-tail member whose view has passed the EXIT answer, but which has not taken it
    logic tail_hold;
    vec_sel_e vector;
  } core_ctrl_t;

  // Voted path controls
  typedef struct packed {
    logic active;
    logic port;
    core_idx_t [MAX_SLOTS-1:0] member;
    logic [MAX_SLOTS-1:0] live;
    logic hold_write;
    logic hold_read;
    logic flush;
    // The owner has left in the exit tail and its port no longer carries the group
    logic port_free;
  } vote_ctrl_t;

  // Sequencer states
  // The forming group's reset and release are timed in its group state
  typedef enum logic [1:0] {
    JOIN_IDLE    = 2'd0,
    JOIN_BARRIER = 2'd1,
    JOIN_DRAIN   = 2'd2
  } join_state_e;

  typedef enum logic [2:0] {
    GROUP_NONE    = 3'd0,
    GROUP_LOCKED  = 3'd1,
    GROUP_EXIT    = 3'd2,
    GROUP_QUIESCE = 3'd3,
    GROUP_RESET   = 3'd4,
    GROUP_RELEASE = 3'd5,
    GROUP_SAFE    = 3'd6
  } group_state_e;

  // Group table
  typedef struct packed {
    logic member;
    logic group_id;
    slot_t slot;
    logic isolated;
  } core_entry_t;

  typedef struct packed {
    group_state_e state;
    core_mask_t members;
    logic [1:0] size;
    core_idx_t port;
  } group_entry_t;

  typedef struct packed {
    core_entry_t [NUM_CORES-1:0] core;
    group_entry_t [NUM_GROUPS-1:0] group;
  } group_table_t;

  // Sequencer timing
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned FRAME_RESET_CYCLES = 8;

  // Observer limits
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned TIMER_MIN = 32;
  localparam int unsigned HEARTBEAT_W = 32;
  localparam int unsigned HEARTBEAT_MIN = 64;

  typedef enum logic [2:0] {
    TIMER_BARRIER = 3'd0,
    TIMER_DRAIN   = 3'd1,
    TIMER_RESET   = 3'd2,
    TIMER_RELEASE = 3'd3,
    TIMER_EXIT    = 3'd4,
    TIMER_QUIESCE = 3'd5
  } timer_e;

  localparam int unsigned NUM_TIMERS = 6;

  // Port limits
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned OUTSTANDING_W = 5;

  // Voted path
  localparam int unsigned VOTE_DEPTH = 8;
  localparam int unsigned VOTE_PTR_W = 3;

  // Firewall
  localparam int unsigned NUM_REGIONS = 16;

  typedef struct packed {
    logic enable;
    granule_t base;
    granule_t limit;
  } fw_region_t;

  typedef struct packed {
    fw_region_t [NUM_REGIONS-1:0] region;
    logic [NUM_REGIONS-1:0] parity;
  } fw_set_t;

  function automatic logic fw_region_parity(fw_region_t value);
    return ^value;
  endfunction

  // Control of a firewall stage, held once per decision copy
  typedef struct packed {
    logic capture_valid;
    logic compare_valid;
    logic decide_valid;
    logic fresh;
    logic capture_enable;
    logic capture_load;
    logic compare_load;
    logic decide_load;
    logic decide_pop;
  } fw_stage_ctrl_t;

  // Error sources, in the bit order of ERR_STATUS
  typedef enum logic [4:0] {
    ERR_NONE          = 5'd0,
    ERR_MISMATCH      = 5'd1,
    ERR_OUTVOTE       = 5'd2,
    ERR_NO_MAJORITY   = 5'd3,
    ERR_PAR_DELAY     = 5'd4,
    ERR_PAR_BUFFER    = 5'd5,
    ERR_PAR_PORT      = 5'd6,
    ERR_BUF_INDEX     = 5'd7,
    ERR_RAIL          = 5'd8,
    ERR_CMP_CODE      = 5'd9,
    ERR_CTRL_COPY     = 5'd10,
    ERR_FW_PARITY     = 5'd11,
    ERR_FW_COPY       = 5'd12,
    ERR_SELFTEST      = 5'd13,
    ERR_CMP_SELFTEST  = 5'd14,
    ERR_TIMER_BARRIER = 5'd15,
    ERR_TIMER_DRAIN   = 5'd16,
    ERR_TIMER_RESET   = 5'd17,
    ERR_TIMER_RELEASE = 5'd18,
    ERR_TIMER_EXIT    = 5'd19,
    ERR_TIMER_QUIESCE = 5'd20,
    ERR_HEARTBEAT     = 5'd21,
    ERR_JOIN_ABANDON  = 5'd22
  } err_src_e;

  localparam int unsigned NUM_ERR_SRC = 23;

  // Per-source flags, each naming the cores it concerns
  typedef core_mask_t [NUM_ERR_SRC-1:0] err_flags_t;

  // Sources reported on the availability pair; the rest are integrity errors
  localparam logic [NUM_ERR_SRC-1:0] ERR_AVAILABILITY_MASK = NUM_ERR_SRC'(
      (1 << ERR_NO_MAJORITY) | (1 << ERR_TIMER_BARRIER) | (1 << ERR_TIMER_DRAIN) |
      (1 << ERR_TIMER_RESET) | (1 << ERR_TIMER_RELEASE) | (1 << ERR_TIMER_EXIT) |
      (1 << ERR_TIMER_QUIESCE) | (1 << ERR_HEARTBEAT) | (1 << ERR_JOIN_ABANDON));

  // Member-level sources, the ones that can isolate one member of a full triple
  localparam logic [NUM_ERR_SRC-1:0] ERR_MEMBER_MASK = NUM_ERR_SRC'(
      (1 << ERR_PAR_DELAY) | (1 << ERR_PAR_BUFFER) | (1 << ERR_BUF_INDEX) | (1 << ERR_RAIL) |
      (1 << ERR_OUTVOTE));

  // Group-level sources that always end in the safe state
  localparam logic [NUM_ERR_SRC-1:0] ERR_GROUP_MASK = NUM_ERR_SRC'(
      (1 << ERR_TIMER_RESET) | (1 << ERR_TIMER_RELEASE) | (1 << ERR_TIMER_EXIT) |
      (1 << ERR_TIMER_QUIESCE) | (1 << ERR_NO_MAJORITY));

  localparam int unsigned STAMP_W = 48;

  // Voter flags in complement form, formed from the complement selection copy
  typedef struct packed {
    core_mask_t outvote;
    core_mask_t no_majority;
    core_mask_t live;
  } voter_rail_t;

  // Parity of a port's controls and STATUS word, sent from the sequencer's copy B
  function automatic logic port_ctrl_parity(port_ctrl_t ctrl, win_status_t status);
    return ^{ctrl, status};
  endfunction

  // Compare matrix entry of two cores, entries ordered (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  // Callers pass loop indices as integers; only the two index bits are meaningful
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned entry_index(int unsigned first, int unsigned second);
    int unsigned low;
    int unsigned high;
    low  = (first < second) ? first : second;
    high = (first < second) ? second : first;
    case ({
      low[1:0], high[1:0]
    })
      4'b0001: return 0;
      4'b0010: return 1;
      4'b0011: return 2;
      4'b0110: return 3;
      4'b0111: return 4;
      default: return 5;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned entry_first(int unsigned entry);
    case (entry)
      0, 1, 2: return 0;
      3, 4: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic int unsigned entry_second(int unsigned entry);
    case (entry)
      0: return 1;
      1, 3: return 2;
      default: return 3;
    endcase
  endfunction

  // Reserved window decode on address bits 39:12
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_hit(axi_addr_t addr, granule_t base);
    return addr[AXI_ADDR_W-1:12] == base;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Payload of a channel gated by its valid, identical for every core
  function automatic core_out_t gate_payload(core_out_t value);
    core_out_t gated;
    gated = value;
    if (!value.req.aw_valid) gated.req.aw = '0;
    if (!value.req.w_valid) gated.req.w = '0;
    if (!value.req.ar_valid) gated.req.ar = '0;
    return gated;
  endfunction

  function automatic core_out_par_t core_out_parity(core_out_t value);
    core_out_par_t parity;
    parity.payload.aw = ax_parity(value.req.aw);
    parity.payload.w = w_parity(value.req.w);
    parity.payload.ar = ax_parity(value.req.ar);
    parity.control = value.req.aw_valid ^ value.req.w_valid ^ value.req.ar_valid ^
        value.req.r_ready ^ value.req.b_ready ^ value.halted ^ value.wfi;
    return parity;
  endfunction

  // Configuration from the register block
  typedef struct packed {
    granule_t win_base;
    axi_addr_t restore_vector;
    core_mask_t eligible;
    logic trigger_enable;
    logic [1:0] trigger_size;
    logic [NUM_TIMERS-1:0][TIMER_W-1:0] timer_limit;
    logic [HEARTBEAT_W-1:0] heartbeat;
    // One-cycle pulse after each HEARTBEAT write, with the new window
    logic heartbeat_restart;
    logic [63:0] selftest_expect;
    logic [2:0] cst_entry;
    fw_region_t [NUM_REGIONS-1:0] shadow;
    // Parity of each shadow region, formed when software writes it
    logic [NUM_REGIONS-1:0] shadow_parity;
  } cfg_t;

  // One-cycle commands from register writes
  typedef struct packed {
    logic join_start;
    logic [1:0] join_size;
    logic [NUM_GROUPS-1:0] safe_release;
    core_mask_t iso_release;
    logic cst_start;
    logic fw_commit;
    logic [NUM_ERR_SRC-1:0] err_clear;
    core_mask_t integrity_clear;
    core_mask_t availability_clear;
    logic first_clear;
  } cmd_t;

  // Sequencer state for the other units and the registers
  typedef struct packed {
    group_table_t table_q;
    join_state_e join_state;
    logic [1:0] join_size;
    core_mask_t call;
    core_mask_t snapshot;
    core_mask_t arrived;
    core_mask_t accepted;
    logic join_refused;
    logic join_opened;
    core_mask_t untested;
    core_mask_t held;
    logic boundary;
    logic regroup;
  } seq_stat_t;

  // Reaction requests from the error reaction to the sequencer
  typedef struct packed {
    logic [NUM_GROUPS-1:0] safe;
    core_mask_t isolate;
    logic [NUM_GROUPS-1:0] safe_release;
    core_mask_t iso_release;
    core_mask_t tested;
    core_mask_t cst_busy;
    core_mask_t hold;
  } err_seq_t;

  // Observer expiries, one pulse per timed state machine
  typedef struct packed {
    logic join_expire;
    logic [NUM_GROUPS-1:0] group_expire;
  } obs_seq_t;

  // Error reaction state for the registers
  typedef struct packed {
    logic [NUM_ERR_SRC-1:0] sticky;
    core_mask_t integrity;
    core_mask_t availability;
    logic first_valid;
    err_src_e first_source;
    core_idx_t first_core;
    logic [STAMP_W-1:0] first_stamp;
    logic [STAMP_W-1:0] cycle;
    logic cst_busy;
    logic cst_pass;
    logic cst_fail;
    logic cst_refused;
    core_mask_t selftest_pass;
    core_mask_t selftest_fail;
  } err_stat_t;

  // Firewall state for the registers
  typedef struct packed {
    logic pending;
    logic parity_error;
  } fw_stat_t;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic pready;
    logic pslverr;
  } apb_rsp_t;

endpackage
