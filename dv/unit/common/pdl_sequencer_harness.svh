// Sequencer under test, its port models and the checks shared by the sequencer testbenches.
// The including module sets WATCHDOG, its limit in cycles.

  logic clk_i;
  logic rst_ni;

  win_req_t [NUM_CORES-1:0] port_seq_win;
  logic [NUM_CORES-1:0] port_seq_win_par;
  win_rsp_t [NUM_CORES-1:0] seq_port_win;
  port_stat_t [NUM_CORES-1:0] port_seq_stat;
  logic vote_seq_busy;
  core_mask_t core_seq_exit;
  core_mask_t core_seq_rfire;
  core_mask_t plat_seq_reset_req;
  logic sync_seq_trigger;
  cfg_t regs_seq_cfg;
  cmd_t regs_seq_cmd;
  obs_seq_t obs_seq;
  err_seq_t err_seq;
  core_mask_t hold_n_flip = '0;
  // Outputs these cases do not look at stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  port_ctrl_t [NUM_CORES-1:0] seq_port_ctrl;
  core_ctrl_t [NUM_CORES-1:0] seq_core_ctrl;
  vote_ctrl_t seq_vote_ctrl;
  entry_mask_t seq_cmp_enable;
  logic [NUM_CORES-1:0][1:0] seq_port_lock;
  win_status_t [NUM_CORES-1:0] seq_port_status;
  seq_stat_t seq_stat;
  group_table_t seq_err_table_n;
  err_flags_t seq_err;
  /* verilator lint_on UNUSEDSIGNAL */

  pdl_sequencer dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .port_seq_win_i      (port_seq_win),
      .port_seq_win_par_i  (port_seq_win_par),
      .seq_port_win_o      (seq_port_win),
      .port_seq_stat_i     (port_seq_stat),
      .vote_seq_busy_i     (vote_seq_busy),
      .core_seq_exit_i     (core_seq_exit),
      .core_seq_rfire_i    (core_seq_rfire),
      .plat_seq_reset_req_i(plat_seq_reset_req),
      .sync_seq_trigger_i  (sync_seq_trigger),
      .regs_seq_cfg_i      (regs_seq_cfg),
      .regs_seq_cmd_i      (regs_seq_cmd),
      .obs_seq_i           (obs_seq),
      .err_seq_i           (err_seq),
      .err_seq_hold_n_i    (~err_seq.hold ^ hold_n_flip),
      .seq_port_ctrl_o     (seq_port_ctrl),
      .seq_core_ctrl_o     (seq_core_ctrl),
      .seq_vote_ctrl_o     (seq_vote_ctrl),
      .seq_vote_ctrl_n_o   (seq_vote_ctrl_n),
      .seq_port_ctrl_par_o (seq_port_ctrl_par),
      .seq_cmp_enable_o    (seq_cmp_enable),
      .seq_port_lock_o     (seq_port_lock),
      .seq_port_status_o   (seq_port_status),
      .seq_stat_o          (seq_stat),
      .seq_err_table_n_o   (seq_err_table_n),
      .seq_err_o           (seq_err)
  );

  // Checks the voter and the ports make against copy B
  vote_ctrl_t seq_vote_ctrl_n;
  logic [NUM_CORES-1:0] seq_port_ctrl_par;
  logic reader_rails_ok;
  int unsigned reader_rail_errors = 0;

  always_comb begin
    reader_rails_ok = seq_vote_ctrl_n == ~seq_vote_ctrl && seq_err_table_n == ~seq_stat.table_q;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (seq_port_ctrl_par[p] != port_ctrl_parity(seq_port_ctrl[p], seq_port_status[p])) begin
        reader_rails_ok = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !reader_rails_ok) reader_rail_errors <= reader_rail_errors + 1;
  end

  // Request parity as the ports form it
  for (genvar p = 0; p < NUM_CORES; p++) begin : gen_request_parity
    assign port_seq_win_par[p] = win_parity(port_seq_win[p]);
  end

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    #(10 * WATCHDOG);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  // Reference helpers, written apart from the design
  function automatic int unsigned ones(core_mask_t mask);
    return $countones(mask);
  endfunction

  function automatic int unsigned ref_slot(core_mask_t members, int unsigned core);
    int unsigned rank;
    rank = 0;
    for (int unsigned c = 0; c < core; c++) if (members[c]) rank++;
    if (ones(members) == 2) return rank == 0 ? 0 : 2;
    return rank;
  endfunction

  function automatic int unsigned ref_owner(core_mask_t members);
    for (int unsigned c = 0; c < NUM_CORES; c++) if (members[c]) return c;
    return 0;
  endfunction

  function automatic int unsigned ref_entry(int unsigned a, int unsigned b);
    int unsigned table_of[4][4];
    table_of = '{'{9, 0, 1, 2}, '{0, 9, 3, 4}, '{1, 3, 9, 5}, '{2, 4, 5, 9}};
    return table_of[a][b];
  endfunction

  function automatic entry_mask_t ref_entries(core_mask_t members);
    entry_mask_t mask;
    mask = '0;
    for (int unsigned a = 0; a < NUM_CORES; a++)
    for (int unsigned b = a + 1; b < NUM_CORES; b++)
    if (members[a] && members[b]) mask[ref_entry(a, b)] = 1'b1;
    return mask;
  endfunction

  // Port models: an access waits until answered, or dropped by flush or clear
  typedef struct {
    win_op_e op;
    logic error;
    logic [63:0] data;
  } answer_t;

  logic [NUM_CORES-1:0] pend_valid;
  win_op_e pend_op[NUM_CORES];
  logic [63:0] pend_data[NUM_CORES];
  answer_t answers[NUM_CORES][$];
  int unsigned dropped[NUM_CORES];
  int unsigned stray_answers;
  logic [NUM_CORES-1:0] busy;

  // Members take the EXIT answer of their group port one cycle after it is given, plus
  // their slot. A member in rfire_block never takes it. A member in rfire_force has an R
  // handshake in the current cycle.
  core_mask_t exit_group[NUM_CORES];
  core_mask_t rfire_block = '0;
  core_mask_t rfire_force = '0;
  int rfire_wait[NUM_CORES];

  // A port with reads still at the interconnect keeps a window answer, and its read hold,
  // for answer_delay cycles after the sequencer gives it
  int unsigned answer_delay[NUM_CORES] = '{default: 0};
  int unsigned answer_left[NUM_CORES] = '{default: 0};

  always_comb begin
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      port_seq_win[p].valid = pend_valid[p];
      port_seq_win[p].op = pend_op[p];
      port_seq_win[p].data = pend_data[p];
      port_seq_stat[p] = '0;
      port_seq_stat[p].busy = busy[p];
      port_seq_stat[p].read_hold = pend_valid[p] || answer_left[p] != 0;
      core_seq_rfire[p] = (rfire_wait[p] == 0 && !rfire_block[p]) || rfire_force[p];
    end
  end

  always @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CORES; c++)
    if (rfire_wait[c] >= 0) rfire_wait[c] <= rfire_wait[c] - 1;
    for (int unsigned p = 0; p < NUM_CORES; p++) begin
      if (answer_left[p] != 0) answer_left[p] <= answer_left[p] - 1;
      if (seq_port_win[p].valid) begin
        if (!pend_valid[p]) begin
          stray_answers <= stray_answers + 1;
        end else begin
          answers[p].push_back('{pend_op[p], seq_port_win[p].error, seq_port_win[p].data});
          pend_valid[p]  <= 1'b0;
          answer_left[p] <= answer_delay[p];
          if (pend_op[p] == WIN_EXIT) begin
            for (int unsigned c = 0; c < NUM_CORES; c++) begin
              if (exit_group[p][c]) rfire_wait[c] <= 1 + int'(ref_slot(exit_group[p], c));
            end
          end
        end
      end else if (pend_valid[p] && (seq_port_ctrl[p].flush || seq_port_ctrl[p].clear)) begin
        pend_valid[p] <= 1'b0;
        dropped[p] <= dropped[p] + 1;
      end
    end
  end

  // Stimulus helpers, all driven from the falling edge
  task automatic tick(int unsigned count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  // Port numbers come in as int unsigned for the loops, only the low bits index
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic issue(int unsigned port, win_op_e op, logic [63:0] data = '0);
    while (pend_valid[port]) tick();
    pend_valid[port] = 1'b1;
    pend_op[port] = op;
    pend_data[port] = data;
  endtask

  task automatic apb_join(logic [1:0] size);
    regs_seq_cmd.join_start = 1'b1;
    regs_seq_cmd.join_size  = size;
    tick();
    regs_seq_cmd = '0;
  endtask

  function automatic bit take_answer(int unsigned port, win_op_e op, logic error,
                                     logic [63:0] data);
    answer_t item;
    if (answers[port].size() == 0) return 0;
    item = answers[port].pop_front();
    return item.op == op && item.error == error && item.data == data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic wait_state(int unsigned group, group_state_e state, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (seq_stat.table_q.group[group].state != state && waited < limit) begin
      tick();
      waited++;
    end
  endtask

  // Opens a join of the cores in mask, whose JOIN reads then arrive one per cycle
  task automatic join_reads(core_mask_t mask);
    regs_seq_cfg.eligible = mask;
    apb_join(2'(ones(mask)));
    tick();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (mask[c]) begin
        issue(c, WIN_JOIN);
        tick();
      end
    end
  endtask

  // Every member reads EXIT in its own view, slot by slot, and the owner's read waits at its port
  task automatic exit_reads(core_mask_t mask);
    issue(ref_owner(mask), WIN_EXIT);
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      for (int unsigned c = 0; c < NUM_CORES; c++)
      if (mask[c] && ref_slot(mask, c) == slot) core_seq_exit[c] = 1'b1;
      tick();
      core_seq_exit = '0;
    end
  endtask
