// Epoch buffer: set-associative lines of 16 bytes with per-byte valid masks, tags and line
// states in flops and SECDED-coded data in sixteen register-file banks, one row bank per
// way. Stores allocate and fill lines, merge lookups and drains read them through the
// banks' read port, and a discard or a retired drain generation invalidates lines at once.
module pdl_rb_buffer
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
  import pdl_rb_buffer_pkg::*;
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
    // verilator lint_off UNUSEDSIGNAL
    // The drain reads whether the next generation is free
    input  rb_gen_stat_t    merge_buffer_gen_i,
    // verilator lint_on UNUSEDSIGNAL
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

  localparam int unsigned SETS = BUFFER_LINES / BUFFER_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = RB_LINE_ADDR_W - SET_W;
  localparam int unsigned WAY_W = (BUFFER_WAYS > 1) ? $clog2(BUFFER_WAYS) : 1;
  localparam int unsigned BLOCKS = SETS / RB_RAM_DEPTH;
  localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int unsigned TAG_P_W = TAG_W + 1;
  localparam int unsigned MASK_P_W = RB_LINE_BYTES + 1;

  if (SETS < RB_RAM_DEPTH || SETS % RB_RAM_DEPTH != 0 || (1 << SET_W) != SETS) begin : gen_bad_sets
    $error("pdl_rb_buffer: the number of sets must be a power of two and a multiple of 128");
  end

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [BUFFER_WAYS-1:0] way_mask_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [TAG_P_W-1:0] tag_entry_t;
  typedef logic [MASK_P_W-1:0] mask_entry_t;

  // verilator lint_off UNUSEDSIGNAL
  // A set splits into the block of 128 sets and the row, and either part can be all of it
  function automatic block_t block_of(set_t set);
    return block_t'({BLOCK_W'(0), set} >> RB_RAM_ADDR_W);
  endfunction

  function automatic rb_ram_addr_t row_of(set_t set);
    return set[RB_RAM_ADDR_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  rb_store_req_t  store;
  rb_lookup_req_t lookup;
  logic           discard;

  assign store   = front_buffer_store_i;
  assign lookup  = merge_buffer_lookup_i;
  assign discard = epoch_buffer_discard_i;

  // Store stage S2
  typedef struct packed {
    logic valid;
    logic write;
    logic alloc;
    logic last;
  } store_ctrl_t;

  typedef struct packed {
    set_t set;
    tag_t tag;
    way_t way;
    mask_entry_t mask;
    axi_data_t data;
    axi_strb_t strb;
    rb_byte_par_t parity;
  } store_beat_t;

  store_ctrl_t s2_ctrl_q;
  store_beat_t s2_beat_q;
  logic        s2_done_q;
  logic        s2_wrote_q;

  // Lookup stage R2 and drain stage D1, with the entries read in R1 and D0
  logic                          r2_valid_q;
  tag_t                          r2_tag_q;
  rb_gen_t                       r2_gen_q;
  logic                          d1_valid_q;
  way_t                          d1_way_q;
  set_t                          read_set_q;
  tag_entry_t    [BUFFER_WAYS-1:0] read_tag_q;
  mask_entry_t   [BUFFER_WAYS-1:0] read_mask_q;
  rb_line_stat_t [BUFFER_WAYS-1:0] read_stat_q;

  // Per-way arrays, one instance per way and block of 128 sets
  tag_entry_t    [BUFFER_WAYS-1:0][BLOCKS-1:0] way_store_tag;
  mask_entry_t   [BUFFER_WAYS-1:0][BLOCKS-1:0] way_store_mask;
  rb_line_stat_t [BUFFER_WAYS-1:0][BLOCKS-1:0] way_store_stat;
  tag_entry_t    [BUFFER_WAYS-1:0][BLOCKS-1:0] way_read_tag;
  mask_entry_t   [BUFFER_WAYS-1:0][BLOCKS-1:0] way_read_mask;
  rb_line_stat_t [BUFFER_WAYS-1:0][BLOCKS-1:0] way_read_stat;
  logic          [BUFFER_WAYS-1:0][BLOCKS-1:0][RB_RAM_DEPTH-1:0] way_dirty;
  logic          [BUFFER_WAYS-1:0][BLOCKS-1:0] way_stat_error;

  // S1: tag compare over the set's ways. The line in S2 is written only at the end of S2,
  // so it is forwarded: the same line hits its way, and a new line in the same set holds its
  // way as dirty.
  set_t          s1_set;
  tag_t          s1_tag;
  block_t        s1_block;
  tag_entry_t    [BUFFER_WAYS-1:0] s1_tag_entry;
  mask_entry_t   [BUFFER_WAYS-1:0] s1_mask_entry;
  rb_line_stat_t [BUFFER_WAYS-1:0] s1_stat;
  way_mask_t     s1_used;
  way_mask_t     s1_match;
  way_mask_t     s1_dirty;
  way_mask_t     s1_bad;
  logic          s2_same_set;
  logic          s2_same_line;
  mask_entry_t   s2_mask_new;

  assign {s1_tag, s1_set} = store.line;
  assign s1_block = BLOCKS > 1 ? block_of(s1_set) : '0;
  assign s2_same_set  = s2_ctrl_q.write && s2_beat_q.set == s1_set;
  assign s2_same_line = s2_same_set && s2_beat_q.tag == s1_tag;

  for (genvar way = 0; way < BUFFER_WAYS; way++) begin : gen_s1_way
    logic forward;
    logic used;

    // Block select without an index past the last block
    always_comb begin
      s1_tag_entry[way]  = '0;
      s1_mask_entry[way] = '0;
      s1_stat[way]       = RB_LINE_STAT_RESET;
      for (int unsigned block = 0; block < BLOCKS; block++) begin
        if (s1_block == block_t'(block)) begin
          s1_tag_entry[way]  = way_store_tag[way][block];
          s1_mask_entry[way] = way_store_mask[way][block];
          s1_stat[way]       = way_store_stat[way][block];
        end
      end
    end

    assign forward = s2_same_set && s2_beat_q.way == way_t'(way) && s2_ctrl_q.alloc;
    assign used    = s1_stat[way].state != RB_LINE_INVALID;
    assign s1_used[way]  = used || forward;
    assign s1_dirty[way] = s1_stat[way].state == RB_LINE_DIRTY || forward;
    assign s1_match[way] = (used && s1_tag_entry[way][TAG_W-1:0] == s1_tag)
        || (s2_same_line && s2_beat_q.way == way_t'(way));
    assign s1_bad[way] = used && (^s1_tag_entry[way] || ^s1_mask_entry[way]);
  end

  logic s1_hit;
  logic s1_hit_dirty;
  way_t s1_hit_way;
  logic s1_free_found;
  way_t s1_free_way;

  pdl_rb_buffer_first #(
      .WIDTH(BUFFER_WAYS)
  ) u_hit_first (
      .bits_i (s1_match & s1_dirty),
      .found_o(s1_hit_dirty),
      .index_o(s1_hit_way)
  );

  pdl_rb_buffer_first #(
      .WIDTH(BUFFER_WAYS)
  ) u_free_first (
      .bits_i (~s1_used),
      .found_o(s1_free_found),
      .index_o(s1_free_way)
  );

  assign s1_hit = |s1_match;

  // A hit on a dirty line or a miss with a free way goes on, and a beat without strobes
  // stores nothing. A store never meets a drain pick: it waits while the drain asks for
  // lines, and the drain waits while a store is in S2.
  logic        s1_empty;
  logic        s1_fits;
  logic        store_accept;
  logic        store_alloc;
  way_t        s1_way;
  mask_entry_t s1_mask;

  assign s1_empty     = store.strb == '0;
  assign s1_fits      = s1_empty || s1_hit_dirty || (!s1_hit && s1_free_found);
  assign buffer_front_store_ready_o = discard || (!drain_buffer_req_i.valid && s1_fits);
  assign store_accept = store.valid && buffer_front_store_ready_o;
  assign store_alloc  = !s1_empty && !s1_hit_dirty;
  assign s1_way       = s1_hit_dirty ? s1_hit_way : s1_free_way;

  always_comb begin
    if (s2_same_line) s1_mask = s2_mask_new;
    else if (s1_hit_dirty) s1_mask = s1_mask_entry[s1_hit_way];
    else s1_mask = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_ctrl_q  <= '0;
      s2_done_q  <= 1'b0;
      s2_wrote_q <= 1'b0;
    end else begin
      if (store_accept || s2_ctrl_q.valid) begin
        s2_ctrl_q.valid <= store_accept;
        s2_ctrl_q.write <= store_accept && !discard && !s1_empty;
        s2_ctrl_q.alloc <= store_accept && !discard && store_alloc;
        s2_ctrl_q.last  <= store_accept && store.last;
      end
      s2_done_q  <= s2_ctrl_q.valid;
      s2_wrote_q <= s2_ctrl_q.write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_accept) begin
      s2_beat_q.set    <= s1_set;
      s2_beat_q.tag    <= s1_tag;
      s2_beat_q.way    <= s1_way;
      s2_beat_q.mask   <= s1_mask;
      s2_beat_q.data   <= store.data;
      s2_beat_q.strb   <= store.strb;
      s2_beat_q.parity <= store.parity;
    end
  end

  // S2: encode, check the byte parity, write the row bank, the mask and a new line's tag
  // and state. The mask parity takes the bits the strobes add, so a flipped bit keeps its
  // parity error.
  logic                         s2_write;
  logic                         s2_alloc;
  rb_code_t [RB_LINE_BYTES-1:0] s2_code;
  axi_strb_t                    s2_added;
  logic                         s2_parity_bad;

  assign s2_write = s2_ctrl_q.write && !discard;
  assign s2_alloc = s2_ctrl_q.alloc && !discard;
  assign s2_added = s2_beat_q.strb & ~s2_beat_q.mask[RB_LINE_BYTES-1:0];
  assign s2_mask_new = {s2_beat_q.mask[RB_LINE_BYTES] ^ (^s2_added),
                        s2_beat_q.mask[RB_LINE_BYTES-1:0] | s2_beat_q.strb};

  always_comb begin
    for (int unsigned i = 0; i < RB_LINE_BYTES; i++) begin
      s2_code[i] = rb_ecc_encode(s2_beat_q.data[i*8+:8]);
    end
  end

  assign s2_parity_bad = s2_write
      && |((rb_data_parity(s2_beat_q.data) ^ s2_beat_q.parity) & s2_beat_q.strb);

  assign buffer_front_store_done_o.valid = s2_ctrl_q.valid;
  assign buffer_front_store_done_o.last  = s2_ctrl_q.last;

  // R1 and D0: a lookup reads all row banks at its set, a drain pick reads its way's bank.
  // Both read the tags, masks and states of the set into registers.
  logic                             pick_found;
  set_t                             pick_set;
  way_t                             pick_way;
  logic                             drain_take;
  logic [SETS-1:0][BUFFER_WAYS-1:0] dirty;

  for (genvar way = 0; way < BUFFER_WAYS; way++) begin : gen_dirty_way
    for (genvar block = 0; block < BLOCKS; block++) begin : gen_dirty_block
      for (genvar row = 0; row < RB_RAM_DEPTH; row++) begin : gen_dirty_row
        assign dirty[block*RB_RAM_DEPTH+row][way] = way_dirty[way][block][row];
      end
    end
  end

  pdl_rb_buffer_pick #(
      .SETS(SETS),
      .WAYS(BUFFER_WAYS)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .dirty_i(dirty),
      .take_i (drain_take),
      .found_o(pick_found),
      .set_o  (pick_set),
      .way_o  (pick_way)
  );

  // The candidate does not see a line that the store in the last cycle's S2 wrote
  assign buffer_drain_ready_o = pick_found && !lookup.valid && !s2_ctrl_q.valid && !s2_done_q
      && !discard;
  assign drain_take = drain_buffer_req_i.valid && buffer_drain_ready_o;

  tag_t      lookup_tag;
  set_t      lookup_set;
  set_t      read_set;
  block_t    read_block;
  way_mask_t read_ways;
  logic      read_any;

  assign {lookup_tag, lookup_set} = lookup.line;
  assign read_set   = lookup.valid ? lookup_set : pick_set;
  assign read_block = BLOCKS > 1 ? block_of(read_set) : '0;
  assign read_ways  = lookup.valid ? '1 : (drain_take ? way_mask_t'(1) << pick_way : '0);
  assign read_any   = lookup.valid || drain_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      d1_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= lookup.valid;
      d1_valid_q <= drain_take;
    end
  end

  tag_entry_t    [BUFFER_WAYS-1:0] read_tag;
  mask_entry_t   [BUFFER_WAYS-1:0] read_mask;
  rb_line_stat_t [BUFFER_WAYS-1:0] read_stat;

  always_comb begin
    read_tag  = '0;
    read_mask = '0;
    read_stat = {BUFFER_WAYS{RB_LINE_STAT_RESET}};
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      if (read_block == block_t'(block)) begin
        for (int unsigned way = 0; way < BUFFER_WAYS; way++) begin
          read_tag[way]  = way_read_tag[way][block];
          read_mask[way] = way_read_mask[way][block];
          read_stat[way] = way_read_stat[way][block];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_any) begin
      read_set_q  <= read_set;
      read_tag_q  <= read_tag;
      read_mask_q <= read_mask;
      read_stat_q <= read_stat;
    end
    if (lookup.valid) begin
      r2_tag_q <= lookup_tag;
      r2_gen_q <= lookup.gen;
    end
    if (drain_take) d1_way_q <= pick_way;
  end

  // Way arrays
  block_t s2_block;
  block_t pick_block;

  assign s2_block   = block_of(s2_beat_q.set);
  assign pick_block = block_of(pick_set);

  for (genvar way = 0; way < BUFFER_WAYS; way++) begin : gen_way
    for (genvar block = 0; block < BLOCKS; block++) begin : gen_block
      logic s2_here;

      assign s2_here = s2_beat_q.way == way_t'(way) && s2_block == block_t'(block);

      pdl_rb_buffer_way #(
          .TAG_W(TAG_W)
      ) u_way (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .store_set_i (row_of(s1_set)),
          .store_tag_o (way_store_tag[way][block]),
          .store_mask_o(way_store_mask[way][block]),
          .store_stat_o(way_store_stat[way][block]),
          .write_i     (s2_write && s2_here),
          .alloc_i     (s2_alloc && s2_here),
          .write_set_i (row_of(s2_beat_q.set)),
          .write_tag_i (s2_beat_q.tag),
          .write_mask_i(s2_mask_new),
          .read_set_i  (row_of(read_set)),
          .read_tag_o  (way_read_tag[way][block]),
          .read_mask_o (way_read_mask[way][block]),
          .read_stat_o (way_read_stat[way][block]),
          .clean_i     (drain_take && pick_way == way_t'(way) && pick_block == block_t'(block)),
          .clean_set_i (row_of(pick_set)),
          .clean_gen_i (drain_buffer_req_i.gen),
          .retire_i    (merge_buffer_gen_i.retire),
          .retire_gen_i(merge_buffer_gen_i.retire_gen),
          .discard_i   (discard),
          .dirty_o     (way_dirty[way][block]),
          .stat_error_o(way_stat_error[way][block])
      );
    end
  end

  // Data array
  rb_code_t [BUFFER_WAYS-1:0][RB_LINE_BYTES-1:0] ram_code;

  pdl_rb_buffer_data #(
      .SETS(SETS),
      .WAYS(BUFFER_WAYS)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (s2_write),
      .write_set_i (s2_beat_q.set),
      .write_way_i (s2_beat_q.way),
      .write_code_i(s2_code),
      .write_strb_i(s2_beat_q.strb),
      .read_ways_i (read_ways),
      .read_set_i  (read_set),
      .read_code_o (ram_code)
  );

  // R2 and D1: tag compare and generation rule on the registered entries, way select,
  // decode. The RAM read and the entries are from the same edge, so a store is seen whole
  // or not at all.
  way_mask_t rd_used;
  way_mask_t rd_bad;
  way_mask_t r2_match;

  // Generations before the current one order a read against a clean copy. The current
  // generation is taken a cycle late: it moves only at the end of a pass, and every read and
  // clean copy in R2 is older than that cycle.
  rb_gen_t current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) current_q <= '0;
    else current_q <= merge_buffer_gen_i.current;
  end

  function automatic rb_gen_t gen_age(rb_gen_t current, rb_gen_t gen);
    return current - gen;
  endfunction

  for (genvar way = 0; way < BUFFER_WAYS; way++) begin : gen_read_way
    logic eligible;

    assign rd_used[way] = read_stat_q[way].state != RB_LINE_INVALID;
    assign rd_bad[way]  = rd_used[way] && (^read_tag_q[way] || ^read_mask_q[way]);

    // A dirty line merges into every read, a clean copy into reads of its generation or older
    assign eligible = read_stat_q[way].state == RB_LINE_DIRTY
        || (read_stat_q[way].state == RB_LINE_CLEAN
            && gen_age(current_q, r2_gen_q) >= gen_age(current_q, read_stat_q[way].gen));
    assign r2_match[way] = rd_used[way] && eligible && read_tag_q[way][TAG_W-1:0] == r2_tag_q;
  end

  logic r2_hit_found;
  way_t r2_hit_way;

  pdl_rb_buffer_first #(
      .WIDTH(BUFFER_WAYS)
  ) u_match_first (
      .bits_i (r2_match),
      .found_o(r2_hit_found),
      .index_o(r2_hit_way)
  );

  way_mask_t                    rd_select;
  rb_code_t [RB_LINE_BYTES-1:0] rd_code;
  axi_strb_t                    rd_mask_used;
  tag_t                         rd_line_tag;

  always_comb begin
    if (r2_valid_q) rd_select = r2_hit_found ? way_mask_t'(1) << r2_hit_way : '0;
    else rd_select = d1_valid_q ? way_mask_t'(1) << d1_way_q : '0;
    rd_code      = '0;
    rd_mask_used = '0;
    rd_line_tag  = '0;
    for (int unsigned way = 0; way < BUFFER_WAYS; way++) begin
      if (rd_select[way]) begin
        rd_code      = rd_code | ram_code[way];
        rd_mask_used = rd_mask_used | read_mask_q[way][RB_LINE_BYTES-1:0];
        rd_line_tag  = rd_line_tag | read_tag_q[way][TAG_W-1:0];
      end
    end
  end

  axi_data_t    rd_data;
  rb_byte_par_t rd_parity;
  axi_strb_t    rd_uncorrectable;

  always_comb begin
    for (int unsigned i = 0; i < RB_LINE_BYTES; i++) begin
      rb_ecc_byte_t decoded;
      decoded = rb_ecc_decode(rd_code[i]);
      rd_data[i*8+:8]     = rd_mask_used[i] ? decoded.data : 8'h00;
      rd_parity[i]        = rd_mask_used[i] && decoded.parity;
      rd_uncorrectable[i] = rd_mask_used[i] && decoded.uncorrectable;
    end
  end

  assign buffer_merge_lookup_o.valid  = r2_valid_q;
  assign buffer_merge_lookup_o.data   = rd_data;
  assign buffer_merge_lookup_o.mask   = rd_mask_used;
  assign buffer_merge_lookup_o.parity = rd_parity;

  assign buffer_drain_line_o.valid         = d1_valid_q;
  assign buffer_drain_line_o.line          = {rd_line_tag, read_set_q};
  assign buffer_drain_line_o.data          = rd_data;
  assign buffer_drain_line_o.strb          = rd_mask_used;
  assign buffer_drain_line_o.parity        = rd_parity;
  assign buffer_drain_line_o.uncorrectable = |rd_uncorrectable;

  // Buffer state for the epoch controller, registered. A line written in S2 shows in the
  // dirty summary two cycles later, and the S2 write flags cover the gap. A beat without
  // strobes writes nothing, so it does not show as dirty.
  rb_buffer_stat_t stat_q;
  logic            s1_full;

  assign s1_full = !s1_empty && !s1_hit && &s1_dirty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.dirty      <= |dirty;
      stat_q.overflow   <= store.valid && !discard && s1_full;
      stat_q.wait_clean <= store.valid && !discard && !s1_fits && !s1_full;
    end
  end

  assign buffer_epoch_stat_o.dirty      = stat_q.dirty || s2_ctrl_q.write || s2_wrote_q;
  assign buffer_epoch_stat_o.overflow   = stat_q.overflow;
  assign buffer_epoch_stat_o.wait_clean = stat_q.wait_clean;

  // Own errors, registered
  rb_err_vec_t err_d;
  rb_err_vec_t err_q;

  always_comb begin
    err_d = '0;
    err_d[RB_ERR_ECC] = r2_valid_q && |rd_uncorrectable;
    err_d[RB_ERR_TAG_PARITY] = (store.valid && |s1_bad)
        || ((r2_valid_q || d1_valid_q) && |rd_bad) || |way_stat_error;
    err_d[RB_ERR_DATA_PARITY] = s2_parity_bad;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign buffer_regs_err_o = err_q;

endmodule
