// Subordinate side of the rollback unit. A free port passes through one 2:1 select with a
// registered select and registered holds on the request valids and readys, and the
// transactions open on it are counted so the epoch controller knows when it may switch. A
// locked port's requests are taken into input registers and sorted by the read and write
// paths, irrevocable accesses wait in the confirmation delay line, and B answers leave in AW
// order from the B queue.
module pdl_rb_front
  import pdl_pkg::*;
  import pdl_rb_pkg::*;
#(
    parameter int unsigned CONFIRM_CYCLES = RB_CONFIRM_CYCLES
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Group side
    input  axi_req_t       frame_front_req_i,
    output axi_rsp_t       front_frame_rsp_o,
    // Manager port
    output axi_req_t       front_port_req_o,
    input  axi_rsp_t       port_front_rsp_i,
    // Configuration and STATUS word. Shared struct: we read the window base only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_cfg_t        regs_front_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rb_status_t     regs_front_status_i,
    // Epoch controller. The state itself is for the checkers, we act on the decoded controls.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_epoch_ctrl_t epoch_front_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rb_front_stat_t front_epoch_stat_o,
    // Epoch buffer stores
    output rb_store_req_t  front_buffer_store_o,
    input  logic           buffer_front_store_ready_i,
    input  rb_store_done_t buffer_front_store_done_i,
    // Read tracker and merged R beats
    output rb_read_issue_t front_merge_issue_o,
    input  rb_merge_stat_t merge_front_stat_i,
    input  rb_r_beat_t     merge_front_r_i,
    output logic           front_merge_r_ready_o,
    // Drain writes
    input  rb_drain_port_t drain_front_port_i,
    output rb_port_drain_t front_drain_port_o,
    // Own errors
    output rb_err_vec_t    front_regs_err_o
);

  localparam int unsigned PASS_W = 8;
  localparam int unsigned INDEX_W = $clog2(RB_BQUEUE_DEPTH);
  localparam int unsigned WRITES_W = $clog2(RB_BQUEUE_DEPTH + 1);

  typedef logic [PASS_W-1:0] pass_count_t;
  typedef logic [PASS_W:0] lead_t;
  typedef logic [WRITES_W-1:0] writes_t;
  typedef logic [INDEX_W-1:0] index_t;

  localparam pass_count_t PASS_MAX = '1;
  localparam lead_t LEAD_MAX = lead_t'(PASS_MAX);

  // Requests as the input registers hold them, decoded as they are taken
  typedef struct packed {
    axi_ax_t ax;
    logic window;
    logic commit;
    logic buffer;
    rb_beat_step_t step;
  } aw_entry_t;

  typedef struct packed {
    axi_w_t w;
    rb_byte_par_t parity;
    logic buffered;
  } w_entry_t;

  typedef struct packed {
    axi_ax_t ax;
    logic window;
    logic status;
    logic pass;
  } ar_entry_t;

  // A defined window access is one beat of at most 8 bytes at its offset
  function automatic logic window_offset(logic [11:3] offset, logic [7:0] len, logic [2:0] size,
                                         logic [11:3] expected);
    return offset == expected && len == '0 && size <= 3'd3;
  endfunction

  typedef struct packed {
    logic live;
    logic aw_presented;
    logic w_presented;
    logic ar_presented;
    pass_count_t reads;
    pass_count_t writes;
    lead_t lead;
    logic burst_open;
    logic burst_ahead;
    logic burst_owed;
    logic reads_full;
    logic writes_full;
    logic lead_full;
    writes_t writes_open;
    writes_t beats_owed;
    logic drain_owns;
  } control_t;

  control_t control_q;
  control_t control_c_q;
  control_t control_d;

  logic locked;
  logic hold;
  logic drain_pass;
  logic drain_active;
  logic write_passed;
  logic write_beats_owed;
  logic older_beats_untaken;

  assign locked = epoch_front_ctrl_i.locked_path;
  assign hold = epoch_front_ctrl_i.hold;
  assign drain_pass = locked && drain_front_port_i.active;
  assign drain_active = control_q.drain_owns;

  // Free path. A hold takes effect on a channel only once nothing shown there waits, and W
  // and AW keep their bursts paired so the interconnect never waits for a held half. A full
  // write count holds the AW even behind a W burst passed ahead, so the count never wraps.
  // That burst waits for its AW, and the B of an older write, whose beats have all passed,
  // frees the count.
  logic aw_open;
  logic w_open;
  logic ar_open;
  axi_req_t free_req;
  axi_rsp_t free_rsp;

  assign aw_open = control_q.live && (control_q.aw_presented ||
      (!control_q.writes_full && (!hold || control_q.burst_ahead)));
  assign w_open = control_q.live && !((hold || control_q.lead_full) && !control_q.w_presented &&
      !control_q.burst_open && !control_q.burst_owed);
  assign ar_open = control_q.live && !((hold || control_q.reads_full) && !control_q.ar_presented);

  always_comb begin
    free_req = frame_front_req_i;
    free_req.aw_valid = frame_front_req_i.aw_valid && aw_open;
    free_req.w_valid = frame_front_req_i.w_valid && w_open;
    free_req.ar_valid = frame_front_req_i.ar_valid && ar_open;
    free_req.r_ready = frame_front_req_i.r_ready && control_q.live;
    free_req.b_ready = frame_front_req_i.b_ready && control_q.live;

    free_rsp = port_front_rsp_i;
    free_rsp.aw_ready = port_front_rsp_i.aw_ready && aw_open;
    free_rsp.w_ready = port_front_rsp_i.w_ready && w_open;
    free_rsp.ar_ready = port_front_rsp_i.ar_ready && ar_open;
    free_rsp.r_valid = port_front_rsp_i.r_valid && control_q.live;
    free_rsp.b_valid = port_front_rsp_i.b_valid && control_q.live;
  end

  // Pass-through handshakes
  logic aw_pass;
  logic w_pass;
  logic ar_pass;
  logic r_done;
  logic b_done;

  assign aw_pass = !locked && free_req.aw_valid && port_front_rsp_i.aw_ready;
  assign w_pass = !locked && free_req.w_valid && port_front_rsp_i.w_ready;
  assign ar_pass = !locked && free_req.ar_valid && port_front_rsp_i.ar_ready;
  assign r_done = !locked && free_rsp.r_valid && frame_front_req_i.r_ready &&
      port_front_rsp_i.r.last;
  assign b_done = !locked && free_rsp.b_valid && frame_front_req_i.b_ready;

  // Locked path handshakes at the group side
  logic aw_input_ready;
  logic w_input_ready;
  logic ar_input_ready;
  logic aw_ready;
  logic w_ready;
  logic ar_ready;
  logic ar_input_valid;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic b_valid;
  logic write_head_holds;
  logic read_head_holds;

  assign aw_ready = aw_input_ready && !hold && !epoch_front_ctrl_i.hold_write && !write_head_holds;
  assign w_ready = w_input_ready && !drain_pass &&
      (!epoch_front_ctrl_i.hold_write || write_beats_owed || older_beats_untaken) &&
      (control_q.beats_owed != '0 || (frame_front_req_i.aw_valid && aw_ready));
  // A read held in the AR input register takes a tracker entry before the one taken now, so
  // a read is taken only while it will find room when it is presented
  assign ar_ready = ar_input_ready && !hold && !read_head_holds &&
      !(ar_input_valid ? merge_front_stat_i.almost_full : merge_front_stat_i.full);

  assign aw_take = locked && frame_front_req_i.aw_valid && aw_ready;
  assign w_take = locked && frame_front_req_i.w_valid && w_ready;
  assign ar_take = locked && frame_front_req_i.ar_valid && ar_ready;
  assign b_take = locked && b_valid && frame_front_req_i.b_ready;

  // Counts. The lead is the W bursts started less the AWs passed, in two's complement: above
  // zero a burst waits for its AW, below zero an AW waits for its beats.
  always_comb begin
    control_d = control_q;
    control_d.live = 1'b1;

    control_d.aw_presented = !locked && free_req.aw_valid && !port_front_rsp_i.aw_ready;
    control_d.w_presented = !locked && free_req.w_valid && !port_front_rsp_i.w_ready;
    control_d.ar_presented = !locked && free_req.ar_valid && !port_front_rsp_i.ar_ready;
    control_d.reads = control_q.reads + PASS_W'(ar_pass) - PASS_W'(r_done);
    control_d.writes = control_q.writes + PASS_W'(aw_pass) - PASS_W'(b_done);
    control_d.lead = control_q.lead + lead_t'(w_pass && !control_q.burst_open) - lead_t'(aw_pass);
    if (w_pass) control_d.burst_open = !frame_front_req_i.w.last;
    control_d.burst_ahead = !control_d.lead[PASS_W] && control_d.lead != '0;
    control_d.burst_owed = control_d.lead[PASS_W];
    control_d.reads_full = control_d.reads == PASS_MAX;
    control_d.writes_full = control_d.writes == PASS_MAX;
    control_d.lead_full = control_d.lead == LEAD_MAX;

    // Writes open on the locked path bound the route queue and the B queue alike
    control_d.writes_open = control_q.writes_open + WRITES_W'(aw_take) - WRITES_W'(b_take);
    // The drain takes the port only once no group write is outstanding there, and keeps it
    // to the end of its pass
    control_d.drain_owns = drain_pass && (control_q.drain_owns || !write_passed);

    control_d.beats_owed = control_q.beats_owed + WRITES_W'(aw_take) -
        WRITES_W'(w_take && frame_front_req_i.w.last);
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

  // Input registers. The window and the attributes are decoded here, with the window base of
  // the handshake's cycle, so the sort in the next cycle starts from flops.
  aw_entry_t aw_taken;
  ar_entry_t ar_taken;

  assign aw_taken = '{
          ax: frame_front_req_i.aw,
          window: window_hit(frame_front_req_i.aw.addr, regs_front_cfg_i.win_base),
          commit:
          window_offset
          (
              frame_front_req_i.aw.addr[11:3],
              frame_front_req_i.aw.len,
              frame_front_req_i.aw.size,
              RB_WIN_OFS_COMMIT[11:3]
          ),
          buffer: frame_front_req_i.aw.cache[1] && !frame_front_req_i.aw.lock,
          step:
          rb_beat_step
          (
              frame_front_req_i.aw.len, frame_front_req_i.aw.size, frame_front_req_i.aw.burst
          )
      };
  assign ar_taken = '{
          ax: frame_front_req_i.ar,
          window: window_hit(frame_front_req_i.ar.addr, regs_front_cfg_i.win_base),
          status:
          window_offset
          (
              frame_front_req_i.ar.addr[11:3],
              frame_front_req_i.ar.len,
              frame_front_req_i.ar.size,
              RB_WIN_OFS_STATUS[11:3]
          ),
          pass: frame_front_req_i.ar.cache[1] && !frame_front_req_i.ar.lock
      };

  logic aw_input_valid;
  aw_entry_t aw_input;
  logic aw_pop;
  logic w_input_valid;
  w_entry_t w_input;
  logic w_pop;
  ar_entry_t ar_input;
  logic ar_pop;
  logic write_block;
  logic read_block;
  logic aw_input_error;
  logic w_input_error;
  logic ar_input_error;
  logic store_room_next;
  // Only the store queue's room is read, by the W input register
  // verilator lint_off UNUSEDSIGNAL
  logic aw_input_room;
  logic w_input_room;
  logic ar_input_room;
  // verilator lint_on UNUSEDSIGNAL

  // Beats of buffered writes taken and not yet stored, for the empty pair. A bit per write
  // that owes beats, in AW order, marks each beat with strobes of a buffered write as it is
  // taken, and a count keeps the marked beats in the W input register. Past the register
  // the store pending flag covers them.
  typedef struct packed {
    logic [RB_BQUEUE_DEPTH-1:0] owed_buffered;
    index_t owed_head;
    index_t owed_tail;
    logic [1:0] beats;
  } unstored_t;

  unstored_t unstored_q;
  unstored_t unstored_c_q;
  unstored_t unstored_d;
  logic sinking;
  logic aw_buffered;
  logic w_buffered;

  assign sinking = epoch_front_ctrl_i.sink || epoch_front_ctrl_i.discard;
  assign aw_buffered = aw_taken.buffer && !aw_taken.window && !sinking;
  assign w_buffered = (control_q.beats_owed != '0 ? unstored_q.owed_buffered[unstored_q.owed_head] :
      aw_buffered) && frame_front_req_i.w.strb != '0 && !sinking;

  always_comb begin
    unstored_d = unstored_q;
    if (aw_take) begin
      unstored_d.owed_buffered[unstored_q.owed_tail] = aw_buffered;
      unstored_d.owed_tail = unstored_q.owed_tail + 1'b1;
    end
    if (w_take && frame_front_req_i.w.last) unstored_d.owed_head = unstored_q.owed_head + 1'b1;
    unstored_d.beats = unstored_q.beats + 2'(w_take && w_buffered) -
        2'(w_pop && w_input.buffered);
  end

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (unstored_t),
      .COMPLEMENT(1'b0)
  ) u_unstored_a (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (unstored_d),
      .stored_o(unstored_q)
  );

  (* keep_hierarchy = "yes" *)
  pdl_rb_control_copy #(
      .value_t   (unstored_t),
      .COMPLEMENT(1'b1)
  ) u_unstored_b (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .value_i (unstored_d),
      .stored_o(unstored_c_q)
  );

  pdl_rb_front_input #(
      .entry_t(aw_entry_t)
  ) u_aw_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (aw_take),
      .entry_i     (aw_taken),
      .room_i      (control_d.writes_open < WRITES_W'(RB_BQUEUE_DEPTH) && !write_block),
      .ready_o     (aw_input_ready),
      .room_o      (aw_input_room),
      .pop_i       (aw_pop),
      .flush_i     (1'b0),
      .valid_o     (aw_input_valid),
      .entry_o     (aw_input),
      .copy_error_o(aw_input_error)
  );

  pdl_rb_front_input #(
      .entry_t(w_entry_t)
  ) u_w_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (w_take),
      .entry_i     ('{
                         w: frame_front_req_i.w,
                         parity: rb_data_parity(frame_front_req_i.w.data),
                         buffered: w_buffered
                     }),
      .room_i      (store_room_next),
      .ready_o     (w_input_ready),
      .room_o      (w_input_room),
      .pop_i       (w_pop),
      .flush_i     (1'b0),
      .valid_o     (w_input_valid),
      .entry_o     (w_input),
      .copy_error_o(w_input_error)
  );

  pdl_rb_front_input #(
      .entry_t(ar_entry_t)
  ) u_ar_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (ar_take),
      .entry_i     (ar_taken),
      .room_i      (!read_block),
      .ready_o     (ar_input_ready),
      .room_o      (ar_input_room),
      .pop_i       (ar_pop),
      .flush_i     (1'b0),
      .valid_o     (ar_input_valid),
      .entry_o     (ar_input),
      .copy_error_o(ar_input_error)
  );

  // Read path
  logic port_ar_valid;
  axi_ax_t port_ar;
  logic local_r_valid;
  axi_r_t local_r;
  logic read_pending;
  logic read_irrevocable;
  logic read_passed;
  logic read_presented;
  logic read_error;
  logic read_answer_done;

  assign read_answer_done = merge_front_r_i.valid && merge_front_r_i.irrevocable_last &&
      front_merge_r_ready_o;

  pdl_rb_front_read #(
      .CONFIRM_CYCLES(CONFIRM_CYCLES)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_valid_i     (ar_input_valid),
      .ar_i           (ar_input.ax),
      .ar_window_i    (ar_input.window),
      .ar_status_i    (ar_input.status),
      .ar_pass_i      (ar_input.pass),
      .ar_pop_o       (ar_pop),
      .sink_i         (epoch_front_ctrl_i.sink),
      .discard_i      (epoch_front_ctrl_i.discard),
      .release_i      (epoch_front_ctrl_i.release_read),
      .stable_i       (epoch_front_ctrl_i.stable),
      .status_i       (regs_front_status_i),
      .port_ar_valid_o(port_ar_valid),
      .port_ar_o      (port_ar),
      .port_ar_ready_i(locked && port_front_rsp_i.ar_ready),
      .issue_o        (front_merge_issue_o),
      .tracker_full_i (merge_front_stat_i.full),
      .outstanding_i  (merge_front_stat_i.outstanding),
      .answer_done_i  (read_answer_done),
      .local_r_valid_o(local_r_valid),
      .local_r_o      (local_r),
      .local_r_ready_i(locked && frame_front_req_i.r_ready),
      .head_holds_o   (read_head_holds),
      .block_o        (read_block),
      .pending_o      (read_pending),
      .irrevocable_o  (read_irrevocable),
      .passed_o       (read_passed),
      .presented_o    (read_presented),
      .copy_error_o   (read_error)
  );

  // Write path
  logic answer_push;
  axi_id_t answer_id;
  rb_sort_e answer_kind;
  logic answer_commit;
  logic [1:0] answer_resp;
  logic answer_blocking;
  index_t answer_tail;
  logic beats_done;
  index_t beats_index;
  logic store_last;
  index_t store_index;
  logic resp_valid;
  index_t resp_index;
  logic [1:0] resp;
  logic answer_clear;
  logic stores_open;
  logic hold_push;
  logic hold_zero_beat;
  logic hold_ready;
  logic hold_empty;
  logic hold_flush;
  logic hold_zero;
  logic hold_open;
  logic port_aw_valid;
  axi_ax_t port_aw;
  logic port_b_ready;
  logic commit;
  logic write_pending;
  logic write_irrevocable;
  logic write_older_owed;
  logic route_empty;
  logic write_error;
  rb_store_req_t store_push;
  logic store_room;

  pdl_rb_front_write #(
      .CONFIRM_CYCLES(CONFIRM_CYCLES),
      .INDEX_W       (INDEX_W)
  ) u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .aw_valid_i       (aw_input_valid),
      .aw_i             (aw_input.ax),
      .aw_window_i      (aw_input.window),
      .aw_commit_i      (aw_input.commit),
      .aw_buffer_i      (aw_input.buffer),
      .aw_step_i        (aw_input.step),
      .aw_pop_o         (aw_pop),
      .w_valid_i        (w_input_valid),
      .w_i              (w_input.w),
      .w_parity_i       (w_input.parity),
      .w_pop_o          (w_pop),
      .sink_i           (epoch_front_ctrl_i.sink),
      .discard_i        (epoch_front_ctrl_i.discard),
      .release_i        (epoch_front_ctrl_i.release_write),
      .drain_active_i   (drain_pass),
      .store_push_o     (store_push),
      .store_room_i     (store_room),
      .answer_push_o    (answer_push),
      .answer_id_o      (answer_id),
      .answer_kind_o    (answer_kind),
      .answer_commit_o  (answer_commit),
      .answer_resp_o    (answer_resp),
      .answer_blocking_o(answer_blocking),
      .answer_tail_i    (answer_tail),
      .beats_done_o     (beats_done),
      .beats_index_o    (beats_index),
      .store_last_o     (store_last),
      .store_index_o    (store_index),
      .resp_valid_o     (resp_valid),
      .resp_index_o     (resp_index),
      .resp_o           (resp),
      .answer_clear_i   (answer_clear),
      .hold_push_o      (hold_push),
      .hold_zero_beat_o (hold_zero_beat),
      .hold_ready_i     (hold_ready),
      .hold_empty_i     (hold_empty),
      .hold_flush_o     (hold_flush),
      .hold_zero_o      (hold_zero),
      .hold_open_o      (hold_open),
      .port_aw_valid_o  (port_aw_valid),
      .port_aw_o        (port_aw),
      .port_aw_ready_i  (locked && !drain_active && port_front_rsp_i.aw_ready),
      .port_b_valid_i   (locked && !drain_active && port_front_rsp_i.b_valid),
      .port_b_resp_i    (port_front_rsp_i.b.resp),
      .port_b_ready_o   (port_b_ready),
      .commit_o         (commit),
      .head_holds_o     (write_head_holds),
      .block_o          (write_block),
      .pending_o        (write_pending),
      .irrevocable_o    (write_irrevocable),
      .passed_o         (write_passed),
      .older_owed_o     (write_older_owed),
      .beats_owed_o     (write_beats_owed),
      .route_empty_o    (route_empty),
      .copy_error_o     (write_error)
  );

  // The irrevocable write is the last AW taken, so with two bursts owed an older one owes beats
  assign older_beats_untaken = write_irrevocable && control_q.beats_owed > WRITES_W'(1);

  // Store queue. The W input register takes a beat only while the queue will have room in
  // the next cycle, so no more than two beats are taken behind a store that waits.
  logic store_push_fire;
  logic store_pending;
  logic store_error;

  assign store_push_fire = store_push.valid && store_room;

  pdl_rb_front_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (store_push),
      .room_o        (store_room),
      .room_next_o   (store_room_next),
      .discard_i     (epoch_front_ctrl_i.discard),
      .buffer_o      (front_buffer_store_o),
      .buffer_ready_i(buffer_front_store_ready_i),
      .pending_o     (store_pending),
      .copy_error_o  (store_error)
  );

  // Confirmation delay line of irrevocable W beats
  logic   port_w_valid;
  axi_w_t port_w;
  logic   hold_parity_error;
  logic   hold_error;

  pdl_rb_front_hold #(
      .CONFIRM_CYCLES(CONFIRM_CYCLES)
  ) u_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .input_push_i  (w_take),
      .input_pop_i   (w_pop),
      .push_i        (hold_push),
      .push_w_i      (w_input.w),
      .push_parity_i (w_input.parity),
      .push_zero_i   (hold_zero_beat),
      .ready_o       (hold_ready),
      .empty_o       (hold_empty),
      .open_i        (hold_open),
      .flush_i       (hold_flush),
      .zero_i        (hold_zero),
      .release_i     (epoch_front_ctrl_i.release_write),
      .sink_i        (epoch_front_ctrl_i.sink),
      .discard_i     (epoch_front_ctrl_i.discard),
      .drain_active_i(drain_active),
      .port_w_valid_o(port_w_valid),
      .port_w_o      (port_w),
      .port_w_ready_i(locked && !drain_active && port_front_rsp_i.w_ready),
      .parity_error_o(hold_parity_error),
      .copy_error_o  (hold_error)
  );

  // B queue
  axi_b_t b;
  logic   answer_empty;
  logic   answer_error;

  pdl_rb_front_answer #(
      .INDEX_W(INDEX_W)
  ) u_answer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (answer_push),
      .push_id_i      (answer_id),
      .push_kind_i    (answer_kind),
      .push_commit_i  (answer_commit),
      .push_resp_i    (answer_resp),
      .push_blocking_i(answer_blocking),
      .tail_o         (answer_tail),
      .beats_done_i   (beats_done),
      .beats_index_i  (beats_index),
      .store_issue_i  (store_push_fire),
      .store_last_i   (store_last),
      .store_index_i  (store_index),
      .store_done_i   (buffer_front_store_done_i),
      .resp_valid_i   (resp_valid),
      .resp_index_i   (resp_index),
      .resp_i         (resp),
      .commit_answer_i(epoch_front_ctrl_i.commit_answer),
      .commit_error_i (epoch_front_ctrl_i.commit_error),
      .discard_i      (epoch_front_ctrl_i.discard),
      .b_valid_o      (b_valid),
      .b_o            (b),
      .b_ready_i      (locked && frame_front_req_i.b_ready),
      .clear_o        (answer_clear),
      .empty_o        (answer_empty),
      .stores_open_o  (stores_open),
      .copy_error_o   (answer_error)
  );

  // Manager port of the locked path. The drain owns AW, W and B while its pass runs, and no
  // group write is outstanding then.
  axi_req_t locked_req;

  always_comb begin
    locked_req = '0;
    if (drain_active) begin
      locked_req.aw_valid = drain_front_port_i.aw_valid;
      locked_req.aw = drain_front_port_i.aw;
      locked_req.w_valid = drain_front_port_i.w_valid;
      locked_req.w = drain_front_port_i.w;
      locked_req.b_ready = drain_front_port_i.b_ready;
    end else begin
      locked_req.aw_valid = port_aw_valid;
      locked_req.aw = port_aw;
      locked_req.w_valid = port_w_valid;
      locked_req.w = port_w;
      locked_req.b_ready = port_b_ready;
    end
    locked_req.ar_valid = port_ar_valid;
    locked_req.ar = port_ar;
    locked_req.r_ready = merge_front_stat_i.r_ready;
  end

  assign front_drain_port_o = '{
          aw_ready: drain_active && port_front_rsp_i.aw_ready,
          w_ready: drain_active && port_front_rsp_i.w_ready
      };

  // Group side of the locked path: merged R beats, or a local read answer once no read is
  // outstanding
  axi_rsp_t locked_rsp;

  always_comb begin
    locked_rsp = '0;
    locked_rsp.aw_ready = aw_ready;
    locked_rsp.w_ready = w_ready;
    locked_rsp.ar_ready = ar_ready;
    locked_rsp.r_valid = local_r_valid || merge_front_r_i.valid;
    locked_rsp.r = local_r_valid ? local_r : merge_front_r_i.r;
    locked_rsp.b_valid = b_valid;
    locked_rsp.b = b;
  end

  assign front_merge_r_ready_o = locked && frame_front_req_i.r_ready && !local_r_valid;

  // Output select
  assign front_port_req_o = locked ? locked_req : free_req;
  assign front_frame_rsp_o = locked ? locked_rsp : free_rsp;

  // State for the epoch controller. With no write and no lead, no W burst was passed either.
  logic locked_idle;
  logic pass_idle;
  logic quiet;

  assign pass_idle = control_q.reads == '0 && control_q.writes == '0 && control_q.lead == '0 &&
      !control_q.burst_open && !free_req.aw_valid && !free_req.w_valid && !free_req.ar_valid;
  assign quiet = locked_idle && !frame_front_req_i.aw_valid && !frame_front_req_i.w_valid &&
      !frame_front_req_i.ar_valid;

  assign locked_idle = !aw_input_valid && !w_input_valid && !ar_input_valid && route_empty &&
      control_q.beats_owed == '0 && !read_pending && !read_presented && !write_pending &&
      hold_empty && answer_empty && !stores_open && !merge_front_stat_i.outstanding;

  assign front_epoch_stat_o = '{
          write_seen: aw_take || w_take,
          request_seen: aw_take || w_take || ar_take,
          commit: commit,
          irrevocable_read: read_irrevocable,
          irrevocable_write: write_irrevocable,
          irrevocable_passed: read_passed || write_passed,
          older_owed: write_older_owed,
          pass_idle: pass_idle,
          locked_idle: locked_idle,
          quiet: quiet,
          store_pending: store_pending,
          buffer_pending: store_pending || unstored_q.beats != '0
      };

  // Own errors: byte parity where R and W data leave, and the control copies
  rb_err_vec_t error_d;
  rb_err_vec_t error_q;

  always_comb begin
    error_d = '0;
    error_d[RB_ERR_DATA_PARITY] = hold_parity_error ||
        (merge_front_r_i.valid && rb_data_parity(merge_front_r_i.r.data) != merge_front_r_i.parity);
    error_d[RB_ERR_CTRL_FRONT] = control_q != ~control_c_q || unstored_q != ~unstored_c_q ||
        aw_input_error || w_input_error || ar_input_error || store_error || read_error ||
        write_error || hold_error || answer_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) error_q <= '0;
    else error_q <= error_d;
  end

  assign front_regs_err_o = error_q;

endmodule
