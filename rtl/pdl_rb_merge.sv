// Read tracker and merge of a locked port. Every read issued at the manager port is kept
// with its ID, next beat address and drain generation. An R beat finds the oldest read of
// its ID through an age matrix as it is taken, so the registered beat looks its line up in
// the epoch buffer from a one-hot select, and it leaves one cycle later with the buffered
// bytes in place. Per-generation read counts retire the clean copies of drains.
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
    // Drain generations. A generation advances at the end of a pass, the pass's start
    // needs nothing here.
    output rb_gen_stat_t   merge_gen_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_pass_t       drain_merge_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Own errors
    output rb_err_vec_t    merge_regs_err_o
);

  localparam int unsigned DEPTH = RB_TRACK_DEPTH;
  localparam int unsigned QUEUE_DEPTH = RB_ROUT_DEPTH;
  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned READS_W = $clog2(DEPTH + 1);

  typedef logic [DEPTH-1:0] track_mask_t;
  typedef logic [READS_W-1:0] reads_t;
  typedef logic [QUEUE_IDX_W-1:0] queue_index_t;

  typedef struct packed {
    axi_id_t id;
    axi_addr_t addr;
    rb_beat_step_t step;
    rb_gen_t gen;
    logic merge;
  } track_t;

  typedef struct packed {
    axi_r_t r;
    rb_byte_par_t parity;
    logic merge;
  } beat_t;

  typedef struct packed {
    axi_r_t r;
    rb_byte_par_t parity;
  } out_t;

  // older[i][j] is set while entry j is older than entry i
  typedef struct packed {
    track_mask_t valid;
    track_mask_t [DEPTH-1:0] older;
    reads_t [RB_NUM_GEN-1:0] gen_reads;
    logic [RB_NUM_GEN-1:0] gen_waiting;
    rb_gen_t current;
    logic retire;
    rb_gen_t retire_gen;
    logic r1_valid;
    track_mask_t r1_select;
    logic r2_valid;
    logic r2_irrevocable_last;
    logic [QUEUE_DEPTH-1:0] queue_irrevocable_last;
    logic full;
    logic almost_full;
    queue_index_t queue_head;
    queue_index_t queue_tail;
    logic [QUEUE_IDX_W:0] queue_count;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;
  track_t track_q[DEPTH];
  axi_r_t r1_q;
  beat_t r2_q;
  out_t queue_q[QUEUE_DEPTH];

  // Allocation of a free entry to an issued read
  track_mask_t free;
  track_mask_t alloc;

  assign free  = ~control_q.valid;
  assign alloc = front_merge_issue_i.valid ? free & (~free + 1'b1) : '0;

  // R handshake. RREADY is high while the output queue's free entries exceed the beats in
  // R1 and R2, so a beat taken always finds room.
  logic r_ready;
  logic r_take;

  assign r_ready = control_q.valid != '0 && (QUEUE_IDX_W + 2)'(control_q.queue_count) +
      (QUEUE_IDX_W + 2)'(control_q.r1_valid) + (QUEUE_IDX_W + 2)'(control_q.r2_valid) <
      (QUEUE_IDX_W + 2)'(QUEUE_DEPTH);
  assign r_take = port_merge_r_valid_i && r_ready;

  // R: the oldest read of the beat's ID, among the entries still valid after this cycle. An
  // entry allocated now is younger than any read that can answer, so it is left out.
  track_mask_t retiring;
  track_mask_t match;
  track_mask_t first;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      match[i] = control_q.valid[i] && !retiring[i] && track_q[i].id == port_merge_r_i.id;
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      first[i] = match[i] && (match & control_q.older[i]) == '0;
    end
  end

  // R1: lookup of the selected entry's line
  track_mask_t select;
  track_t entry;
  rb_byte_par_t r1_parity;

  assign select = control_q.r1_valid ? control_q.r1_select : '0;

  always_comb begin
    entry = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (select[i]) entry = entry | track_q[i];
    end
  end

  assign r1_parity = rb_data_parity(r1_q.data);

  assign merge_buffer_lookup_o = '{
          valid: control_q.r1_valid && select != '0 && entry.merge,
          line: entry.addr[AXI_ADDR_W-1:RB_OFFSET_W],
          gen: entry.gen
      };

  // R2: buffered bytes over the beat
  out_t merged;

  always_comb begin
    merged = '{r: r2_q.r, parity: r2_q.parity};
    if (r2_q.merge && buffer_merge_lookup_i.valid) begin
      for (int unsigned i = 0; i < RB_LINE_BYTES; i++) begin
        if (buffer_merge_lookup_i.mask[i]) begin
          merged.r.data[i*8+:8] = buffer_merge_lookup_i.data[i*8+:8];
          merged.parity[i] = buffer_merge_lookup_i.parity[i];
        end
      end
    end
  end

  // Output queue
  logic queue_pop;

  assign queue_pop = control_q.queue_count != '0 && front_merge_r_ready_i;

  // Generations: the oldest waiting generation retires once no read of it is left. In the
  // ring the generation after the current one is the oldest.
  rb_gen_t oldest;
  logic oldest_found;
  rb_gen_t next_gen;

  always_comb begin
    oldest = control_q.current;
    oldest_found = 1'b0;
    for (int unsigned step = RB_NUM_GEN - 1; step > 0; step--) begin
      if (control_q.gen_waiting[control_q.current+rb_gen_t'(step)]) begin
        oldest = control_q.current + rb_gen_t'(step);
        oldest_found = 1'b1;
      end
    end
  end

  assign next_gen = control_q.current + 1'b1;

  // Tracker, generations and pipeline state
  logic retire_read;

  assign retire_read = select != '0 && r1_q.last;
  assign retiring = r1_q.last ? select : '0;

  always_comb begin
    control_d = control_q;

    // Entries and ages: a new entry is younger than every valid one
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (alloc[i]) begin
        control_d.valid[i] = 1'b1;
        control_d.older[i] = control_q.valid;
      end else begin
        control_d.older[i] = control_q.older[i] & ~alloc;
      end
      if (retiring[i]) control_d.valid[i] = 1'b0;
    end

    // Reads per generation
    for (int unsigned g = 0; g < RB_NUM_GEN; g++) begin
      control_d.gen_reads[g] = control_q.gen_reads[g] +
          READS_W'(front_merge_issue_i.valid && control_q.current == rb_gen_t'(g)) -
          READS_W'(retire_read && entry.gen == rb_gen_t'(g));
    end

    control_d.retire = 1'b0;
    if (oldest_found && control_q.gen_reads[oldest] == '0) begin
      control_d.retire = 1'b1;
      control_d.retire_gen = oldest;
      control_d.gen_waiting[oldest] = 1'b0;
    end
    if (drain_merge_pass_i.finish) begin
      control_d.gen_waiting[control_q.current] = 1'b1;
      control_d.current = next_gen;
    end

    // No entry, or at most one, free after this cycle
    control_d.full = control_d.valid == '1;
    control_d.almost_full = (~control_d.valid & (~control_d.valid - 1'b1)) == '0;

    // Pipeline. The last beat of a read that takes no merge, the front's irrevocable read, is
    // marked on its way to the front.
    control_d.r1_valid = r_take;
    if (r_take) control_d.r1_select = first;
    control_d.r2_valid = control_q.r1_valid;
    control_d.r2_irrevocable_last = control_q.r1_valid && retire_read && !entry.merge;
    if (control_q.r2_valid) begin
      control_d.queue_irrevocable_last[control_q.queue_tail] = control_q.r2_irrevocable_last;
      control_d.queue_tail = control_q.queue_tail + 1'b1;
    end
    if (queue_pop) control_d.queue_head = control_q.queue_head + 1'b1;
    control_d.queue_count = control_q.queue_count + (QUEUE_IDX_W + 1)'(control_q.r2_valid) -
        (QUEUE_IDX_W + 1)'(queue_pop);
  end

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (control_t),
      .COMPLEMENT(1'b0)
  ) u_control_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (control_d),
      .stored_o(control_q)
  );

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (control_t),
      .COMPLEMENT(1'b1)
  ) u_control_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (control_d),
      .stored_o(control_c_q)
  );

  // Next beat address of every entry, formed ahead so the select only enables the update
  axi_addr_t [DEPTH-1:0] next_addr;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      next_addr[i] = rb_next_beat(track_q[i].addr, track_q[i].step);
    end
  end

  rb_beat_step_t issue_step;

  assign issue_step = rb_beat_step(
      front_merge_issue_i.ar.len, front_merge_issue_i.ar.size, front_merge_issue_i.ar.burst
  );

  // Entry payloads, beat addresses and the data of the pipeline
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (alloc[i]) begin
        track_q[i] <= '{
            id: front_merge_issue_i.ar.id,
            addr: front_merge_issue_i.ar.addr,
            step: issue_step,
            gen: control_q.current,
            merge: front_merge_issue_i.merge
        };
      end else if (select[i]) begin
        track_q[i].addr <= next_addr[i];
      end
    end
    if (r_take) r1_q <= port_merge_r_i;
    if (control_q.r1_valid) begin
      r2_q <= '{r: r1_q, parity: r1_parity, merge: merge_buffer_lookup_o.valid};
    end
    if (control_q.r2_valid) queue_q[control_q.queue_tail] <= merged;
  end

  // Outputs
  out_t head;

  assign head = queue_q[control_q.queue_head];

  assign merge_front_r_o = '{
          valid: control_q.queue_count != '0,
          r: head.r,
          parity: head.parity,
          irrevocable_last: control_q.queue_irrevocable_last[control_q.queue_head]
      };

  assign merge_front_stat_o = '{
          full: control_q.full,
          almost_full: control_q.almost_full,
          outstanding:
          control_q.valid
          != '0 ||
          control_q.r1_valid
          ||
          control_q.r2_valid
          ||
          control_q.queue_count
          != '0,
          r_ready: r_ready
      };

  assign merge_gen_o = '{
          current: control_q.current,
          next_free: !control_q.gen_waiting[next_gen] && control_q.gen_reads[next_gen] == '0,
          retire: control_q.retire,
          retire_gen: control_q.retire_gen
      };

  // Own errors: the control copies
  rb_err_vec_t error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= '0;
      error_q[RB_ERR_CTRL_MERGE] <= control_q != ~control_c_q;
    end
  end

  assign merge_regs_err_o = error_q;

endmodule
